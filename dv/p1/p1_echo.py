#!/usr/bin/env python3
# =============================================================================
# p1_echo.py : P1 fractional offset under a 0 dB echo
# =============================================================================
"""Build P1 detector test streams of P1s under a 0 dB echo swept in delay
and phase, and give the largest FRAC of the detector's results per delay
range."""

import argparse
import pathlib
import sys

import numpy as np

from zb_model import fft_n, tables, tx

# =============================================================================
# Sweep
# =============================================================================
SIZES = ("1K", "2K", "4K", "8K", "16K", "32K")
RMS = 1100.0
TD_MAX = (1 << 13) - 1
SNR_DB = 30.0
SPACING = 5
P1_THRESHOLD = 0x7333
S_THRESHOLD = 0x8000
P1_RANGE = 32
FIRST_LEAD = 2500
LEAD = 256
TAIL = 1024
CONTEXT_FRAMES = 9

# first delay, last delay, step, echo phases in degrees, streams per point
GRID = (
    (1, 256, 1, range(0, 360, 45), 3),
    (260, 1100, 4, range(0, 360, 45), 1),
    (1009, 1039, 1, range(0, 360, 45), 1),
    (1020, 1028, 0.25, range(0, 360, 45), 1),
    (1120, 8192, 32, range(0, 360, 90), 1),
)

# delay ranges of the report with the FRAC bound of each, and the lag of the
# correlator kept apart with no bound
RANGES = (
    ("up to 256 samples", lambda d: d <= 256, 1000),
    ("257 to 1,023 samples", lambda d: 256 < d <= 1023, 4000),
    ("within 1 sample of 1,024", lambda d: 1023 < d < 1025, None),
    ("1,025 to 8,192 samples", lambda d: d >= 1025, 4000),
)
INTERP_TAPS = 32


def sweep():
    points = set()
    for first, last, step, phases, streams in GRID:
        for delay in np.arange(first, last + step / 2, step):
            points.update((float(delay), phase, stream)
                          for phase in phases for stream in range(streams))
    return sorted(points)


def size_of(turn, delay):
    """FFT sizes whose quarter guard holds the delay, taken in turn."""
    sizes = [s for s in SIZES if fft_n(s) // 4 >= delay]
    return sizes[turn % len(sizes)]


# =============================================================================
# Streams
# =============================================================================
def contexts(size, seed):
    """A transmitted stream of one size and the start of each P1 that
    follows a data symbol, at unit data power."""
    cfg = tx.FrameConfig(size=size, guard="1/4", l_data=1)
    out = tx.transmit([cfg] * CONTEXT_FRAMES, seed=seed)
    samples = out.samples / np.sqrt(out.power)
    return samples, [f.p1.start for f in out.frames[1:]]


def delayed(samples, first, last, delay):
    """samples[first - delay:last - delay], through a windowed sinc where the
    delay is not a whole number of samples."""
    whole = int(np.floor(delay))
    part = delay - whole
    if part == 0:
        return samples[first - whole:last - whole]
    taps = np.arange(-INTERP_TAPS + 1, INTERP_TAPS + 1)
    kernel = np.sinc(taps - part) * np.kaiser(len(taps), 8.0)
    span = samples[first - whole - INTERP_TAPS:last - whole + INTERP_TAPS - 1]
    return np.convolve(span, kernel, mode="valid")


def echo_segment(samples, start, delay, phase, rng, lead):
    first = start - lead
    last = start + 2048 + int(np.ceil(delay)) + TAIL
    direct = samples[first:last]
    late = delayed(samples, first, last, delay)
    signal = (direct + np.exp(1j * np.deg2rad(phase)) * late) / np.sqrt(2)
    noise = rng.standard_normal((2, len(signal))) * np.sqrt(0.5 * 10 ** (-SNR_DB / 10))
    return signal + noise[0] + 1j * noise[1]


def write_tables(path):
    lines = []
    for table, words in sorted(tables.p1_images().items()):
        lines += [f"{table:x} {addr:x} {word:08x}" for addr, word in enumerate(words)]
    path.write_text("\n".join(lines) + "\n")


def generate(outdir, chunk, chunks, seed):
    outdir.mkdir(parents=True, exist_ok=True)
    write_tables(outdir / "tables.hex")
    rng = np.random.default_rng(seed * 1000 + chunk)
    streams = {size: contexts(size, seed + 100 * chunk + n) for n, size in enumerate(SIZES)}

    pieces = []
    rows = []
    position = 0
    for index, (delay, phase, _) in enumerate(sweep()):
        if index % chunks != chunk:
            continue
        turn = index // chunks
        size = size_of(turn, delay)
        samples, starts = streams[size]
        start = starts[turn % len(starts)]
        lead = FIRST_LEAD if not pieces else LEAD
        segment = echo_segment(samples, start, delay, phase, rng, lead)
        end = position + lead + 2048
        rows.append(f"{position} {position + len(segment) - 1} {end} {delay:g} {phase} {size}")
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
    """FRAC of every P1 result by its segment, and the segments without one."""
    segments = [line.split() for line in (outdir / "segments.txt").read_text().splitlines()]
    segments = [(int(a), int(b), int(c), float(d), int(e), f) for a, b, c, d, e, f in segments]
    found = {index: [] for index in range(len(segments))}
    for line in (outdir / "results.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] != "P1":
            continue
        end, frac, ok = int(fields[2]), int(fields[6]), int(fields[8])
        for index, (first, last, *_) in enumerate(segments):
            if first <= end <= last:
                found[index].append((frac, ok, end))
    return segments, found


def report(outdirs):
    worst = {label: None for label, _, _ in RANGES}
    counts = {label: 0 for label, _, _ in RANGES}
    missing = []
    incomplete = []
    for outdir in outdirs:
        if not (outdir / "done").exists():
            incomplete.append(outdir.name)
            continue
        segments, found = read_chunk(outdir)
        for index, (_, _, end, delay, phase, size) in enumerate(segments):
            if not found[index]:
                missing.append(f"{size}, delay {delay:g}, phase {phase}")
            label = next(label for label, inside, _ in RANGES if inside(delay))
            for frac, ok, got_end in found[index]:
                counts[label] += 1
                row = (abs(frac), frac, ok, delay, phase, size, got_end - end)
                if worst[label] is None or row > worst[label]:
                    worst[label] = row

    within = True
    print(f"P1 detector, 0 dB echo, {SNR_DB:g} dB SNR, no carrier offset, "
          f"threshold {P1_THRESHOLD / 65536:.2f}")
    for label, _, bound in RANGES:
        row = worst[label]
        if row is None:
            print(f"  echo {label:<26} no P1 result")
            continue
        _, frac, ok, delay, phase, size, offset = row
        verdict = "no bound"
        if bound is not None:
            verdict = f"bound {bound}: " + ("ok" if abs(frac) <= bound else "MISS")
            within &= abs(frac) <= bound
        print(f"  echo {label:<26} max |FRAC| {abs(frac):>5} LSB over {counts[label]:>5} results, "
              f"{verdict} (FRAC {frac:+d}, OK {ok}, {size}, delay {delay:g}, phase {phase}, "
              f"end {offset:+d} from the first path)")
    # a P1 that the detector misses leaves P1_LAST as it was
    print(f"  {len(missing)} P1s gave no result")
    for name in missing:
        print(f"    {name}")
    for name in incomplete:
        print(f"  {name}: run did not complete")
    return within and not incomplete


def report_track(case_dirs):
    """FRAC of the P1_LAST1 reads that each TRACK run logged."""
    from zb_model.check_track import read_header, read_values

    if not case_dirs:
        return True
    regs = read_header()
    passed = True
    print("TRACK runs, P1_LAST1 read after each P1")
    for case_dir in case_dirs:
        result = case_dir / "result"
        status = result.read_text().split()[0] if result.exists() else "no result"
        reads = [value for addr, value, _ in read_values(case_dir)
                 if addr == regs["ZB_REG_P1_LAST1"]] if (case_dir / "reads.txt").exists() else []
        fracs = [((v & 0xFFFF) ^ 0x8000) - 0x8000 for v in reads]
        oks = [int(bool(v & regs["ZB_P1_LAST1_OK"])) for v in reads]
        if not fracs:
            print(f"  {case_dir.name:<18} no P1_LAST1 read, run {status}")
            passed = False
            continue
        listed = " ".join(f"{f:+d}" for f in fracs)
        print(f"  {case_dir.name:<18} max |FRAC| {max(abs(f) for f in fracs):>5} LSB "
              f"(FRAC {listed}, OK {sum(oks)} of {len(oks)}), run {status}")
        passed &= status in ("PASS", "KNOWN")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["gen", "report"])
    parser.add_argument("outdirs", type=pathlib.Path, nargs="+")
    parser.add_argument("--chunk", type=int, default=0)
    parser.add_argument("--chunks", type=int, default=1)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--track", type=pathlib.Path, nargs="*", default=[])
    args = parser.parse_args()
    if args.action == "gen":
        generate(args.outdirs[0], args.chunk, args.chunks, args.seed)
        return 0
    swept = report(args.outdirs)
    tracked = report_track(args.track)
    return 0 if swept and tracked else 1


if __name__ == "__main__":
    sys.exit(main())
