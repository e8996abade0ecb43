#!/usr/bin/env python3
# =============================================================================
# gen_window_vectors.py : stimulus for the window and pilot unit tests
# =============================================================================
"""Write the guard-search and common-phase stimulus of the window unit tests.

Usage: gen_window_vectors.py OUTDIR [--small] [--sweep]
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


def partner_lag(samples, end, log2n, mode, stride, first_offset):
    """Lag of the partners, tried over the main halves of symbol 1."""
    n = 1 << log2n
    reach = n >> 14
    if reach == 0 or first_offset >= n:
        return 0
    cands = [g for g in range(7) if guard_mask(mode) >> g & 1]
    owner = {}
    for g in reversed(cands):
        length = guard_len(log2n, g)
        for m in range(n + length, n + 2 * length, stride):
            owner[m] = g
    sums = [[0, 0] for _ in range(2 * reach + 1)]
    for m, g in owner.items():
        shift = log2n - (7, 5, 4, 4, 3, 3, 2)[g] - (stride.bit_length() - 1)
        a = samples[end + m]
        for step in range(2 * reach + 1):
            b = samples[end + m + n + reach - step]
            sums[step][0] += int(a[0] * b[0] + a[1] * b[1]) >> shift
            sums[step][1] += int(a[1] * b[0] - a[0] * b[1]) >> shift
    best = None
    for step, (re, im) in enumerate(sums):
        big, small = max(abs(re), abs(im)), min(abs(re), abs(im))
        mag = max(big, big - (big >> 3) + (small >> 1))
        if best is None or mag > best[0]:
            best = (mag, step)
    return reach - best[1]


def guard_search(samples, end, log2n, mode, depth, first_offset):
    """Guard search of the window control document, sections 3 to 5.

    Returns (found, guard, first symbol of the timer, partner lag).
    """
    n = 1 << log2n
    mask = guard_mask(mode)
    cands = [g for g in range(7) if mask >> g & 1]
    lens = {g: guard_len(log2n, g) for g in cands}
    gmax = lens[cands[-1]]
    if first_offset >= 2 * n:
        return 0, 0, 0, 0
    compare = 7 if mask == 0b1111111 else 3
    span = sum(2 * length for length in lens.values())
    stride = 1
    while span > stride * depth and stride < 16:
        stride *= 2
    lag = partner_lag(samples, end, log2n, mode, stride, first_offset)

    def window_sum(first, last):
        m = np.arange(first, last, stride)
        a = samples[end + m]
        b = samples[end + n + lag + m]
        c_re = int(np.sum(a[:, 0] * b[:, 0] + a[:, 1] * b[:, 1]))
        c_im = int(np.sum(a[:, 1] * b[:, 0] - a[:, 0] * b[:, 1]))
        phi = int(np.sum(a[:, 0] ** 2 + a[:, 1] ** 2 + b[:, 0] ** 2 + b[:, 1] ** 2))
        return c_re, c_im, phi

    def signed16(value):
        value &= 0xFFFF
        return value - 65536 if value >= 32768 else value

    records = {}
    for g in cands:
        g_len = lens[g]
        sums = [[0, 0], [0, 0], [0, 0], [0, 0]]
        phi = 0
        for k in range(2, 3 + compare):
            base = k * (n + g_len)
            pre = window_sum(base - g_len, base)
            main = window_sum(base, base + g_len)
            row = 0 if k == 2 else 2
            for index, part in ((row, pre), (row + 1, main)):
                sums[index][0] += part[0]
                sums[index][1] += part[1]
            if k > 2:
                phi += main[2]
        mags = [cordic_vec(re, im, 12)[0] for re, im in sums]
        angle_ref = signed16(cordic_vec(mags[0], mags[1], 12)[1])
        angle_cmp = signed16(cordic_vec(mags[2], mags[3], 12)[1])
        share = signed16(cordic_vec(phi, mags[3], 12)[1])
        records[g] = (share, abs(angle_cmp - angle_ref))
    strongest = max(share for share, _ in records.values())
    best = None
    best_distance = None
    for g in cands:
        share, distance = records[g]
        gate = share > 2862 and 16 * share >= 13 * strongest
        if gate and (best is None or distance < best_distance):
            best, best_distance = g, distance
    if best is None:
        return 0, 0, 0, lag
    period = n + lens[best]
    freeze = (3 + compare) * (n + gmax) + 64
    first = max(2, -(-freeze // period))
    return 1, best, first, lag


def search_stride(log2n, mode, depth):
    lens = [guard_len(log2n, g) for g in range(7) if guard_mask(mode) >> g & 1]
    stride = 1
    while 2 * sum(lens) > stride * depth and stride < 16:
        stride *= 2
    return stride


def extra_symbols(log2n, mode, depth, guard):
    """Symbols after the search that the placement windows need."""
    return 3 if guard_len(log2n, guard) >= 32 * search_stride(log2n, mode, depth) else 10


def placement(samples, end, log2n, mode, depth, guard, lag=0):
    """Advance of the first windows and the offset of the first windowed
    boundary, from the prefix difference of the symbols after the search,
    with the partner lag of the search."""
    n = 1 << log2n
    mask = guard_mask(mode)
    lens = [guard_len(log2n, g) for g in range(7) if mask >> g & 1]
    gmax = max(lens)
    compare = 7 if mask == 0b1111111 else 3
    stride = 1
    while 2 * sum(lens) > stride * depth and stride < 16:
        stride *= 2
    g_len = guard_len(log2n, guard)
    period = n + g_len
    freeze = (3 + compare) * (n + gmax) + 64
    first = 3 + compare
    while (first + 1) * period - 2 * g_len < freeze:
        first += 1
    count = 32 if 16 * stride <= g_len else 16
    bins = [0] * count
    windows = 2 if g_len >= 32 * stride else 8
    # the compared main sum of the search, halved to 8 bits, turns b back by
    # the carrier phase
    s_re = s_im = 0
    for k in range(3, 3 + compare):
        for pos in range(0, 2 * g_len, stride):
            if pos < g_len:
                continue
            a = samples[end + k * period - g_len + pos]
            b = samples[end + k * period - g_len + pos + n + lag]
            s_re += int(a[0] * b[0] + a[1] * b[1])
            s_im += int(a[1] * b[0] - a[0] * b[1])
    while not (-128 <= s_re < 128 and -128 <= s_im < 128):
        s_re >>= 1
        s_im >>= 1
    big, small = max(abs(s_re), abs(s_im)), min(abs(s_re), abs(s_im))
    scale = max(big, big - big // 8 + small // 2)
    for k in range(first, first + windows):
        for pos in range(0, 2 * g_len, stride):
            a = samples[end + k * period - g_len + pos]
            b = samples[end + k * period - g_len + pos + n + lag]
            energy = int(a[0] ** 2 + a[1] ** 2 + b[0] ** 2 + b[1] ** 2)
            corr = int(a[0] * b[0] + a[1] * b[1]) * s_re + int(a[1] * b[0] - a[0] * b[1]) * s_im
            bins[pos * count // (2 * g_len)] += max(0, scale * energy - 2 * corr) >> 8
    low, high = min(bins), max(bins)
    lowest = bins.index(low)
    # bins below twice the lowest plus a sixty-fourth of the range that run on
    # from the lowest one, then weights below half the range over that run
    # and one bin on each side
    below = [v < 2 * low + ((high - low) >> 6) for v in bins]
    inside = [all(below[min(i, lowest):max(i, lowest) + 1]) for i in range(count)]
    near = [inside[i] or (i > 0 and inside[i - 1]) or (i + 1 < count and inside[i + 1])
            for i in range(count)]
    level = low + ((high - low) >> 1)
    quiet = [max(0, level - v) if near[i] else 0 for i, v in enumerate(bins)]
    total = sum(quiet)
    if total == 0:
        advance = zone = g_len // 2
    else:
        u = 16 * (2 * sum(i * q for i, q in enumerate(quiet)) + total) // total
        half_bins = 2 * count
        middle = (u * g_len * 2 + 16 * half_bins // 2) // (16 * half_bins)
        advance = min(2 * g_len - middle, g_len - 1)
        # end of the run, to a thirty-second of the bin above it
        top = max(i for i in range(count) if inside[i])
        if top == count - 1:
            zone = 0
        else:
            edge = bins[top + 1]
            loud = bins[top + 2] if top + 2 < count else high
            frac = min(31, 32 * (loud - edge) // (loud - low)) if loud > edge and loud > low else 0
            end_pos = ((32 * (top + 1) + frac) * g_len * 2 + 16 * half_bins // 2) // (16 * half_bins)
            zone = min(2 * g_len - end_pos, g_len - 1)
    ready = (first + windows) * period - stride + 64
    return advance, zone, ready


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
    # an impulse burst over the prefix after P1, which the search never reads
    cases.append((3, 10, 4, 500, -1, 20.0))
    cases.append((1, 13, 2, 400, -1, 20.0))
    # 0 dB echoes late in the guard
    cases.append((3, 10, 6, 700, 128, 15.0))
    cases.append((1, 13, 4, 500, 921, 25.0))
    if not small:
        cases.append((7, 15, 0, 600, 230, 25.0))
    # a silent input, where no candidate passes the gate
    cases.append((1, 13, 7, 300, 0, None))
    # an acquisition that starts late, but before the windows of symbol 2
    cases.append((3, 10, 4, 1500, 0, 20.0))
    with open(outdir / "guard_cases.txt", "w") as index:
        for num, (mode, log2n, guard, delay, echo, snr) in enumerate(cases):
            n = 1 << log2n
            g_len = guard_len(log2n, min(guard, 6))
            end = 2500
            gmax = guard_len(log2n, [g for g in range(7) if guard_mask(mode) >> g & 1][-1])
            compare = 7 if guard_mask(mode) == 0b1111111 else 3
            nsym = -(-((4 + compare) * (n + gmax) + 64) // (n + g_len)) + \
                extra_symbols(log2n, mode, depth, min(guard, 6))
            if snr is None:
                samples = np.zeros((end + nsym * (n + g_len), 2), np.int64)
            else:
                samples = td_stream(rng, log2n, guard, end, nsym, snr, echo=max(echo, 0))
            if echo < 0:
                burst = rng.standard_normal((gmax, 2)) * 6000
                samples[end:end + gmax] = np.clip(np.round(burst), -8192, 8191)
            found, model_guard, first, lag = guard_search(samples, end, log2n, mode, depth, delay + 1)
            advance, zone, ready = (placement(samples, end, log2n, mode, depth, model_guard, lag)
                                    if found else (0, 0, 0))
            name = f"guard_{num:02d}.txt"
            with open(outdir / name, "w") as f:
                for re, im in samples:
                    f.write(f"{re & 0x3FFF:04x} {im & 0x3FFF:04x}\n")
            index.write(f"{name} {len(samples)} {end} {mode} {log2n} {guard} {delay} "
                        f"{found} {model_guard} {first} {max(echo, 0)} {advance} {ready} {zone}\n")


# =============================================================================
# Placement against the ISI-free zone
# =============================================================================
# (mode, log2 N, guard, paths as (delay from the P1 end, gain), ppm, carrier
# offset in carriers, seed). Sampling offsets of 50 ppm, 0 dB echoes close to
# the guard length with a carrier offset or a sampling offset, and an echo 10 dB
# down close to the guard length.
ZONE_CASES = ((1, 13, 6, ((0.0, 1.0),), 50, 0.05, 2),
              (1, 13, 6, ((0.0, 1.0),), -50, 0.05, 5),
              (4, 14, 6, ((0.0, 1.0),), 50, 0.05, 1),
              (2, 12, 1, ((0.0, 1.0),), 50, 0.3, 9),
              (0, 11, 6, ((-43.0, 1.0), (418.0, 1j)), 0, -0.27, 103),
              (0, 11, 6, ((-198.0, 1.0), (263.0, -0.6 + 0.8j)), 0, 0.37, 107),
              (1, 13, 6, ((0.0, 1.0), (1843.0, 1j)), 50, 0.05, 300),
              (0, 11, 6, ((0.0, 1.0), (461.0, 0.316 * np.exp(2.618j))), 0, 0.37, 4501),
              (0, 11, 6, ((0.0, 1.0), (461.0, 0.316 * np.exp(4.712j))), 0, 0.0, 4621),
              (7, 15, 0, ((0.0, 1.0),), 50, 0.05, 11),
              (5, 15, 1, ((0.0, 1.0),), -50, 0.05, 14))


def zone_samples(log2n, mode, guard, paths, seed, ppm, offset, snr_db=35.0, lead=3000,
                 rms=1200.0):
    """P1 and symbols through a multipath channel with a sampling and a
    carrier offset, as 14-bit TD samples, and the P1 end."""
    from zb_model import channel, tx

    n = 1 << log2n
    g_len = guard_len(log2n, guard)
    gmax = guard_len(log2n, [g for g in range(7) if guard_mask(mode) >> g & 1][-1])
    compare = 7 if guard_mask(mode) == 0b1111111 else 3
    nsym = -(-((4 + compare) * (n + gmax) + 64) // (n + g_len)) + \
        extra_symbols(log2n, mode, 4096, guard)
    n_p2 = {10: 16, 11: 8, 12: 4, 13: 2, 14: 1, 15: 1}[log2n]
    cfg = tx.FrameConfig(size=f"{n >> 10}K", guard=GUARD_NAME[guard],
                         l_data=max(1, nsym - n_p2), dx=3, dy=4, segments=[tx.Segment(0, "QPSK")])
    out = tx.transmit([cfg], seed=seed, lead=lead, tail=0)
    power = out.power * sum(abs(gain) ** 2 for _, gain in paths)
    rx = channel.multipath(out.samples, list(paths))
    end = lead + 2048
    if ppm:
        # a slow receiver clock: sample m at elementary time end + (m - end)(1 + ppm)
        times = end + (np.arange(len(rx)) - end) * (1 + ppm * 1e-6)
        rx = channel.interpolate(rx, times[times < len(rx) - 40])
    rx = channel.carrier_offset(rx, offset / n)
    rx = channel.awgn(rx, snr_db, power, np.random.default_rng(seed + 1))
    rx *= rms / np.sqrt(power)
    td = np.stack([np.round(rx.real), np.round(rx.imag)], axis=1)
    return np.clip(td, -8192, 8191).astype(np.int64), end


def zone_band(log2n, mode, depth, guard, delays, ppm, lag=0):
    """Advances that put the window start in the middle half of the zone of
    the placement symbols. The zone of window starts runs from G + max(d) to
    2G + min(d) after the start of the placement window, moved by the drift
    up to the middle of the placement symbols and by half the drift of b
    that the partner lag leaves."""
    n = 1 << log2n
    g_len = guard_len(log2n, guard)
    lens = [guard_len(log2n, g) for g in range(7) if guard_mask(mode) >> g & 1]
    compare = 7 if guard_mask(mode) == 0b1111111 else 3
    period = n + g_len
    freeze = (3 + compare) * (n + max(lens)) + 64
    first = 3 + compare
    while (first + 1) * period - 2 * g_len < freeze:
        first += 1
    windows = 2 if g_len >= 32 * search_stride(log2n, mode, depth) else 8
    drift = ppm * 1e-6 * (first + (windows - 1) / 2) * period + (ppm * 1e-6 * n + lag) / 2
    low = g_len + max(delays) - drift
    high = 2 * g_len + min(delays) - drift
    middle, quarter = (low + high) / 2, (high - low) / 4
    return int(np.ceil(2 * g_len - middle - quarter)), int(np.floor(2 * g_len - middle + quarter))


def write_zone_cases(outdir, depth, small):
    with open(outdir / "zone_cases.txt", "w") as index:
        for num, (mode, log2n, guard, paths, ppm, offset, seed) in enumerate(ZONE_CASES):
            if small and log2n == 15:
                continue
            samples, end = zone_samples(log2n, mode, guard, paths, seed, ppm, offset)
            delay = 300 + 50 * num
            found, model_guard, first, lag = guard_search(samples, end, log2n, mode, depth, delay + 1)
            advance, zone, ready = (placement(samples, end, log2n, mode, depth, model_guard, lag)
                                    if found else (0, 0, 0))
            low, high = zone_band(log2n, mode, depth, guard, [d for d, _ in paths], ppm, lag)
            name = f"zone_{num:02d}.txt"
            with open(outdir / name, "w") as f:
                for re, im in samples:
                    f.write(f"{re & 0x3FFF:04x} {im & 0x3FFF:04x}\n")
            index.write(f"{name} {len(samples)} {end} {mode} {log2n} {guard} {delay} "
                        f"{found} {model_guard} {first} 0 {advance} {ready} {zone} "
                        f"{low} {high}\n")
            print(f"zone case {name}: N {1 << log2n} guard {GUARD_NAME[guard]} {ppm:+d} ppm: "
                  f"advance {advance}, middle half of the zone {low} to {high}")


# =============================================================================
# Two-path cases from the model transmitter and channel
# =============================================================================
SIZE_NAME = {10: "1K", 11: "2K", 12: "4K", 13: "8K", 15: "32K"}
GUARD_NAME = ("1/128", "1/32", "1/16", "19/256", "1/8", "19/128", "1/4")
ECHO_PERCENT = (10, 50, 90)
# the CI share of the sweep: (mode, log2 N, guard, echo percent)
ECHO_SUBSET = ((3, 10, 2, 90), (3, 10, 3, 90), (3, 10, 4, 50), (3, 10, 5, 90),
               (1, 13, 4, 90), (6, 13, 5, 10), (7, 15, 5, 90))
# Echo of 0.45 at 10 samples on Dx 6, Dy 2, 16QAM frames: (mode, log2 N, guard,
# seed, P1 end error). In the first, guard 1/128 meets the prefix of one
# compared symbol and collects about half the share of 19/128.
MILD_CASES = ((0, 11, 5, 33, -1), (0, 11, 1, 5, 0), (2, 12, 5, 7, 1))


def two_path_samples(log2n, mode, guard, echo, seed, snr_db=25.0, lead=3000, rms=1200.0,
                     gain=1j, dx=3, dy=4, cons="QPSK"):
    """P1 and symbols through a two-path channel, as 14-bit TD samples."""
    from zb_model import channel, tx

    n = 1 << log2n
    g_len = guard_len(log2n, guard)
    gmax = guard_len(log2n, [g for g in range(7) if guard_mask(mode) >> g & 1][-1])
    compare = 7 if guard_mask(mode) == 0b1111111 else 3
    size = SIZE_NAME[log2n]
    nsym = -(-((4 + compare) * (n + gmax) + 64) // (n + g_len)) + \
        extra_symbols(log2n, mode, 4096, guard)
    n_p2 = {10: 16, 11: 8, 12: 4, 13: 2, 15: 1}[log2n]
    cfg = tx.FrameConfig(size=size, guard=GUARD_NAME[guard], l_data=max(1, nsym - n_p2), dx=dx,
                         dy=dy, segments=[tx.Segment(0, cons)])
    out = tx.transmit([cfg], seed=seed, lead=lead, tail=0)
    paths = [(0.0, 1.0 + 0j), (float(echo), gain)]
    power = out.power * (1 + abs(gain) ** 2)
    rx = channel.multipath(out.samples, paths)
    rng = np.random.default_rng(seed + 1)
    rx = channel.awgn(rx, snr_db, power, rng)
    rx *= rms / np.sqrt(power)
    td = np.stack([np.round(rx.real), np.round(rx.imag)], axis=1)
    end = lead + 2048
    return np.clip(td, -8192, 8191).astype(np.int64), end


def write_echo_cases(outdir, depth, small, sweep):
    """Every guard of each S2 group with a 0 dB echo at 10, 50 and 90 percent."""
    groups = [(3, 10), (1, 13), (6, 13)] + ([] if small else [(5, 15), (7, 15)])
    cases = []
    for mode, log2n in groups:
        for guard in range(7):
            if not guard_mask(mode) >> guard & 1:
                continue
            for percent in ECHO_PERCENT:
                if sweep or (mode, log2n, guard, percent) in ECHO_SUBSET:
                    cases.append((mode, log2n, guard, percent))
    with open(outdir / "echo_cases.txt", "w") as index:
        for num, (mode, log2n, guard, percent) in enumerate(cases):
            echo = max(1, round(guard_len(log2n, guard) * percent / 100))
            seed = 7000 + 97 * num + 13 * log2n + guard
            samples, end = two_path_samples(log2n, mode, guard, echo, seed)
            delay = 300 + 50 * (num % 12)
            found, model_guard, first, lag = guard_search(samples, end, log2n, mode, depth, delay + 1)
            advance, zone, ready = (placement(samples, end, log2n, mode, depth, model_guard, lag)
                                    if found else (0, 0, 0))
            name = f"echo_{num:02d}.txt"
            with open(outdir / name, "w") as f:
                for re, im in samples:
                    f.write(f"{re & 0x3FFF:04x} {im & 0x3FFF:04x}\n")
            index.write(f"{name} {len(samples)} {end} {mode} {log2n} {guard} {delay} "
                        f"{found} {model_guard} {first} {echo} {advance} {ready} {zone}\n")
            zone = (guard_len(log2n, guard) - echo + 1) / 2
            middle = guard_len(log2n, guard) - advance
            print(f"echo case {name}: N {1 << log2n} mode {mode} guard {GUARD_NAME[guard]} "
                  f"echo {echo} ({percent} %): model guard {GUARD_NAME[model_guard]} "
                  f"found {found}, window at {middle - (echo + guard_len(log2n, guard)) / 2:+.1f} "
                  f"from the middle of the zone (half width {zone:.1f})")
        for num, (mode, log2n, guard, seed, error) in enumerate(MILD_CASES, len(cases)):
            samples, end = two_path_samples(log2n, mode, guard, 10, seed, snr_db=31.0, gain=0.45,
                                            dx=6, dy=2, cons="16QAM")
            end += error
            delay = 300 + 50 * num
            found, model_guard, first, lag = guard_search(samples, end, log2n, mode, depth, delay + 1)
            advance, zone, ready = (placement(samples, end, log2n, mode, depth, model_guard, lag)
                                    if found else (0, 0, 0))
            name = f"echo_{num:02d}.txt"
            with open(outdir / name, "w") as f:
                for re, im in samples:
                    f.write(f"{re & 0x3FFF:04x} {im & 0x3FFF:04x}\n")
            index.write(f"{name} {len(samples)} {end} {mode} {log2n} {guard} {delay} "
                        f"{found} {model_guard} {first} 10 {advance} {ready} {zone}\n")
            print(f"echo case {name}: N {1 << log2n} mode {mode} guard {GUARD_NAME[guard]} "
                  f"echo 0.45 at 10: model guard {GUARD_NAME[model_guard]} found {found}")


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
    sweep = "--sweep" in sys.argv[2:]
    outdir.mkdir(parents=True, exist_ok=True)
    depth = 2048 if small else 4096
    write_guard_cases(outdir, np.random.default_rng(20261220), depth, small)
    write_echo_cases(outdir, depth, small, sweep)
    write_zone_cases(outdir, depth, small)
    write_cpe_case(outdir, np.random.default_rng(20261221))


if __name__ == "__main__":
    main()
