#!/usr/bin/env python3
# =============================================================================
# fft_case.py : stimulus and expected order for the FFT testbench
# =============================================================================
"""Write one FFT unit test case into a directory.

Files: config.txt (testbench settings), td.txt (one time-domain sample per
line), events.txt (window commands and control events, keyed by the index of
the sample they precede) and expect.json (symbols and markers in the order
they must leave, and the expected overflow count).
Usage: fft_case.py <case> <directory> [--log2-max 15]
"""

import argparse
import json
import os

import numpy as np

SLOT_P2 = 1
SLOT_DATA = 2
MARK_EOF = 1
MARK_DROP = 2
CARRIERS = {
    (10, 0): 853, (11, 0): 1705, (12, 0): 3409, (13, 0): 6817, (14, 0): 13633,
    (15, 0): 27265, (13, 1): 6913, (14, 1): 13921, (15, 1): 27841,
}
TD_MAX = (1 << 13) - 1


class Case:
    """Time line of samples, commands and events."""

    def __init__(self, seed, spacing=5, ready=70, tail=150000):
        self.rng = np.random.default_rng(seed)
        self.config = {"spacing": spacing, "ready": ready, "seed": seed, "tail": tail}
        self.samples = []
        self.events = []
        self.expect = []
        self.overflows = 0
        self.seq = 0

    def noise(self, count, rms):
        """Complex Gaussian samples with the given RMS per component."""
        re = np.clip(np.round(self.rng.normal(0.0, rms, count)), -TD_MAX - 1, TD_MAX)
        im = np.clip(np.round(self.rng.normal(0.0, rms, count)), -TD_MAX - 1, TD_MAX)
        self.samples.extend(zip(re.astype(int).tolist(), im.astype(int).tolist()))

    def tone(self, count, log2n, freq_bin, amplitude):
        n = np.arange(count)
        wave = amplitude * np.exp(2j * np.pi * freq_bin * n / (1 << log2n))
        re = np.clip(np.round(wave.real), -TD_MAX - 1, TD_MAX).astype(int)
        im = np.clip(np.round(wave.imag), -TD_MAX - 1, TD_MAX).astype(int)
        self.samples.extend(zip(re.tolist(), im.tolist()))

    def window(self, at, start, log2n, sym, slot, frame, move=0, ext=0, outcome="sym"):
        """Window command issued before sample `at`; outcome is sym, drop or none."""
        size = log2n - 10
        self.events.append((at, f"W {start} {size} {sym} {slot} {frame} {move} {ext} {self.seq}"))
        entry = {"start": start, "log2n": log2n, "ext": ext, "move": move, "frame": frame,
                 "sym": sym, "seq": self.seq}
        self.seq = (self.seq + 1) % 256
        if outcome == "sym":
            self.expect.append(dict(entry, kind="sym", carriers=CARRIERS[(log2n, ext)]))
        elif outcome == "cut":
            self.expect.append(dict(entry, kind="cut", carriers=CARRIERS[(log2n, ext)]))
        elif outcome == "drop":
            self.expect.append(dict(entry, kind="mark", mark=MARK_DROP))
            self.overflows += 1
        return entry

    def marker(self, entry, mark):
        self.expect.append(dict(entry, kind="mark", mark=mark))

    def event(self, at, text):
        self.events.append((at, text))

    def write(self, directory):
        os.makedirs(directory, exist_ok=True)
        with open(os.path.join(directory, "config.txt"), "w", encoding="ascii") as handle:
            for key, value in self.config.items():
                handle.write(f"{key} {value}\n")
        with open(os.path.join(directory, "td.txt"), "w", encoding="ascii") as handle:
            handle.write("".join(f"{re} {im}\n" for re, im in self.samples))
        with open(os.path.join(directory, "events.txt"), "w", encoding="ascii") as handle:
            for at, text in sorted(self.events, key=lambda item: item[0]):
                handle.write(f"{at} {text}\n")
        with open(os.path.join(directory, "expect.json"), "w", encoding="ascii") as handle:
            json.dump({"items": self.expect, "overflows": self.overflows}, handle, indent=1)


# =============================================================================
# Cases
# =============================================================================


def case_sizes(log2_max):
    """Every size with changing levels, extended carriers, moves and a tone."""
    case = Case(seed=11)
    plan = [(10, 0, 0, 2500.0), (11, 0, 37, 700.0), (12, 0, 0, 2000.0), (13, 1, 0, 1500.0),
            (14, 0, -211, 1200.0), (14, 1, 0, 300.0), (15, 1, 0, 2500.0), (15, 0, 1000, 900.0)]
    frame = 0
    for log2n, ext, move, rms in plan:
        if log2n > log2_max:
            continue
        n = 1 << log2n
        guard = n // 8
        case.noise(guard, rms)
        start = len(case.samples)
        case.window(start - guard // 2, start, log2n, 0, SLOT_P2, frame, move, ext)
        case.noise(n, rms)
        frame += 1
    # full-scale tone on one carrier saturates exactly that carrier
    case.noise(128, 100.0)
    start = len(case.samples)
    case.window(start - 64, start, 10, 0, SLOT_P2, frame, 0, 0)
    case.tone(1024, 10, 100, 8000.0)
    case.noise(256, 100.0)
    return case


def case_b2b(_log2_max):
    """1K at the 8-sample guard, symbol after symbol, sink ready 70%."""
    case = Case(seed=12)
    guard = 8
    for sym in range(14):
        case.noise(guard, 2000.0)
        start = len(case.samples)
        case.window(start - guard, start, 10, sym, SLOT_P2 if sym == 0 else SLOT_DATA, 0)
        case.noise(1024, 2000.0)
    case.config["tail"] = 20000
    return case


def case_b2b_max(log2_max):
    """Largest size at the 1/128 guard, symbol after symbol, sink ready 70%."""
    case = Case(seed=16)
    n = 1 << log2_max
    guard = n // 128
    for sym in range(3):
        case.noise(guard, 1800.0)
        start = len(case.samples)
        case.window(start - guard, start, log2_max, sym, SLOT_P2 if sym == 0 else SLOT_DATA, 0,
                    ext=1)
        case.noise(n, 1800.0)
    return case


def case_random(log2_max):
    """Random sizes, guards, levels, moves, hold pulses and sink readiness."""
    case = Case(seed=17, ready=60)
    case.config["tail"] = 40000
    rng = case.rng
    frame = 0
    sym = 0
    previous = -1
    previous_n = 1
    for _ in range(24):
        log2n = int(rng.integers(10, min(log2_max, 12) + 1))
        n = 1 << log2n
        ext = int(log2n >= 13 and rng.integers(0, 2))
        guard = int(rng.choice([8, n // 32, n // 8, n // 4]))
        rms = float(rng.uniform(200.0, 2600.0))
        move = int(rng.integers(-300, 300)) if rng.integers(0, 3) == 0 else 0
        case.noise(guard, rms)
        start = len(case.samples)
        # the command can come while the previous window is still collected
        issue = max(previous + 1, start - int(rng.integers(1, guard + 2 * previous_n)))
        case.window(issue, start, log2n, sym, SLOT_P2 if sym == 0 else SLOT_DATA, frame, move,
                    ext)
        previous = start
        previous_n = n
        if rng.integers(0, 3) == 0:
            at = start + int(rng.integers(0, n))
            case.event(at, "H 1")
            case.event(at + int(rng.integers(1, 400)), "H 0")
        if rng.integers(0, 4) == 0:
            case.event(start + int(rng.integers(0, n)), f"R {int(rng.integers(20, 101))}")
        case.noise(n, rms)
        # the next window waits long enough for this one to compute and unload
        case.noise(n, rms)
        sym += 1
        if rng.integers(0, 5) == 0:
            frame += 1
            sym = 0
    return case


def case_hold_drop(_log2_max):
    """Hold, drop of a held and of a collecting window, end-of-frame markers."""
    case = Case(seed=13, ready=80)
    case.config["tail"] = 20000
    case.noise(40, 1000.0)
    case.window(0, 20, 10, 0, SLOT_P2, 0)
    case.event(1050, "H 1")
    case.window(1060, 1100, 10, 1, SLOT_DATA, 0)
    case.event(2300, "H 0")
    w2 = case.window(2350, 2400, 10, 2, SLOT_DATA, 0, outcome="none")
    case.event(3000, "H 1")
    case.event(3500, "D")
    case.event(3500, "E")
    case.marker(w2, MARK_EOF)
    case.event(3600, "H 0")
    case.window(3650, 3700, 10, 0, SLOT_P2, 1)
    case.window(4750, 4800, 10, 1, SLOT_DATA, 1, outcome="none")
    case.event(5000, "D")
    w5 = case.window(5950, 6000, 10, 2, SLOT_DATA, 1)
    case.event(7100, "E")
    case.marker(w5, MARK_EOF)
    case.noise(7200 - len(case.samples), 1000.0)
    return case


def case_overflow(_log2_max):
    """Sink stalled across two symbols, drop until the next frame, a lost command."""
    case = Case(seed=14)
    case.config["tail"] = 20000
    guard = 8
    period = 1024 + guard
    case.event(0, "R 0")
    case.noise(period * 10, 1500.0)
    case.window(0, guard, 10, 0, SLOT_P2, 0)
    case.window(period, period + guard, 10, 1, SLOT_DATA, 0)
    case.window(2 * period, 2 * period + guard, 10, 2, SLOT_DATA, 0, outcome="drop")
    case.window(3 * period, 3 * period + guard, 10, 3, SLOT_DATA, 0, outcome="none")
    case.event(3 * period + 100, "R 70")
    case.window(4 * period, 4 * period + guard, 10, 4, SLOT_DATA, 0, outcome="none")
    case.window(5 * period, 5 * period + guard, 10, 0, SLOT_P2, 1)
    case.window(6 * period, 6 * period + guard, 10, 1, SLOT_DATA, 1)

    # a command whose start has passed is lost and drops its frame
    case.window(7 * period + 100, 7 * period + guard, 10, 0, SLOT_P2, 2, outcome="drop")
    case.window(8 * period, 8 * period + guard, 10, 1, SLOT_DATA, 2, outcome="none")
    case.window(9 * period, 9 * period + guard, 10, 0, SLOT_P2, 3)
    return case


def case_reset(_log2_max):
    """Reset during an unload, a command in the first cycle after it."""
    case = Case(seed=15, ready=30)
    case.config["tail"] = 20000
    guard = 64
    period = 1024 + guard
    case.noise(period * 5, 1500.0)
    case.window(0, guard, 10, 0, SLOT_P2, 0)
    case.window(period, period + guard, 10, 1, SLOT_DATA, 0, outcome="cut")
    case.window(2 * period, 2 * period + guard, 10, 2, SLOT_DATA, 0, outcome="none")
    case.event(2 * period + 300, "X 3")
    case.window(2 * period + 300, 3 * period + guard, 10, 0, SLOT_P2, 1)
    case.window(4 * period, 4 * period + guard, 10, 1, SLOT_DATA, 1)
    return case


CASES = {"sizes": case_sizes, "b2b": case_b2b, "hold_drop": case_hold_drop,
         "overflow": case_overflow, "reset": case_reset, "b2b_max": case_b2b_max,
         "random": case_random}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("directory")
    parser.add_argument("--log2-max", type=int, default=15)
    args = parser.parse_args()
    CASES[args.case](args.log2_max).write(args.directory)


if __name__ == "__main__":
    main()
