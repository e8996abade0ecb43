#!/usr/bin/env python3
# =============================================================================
# p1_gen.py : P1 stimulus generator and result checker
# =============================================================================
"""Generate time-domain P1 test streams for the P1 detector testbench and
check the detector's results against the values used to build them."""

import argparse
import pathlib
import sys

import numpy as np

# =============================================================================
# Frame constants
# =============================================================================
N = 1024
CARRIERS = 853
ACTIVE = 384
CENTER = 426
LEN_C = 542
LEN_B = 482
P1_LEN = 2048
TD_MAX = (1 << 13) - 1
RMS = 1100.0

P1_THRESHOLD = 22938  # 0.35
S_THRESHOLD = 39322  # 0.6
P1_RANGE = 32
SPACING = 5
LATENCY_MAX = 5000
END_TOL = 16
OFFSET_TOL = 0.05
MODEL_CASES = ("main", "noise", "echo")


# =============================================================================
# Tables
# =============================================================================
def make_tables(rng):
    # active carriers come in runs of 4 to 16 with random gaps, which keeps
    # most differential pairs one bin apart as in a broadcast carrier map
    runs = []
    while sum(runs) < ACTIVE:
        runs.append(int(rng.integers(4, 17)))
    runs[-1] -= sum(runs) - ACTIVE
    gaps = rng.dirichlet(np.ones(len(runs) + 1)) * (CARRIERS - ACTIVE - len(runs) + 1)
    gaps = np.floor(gaps).astype(int)
    gaps[1:-1] += 1
    cds = np.zeros(CARRIERS, dtype=int)
    k = int(gaps[0])
    for run, gap in zip(runs, gaps[1:]):
        cds[k:k + run] = 1
        k += run + int(gap)
    assert cds.sum() == ACTIVE
    mss = rng.integers(0, 2, ACTIVE)
    s1 = rng.integers(0, 2, (8, 64))
    s2 = rng.integers(0, 2, (16, 256))
    return cds, mss, s1, s2


def table_words(bits):
    bits = list(bits) + [0] * (-len(bits) % 32)
    return [sum(int(b) << i for i, b in enumerate(bits[w:w + 32]))
            for w in range(0, len(bits), 32)]


def write_tables(path, cds, mss, s1, s2):
    lines = []
    for tbl, bits in ((1, cds), (2, mss), (3, s1.reshape(-1)), (4, s2.reshape(-1))):
        for addr, word in enumerate(table_words(bits)):
            lines.append(f"{tbl:x} {addr:x} {word:08x}")
    path.write_text("\n".join(lines) + "\n")


# =============================================================================
# P1 symbol
# =============================================================================
def p1_symbol(cds, mss, s1_bits, s2_bits):
    seq = np.concatenate([s1_bits, s2_bits, s1_bits])
    bits = seq ^ mss
    cells = np.cumprod(1 - 2 * bits).astype(complex)
    spectrum = np.zeros(N, dtype=complex)
    spectrum[(np.flatnonzero(cds) - CENTER) % N] = cells
    part_a = np.fft.ifft(spectrum) * N / np.sqrt(ACTIVE)
    shift = np.exp(2j * np.pi * np.arange(P1_LEN) / N)
    part_c = part_a[N - LEN_C:] * shift[:LEN_C]
    part_b = part_a[:LEN_B] * shift[LEN_C + N:]
    return np.concatenate([part_c, part_a, part_b])


def filler(rng, length):
    return (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)


# =============================================================================
# Stream cases
# =============================================================================
# Each P1 entry: offset in P1 carriers, SNR in dB, S1, S2, search enabled.
CASES = {
    "main": {
        "noise_only": 24000,
        "p1": [
            (0.0, 20.0, 0, 3, True),
            (0.3, 15.0, 1, 5, True),
            (5.0, 15.0, 0, 1, True),
            (-7.5, 15.0, 2, 9, True),
            (12.25, 10.0, 0, 7, True),
            (-0.5, 15.0, 1, 14, True),
            (-19.0, 12.0, 5, 0, True),
            (3.0, 15.0, 0, 2, False),
            (27.4, 12.0, 0, 11, True),
        ],
    },
    # low SNR, and a long noise stretch under a lower threshold
    "noise": {
        "noise_only": 60000,
        "p1_threshold": 16384,
        "p1": [
            (-31.0, 3.0, 1, 4, True),
            (2.5, 6.0, 0, 12, True),
        ],
    },
    # 0 dB echo, the P1 end may fall anywhere between the two paths
    "echo": {
        "noise_only": 6000,
        "echo": (230, 1.0),
        "p1": [
            (0.4, 20.0, 0, 3, True),
            (-6.0, 20.0, 1, 9, True),
            (14.5, 20.0, 0, 12, True),
        ],
    },
    # a threshold this low lets noise start decodes that must fail
    "false": {
        "noise_only": 200000,
        "p1_threshold": 3932,
        "p1": [],
    },
    # reset while a decode runs, then a P1 right after the reset
    "reset": {
        "noise_only": 3000,
        "p1": [
            (1.0, 15.0, 0, 6, True),
        ],
        "reset_after_end": 300,
        "after_reset": [
            (0, -4.25, 15.0, 1, 8),
        ],
        "p1_tail": [
            (16.0, 15.0, 0, 15, True),
        ],
    },
    # 12-bit input at 5/4 of the elementary rate through input conditioning
    "chain": {
        "noise_only": 6000,
        "ratio": 1.25,
        "upsample": (5, 4),
        "nco_carriers": 9,
        "p1": [
            (9.3, 15.0, 0, 10, True),
            (9.0, 15.0, 1, 13, True),
            (-2.5, 15.0, 0, 4, True),
        ],
    },
    # lowest ratio with tracking, and loads of both words in mid-stream
    "chain_loads": {
        "noise_only": 3000,
        "ratio": 1.0005,
        "upsample": (1001, 1000),
        "nco_carriers": -3,
        "loads": [(21000, 1.0015, 6)],
        "p1": [
            (-3.2, 15.0, 0, 6, True),
            (5.75, 15.0, 1, 2, True),
            (7.0, 15.0, 0, 9, True),
        ],
    },
    # data symbols with a quarter guard right before each P1, under a
    # threshold that their prefixes cross, so a decode runs as the P1 arrives
    "prefix1k": {
        "noise_only": 3000,
        "p1_threshold": 8192,
        "prefix": (1024, 256, 6),
        "p1": [
            (2.0, 20.0, 0, 4, True),
            (-3.5, 20.0, 1, 12, True),
            (0.25, 20.0, 0, 0, True),
        ],
    },
    "prefix32k": {
        "noise_only": 3000,
        "p1_threshold": 4096,
        "prefix": (32768, 8192, 1),
        "p1": [
            (1.0, 20.0, 0, 10, True),
            (-6.0, 20.0, 1, 3, True),
        ],
    },
}
GAP = 7000
IN_MAX = (1 << 11) - 1
IN_RMS = 280.0


def data_symbols(rng, size, guard, count):
    symbols = []
    for _ in range(count):
        cells = (rng.choice([-1.0, 1.0], size) + 1j * rng.choice([-1.0, 1.0], size)) / np.sqrt(2)
        useful = np.fft.ifft(cells) * np.sqrt(size)
        symbols += [useful[size - guard:], useful]
    return np.concatenate(symbols)


def p1_segment(rng, tables, entry, lead, prefix=None):
    cds, mss, s1, s2 = tables
    _, snr, s1_value, s2_value = entry[:4]
    p1 = p1_symbol(cds, mss, s1[s1_value], s2[s2_value])
    before = filler(rng, lead)
    if prefix is not None:
        before[lead - len(prefix):] = prefix
    segment = np.concatenate([before, p1, filler(rng, GAP)])
    return segment + filler(rng, len(segment)) * 10 ** (-snr / 20)


def rotate(segment, offset, first):
    n = np.arange(first, first + len(segment))
    return segment * np.exp(2j * np.pi * offset / N * n)


def td_timing(count, loads):
    """Input position and steering words of every TD sample."""
    one = 1 << 28
    timing = 0
    schedule = dict((n, (ratio, freq)) for n, ratio, freq in loads)
    ratio, freq = one, 0
    out = []
    for n in range(count):
        ratio, freq = schedule.get(n, (ratio, freq))
        if timing < one:
            out.append((n - 2 + timing / one, (n, timing, freq)))
            timing += ratio - one
        else:
            timing -= one
    return out


def word_of_ratio(ratio):
    return int(round(ratio * (1 << 28))) if ratio else 1 << 28


def nco_word_of(carriers):
    return (int(carriers) << 22) & 0xFFFFFFFF


def quantize(values, limit):
    return np.clip(np.round(values), -limit - 1, limit).astype(int)


def generate(outdir, case, seed):
    spec = CASES[case]
    rng = np.random.default_rng(seed)
    tables = make_tables(rng)
    outdir.mkdir(parents=True, exist_ok=True)
    write_tables(outdir / "tables.hex", *tables)

    pieces = [filler(rng, spec["noise_only"]) * np.sqrt(1 + 10 ** (-1.5))]
    position = spec["noise_only"]
    expect = []
    search_off = []
    reset_at = -1
    tail = spec.get("p1_tail", [])
    for number, entry in enumerate(spec["p1"] + tail):
        if tail and number == len(spec["p1"]):
            # the TD index restarts at the reset
            gap = filler(rng, 200)
            pieces.append(gap)
            position += len(gap)
            reset_at = position
            for lead, offset, snr, s1_value, s2_value in spec["after_reset"]:
                segment = rotate(p1_segment(rng, tables, (offset, snr, s1_value, s2_value),
                                            lead), offset, 0)
                pieces.append(segment)
                expect.append((lead + P1_LEN, s1_value, s2_value, offset))
                position += len(segment)
        offset, _, s1_value, s2_value, enabled = entry
        lead = GAP + int(rng.integers(0, 1024))
        prefix = None
        if "prefix" in spec:
            prefix = data_symbols(rng, *spec["prefix"])
            lead = max(lead, len(prefix) + 16)
        segment = rotate(p1_segment(rng, tables, entry, lead, prefix), offset, position)
        start = position + lead
        if "reset_after_end" in spec and reset_at < 0:
            # the reset cuts this segment short, so its P1 gives no result
            cut = lead + P1_LEN + spec["reset_after_end"]
            segment = segment[:cut]
            pieces.append(segment)
            position += len(segment)
            continue
        pieces.append(segment)
        base = reset_at if reset_at >= 0 else 0
        if enabled:
            expect.append((start + P1_LEN - base, s1_value, s2_value, offset))
        else:
            search_off.append((start - 1024, start + P1_LEN + 1024))
        position += len(segment)
    stream = np.concatenate(pieces)
    if "echo" in spec:
        delay, gain = spec["echo"]
        stream = (stream + gain * np.concatenate([np.zeros(delay), stream[:-delay]])) / np.sqrt(
            1 + gain**2)
        with open(outdir / "plateau.txt", "w") as f:
            f.write(f"{delay}\n")

    ratio = spec.get("ratio", 0.0)
    loads = [(0, word_of_ratio(ratio), nco_word_of(spec.get("nco_carriers", 0)))]
    loads += [(n, word_of_ratio(r), nco_word_of(c)) for n, r, c in spec.get("loads", [])]
    if ratio:
        up, down = spec.get("upsample", (1, 1))
        if up != down:
            from scipy.signal import resample_poly
            stream = resample_poly(stream, up, down)
        re = quantize(stream.real * IN_RMS, IN_MAX)
        im = quantize(stream.imag * IN_RMS, IN_MAX)
        words = ((im & 0xfff) << 12) | (re & 0xfff)
        width = 6
        # the TD sample nearest to each P1 end, from the resampler timing
        positions = np.array([pos for pos, _ in td_timing(len(words), loads)])
        expect_td = []
        for end, s1_value, s2_value, offset in expect:
            at = end * up / down
            nco = [c for n, _, c in loads if n <= at][-1]
            nco_carriers = (nco - (1 << 32) if nco >> 31 else nco) / (1 << 22)
            expect_td.append((int(np.argmin(np.abs(positions - at))), s1_value, s2_value,
                              offset - nco_carriers))
        expect = expect_td
        reset_in = -1
    else:
        re = quantize(stream.real * RMS, TD_MAX)
        im = quantize(stream.imag * RMS, TD_MAX)
        words = ((im & 0x3fff) << 14) | (re & 0x3fff)
        width = 7
        reset_in = reset_at
    with open(outdir / "stimulus.hex", "w") as f:
        for word in words:
            f.write(f"{word:0{width}x}\n")

    (outdir / "case.txt").write_text(f"{case}\n")
    with open(outdir / "config.txt", "w") as f:
        f.write(f"{len(words)} {SPACING} {spec.get('p1_threshold', P1_THRESHOLD)} "
                f"{S_THRESHOLD} {P1_RANGE} {1 if ratio else 0} {reset_in} {len(search_off)} "
                f"{len(loads)}\n")
        for first, last in search_off:
            f.write(f"{first} {last}\n")
        for n, ratio_word, nco_word in loads:
            f.write(f"{n} {ratio_word} {nco_word}\n")
    with open(outdir / "expect.txt", "w") as f:
        for end, s1_value, s2_value, offset in expect:
            f.write(f"{end} {s1_value} {s2_value} {offset}\n")


# =============================================================================
# Model decode
# =============================================================================
def read_tables(path):
    words = {}
    for line in path.read_text().splitlines():
        tbl, addr, word = (int(v, 16) for v in line.split())
        words.setdefault(tbl, {})[addr] = word

    def bits(tbl, count):
        return np.array([(words[tbl][j // 32] >> (j % 32)) & 1 for j in range(count)])

    return dict(cds=bits(1, CARRIERS), mss=bits(2, ACTIVE), s1=bits(3, 8 * 64).reshape(8, 64),
                s2=bits(4, 16 * 256).reshape(16, 256))


def model_metrics(outdir, ends):
    """Decode metric of the bit-true model at every given P1 end."""
    tables = read_tables(outdir / "tables.hex")
    return {end: metric for end, _, metric in model_decisions(outdir, tables) if end in ends}


def read_config(outdir):
    lines = (outdir / "config.txt").read_text().splitlines()
    head = [int(v) for v in lines[0].split()]
    spacing, threshold, cond_mode, reset_in, off_count = head[1], head[2], head[5], head[6], head[7]
    search_off = [tuple(int(v) for v in line.split()) for line in lines[1:1 + off_count]]
    return spacing, threshold, cond_mode, reset_in, search_off


def model_decisions(outdir, tables=None):
    """Peak decisions of the bit-true model as (P1 end, abandoned), in order,
    with the decode metric of each added when tables are given.

    The TD samples are those the detector saw: the stimulus itself, cut at a
    reset where the TD index restarts, or the output of input conditioning.
    """
    from zb_model import p1 as model

    spacing, threshold, cond_mode, reset_in, search_off = read_config(outdir)
    pieces = []
    if cond_mode:
        rows = np.array([[int(v) for v in line.split()]
                         for line in (outdir / "td.txt").read_text().splitlines()])
        if len(rows) and np.any(rows[:, 0] != np.arange(len(rows))):
            raise ValueError("TD indices of td.txt are not contiguous from 0")
        pieces.append((rows[:, 1], rows[:, 2], 0, rows[:, 3]))
    else:
        words = np.array([int(line, 16)
                          for line in (outdir / "stimulus.hex").read_text().split()])
        td_re = ((words & 0x3fff) ^ 0x2000) - 0x2000
        td_im = (((words >> 14) & 0x3fff) ^ 0x2000) - 0x2000
        cuts = [0, reset_in, len(words)] if reset_in > 0 else [0, len(words)]
        for first, last in zip(cuts[:-1], cuts[1:]):
            pieces.append((td_re[first:last], td_im[first:last], first,
                           np.arange(last - first) * spacing))
    found = []
    for number, (re_part, im_part, first, strobes) in enumerate(pieces):
        corr = model.correlate(re_part, im_part)
        search_en = np.ones(len(re_part), dtype=bool)
        for off_first, off_last in search_off:
            lo = max(off_first - first, 0)
            hi = min(off_last - first + 1, len(re_part))
            if hi > lo:
                search_en[lo:hi] = False
        # a reset ends the piece and every window still open in it
        cut = number + 1 < len(pieces)
        for pk, abandoned in model.decisions(corr, threshold, search_en, strobes):
            decided = min(pk + model.HOLD, len(re_part) - 1)
            lost = cut and strobes[decided] + model.WINDOW_CLOCKS >= strobes[-1]
            if tables is None:
                found.append((model.end_index(corr, pk), abandoned or lost))
            else:
                metric = model.decode(corr, pk, tables, P1_RANGE, S_THRESHOLD)["metric"]
                found.append((model.end_index(corr, pk), abandoned or lost, metric))
    return found


def check_decisions(outdir, peaks, result_ends):
    """Every peak decision and result end against the model, sample exact."""
    expected = model_decisions(outdir)
    failures = 0
    if len(peaks) != len(expected):
        print(f"peak decisions: {len(peaks)} against {len(expected)} from the model")
        failures += 1
    for number, (got, (want, _)) in enumerate(zip(peaks, expected)):
        if got != want:
            print(f"peak decision {number}: P1 end {got} against {want} from the model")
            failures += 1
    want_results = [end for end, abandoned in expected if not abandoned]
    if result_ends != want_results:
        print(f"results at P1 ends {result_ends} against {want_results} from the model")
        failures += 1
    print(f"peak decisions: {len(peaks)} compared with the model, {failures} failures")
    return failures


# =============================================================================
# Checker
# =============================================================================
def check(outdir):
    expect = [line.split() for line in (outdir / "expect.txt").read_text().splitlines()]
    results = []
    failures = 0
    last_frac = None
    last_peak = None
    peak_lags = []
    peak_ends = []
    plateau_file = outdir / "plateau.txt"
    plateau = int(plateau_file.read_text()) if plateau_file.exists() else 0
    spacing = read_config(outdir)[0]
    for line in (outdir / "results.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "P1":
            results.append([int(v) for v in fields[1:]])
            # every result follows the decision that gave its fraction
            if last_frac != results[-1][5]:
                print(f"result at end index {results[-1][1]} has no matching decision")
                failures += 1
            last_frac = None
            # the end given at the peak decision is the end of the result
            if last_peak is None or last_peak[1] != results[-1][1]:
                print(f"result at end index {results[-1][1]} follows peak {last_peak}")
                failures += 1
            last_peak = None
        elif fields[0] == "FRAC":
            last_frac = int(fields[2])
        elif fields[0] == "PEAK":
            last_peak = [int(v) for v in fields[1:]]
            peak_ends.append(last_peak[1])
            peak_lags.append(last_peak[2] - last_peak[1])
    # decode metric against the model on the same samples
    case_file = outdir / "case.txt"
    case = case_file.read_text().strip() if case_file.exists() else ""
    expect_metric = {}
    if case in MODEL_CASES:
        expect_metric = model_metrics(outdir, [r[1] for r in results])

    latencies = []
    used = set()
    for end, s1_value, s2_value, offset in expect:
        end, s1_value, s2_value, offset = int(end), int(s1_value), int(s2_value), float(offset)
        match = [r for r in results if -END_TOL <= r[1] - end <= plateau + END_TOL]
        if len(match) != 1:
            print(f"P1 ending at {end}: {len(match)} results")
            failures += 1
            continue
        _, got_end, got_s1, got_s2, int_off, frac, metric, ok, latency, _ = match[0]
        used.add(got_end)
        total = int_off + frac / 65536.0
        error = total - offset
        # the latency counts from B of the latest path, while the end given
        # is that of the earliest
        latency -= spacing * max(end + plateau - got_end, 0)
        latencies.append(latency)
        status = "pass"
        if not ok or got_s1 != s1_value or got_s2 != s2_value or abs(error) > OFFSET_TOL:
            status = "FAIL"
            failures += 1
        model_metric = expect_metric.get(got_end, metric)
        if metric != model_metric:
            status = "FAIL metric"
            failures += 1
        if latency > LATENCY_MAX:
            status = "FAIL latency"
            failures += 1
        print(f"P1 end {end} got {got_end} s1 {got_s1}/{s1_value} s2 {got_s2}/{s2_value} "
              f"offset {total:+.4f}/{offset:+.4f} int {int_off} "
              f"metric {metric}/{model_metric} ok {ok} latency {latency}: {status}")
    for r in results:
        if r[1] not in used and r[7]:
            print(f"unexpected P1 with ok at end index {r[1]}")
            failures += 1
    if peak_lags:
        print(f"peak decision {min(peak_lags)} to {max(peak_lags)} samples after the P1 end")
    if latencies:
        print(f"decode latency after the last sample of B: max {max(latencies)} clocks")
    failures += check_decisions(outdir, peak_ends, [r[1] for r in results])
    print(f"p1 check: {len(expect)} expected P1, {failures} failures")
    return failures == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--case", choices=sorted(CASES), default="main")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.action == "gen":
        generate(args.outdir, args.case, args.seed)
        return 0
    return 0 if check(args.outdir) else 1


if __name__ == "__main__":
    sys.exit(main())
