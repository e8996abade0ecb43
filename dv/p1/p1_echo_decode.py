#!/usr/bin/env python3
# =============================================================================
# p1_echo_decode.py : P1 detection and decode under a 0 dB echo
# =============================================================================
"""Build P1 detector test streams of P1s under a 0 dB echo swept in delay
and phase, at the reset thresholds, and count the P1s that give no result,
the results that fail their decode, the P1s that give more than one result
and the results whose P1 end lies off the earliest path."""

import argparse
import pathlib
import sys

import numpy as np

from p1_echo import SIZES, delayed
from zb_model import fft_n, tables, tx

# =============================================================================
# Sweep
# =============================================================================
RMS = 1100.0
TD_MAX = (1 << 13) - 1
SNR_DB = 35.0
SPACING = 5
P1_THRESHOLD = 0x7333
S_THRESHOLD = 0x8000
P1_RANGE = 32
FIRST_LEAD = 2500
LEAD = 256
TAIL = 1024
CONTEXT_FRAMES = 9
P1_LENGTH = 2048

# timing error of the detector itself (interface, section 9.3)
END_ERROR = 16

# Carrier maps of 384 active carriers in runs of RUN carriers with gaps of
# GAP carriers. Table 0 is the team table, whose runs and gaps both lie in
# 1 to 4 and 1 to 5.
RUN = (1, 6)
GAP = (1, 6)
MAP_SEEDS = (0, 401, 402, 403)

PHASES_8 = tuple(range(0, 360, 45))
PHASES_16 = tuple(np.round(np.arange(16) * 22.5, 2)) + (257.26,)

# first delay, last delay, step, echo phases in degrees
GRID = (
    (2, 254, 6, PHASES_8),
    (188, 188, 1, PHASES_16),
    (218, 218, 1, PHASES_16),
    (260, 370, 10, PHASES_8),
    (380, 470, 2, PHASES_8),
    (480, 1008, 16, PHASES_8),
    (1024, 8192, 128, PHASES_8[::2]),
)

RANGES = (
    ("up to 256 samples", lambda d: d <= 256),
    ("257 to 379 samples", lambda d: 256 < d < 380),
    ("380 to 470 samples", lambda d: 380 <= d <= 470),
    ("471 to 1,023 samples", lambda d: 470 < d < 1024),
    ("1,024 to 8,192 samples", lambda d: d >= 1024),
)


def sweep(grid):
    points = set()
    for first, last, step, phases in grid:
        for delay in np.arange(first, last + step / 2, step):
            points.update((float(delay), float(phase)) for phase in phases)
    return sorted(points)


def size_of(turn, delay):
    """FFT sizes whose quarter guard holds the delay, taken in turn."""
    sizes = [s for s in SIZES if fft_n(s) // 4 >= delay]
    return sizes[turn % len(sizes)]


# =============================================================================
# Tables
# =============================================================================
def carrier_map(seed):
    if seed == 0:
        return tables.p1_cds().astype(int)
    rng = np.random.default_rng(seed)
    while True:
        runs = []
        while sum(runs) < tables.P1_ACTIVE:
            runs.append(int(rng.integers(RUN[0], RUN[1] + 1)))
        runs[-1] -= sum(runs) - tables.P1_ACTIVE
        if runs[-1] < RUN[0]:
            continue
        gaps = rng.integers(GAP[0], GAP[1] + 1, len(runs) - 1)
        span = tables.P1_ACTIVE + int(gaps.sum())
        if span <= tables.P1_CARRIERS:
            break
    cds = np.zeros(tables.P1_CARRIERS, dtype=int)
    k = int(rng.integers(0, tables.P1_CARRIERS - span + 1))
    for run, gap in zip(runs, list(gaps) + [0]):
        cds[k:k + run] = 1
        k += run + int(gap)
    return cds


def table_set(seed):
    mss = tables.p1_mss().astype(int)
    if seed:
        mss = np.random.default_rng(seed + 1000).integers(0, 2, tables.P1_ACTIVE)
    return dict(cds=carrier_map(seed), mss=mss, s1=tables.p1_s1().astype(int),
                s2=tables.p1_s2().astype(int))


def write_tables(path, table):
    lines = []
    bits = ((tables.TBL_P1_CDS, table["cds"]), (tables.TBL_P1_MSS, table["mss"]),
            (tables.TBL_P1_S1, table["s1"].reshape(-1)), (tables.TBL_P1_S2, table["s2"].reshape(-1)))
    for number, values in bits:
        words = tables.pack_bits(values)
        lines += [f"{number:x} {addr:x} {word:08x}" for addr, word in enumerate(words)]
    path.write_text("\n".join(lines) + "\n")


def p1_waveform(table, s1, s2):
    """P1 of part A at unit power per sample."""
    bits = np.concatenate([table["s1"][s1], table["s2"][s2], table["s1"][s1]]) ^ table["mss"]
    spectrum = np.zeros(1024, dtype=complex)
    active = np.flatnonzero(table["cds"])
    spectrum[(active - 426) % 1024] = np.cumprod(1 - 2 * bits)
    part_a = np.fft.ifft(spectrum) * 1024 / np.sqrt(tables.P1_ACTIVE)
    shift = np.exp(2j * np.pi * np.arange(P1_LENGTH) / 1024)
    return np.concatenate([part_a[482:] * shift[:542], part_a, part_a[:482] * shift[1566:]])


# =============================================================================
# Streams
# =============================================================================
def contexts(size, seed, table, rng):
    """A stream of one size at unit data power whose P1s carry the table,
    and the start, S1 and S2 of each P1 that follows a data symbol."""
    cfg = tx.FrameConfig(size=size, guard="1/4", l_data=1)
    out = tx.transmit([cfg] * CONTEXT_FRAMES, seed=seed)
    samples = out.samples / np.sqrt(out.power)
    slots = []
    for frame in out.frames:
        s1 = int(rng.integers(0, len(table["s1"])))
        s2 = int(rng.integers(0, len(table["s2"])))
        samples[frame.p1.start:frame.p1.start + P1_LENGTH] = p1_waveform(table, s1, s2)
        slots.append((frame.p1.start, s1, s2))
    return samples, slots[1:]


def echo_segment(samples, start, delay, phase, rng, lead):
    first = start - lead
    last = start + P1_LENGTH + int(np.ceil(delay)) + TAIL
    direct = samples[first:last]
    late = delayed(samples, first, last, delay)
    signal = (direct + np.exp(1j * np.deg2rad(phase)) * late) / np.sqrt(2)
    noise = rng.standard_normal((2, len(signal))) * np.sqrt(0.5 * 10 ** (-SNR_DB / 10))
    return signal + noise[0] + 1j * noise[1]


def generate(outdir, chunk, chunks, seed):
    outdir.mkdir(parents=True, exist_ok=True)
    map_seed = MAP_SEEDS[chunk % len(MAP_SEEDS)]
    table = table_set(map_seed)
    write_tables(outdir / "tables.hex", table)
    rng = np.random.default_rng(seed * 1000 + chunk)
    streams = {size: contexts(size, seed + 100 * chunk + n, table, rng)
               for n, size in enumerate(SIZES)}

    pieces = []
    rows = []
    position = 0
    for index, (delay, phase) in enumerate(sweep(GRID)):
        if index % chunks != chunk:
            continue
        turn = index // chunks
        size = size_of(turn, delay)
        samples, slots = streams[size]
        start, s1, s2 = slots[turn % len(slots)]
        lead = FIRST_LEAD if not pieces else LEAD
        segment = echo_segment(samples, start, delay, phase, rng, lead)
        end = position + lead + P1_LENGTH
        rows.append(f"{position} {position + len(segment) - 1} {end} {delay:g} {phase:g} {size} "
                    f"{s1} {s2} {map_seed}")
        pieces.append(segment)
        position += len(segment)
    stream = np.concatenate(pieces)

    re = np.clip(np.round(stream.real * RMS), -TD_MAX, TD_MAX).astype(np.int64)
    im = np.clip(np.round(stream.imag * RMS), -TD_MAX, TD_MAX).astype(np.int64)
    words = ((im & 0x3fff) << 14) | (re & 0x3fff)
    np.savetxt(outdir / "stimulus.hex", words, fmt="%07x")
    (outdir / "segments.txt").write_text("\n".join(rows) + "\n")
    (outdir / "config.txt").write_text(
        f"{len(words)} {SPACING} {P1_THRESHOLD} {S_THRESHOLD} {P1_RANGE} 0 -1 0 0\n")


# =============================================================================
# Report
# =============================================================================
def read_chunk(outdir):
    """P1 results of every segment as (end offset, S1, S2, metric, OK)."""
    segments = []
    for line in (outdir / "segments.txt").read_text().splitlines():
        first, last, end, delay, phase, size, s1, s2, map_seed = line.split()
        segments.append(dict(first=int(first), last=int(last), end=int(end), delay=float(delay),
                             phase=float(phase), size=size, s1=int(s1), s2=int(s2),
                             map=int(map_seed), results=[]))
    for line in (outdir / "results.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] != "P1":
            continue
        end, s1, s2, metric, ok = (int(fields[n]) for n in (2, 3, 4, 7, 8))
        for segment in segments:
            if segment["first"] <= end <= segment["last"]:
                segment["results"].append((end - segment["end"], s1, s2, metric, ok))
    return segments


def describe(segment):
    results = ", ".join(f"end {offset:+d} S1 {s1} S2 {s2} metric {metric / 65536:.3f} OK {ok}"
                        for offset, s1, s2, metric, ok in segment["results"])
    return (f"{segment['size']:>3}, delay {segment['delay']:g}, phase {segment['phase']:g} deg, "
            f"map {segment['map']}, sent S1 {segment['s1']} S2 {segment['s2']}: "
            f"{results or 'no result'}")


def report(outdirs):
    incomplete = [outdir.name for outdir in outdirs if not (outdir / "done").exists()]
    segments = [s for outdir in outdirs if (outdir / "done").exists() for s in read_chunk(outdir)]
    totals = {label: [0, 0, 0, 0, None, 0, 0, None, None] for label, _ in RANGES}
    misses = []
    failures = []
    repeats = []
    off_path = []
    for segment in segments:
        label = next(label for label, inside in RANGES if inside(segment["delay"]))
        row = totals[label]
        row[0] += 1
        row[1] += len(segment["results"])
        if not segment["results"]:
            row[2] += 1
            misses.append(describe(segment))
            continue
        bad = [r for r in segment["results"]
               if not r[4] or r[1] != segment["s1"] or r[2] != segment["s2"]]
        row[3] += len(bad)
        if bad:
            failures.append(describe(segment))
        low = min(r[3] for r in segment["results"])
        row[4] = low if row[4] is None else min(row[4], low)

        # one result, with its end on the earliest path
        if len(segment["results"]) > 1:
            row[5] += len(segment["results"]) - 1
            repeats.append(describe(segment))
        offsets = [r[0] for r in segment["results"]]
        off = [o for o in offsets if abs(o) > END_ERROR]
        row[6] += len(off)
        if off:
            off_path.append(describe(segment))
        row[7] = min(offsets) if row[7] is None else min(row[7], min(offsets))
        row[8] = max(offsets) if row[8] is None else max(row[8], max(offsets))

    print(f"P1 detector, 0 dB echo, {SNR_DB:g} dB SNR, thresholds {P1_THRESHOLD / 65536:.2f} "
          f"and {S_THRESHOLD / 65536:.2f}")
    print(f"  {'echo delay':<24} {'P1s':>5} {'results':>8} {'missed':>7} {'failed':>7} "
          f"{'lowest metric':>14} {'repeated':>9} {'off path':>9} {'end range':>13}")
    for label, _ in RANGES:
        count, results, missed, failed, low, repeated, off, early, late = totals[label]
        low_text = "-" if low is None else f"{low / 65536:.3f}"
        span = "-" if early is None else f"{early:+d} {late:+d}"
        print(f"  {label:<24} {count:>5} {results:>8} {missed:>7} {failed:>7} {low_text:>14} "
              f"{repeated:>9} {off:>9} {span:>13}")
    missed = sum(row[2] for row in totals.values())
    failed = sum(row[3] for row in totals.values())
    repeated = sum(row[5] for row in totals.values())
    off = sum(row[6] for row in totals.values())
    print(f"  {len(segments)} P1s: {missed} gave no result, {failed} results failed the decode "
          f"or gave a wrong S1 or S2, {repeated} results followed the first of their P1, and "
          f"{off} results had their end more than {END_ERROR} samples off the earliest path")
    for text in misses:
        print(f"    missed    {text}")
    for text in failures:
        print(f"    failed    {text}")
    for text in repeats:
        print(f"    repeated  {text}")
    for text in off_path:
        print(f"    off path  {text}")
    for name in incomplete:
        print(f"  {name}: run did not complete")

    # failed checks, one clause each, for the known-failing list
    clauses = [f"run_incomplete {name}" for name in incomplete]
    clauses += [f"missed_P1s {missed}"] if missed else []
    clauses += [f"failed_decodes {failed}"] if failed else []
    clauses += [f"repeated_results {repeated}"] if repeated else []
    clauses += [f"ends_off_path {off}"] if off else []
    clauses += [] if segments else ["no_P1_swept"]
    print("failed: " + "; ".join(clauses) if clauses else "passed")
    return not clauses


# =============================================================================
# Model
# =============================================================================
def rtl_results(outdir):
    rows = []
    for line in (outdir / "results.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "P1":
            rows.append(tuple(int(fields[n]) for n in (2, 3, 4, 7, 8)))
    return rows


def model_results(outdir):
    """(end, S1, S2, metric, OK) of every result of the bit-true model."""
    from p1_gen import read_tables
    from zb_model import p1

    words = np.loadtxt(outdir / "stimulus.hex", dtype=str, ndmin=1)
    words = np.array([int(word, 16) for word in words], dtype=np.int64)
    re = ((words & 0x3fff) ^ 0x2000) - 0x2000
    im = (((words >> 14) & 0x3fff) ^ 0x2000) - 0x2000
    corr = p1.correlate(re, im)
    table = read_tables(outdir / "tables.hex")
    strobes = np.arange(len(words)) * SPACING
    rows = []
    for pk in p1.peaks(corr, P1_THRESHOLD, None, strobes):
        result = p1.decode(corr, pk, table, P1_RANGE, S_THRESHOLD)
        rows.append((result["end_idx"], result["s1"], result["s2"], result["metric"], result["ok"]))
    return rows


def compare(outdirs):
    """RTL results against the model, in order and field by field."""
    differ = 0
    total = 0
    for outdir in outdirs:
        if not (outdir / "done").exists():
            print(f"  {outdir.name}: run did not complete")
            differ += 1
            continue
        rtl = rtl_results(outdir)
        model = model_results(outdir)
        total += len(model)
        wrong = [(got, want) for got, want in zip(rtl, model) if got != want]
        wrong += [(None, want) for want in model[len(rtl):]]
        wrong += [(got, None) for got in rtl[len(model):]]
        differ += len(wrong)
        print(f"  {outdir.name}: {len(rtl)} results against {len(model)} from the model, "
              f"{len(wrong)} differ")
        for got, want in wrong[:5]:
            print(f"    RTL {got} model {want} (end, S1, S2, metric, OK)")
    print(f"model: {total} results compared, {differ} differ")
    return differ == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["gen", "report", "model"])
    parser.add_argument("outdirs", type=pathlib.Path, nargs="+")
    parser.add_argument("--chunk", type=int, default=0)
    parser.add_argument("--chunks", type=int, default=1)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    if args.action == "gen":
        generate(args.outdirs[0], args.chunk, args.chunks, args.seed)
        return 0
    if args.action == "model":
        return 0 if compare(args.outdirs) else 1
    return 0 if report(args.outdirs) else 1


if __name__ == "__main__":
    sys.exit(main())
