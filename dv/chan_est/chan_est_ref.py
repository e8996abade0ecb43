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
from zb_model import chan_est
from zb_model.tx import CAR_CONT, CAR_DATA, CAR_RES

# =============================================================================
# Constants
# =============================================================================
SIZES = ["1K", "2K", "4K", "8K", "16K", "32K"]
DX_VALUE = [3, 6, 12, 24]
DY_VALUE = [2, 4, 16]
MARK_EOF, MARK_DROP = 1, 2
TBL_CAR_REF, TBL_SYM_REF, TBL_CP_POS, TBL_RES_POS, TBL_FI_TAPS = 5, 6, 7, 8, 9
BANK_CFG = [dict(boost_sp=21845, boost_p2=18022, boost_cp=22938, ti_weight=16384),
            dict(boost_sp=23170, boost_p2=16384, boost_cp=24576, ti_weight=8192)]

# =============================================================================
# Cases
# =============================================================================


def frame(size, n_p2, n_data, fc, frame_idx, bank, dx, dy, ext=False, first=0):
    plan = [("P2", l) for l in range(n_p2)]
    plan += [("DATA", first + n_p2 + l) for l in range(n_data)]
    if fc:
        plan.append(("FC", first + n_p2 + n_data))
    return [dict(slot=slot, sym_idx=l, frame_idx=frame_idx, size=SIZES[size], ext=ext,
                 dx=DX_VALUE[dx], dy=DY_VALUE[dy], bank=bank, last=i == len(plan) - 1)
            for i, (slot, l) in enumerate(plan)]


def marker(mark):
    return dict(mark=mark)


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
    "amplitude_1k": lambda: (frame(0, 4, 8, True, 0, 0, 0, 1)
                             + frame(0, 2, 6, False, 1, 1, 1, 0)),
}

# pilot amplitudes at both ends of the reciprocal range and below its floor
BANK_OVERRIDE = {
    "amplitude_1k": [dict(boost_sp=12345, boost_p2=45000), dict(boost_sp=3000, boost_p2=60000)],
}

# =============================================================================
# Stimulus
# =============================================================================


def make_taps(rng, spacing_by_bank):
    """Linear taps on the grid of each bank with small random side taps."""
    taps = []
    for spacing in spacing_by_bank:
        taps_re = np.zeros((27, 8), np.int64)
        taps_im = np.zeros((27, 8), np.int64)
        for p in range(27):
            grid, offset = (3, p - 24) if p >= 24 else (spacing, p)
            frac = offset / grid if offset < grid else 0.0
            taps_re[p, 2], taps_im[p, 2] = rng.integers(-150, 150), rng.integers(-60, 60)
            taps_re[p, 3], taps_im[p, 3] = int(round((1 - frac) * 16384)), rng.integers(-100, 100)
            taps_re[p, 4], taps_im[p, 4] = int(round(frac * 16384)), rng.integers(-100, 100)
            taps_re[p, 5], taps_im[p, 5] = rng.integers(-150, 150), rng.integers(-60, 60)
        taps.append((taps_re, taps_im))
    return taps


def build_case(case):
    """Entries, bank tables, differential sums and cells of one case."""
    rng = np.random.default_rng(sum(map(ord, case)) * 7919)
    entries = CASES[case]()
    spacing = [3, 3]
    for entry in entries:
        if "mark" not in entry:
            spacing[entry["bank"]] = entry["dx"]
    k_max = max(carriers(e["size"], e["ext"]) for e in entries if "mark" not in e)
    car_ref = rng.integers(0, 2, k_max)
    sym_ref = rng.integers(0, 2, 4096)
    cp = sorted(set(int(c) for c in rng.integers(1, k_max - 1, k_max // 40)))
    res = sorted(set(int(c) for c in rng.integers(1, k_max - 1, k_max // 90)))
    taps = make_taps(rng, spacing)
    override = BANK_OVERRIDE.get(case, [{}, {}])
    banks = {b: dict(BANK_CFG[b], car_ref=car_ref, sym_ref=sym_ref, cp=cp, res=res,
                     taps_re=taps[b][0], taps_im=taps[b][1], **override[b]) for b in range(2)}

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
        rotation = np.exp(2j * np.pi * phases[entry["seq"]] / 65536)
        bank = banks[entry["bank"]]
        qpsk = ((1 - 2 * rng.integers(0, 2, k_total))
                + 1j * (1 - 2 * rng.integers(0, 2, k_total))) / np.sqrt(2)
        cls = chan_est.classify(entry, bank)
        boost = np.where(cls == CAR_CONT, bank["boost_cp"],
                         chan_est.amplitude_of(entry, bank)) / 16384
        x = np.where(cls == CAR_DATA, qpsk, boost * (1 - 2 * chan_est.pilot_ref(entry, bank)))
        x = np.where(cls == CAR_RES, 0, x)
        y = x * h * rotation * scale
        entry["re"] = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
        entry["im"] = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
        entries[index] = chan_est.write_symbol(entry, bank)

    sums = chan_est.diff_sums(entries)
    cells = chan_est.ChanEst(banks).read(entries, phases)
    return entries, banks, phases, sums, cells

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


def descriptor(entry):
    if "mark" in entry:
        return f"0 0 0 0 0 0 0 0 0 {entry['seq']}"
    return (f"{SLOT_CODE[entry['slot']]} {entry['sym_idx']} {entry['frame_idx']} "
            f"{FFT_CODE[entry['size']]} {int(entry['ext'])} {DX_CODE[entry['dx']]} "
            f"{DY_CODE[entry['dy']]} {int(entry['last'])} {entry['bank']} {entry['seq']}")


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
        for seq, (re, im) in sums.items():
            f.write(f"{seq} {re} {im}\n")
    with open(os.path.join(outdir, "cells.txt"), "w") as f:
        for cell in cells:
            if "mark" in cell:
                f.write(f"{cell['mark']} 1 1 0 0 0 0 0 0 {cell['desc']['seq']}\n")
                continue
            seq = cell["desc"]["seq"]
            last = len(cell["car"]) - 1
            for n, k in enumerate(cell["car"]):
                f.write(f"0 {int(n == 0)} {int(n == last)} {k} {cell['re'][n]} {cell['im'][n]} "
                        f"{cell['h_re'][n]} {cell['h_im'][n]} {cell['phase']} {seq}\n")


def main():
    case, outdir = sys.argv[1], sys.argv[2]
    write_case(outdir, *build_case(case))


if __name__ == "__main__":
    main()
