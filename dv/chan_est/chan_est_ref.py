#!/usr/bin/env python3
# =============================================================================
# chan_est_ref.py : channel estimator unit case writer
# =============================================================================
"""Write one channel estimator unit case and its expected outputs.

Usage: chan_est_ref.py <case> <outdir>
"""

import os
import sys

import numpy as np

from zb_model import DX_CODE, DY_CODE, FFT_CODE, SLOT_CODE, carriers
from zb_model import chan_est, tables
from zb_model.tx import CAR_CONT, CAR_DATA, CAR_EDGE, CAR_P2, CAR_RES, CAR_SCAT

# =============================================================================
# Constants
# =============================================================================
SIZES = ["1K", "2K", "4K", "8K", "16K", "32K"]
DX_VALUE = [3, 6, 12, 24]
DY_VALUE = [2, 4, 16]
MARK_EOF, MARK_DROP = 1, 2
TBL_CAR_REF, TBL_SYM_REF, TBL_CP_POS, TBL_RES_POS, TBL_FI_TAPS, TBL_MISO_REF = 5, 6, 7, 8, 9, 10
BANK_CFG = [dict(boost_sp=21845, boost_p2=18022, boost_cp=22938, ti_weight=16384),
            dict(boost_sp=23170, boost_p2=16384, boost_cp=24576, ti_weight=8192)]

# =============================================================================
# Cases
# =============================================================================


def frame(size, n_p2, n_data, fc, frame_idx, bank, dx, dy, ext=False, first=0, miso=False):
    plan = [("P2", l) for l in range(n_p2)]
    plan += [("DATA", first + n_p2 + l) for l in range(n_data)]
    if fc:
        plan.append(("FC", first + n_p2 + n_data))
    return [dict(slot=slot, sym_idx=l, frame_idx=frame_idx, size=SIZES[size], ext=ext,
                 dx=DX_VALUE[dx], dy=DY_VALUE[dy], bank=bank, last=i == len(plan) - 1, miso=miso)
            for i, (slot, l) in enumerate(plan)]


def open_p2(size, n_p2, frame_idx, bank, miso=False):
    """P2 symbols of the parameters-needed state, with Dx 3, Dy 2 and no bank."""
    return [dict(slot="P2", sym_idx=l, frame_idx=frame_idx, size=SIZES[size], ext=False, dx=3,
                 dy=2, bank=bank, last=False, miso=miso, bank_valid=False) for l in range(n_p2)]


def committed(symbols):
    """Data and frame-closing symbols of a frame from the commit on."""
    return [entry for entry in symbols if entry["slot"] != "P2"]


def marker(mark):
    return dict(mark=mark)


def moved(symbols, moves):
    """Window moves from a symbol on, as (first sym_idx, move) pairs in order."""
    for entry in symbols:
        entry["move"] = 0
        for first, move in moves:
            if entry["sym_idx"] >= first:
                entry["move"] = move
    return symbols


def lone(symbols):
    """The last symbol of a frame alone, as after a commit on that symbol."""
    return symbols[-1:]


CASES = {
    "dy4_1k": lambda: frame(0, 4, 12, False, 0, 0, 0, 1),
    "dy2_fc_1k": lambda: frame(0, 16, 8, True, 0, 0, 1, 0),
    "dy16_marker_1k": lambda: (frame(0, 2, 20, False, 0, 0, 2, 2)[:14] + [marker(MARK_EOF)]
                               + frame(0, 2, 6, False, 1, 1, 0, 1)),
    "dy2_2k": lambda: frame(1, 8, 4, False, 0, 0, 1, 0),
    "dy4_4k_fc": lambda: frame(2, 4, 5, True, 0, 0, 2, 1),
    "dy4_8k": lambda: frame(3, 2, 6, True, 0, 0, 1, 1),
    "dy4_16k_ext": lambda: frame(4, 1, 5, True, 0, 0, 3, 1, ext=True),
    "unseeded_1k": lambda: ([marker(MARK_DROP)] + frame(0, 0, 9, False, 3, 1, 0, 1, first=7)
                            + frame(0, 0, 20, False, 4, 0, 1, 2, first=3)),
    "dy2_32k_ext": lambda: frame(5, 1, 4, False, 0, 0, 3, 0, ext=True),
    "drift_32k": lambda: frame(5, 2, 2, True, 0, 0, 0, 1) + frame(5, 2, 2, True, 1, 0, 0, 1),
    "amplitude_1k": lambda: (frame(0, 4, 8, True, 0, 0, 0, 1)
                             + frame(0, 2, 6, False, 1, 1, 1, 0)),
    # MISO: an odd P2 count with Dy 2 puts the first data symbol's pilots on
    # odd grid carriers, so only the edge pilots enter its phase sum
    "miso_dx3_1k": lambda: frame(0, 4, 10, True, 0, 0, 0, 1, miso=True),
    "miso_dx6_1k": lambda: (frame(0, 3, 8, True, 0, 0, 1, 0, miso=True)
                            + frame(0, 3, 6, False, 1, 0, 1, 0, miso=True)),
    "miso_dx12_2k": lambda: frame(1, 2, 9, True, 0, 0, 2, 1, miso=True),
    "miso_dy16_1k": lambda: frame(0, 2, 18, True, 0, 0, 1, 2, miso=True),
    # one P2 puts every scattered pilot of the first data symbol on the
    # mean of its P2 neighbours, and at 1K with Dx 12 the last carrier too
    "miso_dx6_p2_1k": lambda: (frame(0, 1, 5, False, 0, 0, 1, 0, miso=True)
                               + frame(0, 1, 4, True, 1, 0, 1, 0, miso=True)),
    "miso_dx12_p2_1k": lambda: (frame(0, 1, 3, False, 0, 0, 2, 0, miso=True)
                                + frame(0, 1, 0, True, 1, 0, 2, 0, miso=True)
                                + frame(0, 1, 2, True, 2, 0, 2, 0, miso=True)),
    # commits in the parameters-needed state: the first data symbol keeps the
    # seed of the P2 symbols, which carry Dx 3 and Dy 2, in SISO only
    "commit_1k": lambda: (open_p2(0, 2, 0, 0) + committed(frame(0, 2, 12, True, 0, 0, 1, 2))
                          + open_p2(0, 3, 1, 0) + committed(frame(0, 3, 7, True, 1, 0, 1, 1))
                          + open_p2(0, 2, 2, 1, miso=True)
                          + committed(frame(0, 2, 5, False, 2, 1, 1, 0, miso=True))),
    "miso_siso_1k": lambda: (frame(0, 2, 7, True, 0, 0, 2, 1, miso=True)
                             + frame(0, 2, 5, False, 1, 1, 0, 1)),
    # window moves of the carrier stream, whose paths lie outside the taps'
    # band in the phase reference: centred by the ramp of each move, and a
    # MISO frame whose moves are not centred
    "centre_1k": lambda: (moved(frame(0, 4, 14, True, 0, 0, 0, 1), [(9, 180), (14, 150)])
                          + moved(frame(0, 2, 6, False, 1, 1, 1, 0, miso=True), [(4, 37)])),
    "centre_2k_dx6": lambda: moved(frame(1, 2, 9, True, 0, 0, 1, 0), [(0, -120), (5, -180)]),
    "centre_4k_dx12": lambda: moved(frame(2, 2, 8, True, 0, 0, 2, 1), [(6, 243)]),
    # symbols left alone at the end of a frame without a seed, whose cells
    # leave without a channel: a MISO commit on the last symbol, a SISO Dy 2
    # and a SISO Dy 4 symbol after markers, then a whole frame
    "lone_1k": lambda: (open_p2(0, 2, 0, 0, miso=True)
                        + lone(committed(frame(0, 2, 6, False, 0, 0, 1, 0, miso=True)))
                        + [marker(MARK_DROP)] + lone(frame(0, 2, 8, False, 1, 1, 1, 0))
                        + [marker(MARK_EOF)] + lone(frame(0, 2, 5, False, 2, 1, 0, 1))
                        + frame(0, 2, 4, True, 3, 0, 1, 0)),
}

# paths (delay in samples from the phase reference, gain) and the guard whose
# designed taps the banks load, for the cases that check the centring
CENTRE_CHANNEL = {
    "centre_1k": dict(guard="1/4", paths=[(-100.0, 0.6), (30.0, 0.5j)]),
    "centre_2k_dx6": dict(guard="1/8", paths=[(250.0, 0.6), (380.0, -0.5)]),
    "centre_4k_dx12": dict(guard="1/16", paths=[(-230.4, 0.6), (0.0, 0.6j)]),
}

# pilot amplitudes at both ends of the reciprocal range and below its floor
# Sampling drift at guard 1/4, in ppm, and the symbols replaced by noise. The
# sums of signal pairs must pass the band test of pilot tracking and the sums
# with a noise symbol must fail it.
DRIFT_CHANNEL = {
    "drift_32k": dict(ppm=50.0, guard=0.25, noise=[7]),
}

BANK_OVERRIDE = {
    "amplitude_1k": [dict(boost_sp=12345, boost_p2=45000), dict(boost_sp=3000, boost_p2=60000)],
}

# =============================================================================
# Stimulus
# =============================================================================


def make_taps(rng, spacing_by_bank, miso_by_bank):
    """Linear taps on the grid of each bank with small random side taps.

    A MISO window sits half a grid step earlier, so its linear pair moves
    one tap up past the middle of the step.
    """
    taps = []
    for spacing, miso in zip(spacing_by_bank, miso_by_bank):
        taps_re = np.zeros((27, 8), np.int64)
        taps_im = np.zeros((27, 8), np.int64)
        for p in range(27):
            grid, offset = (3, p - 24) if p >= 24 else (spacing, p)
            frac = offset / grid if offset < grid else 0.0
            low = 3
            if miso:
                frac += 0.5
                if frac >= 1.0:
                    low, frac = 4, frac - 1.0
            taps_re[p, low - 1], taps_im[p, low - 1] = rng.integers(-150, 150), rng.integers(-60, 60)
            taps_re[p, low], taps_im[p, low] = int(round((1 - frac) * 16384)), rng.integers(-100, 100)
            taps_re[p, low + 1], taps_im[p, low + 1] = int(round(frac * 16384)), rng.integers(-100, 100)
            taps_re[p, low + 2], taps_im[p, low + 2] = rng.integers(-150, 150), rng.integers(-60, 60)
        taps.append((taps_re, taps_im))
    return taps

# =============================================================================
# MISO stimulus
# =============================================================================
# Second-group sign table and bits for the stimulus; the expected values
# come from the model.


def miso_table(rng, k_max, entries, bank):
    """Second-group sign bits of one bank, random where the unit ignores them."""
    bits = rng.integers(0, 2, k_max)
    for entry in entries:
        if "mark" in entry or entry["bank"] != bank or not entry.get("bank_valid", True):
            continue
        k_total = carriers(entry["size"], entry["ext"])
        bits[0] = 0
        bits[k_total - 1] = ((k_total - 1) // entry["dx"]) % 2
    return bits


def miso_bits(entry, bank):
    """Sign bit b of 10.1 at every carrier of a classified symbol."""
    cls = entry["cls"]
    k = np.arange(len(cls))
    b = np.asarray(bank["miso_ref"][:len(cls)], np.int64).copy()
    b = np.where(cls == CAR_P2, (k // 3) % 2, b)
    b = np.where(cls == CAR_SCAT, (k // entry["dx"]) % 2, b)
    return b


def build_case(case):
    """Entries, bank tables, differential sums and cells of one case."""
    rng = np.random.default_rng(sum(map(ord, case)) * 7919)
    entries = CASES[case]()
    spacing = [3, 3]
    miso = [False, False]
    for entry in entries:
        if "mark" not in entry and entry.get("bank_valid", True):
            spacing[entry["bank"]] = entry["dx"]
            miso[entry["bank"]] = entry["miso"]
    k_max = max(carriers(e["size"], e["ext"]) for e in entries if "mark" not in e)
    car_ref = rng.integers(0, 2, k_max)
    sym_ref = rng.integers(0, 2, 4096)
    cp = sorted(set(int(c) for c in rng.integers(1, k_max - 1, k_max // 40)))
    res = sorted(set(int(c) for c in rng.integers(1, k_max - 1, k_max // 90)))
    taps = make_taps(rng, spacing, miso)
    centre = CENTRE_CHANNEL.get(case)
    drift = DRIFT_CHANNEL.get(case)
    if centre is not None:
        size = next(e["size"] for e in entries if "mark" not in e)
        taps = [tables.fi_table(spacing[b], size, centre["guard"], -3.5 if miso[b] else -3)
                for b in range(2)]
    override = BANK_OVERRIDE.get(case, [{}, {}])
    banks = {b: dict(BANK_CFG[b], car_ref=car_ref, sym_ref=sym_ref, cp=cp, res=res,
                     taps_re=taps[b][0], taps_im=taps[b][1], **override[b]) for b in range(2)}
    for b in range(2):
        bits = miso_table(rng, k_max, entries, b)
        # a continual pilot on the Dx grid keeps the scattered sign
        for car in cp:
            if car % spacing[b] == 0:
                bits[car] = (car // spacing[b]) % 2
        banks[b]["miso_ref"] = bits

    # two-path channel turning slowly, and one common phase per symbol
    scale = 2048
    delay = rng.uniform(0.5, 3.0)
    seq = int(rng.integers(0, 256))
    phases = {}
    for index, entry in enumerate(entries):
        entry["seq"] = seq
        if "mark" in entry:
            continue
        seq = (seq + 1) % 256
        phases[entry["seq"]] = int(rng.integers(0, 65536))
        k_total = carriers(entry["size"], entry["ext"])
        k = np.arange(k_total)
        h = 0.8 + 0.45 * np.exp(-2j * np.pi * k * delay / k_total + 0.08j * index)
        if centre is not None:
            n_fft = 1 << (10 + FFT_CODE[entry["size"]])
            h = sum(gain * np.exp(-2j * np.pi * k * tau / n_fft) for tau, gain in centre["paths"])
            entry["channel"] = h
        h2 = 0.5j + 0.3 * np.exp(-2j * np.pi * k * (delay + 0.7) / k_total - 0.11j * index)
        rotation = np.exp(2j * np.pi * phases[entry["seq"]] / 65536)
        if drift is not None:
            n_fft = 1 << (10 + FFT_CODE[entry["size"]])
            slip = drift["ppm"] * 1e-6 * n_fft * (1 + drift["guard"]) * index
            rotation = rotation * np.exp(-2j * np.pi * (k - k_total // 2) * slip / n_fft)
        bank = banks[entry["bank"]]
        qpsk = ((1 - 2 * rng.integers(0, 2, k_total))
                + 1j * (1 - 2 * rng.integers(0, 2, k_total))) / np.sqrt(2)
        cls = chan_est.classify(entry, bank)
        boost = np.where(cls == CAR_CONT, bank["boost_cp"],
                         chan_est.amplitude_of(entry, bank)) / 16384
        x = np.where(cls == CAR_DATA, qpsk, boost * (1 - 2 * chan_est.pilot_ref(entry, bank)))
        x = np.where(cls == CAR_RES, 0, x)
        y = x * h
        if entry["miso"]:
            second = np.where(cls == CAR_DATA, np.roll(qpsk, 1),
                              x * (1 - 2 * miso_bits(dict(entry, cls=cls), bank)))
            y = (x * h + second * h2) / 1.6
        y = y * rotation * scale
        if drift is not None and index in drift["noise"]:
            y = (rng.standard_normal(k_total) + 1j * rng.standard_normal(k_total)) * np.sqrt(
                np.mean(np.abs(y) ** 2) / 2)
        entry["re"] = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
        entry["im"] = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
        entries[index] = chan_est.write_symbol(entry, bank)

    sums = chan_est.diff_sums(entries, banks)
    norms = chan_est.diff_norms(entries, banks)
    sums = {seq: sums[seq] + norms[seq] for seq in sums}
    if drift is not None:
        check_drift(entries, sums, drift["noise"])
    cells = chan_est.ChanEst(banks).read(entries, phases)
    if centre is not None:
        check_centring(entries, banks, phases, cells, scale)
    return entries, banks, phases, sums, cells


def check_drift(entries, sums, noise):
    """Band test of every sum, and the same test over the whole band."""
    symbols = [(index, entry) for index, entry in enumerate(entries) if "mark" not in entry]
    failed = 0
    for (before, _), (index, entry) in zip(symbols, symbols[1:]):
        if entry["seq"] not in sums:
            continue
        re, im, norm, total = sums[entry["seq"]]
        signal = before not in noise and index not in noise
        passes = norm > 0 and total >= norm - (norm >> 3)
        whole = chan_est.term_amplitude(re, im)
        print(f"sum {entry['seq']}: band total {total / norm:.3f}, whole band {whole / norm:.3f} "
              f"of the norm, {'signal' if signal else 'noise'}")
        failed += passes != signal
    if failed:
        raise SystemExit(f"{failed} sums judged wrongly under the drift")


def estimate_error(cells, entries, scale):
    """Error of H against the channel over the moved SISO symbols, in dB."""
    error = power = 0.0
    for cell, entry in zip(cells, entries):
        if "mark" in cell or entry.get("miso") or not entry.get("move"):
            continue
        h = entry["channel"][cell["car"]] * scale
        estimate = cell["h_re"] + 1j * cell["h_im"]
        error += np.sum(np.abs(estimate - h) ** 2)
        power += np.sum(np.abs(h) ** 2)
    return 10 * np.log10(error / power)


def check_centring(entries, banks, phases, cells, scale):
    """The centred estimate must follow the channel, and must beat the
    estimate of the same symbols without the ramp by 10 dB."""
    still = [dict(e, move=0) if "mark" not in e else e for e in entries]
    plain = chan_est.ChanEst(banks).read(still, phases)
    centred_db = estimate_error(cells, entries, scale)
    plain_db = estimate_error(plain, entries, scale)
    print(f"estimate error of the moved symbols: {centred_db:.1f} dB centred, "
          f"{plain_db:.1f} dB without the ramp")
    if centred_db > -25.0 or centred_db > plain_db - 10.0:
        sys.exit("delay centring does not follow the channel")

# =============================================================================
# Files
# =============================================================================


def write_tables(path, banks):
    with open(path, "w") as f:
        for b, bank in sorted(banks.items()):
            words = [0] * ((len(bank["car_ref"]) + 31) // 32)
            for k, bit in enumerate(bank["car_ref"]):
                words[k // 32] |= int(bit) << (k % 32)
            for addr, word in enumerate(words):
                f.write(f"{TBL_CAR_REF} {b} {addr:x} {word:08x}\n")
            words = [0] * 128
            for l, bit in enumerate(bank["sym_ref"]):
                words[l // 32] |= int(bit) << (l % 32)
            for addr, word in enumerate(words):
                f.write(f"{TBL_SYM_REF} {b} {addr:x} {word:08x}\n")
            for table, positions in ((TBL_CP_POS, bank["cp"]), (TBL_RES_POS, bank["res"])):
                for addr, car in enumerate(positions):
                    f.write(f"{table} {b} {addr:x} {(1 << 31) | car:08x}\n")
                f.write(f"{table} {b} {len(positions):x} 00000000\n")
            for p in range(27):
                for t in range(8):
                    re = int(bank["taps_re"][p, t]) & 0xFFFF
                    im = int(bank["taps_im"][p, t]) & 0xFFFF
                    f.write(f"{TBL_FI_TAPS} {b} {8 * p + t:x} {(im << 16) | re:08x}\n")
            words = [0] * ((len(bank["miso_ref"]) + 31) // 32)
            for k, bit in enumerate(bank["miso_ref"]):
                words[k // 32] |= int(bit) << (k % 32)
            for addr, word in enumerate(words):
                f.write(f"{TBL_MISO_REF} {b} {addr:x} {word:08x}\n")


def descriptor(entry):
    if "mark" in entry:
        return f"0 0 0 0 0 0 0 0 0 {entry['seq']} 0 1 0"
    return (f"{SLOT_CODE[entry['slot']]} {entry['sym_idx']} {entry['frame_idx']} "
            f"{FFT_CODE[entry['size']]} {int(entry['ext'])} {DX_CODE[entry['dx']]} "
            f"{DY_CODE[entry['dy']]} {int(entry['last'])} {entry['bank']} {entry['seq']} "
            f"{int(entry['miso'])} {int(entry.get('bank_valid', True))} {entry.get('move', 0)}")


def write_case(outdir, entries, banks, phases, sums, cells):
    os.makedirs(outdir, exist_ok=True)
    write_tables(os.path.join(outdir, "tables.txt"), banks)
    with open(os.path.join(outdir, "cfg.txt"), "w") as f:
        for _, bank in sorted(banks.items()):
            f.write(f"{bank['boost_sp']} {bank['boost_p2']} {bank['ti_weight']}\n")
    with open(os.path.join(outdir, "beats.txt"), "w") as f:
        for entry in entries:
            desc = descriptor(entry)
            if "mark" in entry:
                f.write(f"{entry['mark']} 1 1 0 0 0 {desc}\n")
                continue
            last = len(entry["re"]) - 1
            for k, (re, im) in enumerate(zip(entry["re"], entry["im"])):
                f.write(f"0 {int(k == 0)} {int(k == last)} {k} {re} {im} {desc}\n")
    with open(os.path.join(outdir, "cpe.txt"), "w") as f:
        for entry in entries:
            if "mark" not in entry:
                f.write(f"{entry['seq']} {phases[entry['seq']]}\n")
    with open(os.path.join(outdir, "diff.txt"), "w") as f:
        for seq, (re, im, norm, total) in sums.items():
            f.write(f"{seq} {re} {im} {norm} {total}\n")
    with open(os.path.join(outdir, "cells.txt"), "w") as f:
        for cell in cells:
            if "mark" in cell:
                f.write(f"{cell['mark']} 1 1 0 0 0 0 0 0 {cell['desc']['seq']} 0 0\n")
                continue
            seq = cell["desc"]["seq"]
            last = len(cell["car"]) - 1
            for n, k in enumerate(cell["car"]):
                f.write(f"0 {int(n == 0)} {int(n == last)} {k} {cell['re'][n]} {cell['im'][n]} "
                        f"{cell['h_re'][n]} {cell['h_im'][n]} {cell['phase']} {seq} "
                        f"{cell['h2_re'][n]} {cell['h2_im'][n]}\n")


def main():
    case, outdir = sys.argv[1], sys.argv[2]
    write_case(outdir, *build_case(case))


if __name__ == "__main__":
    main()
