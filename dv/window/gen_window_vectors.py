#!/usr/bin/env python3
# =============================================================================
# gen_window_vectors.py : stimulus for the window and pilot unit tests
# =============================================================================
"""Write the guard-search and common-phase stimulus of the window unit tests.

Usage: gen_window_vectors.py OUTDIR [--small]
"""

import sys
from pathlib import Path

import numpy as np

# =============================================================================
# Mode tables
# =============================================================================
S2_FFT = {0: 11, 1: 13, 2: 12, 3: 10, 4: 14, 5: 15, 6: 13, 7: 15}
S2_MASK = {1: 0b1010110, 5: 0b0010110, 6: 0b0101001, 7: 0b0101001}
ACTIVE = {10: 853, 11: 1705, 12: 3409, 13: 6817, 14: 13633, 15: 27265}
GUARD_ROUNDS = 3  # ACQ guard symbols set by the testbench
ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0]


def guard_len(log2n, guard):
    n = 1 << log2n
    return [n >> 7, n >> 5, n >> 4, (n >> 8) * 19, n >> 3, (n >> 7) * 19, n >> 2][guard]


def guard_mask(mode):
    return S2_MASK.get(mode, 0b1111111)


# =============================================================================
# Reference arithmetic from the datapath documents
# =============================================================================
def cordic_vec(x_in, y_in, iters):
    """Vectoring CORDIC, returns (magnitude with gain, phase in 2^-16 turn)."""
    if x_in < 0:
        x, y, z = -x_in, -y_in, 32768
    else:
        x, y, z = x_in, y_in, 0
    for i in range(iters):
        if y > 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return x, z & 0xFFFF


def guard_search(samples, end, log2n, mode, depth, first_offset, rounds=1):
    """Guard search of the window control document, sections 3 and 4.

    Returns (found, guard, first symbol of the timer).
    """
    n = 1 << log2n
    mask = guard_mask(mode)
    cands = [g for g in range(7) if mask >> g & 1]
    lens = {g: guard_len(log2n, g) for g in cands}
    gmax = lens[cands[-1]]
    if gmax <= depth:
        stride = 1
    elif 2 * gmax <= 3 * depth:
        stride = 2
    else:
        stride = 4
    a_off = first_offset + (-first_offset) % stride
    if a_off >= n:
        return 0, 0, 0
    if a_off < gmax and a_off + (gmax - a_off) // stride > depth:
        return 0, 0, 0
    if a_off >= gmax and a_off > depth:
        return 0, 0, 0
    total = sum(lens.values())
    later = 1
    while total > later * depth and later < 8:
        later *= 2

    def window(start, length, step):
        gam_re = gam_im = phi = 0
        for m in range(start, start + length, step):
            a = samples[end + m]
            b = samples[end + n + m]
            gam_re += int(a[0]) * int(b[0]) + int(a[1]) * int(b[1])
            gam_im += int(a[1]) * int(b[0]) - int(a[0]) * int(b[1])
            phi += int(a[0]) ** 2 + int(a[1]) ** 2 + int(b[0]) ** 2 + int(b[1]) ** 2
        mag, _ = cordic_vec(gam_re, gam_im, 12)
        return mag - ((13 * phi) >> 5), phi

    for sym in [0, 2, 3][:rounds]:
        like = {}
        phis = {}
        for g in cands:
            step = stride if sym == 0 else later
            like[g], phis[g] = window(sym * (n + lens[g]), lens[g], step)
        best = None
        for g in cands:
            if best is None or like[g] > like[best]:
                best = g
        found = 1 if like[best] + (phis[best] >> 3) > 0 else 0
        if found:
            return 1, best, sym + 2
    return 0, best, 0


def cpe_angle(re, im):
    if re == 0 and im == 0:
        return 0
    return cordic_vec(re, im, 14)[1]


# =============================================================================
# Guard cases
# =============================================================================
def td_stream(rng, log2n, guard, pre, nsym, snr_db, rms=1200.0, echo=0):
    n = 1 << log2n
    k_act = ACTIVE[log2n]
    g_len = guard_len(log2n, guard)
    bins = (np.arange(k_act) - (k_act - 1) // 2) % n
    parts = [(rng.standard_normal(pre) + 1j * rng.standard_normal(pre)) / np.sqrt(2)]
    for _ in range(nsym):
        cells = np.zeros(n, complex)
        cells[bins] = (rng.choice([-1, 1], k_act) + 1j * rng.choice([-1, 1], k_act)) / np.sqrt(2)
        body = np.fft.ifft(cells) * n / np.sqrt(k_act)
        parts.append(np.concatenate([body[-g_len:], body]))
    sig = np.concatenate(parts)
    if echo:
        # a second path of equal power, as from another transmitter of the network
        sig[echo:] = (sig[echo:] + sig[:-echo]) / np.sqrt(2)
    noise = (rng.standard_normal(sig.size) + 1j * rng.standard_normal(sig.size)) / np.sqrt(2)
    sig = sig + noise * 10 ** (-snr_db / 20)
    sig *= rms
    out = np.stack([np.round(sig.real), np.round(sig.imag)], axis=1)
    return np.clip(out, -8192, 8191).astype(np.int64)


def write_guard_cases(outdir, rng, depth, small):
    cases = []
    modes = [(3, 10), (1, 13), (6, 13), (4, 14)]
    if not small:
        modes.append((7, 15))
    for mode, log2n in modes:
        mask = guard_mask(mode)
        for guard in range(7):
            if not mask >> guard & 1:
                continue
            if log2n == 15 and guard not in (0, 5):
                continue
            if log2n == 14 and guard not in (0, 6):
                continue
            cases.append((mode, log2n, guard, int(rng.integers(200, 900))))
    cases = [case + (0, 20.0) for case in cases]
    # an impulse burst over the prefix after P1 leaves the first symbol without
    # a guard, and a later symbol has to find it
    cases.append((3, 10, 4, 500, -1, 20.0))
    cases.append((1, 13, 2, 400, -1, 20.0))
    # 0 dB echoes late in the guard
    cases.append((3, 10, 6, 700, 128, 15.0))
    cases.append((1, 13, 4, 500, 921, 25.0))
    if not small:
        cases.append((7, 15, 0, 600, 230, 25.0))
    # a silent input, where every metric is zero and the shortest guard wins the tie
    cases.append((1, 13, 7, 300, 0, None))
    # an acquisition that starts after the partner of offset 0 has passed
    cases.append((3, 10, 4, 1500, 0, 20.0))
    with open(outdir / "guard_cases.txt", "w") as index:
        for num, (mode, log2n, guard, delay, echo, snr) in enumerate(cases):
            n = 1 << log2n
            g_len = guard_len(log2n, min(guard, 6))
            end = 2500
            gmax = guard_len(log2n, [g for g in range(7) if guard_mask(mode) >> g & 1][-1])
            nsym = -(-(4 * n + 4 * gmax + 64) // (n + g_len))
            if snr is None:
                samples = np.zeros((end + nsym * (n + g_len), 2), np.int64)
            else:
                samples = td_stream(rng, log2n, guard, end, nsym, snr, echo=max(echo, 0))
            if echo < 0:
                burst = rng.standard_normal((gmax, 2)) * 6000
                samples[end:end + gmax] = np.clip(np.round(burst), -8192, 8191)
            found, model_guard, first = guard_search(samples, end, log2n, mode, depth, delay + 1,
                                                     GUARD_ROUNDS)
            name = f"guard_{num:02d}.txt"
            with open(outdir / name, "w") as f:
                for re, im in samples:
                    f.write(f"{re & 0x3FFF:04x} {im & 0x3FFF:04x}\n")
            index.write(f"{name} {len(samples)} {end} {mode} {log2n} {guard} {delay} "
                        f"{found} {model_guard} {first}\n")


# =============================================================================
# Common phase case
# =============================================================================
def write_cpe_case(outdir, rng):
    k_act = 853
    cp_lists = [sorted(rng.choice(np.arange(1, k_act - 1), 45, replace=False)),
                sorted(rng.choice(np.arange(1, k_act - 1), 31, replace=False))]
    # carrier 0 and adjacent positions exercise the first-entry flops and
    # back-to-back matches
    cp_lists[0] = sorted(set(cp_lists[0]) | {0, 400, 401, 402})
    car_ref = rng.integers(0, 2, k_act)
    sym_ref = [rng.integers(0, 2, 4096), rng.integers(0, 2, 4096)]
    amp_cp, amp_p2 = 0.9, 0.8
    theta = 0.0137  # turns per symbol
    chan = 0.8 * np.exp(2j * np.pi * (0.003 * np.arange(k_act) + 0.11))

    # (slot, bank, sym_idx, seq, eof marker before it)
    plan = [("P2", 0, 0, 0), ("P2", 0, 1, 1), ("DATA", 0, 2, 2), ("DATA", 0, 3, 3),
            ("DATA", 0, 4, 4), ("DATA", 0, 5, 5), ("FC", 0, 6, 6), ("P2", 1, 0, 7),
            ("DATA", 1, 1, 8), ("DATA", 1, 2, 9), ("DATA", 1, 3, 11),
            ("DATA", 1, 4, 12), ("DATA", 1, 5, 13), ("DATA", 0, 6, 14), ("DATA", 0, 7, 15)]
    slot_code = {"P2": 1, "DATA": 2, "FC": 3}
    tables = []
    for bank in range(2):
        for i, car in enumerate(cp_lists[bank]):
            tables.append((7, bank, i, (1 << 31) | int(car)))
        tables.append((7, bank, len(cp_lists[bank]), 0))
        for w in range(128):
            word = sum(int(sym_ref[bank][32 * w + b]) << b for b in range(32))
            tables.append((6, bank, w, word))

    beats, diffs, expect = [], [], []
    prev = None
    phase = 0
    values = []
    for num, (slot, bank, sym, seq) in enumerate(plan):
        rot = np.exp(2j * np.pi * theta * seq)
        x = np.zeros(k_act, complex)
        cells = (rng.choice([-1, 1], k_act) + 1j * rng.choice([-1, 1], k_act)) * 0.5
        x[:] = cells
        sign = 1 - 2 * (car_ref ^ sym_ref[bank][sym])
        if slot == "P2":
            pil = np.arange(k_act) % 3 == 0
            x[pil] = amp_p2 * sign[pil]
        elif slot == "FC":
            pil = np.arange(k_act) % 6 == 0
            x[pil] = amp_cp * sign[pil]
        else:
            pil = np.arange(k_act) % 6 == 0
            x[pil] = amp_cp * sign[pil]
            x[cp_lists[bank]] = amp_cp * sign[cp_lists[bank]]
        x = x * chan * rot
        x += (rng.standard_normal(k_act) + 1j * rng.standard_normal(k_act)) * 0.003
        q = np.stack([np.round(x.real * 8192), np.round(x.imag * 8192)], axis=1).astype(np.int64)
        faded = seq == 9
        if faded:
            # every continual pilot faded away, so the sum is zero and the phase holds
            q[cp_lists[bank]] = 0
        values.append(q)

        chained = prev is not None and seq == (prev[3] + 1) % 256
        if not chained:
            kind = "first"
        elif slot == "DATA" and prev[0] == "DATA" and prev[1] == bank:
            kind = "cp"
        else:
            kind = "diff"
        if kind == "cp":
            sre = sim = 0
            yv = values[num - 1]
            for car in cp_lists[bank]:
                xr, xi = q[car]
                yr, yi = yv[car]
                sre += (xr * yr + xi * yi + 1024) >> 11
                sim += (xi * yr - xr * yi + 1024) >> 11
            if sym_ref[bank][sym] != sym_ref[prev[1]][prev[2]]:
                sre, sim = -sre, -sim
            phase = (phase + cpe_angle(sre, sim)) & 0xFFFF
        elif kind == "diff":
            # the channel estimator's sum over the shared pilot grid, signs removed
            yv = values[num - 1]
            prev_sign = 1 - 2 * (car_ref ^ sym_ref[prev[1]][prev[2]])
            sre = sim = 0
            for car in range(0, k_act, 6):
                xs = complex(*q[car]) * sign[car]
                ys = complex(*yv[car]) * prev_sign[car]
                prod = xs * ys.conjugate()
                sre += int(prod.real) >> 8
                sim += int(prod.imag) >> 8
            diffs.append((seq, sre, sim))
            phase = (phase + cpe_angle(sre, sim)) & 0xFFFF
        else:
            phase = 0
            first_seq = seq
        truth = round((seq - first_seq) * theta * 65536) & 0xFFFF
        expect.append((seq, phase, -1 if faded else truth))
        marker = 1 if num == 7 else 0
        for car in range(k_act):
            beats.append((car, q[car][0], q[car][1], int(car == 0), int(car == k_act - 1), seq,
                          slot_code[slot], bank, sym, marker if car == 0 else 0))
        prev = (slot, bank, sym, seq)

    with open(outdir / "cpe_tables.txt", "w") as f:
        for tbl, bank, addr, data in tables:
            f.write(f"{tbl} {bank} {addr} {data:08x}\n")
    with open(outdir / "cpe_beats.txt", "w") as f:
        for b in beats:
            f.write(" ".join(str(int(v)) for v in b) + "\n")
    with open(outdir / "cpe_diffs.txt", "w") as f:
        for seq, re, im in diffs:
            f.write(f"{seq} {re & 0xFFFFFFFF:08x} {im & 0xFFFFFFFF:08x}\n")
    with open(outdir / "cpe_expect.txt", "w") as f:
        for seq, ph, truth in expect:
            f.write(f"{seq} {ph} {truth}\n")


def main():
    outdir = Path(sys.argv[1])
    small = "--small" in sys.argv[2:]
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20261220)
    write_guard_cases(outdir, rng, 2048 if small else 4096, small)
    write_cpe_case(outdir, rng)


if __name__ == "__main__":
    main()
