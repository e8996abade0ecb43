#!/usr/bin/env python3
# =============================================================================
# p1_metric.py : P1 correlator metric of P1 and data-symbol prefixes
# =============================================================================
"""Measure the normalised P1 correlation c/Eg of the P1 detector at the P1
peak and its largest value over P2 and data symbols, for every FFT size and
guard, with the bit-true correlator of the model."""

import argparse
import itertools
import sys

import numpy as np

from zb_model import GUARD_CODE, fft_n, p1, tx

SIZES = ("1K", "2K", "4K", "8K", "16K", "32K")
RMS = 1100.0
TD_MAX = (1 << 13) - 1
# the P1 correlation reaches this far past the first P1 sample
P1_REACH = 2 * 2048


def data_symbols(size):
    # enough symbols after the P2 part to show every prefix peak twice
    return max(3, 8 * 1024 // fft_n(size))


def stream(size, guard, seed, snr_db=None):
    cfg = tx.FrameConfig(size=size, guard=guard, l_data=data_symbols(size))
    out = tx.transmit([cfg, cfg], seed=seed)
    samples = out.samples / np.sqrt(out.power)
    if snr_db is not None:
        rng = np.random.default_rng(seed)
        noise = rng.standard_normal((2, len(samples))) * np.sqrt(0.5 * 10 ** (-snr_db / 10))
        samples = samples + noise[0] + 1j * noise[1]
    td = np.clip(np.round(samples * RMS), -TD_MAX, TD_MAX)
    starts = [f.p1.start for f in out.frames]
    return td.real.astype(np.int64), td.imag.astype(np.int64), starts


def ratio_of(re, im):
    corr = p1.correlate(re, im)
    return corr["c"] / np.maximum(corr["eg"], 1)


def measure(size, guard, seed, snr_db):
    re, im, starts = stream(size, guard, seed)
    ratio = ratio_of(re, im)
    index = np.arange(len(ratio))
    near_p1 = np.zeros(len(ratio), dtype=bool)
    for s in starts:
        near_p1 |= (index >= s) & (index < s + P1_REACH)
    # the first 2,048 samples are never above the threshold
    data = ~near_p1 & (index >= 2047)
    peak = min(ratio[s + 2047] for s in starts)
    re, im, starts = stream(size, guard, seed, snr_db)
    noisy = ratio_of(re, im)
    noisy_peak = min(noisy[s + 2047 - 8:s + 2047 + 8].max() for s in starts)
    return peak, noisy_peak, float(ratio[data].max())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sizes", nargs="*", default=SIZES)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--snr", type=float, default=3.0)
    args = parser.parse_args()

    print(f"{'size':>5} {'guard':>7} {'P1 peak':>8} {'at SNR':>7} {'data max':>9}")
    worst_peak, worst_noisy, worst_data = 1.0, 1.0, 0.0
    for size, guard in itertools.product(args.sizes, GUARD_CODE):
        peak, noisy, data = measure(size, guard, args.seed, args.snr)
        worst_peak = min(worst_peak, peak)
        worst_noisy = min(worst_noisy, noisy)
        worst_data = max(worst_data, data)
        print(f"{size:>5} {guard:>7} {peak:8.3f} {noisy:7.3f} {data:9.3f}", flush=True)
    print(f"lowest P1 peak {worst_peak:.3f} clean, {worst_noisy:.3f} at {args.snr:g} dB SNR")
    print(f"highest data metric {worst_data:.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
