#!/usr/bin/env python3
# =============================================================================
# p1_echo_float.py : floating-point P1 alignment rules under a 0 dB echo
# =============================================================================
"""Floating-point model of the P1 correlator, peak search and decode under a
0 dB echo. It reads part A at the alignment each rule gives and counts the
P1s whose decode fails or returns a wrong S1 or S2, per echo delay range."""

import argparse
import sys

import numpy as np

from p1_echo import delayed
from p1_echo_decode import MAP_SEEDS, P1_LENGTH, RANGES, p1_waveform, table_set

# =============================================================================
# Settings
# =============================================================================
THRESHOLD = 0.45
DECODE_THRESHOLD = 0.5
HOLD = 64
EDGE_SPAN = 128
EDGE_FRACTION = 0.5
EDGE_OFFSET = 48
EDGE_REACH = 200
LEAD = 2500
TAIL = 3000
DELAYS = tuple(range(2, 256, 12)) + tuple(range(260, 480, 10)) + tuple(range(480, 1010, 48))
PHASES = tuple(range(0, 360, 45))
ALIGN_DELAYS = (60, 188, 250, 461)


# =============================================================================
# Correlator
# =============================================================================
def window_sum(values, first, last):
    total = np.concatenate([[0], np.cumsum(values)])
    i = np.arange(len(values))
    return total[np.clip(i - last + 1, 0, len(values))] - total[np.clip(i - first, 0, len(values))]


def correlate(x):
    lag = np.concatenate([np.zeros(1024, complex), x[:-1024]])
    products = x * np.conj(lag)
    rho = np.exp(2j * np.pi * (np.arange(len(x)) % 1024) / 1024)
    q1 = window_sum(products * rho, 1023, 482)
    q2 = window_sum(products / rho, 481, 0)
    early = np.abs(window_sum(products * rho, 1023, 1024 - EDGE_SPAN))
    energy = window_sum(np.abs(x) ** 2, 1023, 0)
    return dict(q1=q1, q2=q2, c=(np.abs(q1) + np.abs(q2)) / energy, early=early)


def search(corr, near):
    """First sample of the run and its peak, for the run that starts first
    within 1,500 samples of near."""
    c = corr["c"]
    above = np.flatnonzero(c[near - 1500:near + 1500] >= THRESHOLD)
    if not len(above):
        return None
    first = near - 1500 + int(above[0])
    best, hold, i = first, 0, first + 1
    while hold < HOLD:
        if c[i] > c[best]:
            best, hold = i, 0
        else:
            hold += 1
        i += 1
    return first, best, i - 1


def timing_shift(corr, pk):
    """Samples by which the angles of pk place the P1 end before pk + 1."""
    phi = 2 * np.pi * ((pk + 1) % 1024) / 1024
    a = np.angle(corr["q1"][pk]) - phi
    b = np.angle(corr["q2"][pk]) + phi
    return int(np.floor(np.angle(np.exp(1j * (b - a))) * 1024 / (4 * np.pi)))


# =============================================================================
# Rules
# =============================================================================
def rule_peak(corr, first, pk, last):
    return pk


def rule_angle(corr, first, pk, last):
    return pk - timing_shift(corr, pk)


def rule_edge(corr, first, pk, last):
    early = corr["early"][first:last + 1]
    return first + int(np.flatnonzero(early >= EDGE_FRACTION * early.max())[0]) + EDGE_OFFSET


def rule_edge_or_angle(corr, first, pk, last):
    edge = rule_edge(corr, first, pk, last)
    return edge if 0 <= pk - edge <= EDGE_REACH else rule_angle(corr, first, pk, last)


RULES = dict(peak=rule_peak, angle=rule_angle, edge=rule_edge, edge_or_angle=rule_edge_or_angle)


# =============================================================================
# Decode
# =============================================================================
def decode(x, corr, pk, align, table):
    phi = 2 * np.pi * ((pk + 1) % 1024) / 1024
    a = np.angle(corr["q1"][pk]) - phi
    b = np.angle(corr["q2"][pk]) + phi
    frac = a + np.angle(np.exp(1j * (b - a))) / 2
    part_a = x[align - 1505:align - 481] * np.exp(-1j * frac * np.arange(1024) / 1024)
    bins = np.fft.fft(part_a)
    active = np.flatnonzero(table["cds"])
    power = np.abs(bins) ** 2
    shift = max(range(-32, 33), key=lambda s: power[(active - 426 + s) % 1024].sum())
    carriers = bins[(active - 426 + shift) % 1024][:384]
    u = (carriers[1:] * np.conj(carriers[:-1])).real
    u = np.where(table["mss"][1:384] == 1, -u, u)
    index = np.arange(1, 384)

    def best(patterns, select, bit):
        used = u[select]
        scores = [np.sum(used * (1 - 2 * np.asarray(p)[bit[select]])) for p in patterns]
        chosen = int(np.argmax(scores))
        return chosen, max(scores[chosen], 0) / np.sum(np.abs(used))

    s1, m1 = best(table["s1"], (index < 64) | (index >= 320), np.where(index < 64, index, index - 320))
    s2, m2 = best(table["s2"], (index >= 64) & (index < 320), index - 64)
    return s1, s2, min(m1, m2)


def stream(table, s1, s2, delay, phase, snr, rng):
    """P1 amid unit-power noise-like data through a 0 dB echo, and the last
    sample of B of the first path."""
    data = (rng.standard_normal(LEAD + P1_LENGTH + TAIL)
            + 1j * rng.standard_normal(LEAD + P1_LENGTH + TAIL)) / np.sqrt(2)
    data[LEAD:LEAD + P1_LENGTH] = p1_waveform(table, s1, s2)
    first, last = 1100, len(data) - 50
    signal = (data[first:last] + np.exp(1j * np.deg2rad(phase)) * delayed(data, first, last, delay))
    signal /= np.sqrt(2)
    noise = rng.standard_normal((2, len(signal))) * np.sqrt(0.5 * 10 ** (-snr / 10))
    return signal + noise[0] + 1j * noise[1], LEAD - first + P1_LENGTH - 1


# =============================================================================
# Sweep
# =============================================================================
def alignment_table(snr, rng):
    """Decode metric with part A at the first path end, halfway and at the
    second path end, lowest and highest over the phases."""
    table = table_set(MAP_SEEDS[1])
    print(f"Decode metric against the part A alignment, 0 dB echo, {snr:g} dB SNR")
    print(f"  {'echo delay':>10} {'first end':>12} {'halfway':>12} {'second end':>12}")
    for delay in ALIGN_DELAYS:
        metrics = []
        for phase in PHASES:
            x, end = stream(table, 3, 5, delay, phase, snr, rng)
            corr = correlate(x)
            metrics.append([decode(x, corr, end, end + shift, table)[2]
                            for shift in (0, delay // 2, delay)])
        low, high = np.min(metrics, axis=0), np.max(metrics, axis=0)
        print(f"  {delay:>10} " + " ".join(f"{a:.2f} to {b:.2f}" for a, b in zip(low, high)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=35.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    alignment_table(args.snr, rng)
    counts = {name: {label: 0 for label, _ in RANGES} for name in RULES}
    totals = {label: 0 for label, _ in RANGES}
    for map_seed in MAP_SEEDS:
        table = table_set(map_seed)
        for delay in DELAYS:
            label = next(label for label, inside in RANGES if inside(delay))
            for phase in PHASES:
                s1, s2 = int(rng.integers(0, 8)), int(rng.integers(0, 16))
                x, end = stream(table, s1, s2, delay, phase, args.snr, rng)
                corr = correlate(x)
                totals[label] += 1
                run = search(corr, end)
                for name, rule in RULES.items():
                    if run is None:
                        counts[name][label] += 1
                        continue
                    first, pk, last = run
                    got = decode(x, corr, pk, rule(corr, first, pk, last), table)
                    if got[:2] != (s1, s2) or got[2] < DECODE_THRESHOLD:
                        counts[name][label] += 1

    print(f"P1s failed or missed per rule, 0 dB echo, {args.snr:g} dB SNR")
    print(f"  {'echo delay':<24} {'P1s':>5} " + " ".join(f"{name:>14}" for name in RULES))
    for label, _ in RANGES:
        print(f"  {label:<24} {totals[label]:>5} "
              + " ".join(f"{counts[name][label]:>14}" for name in RULES))
    return 0


if __name__ == "__main__":
    sys.exit(main())
