# =============================================================================
# check_seq.py : frame index and P1 timing checks
# =============================================================================

import os
import re

import numpy as np

from . import SLOT_CODE, guard_len
from .check import cell_beats, group_symbols, read_beats
from .check_window import read_log, unwrap

P1_LENGTH = 2048
P1_TIMING_ERROR = 32  # samples, the detector's share of the P1 window
P1_END_ERROR = 16     # samples, the detector's own timing error
MATCH_MIN = 0.9       # sign agreement of the matching frame
MATCH_OTHER = 0.75    # agreement that any other frame must stay below
RLOG = re.compile(r"host: RLOG (\S+) ([0-9a-fA-F]+) ([0-9a-fA-F]+) at input sample (\d+)")


class Miss(Exception):
    pass


# =============================================================================
# Frame index of delivered cells
# =============================================================================


def sign_score(checker, frame, sym_idx, cells):
    """Share of cells whose first component has the sign of the sent cell."""
    expected = checker.expected_symbol(frame, sym_idx)
    if expected is None:
        return None
    row, _ = expected
    sent = checker.model["tx%d" % frame][row[3]:row[3] + row[4]]
    count = min(len(cells), len(sent))
    if not count:
        return None
    got = np.array([cell[0][0] for cell in cells[:count]], dtype=float)
    agree = float(np.mean(np.sign(got) == np.sign(sent[:count].real)))
    return max(agree, 1 - agree)


def matching_frame(checker, sym_idx, cells):
    """Transmitted frame whose symbol sym_idx carries these cells, or None."""
    scores = []
    for frame in range(len(checker.frames)):
        score = sign_score(checker, frame, sym_idx, cells)
        if score is not None:
            scores.append((score, frame))
    scores.sort(reverse=True)
    if not scores or scores[0][0] < MATCH_MIN:
        return None
    if len(scores) > 1 and scores[1][0] >= MATCH_OTHER:
        return None
    return scores[0][1]


def frame_index(checker, outdir, report):
    """tuser.frame_idx of every delivered symbol against the index the spec gives
    its transmitted frame (frame starts counted from 0 after reset, none for a
    FEF interval).

    The transmitted frame of each symbol is found from its cells alone, so an
    index that is off by a constant is caught as well.
    """
    want = {int(k): int(v) for k, v in checker.check["frame_index"].items()}
    symbols = group_symbols(read_beats(os.path.join(outdir, "out.hex")), checker.open_end)
    seen = {}
    unmatched = 0
    for symbol in symbols:
        user = symbol[0][2]
        frame = matching_frame(checker, user["sym_idx"], cell_beats(symbol))
        if frame is None:
            unmatched += 1
            continue
        seen.setdefault(frame, set()).add(user["frame_idx"])
    for frame, indices in sorted(seen.items()):
        if frame not in want:
            raise Miss("cells of transmitted frame %d delivered with frame index %s, no index expected"
                       % (frame, sorted(indices)))
        if indices != {want[frame]}:
            raise Miss("cells of transmitted frame %d carry frame index %s, expected %d"
                       % (frame, sorted(indices), want[frame]))
    # A frame listed under frame_index_optional may go without a matched symbol.
    missing = sorted(set(want) - set(seen) - set(checker.check.get("frame_index_optional", [])))
    if missing:
        raise Miss("no delivered symbol of transmitted frame %d" % missing[0])
    report.append("frame index of delivered cells: transmitted frames %s carry %s as the frame "
                  "starts give them, %d symbols without a clear match left out: ok"
                  % (sorted(want), [want[f] for f in sorted(want)], unmatched))


# =============================================================================
# P1 ends against the symbol grid
# =============================================================================


def logged(outdir, label):
    """Values of the RLOG lines with this label in the bench log."""
    values = []
    with open(os.path.join(outdir, "tb.log")) as handle:
        for line in handle:
            match = RLOG.search(line)
            if match and match.group(1) == label:
                values.append(int(match.group(3), 16))
    return values


def p1_timing(checker, outdir, report):
    """Detected P1 ends against the end that the symbol grid predicts.

    P1_LAST2 is read after chosen P1s, and each end is set against the P1
    slot tick nearest to it. The spec accepts an end within G + 32 samples of
    slot start + 2,048 and keeps the grid, so the case also shows how far the
    stimulus moved the detected ends.
    """
    timing = checker.check["p1_timing"]
    ends = logged(outdir, "p1_end")
    if not ends:
        raise Miss("no P1_LAST2 value in tb.log")
    ticks, _ = read_log(os.path.join(outdir, "windows.txt"))
    slots = [(index, tick) for index, tick in zip(unwrap([t["start"] for t in ticks]), ticks)
             if tick["slot"] == SLOT_CODE["P1"]]
    if not slots:
        raise Miss("no P1 slot tick in windows.txt")
    cfg = checker.frames[0]
    limit = guard_len(cfg.size, cfg.guard) + P1_TIMING_ERROR
    ends = unwrap(ends)
    for number in range(1, len(ends)):
        if ends[number] == ends[number - 1]:
            raise Miss("P1_LAST2 read %d still shows the P1 end of read %d (%d), so the P1 before it gave "
                       "no result" % (number + 1, number, ends[number]))
    offsets = []
    for end in ends:
        predicted = min((start + P1_LENGTH for start, _ in slots), key=lambda p: abs(end - p))
        offsets.append(end - predicted)
    offsets = np.array(offsets)
    verdict = "ok" if np.all(np.abs(offsets) <= limit) else "MISS"
    report.append("P1 ends against the grid: %s samples over %d reads, window G + 32 = %d: %s"
                  % (" ".join("%+d" % v for v in offsets), len(offsets), limit, verdict))
    if verdict != "ok":
        raise Miss("a P1 end lies %+d samples from the grid, outside G + 32 = %d"
                   % (offsets[np.argmax(np.abs(offsets))], limit))
    reach = timing.get("reach", 0)
    largest = int(np.max(np.abs(offsets)))
    verdict = "ok" if largest >= reach else "MISS"
    report.append("largest P1 end offset %d samples, stimulus target %d or more: %s" % (largest, reach, verdict))
    if verdict != "ok":
        raise Miss("the stimulus moved no P1 end by %d samples or more (largest %d)" % (reach, largest))


# =============================================================================
# P1 ends against the earliest path
# =============================================================================


def logged_in_order(outdir, labels):
    """(label, value, input sample) of the RLOG lines with these labels, in
    the order of the bench log."""
    out = []
    with open(os.path.join(outdir, "tb.log")) as handle:
        for line in handle:
            match = RLOG.search(line)
            if match and match.group(1) in labels:
                out.append((match.group(1), int(match.group(3), 16), int(match.group(4))))
    return out


def td_to_air(outdir, case):
    """Map from a TD sample index to the transmitter timeline, through the
    slot ticks of windows.txt."""
    from . import window
    ticks, _ = read_log(os.path.join(outdir, "windows.txt"))
    if len(ticks) < 2:
        raise Miss("fewer than two slot ticks in windows.txt")
    dc = case.get("downconverter", {})
    rate = dc.get("ratio", 1.4) * (1 + dc.get("ppm", 0.0) * 1e-6)
    spacing = int(case.get("tb", {}).get("spacing", 5))
    index = unwrap([t["start"] for t in ticks])
    position = [window.input_sample(t["cycle"], t["strobes"], t["strobe_cycle"], spacing) for t in ticks]
    position = window.late_ticks(index, position, dc.get("ratio", 1.4))

    def convert(value):
        order = min(range(len(ticks)),
                    key=lambda k: abs(((value - ticks[k]["start"] + (1 << 31)) % (1 << 32)) - (1 << 31)))
        td = index[order] + ((value - ticks[order]["start"] + (1 << 31)) % (1 << 32)) - (1 << 31)
        slope = window.local_ratio(index, position, order)
        return (position[order] + (td - index[order]) * slope) / rate
    return convert, rate


def p1_path_end(checker, outdir, report):
    """P1_LAST2 of every P1 against the P1 end of the earliest path, and the
    P1 counters printed with it.

    Each P1_LAST2 read (label p1_end, or p1_first_end for the acquisition
    P1, which has no P1 slot of a grid before it) is set against the last P1
    whose earliest-path end on air precedes the read. The end must lie within
    the detector's own timing error of Interface section 9.3, unless the case
    gives another limit, and every read must show a new result. The counter
    reads named under zero must all give 0.
    """
    spec = checker.check["p1_path_end"] or {}
    limit = spec.get("error", P1_END_ERROR)
    zero = spec.get("zero", [])
    reads = logged_in_order(outdir, ["p1_first_end", "p1_end"] + list(zero))
    ends = [(value, sample) for label, value, sample in reads if label in ("p1_first_end", "p1_end")]
    if not ends:
        raise Miss("no P1_LAST2 value (p1_end) in tb.log")
    convert, rate = td_to_air(outdir, checker.case)
    table = checker.table
    earliest = min(float(d) for d, _ in checker.case.get("channel", {}).get("paths", [[0, 1]]))
    p1_ends = {}
    for row in np.flatnonzero((table[:, 1] == SLOT_CODE["P2"]) & (table[:, 2] == 0)):
        p1_ends[int(table[row, 0])] = checker.model["useful"][row] - checker.model["guard_len"][row] + earliest
    misses = []
    shown = []
    previous = None
    for value, sample in ends:
        when = sample / rate
        frames = [f for f, end in p1_ends.items() if end <= when]
        if not frames:
            misses.append("P1_LAST2 read at input sample %d precedes every P1" % sample)
            continue
        frame = max(frames, key=lambda f: p1_ends[f])
        offset = convert(value) - p1_ends[frame]
        shown.append("frame %d %+.1f" % (frame, offset))
        if value == previous:
            misses.append("P1_LAST2 read after the P1 of frame %d still shows the end before it, so that P1 "
                          "gave no result" % frame)
        elif abs(offset) > limit:
            misses.append("P1 end of frame %d lies %+.1f samples from the earliest path" % (frame, offset))
        previous = value
    report.append("P1 ends against the earliest path: %s, target within %d samples and a new result every "
                  "read: %s" % ("; ".join(shown), limit, "ok" if not misses else "MISS"))
    for label in zero:
        values = [(value, sample) for name, value, sample in reads if name == label]
        if not values:
            misses.append("no %s value in tb.log" % label)
            continue
        nonzero = [(v, s) for v, s in values if v]
        report.append("%s over %d reads: %s, target 0 on every read: %s"
                      % (label, len(values), " ".join("%d" % v for v, _ in values),
                         "ok" if not nonzero else "MISS"))
        if nonzero:
            misses.append("%s reads %d at input sample %d (first nonzero of %d reads)"
                          % (label, nonzero[0][0], nonzero[0][1], len(values)))
    if misses:
        raise Miss("P1 ends: %d misses, first %s" % (len(misses), misses[0]))


def profiles(checker, outdir, report):
    """The last CNT_PROFILES read (label profiles) shows at least the named
    number of delay profiles that placed the window, so that the zone check
    of the run covers that many readings."""
    least = (checker.check["profiles"] or {}).get("min", 1)
    counts = logged(outdir, "profiles")
    if not counts:
        raise Miss("no CNT_PROFILES value (profiles) in tb.log")
    verdict = "ok" if counts[-1] >= least else "MISS"
    report.append("delay profiles that placed the window: %d, target %d or more: %s"
                  % (counts[-1], least, verdict))
    if verdict != "ok":
        raise Miss("only %d delay profiles placed the window, the case needs %d" % (counts[-1], least))


# =============================================================================
# P1 decode against the transmitted signalling
# =============================================================================


def p1_decode(checker, outdir, report):
    """Logged P1_LAST0 reads (label p1_word) and P1_LAST1 reads (label
    p1_flags) against the S1 and S2 of the transmitted frames.

    Every read must hold a valid result that passed both thresholds, with the
    S1 and S2 that were sent and a metric at or above the decode threshold.
    """
    from .cases import read_header
    regs = read_header()
    spec = checker.check["p1_decode"]
    words = logged(outdir, "p1_word")
    flags = logged(outdir, "p1_flags")
    if not words:
        raise Miss("no P1_LAST0 value (p1_word) in tb.log")
    if spec.get("flags", True) and not flags:
        raise Miss("no P1_LAST1 value (p1_flags) in tb.log")
    sent = {(cfg.s1, cfg.s2) for cfg in checker.frames if not cfg.fef}
    if len(sent) != 1:
        raise Miss("the transmitted T2 frames carry more than one S1, S2 pair: %s" % sorted(sent))
    s1_sent, s2_sent = sent.pop()
    threshold = spec.get("metric", (regs["ZB_P1_THRESH_RESET"] >> 16) / 65536.0)
    misses = []
    shown = []
    for number, word in enumerate(words):
        s1 = (word & regs["ZB_P1_LAST0_S1_MASK"]) >> regs["ZB_P1_LAST0_S1_SHIFT"]
        s2 = (word & regs["ZB_P1_LAST0_S2_MASK"]) >> regs["ZB_P1_LAST0_S2_SHIFT"]
        metric = ((word & regs["ZB_P1_LAST0_METRIC_MASK"]) >> regs["ZB_P1_LAST0_METRIC_SHIFT"]) / 65536.0
        shown.append("S1 %d S2 %d metric %.3f" % (s1, s2, metric))
        if (s1, s2) != (s1_sent, s2_sent):
            misses.append("P1_LAST0 read %d gives S1 %d S2 %d, sent S1 %d S2 %d (metric %.3f)"
                          % (number + 1, s1, s2, s1_sent, s2_sent, metric))
        elif metric < threshold:
            misses.append("P1_LAST0 read %d gives metric %.3f below the decode threshold %.3f"
                          % (number + 1, metric, threshold))
    for number, word in enumerate(flags):
        if not word & regs["ZB_P1_LAST1_VALID"] or not word & regs["ZB_P1_LAST1_OK"]:
            misses.append("P1_LAST1 read %d (%08x) holds no passed result" % (number + 1, word))
    report.append("P1 decodes: %s over %d reads, %d of %d P1_LAST1 reads with OK, target S1 %d S2 %d, "
                  "metric %.3f or more and OK on every read: %s"
                  % ("; ".join(shown), len(words),
                     sum(1 for w in flags if w & regs["ZB_P1_LAST1_OK"] and w & regs["ZB_P1_LAST1_VALID"]),
                     len(flags), s1_sent, s2_sent, threshold, "ok" if not misses else "MISS"))
    if misses:
        raise Miss("P1 decode: %d of %d reads wrong, first %s" % (len(misses), len(words) + len(flags), misses[0]))


# =============================================================================
# First frame after acquisition against a later frame
# =============================================================================


def llr_signs(checker, frame, sym_idx, cells, margin=1.0):
    """(cells compared, cells with a wrong sure LLR sign) against the float model."""
    row = checker.expected_symbol(frame, sym_idx)[0]
    llr_ref = checker.model["llr%d" % frame][row[3]:row[3] + row[4]]
    compared = wrong = 0
    for index, cell in enumerate(cells[:len(llr_ref)]):
        if cell[0][2]["cell_form"] or cell[0][2]["erased"]:
            continue
        values = []
        for beat in cell:
            values += [beat[0], beat[1]]
        ref = llr_ref[index]
        ref = ref[~np.isnan(ref)]
        got = np.array(values[:len(ref)], dtype=float)
        sure = np.abs(ref) >= margin
        if np.any(sure):
            compared += 1
            wrong += int(not np.all(np.sign(got[sure]) == np.sign(ref[sure])))
    return compared, wrong


def history_entries(checker, shift, found):
    """MER history entries logged by the host, by (frame, symbol), in dB."""
    from .cases import read_header
    from .check_track import read_values
    regs = read_header()
    depth = regs["ZB_MER_HIST_DEPTH"]
    history = range(regs["ZB_REG_MER_HIST0"], regs["ZB_REG_MER_HIST0"] + 4 * depth, 4)
    entries = {}
    for addr, word, _ in read_values(checker.outdir):
        if addr not in history:
            continue
        sym = (word & regs["ZB_MER_SYM_MASK"]) >> regs["ZB_MER_SYM_SHIFT"]
        low_bits = (word & regs["ZB_MER_FRAME_MASK"]) >> regs["ZB_MER_FRAME_SHIFT"]
        frames = [f for f in range(len(checker.frames)) if (f - shift) & 15 == low_bits and (f, sym) in found]
        if len(frames) == 1:
            entries[(frames[0], sym)] = (word & regs["ZB_MER_VALUE_MASK"]) / 256.0
    return entries


def first_frame(checker, outdir, report):
    """Symbols of the first frame after acquisition against the same symbols
    of later frames, in LLR signs and in the MER history.

    Each named symbol of the first frame must leave no more cells with a
    wrong LLR sign (against the float model) than the worst later frame at
    the same symbol plus a slack share of its cells, and its MER entry must
    lie within a margin of the lowest entry of the later frames.
    """
    from .check_acq import delivered
    spec = checker.check["first_frame"]
    first = spec.get("frame", 1)
    later = spec.get("later", [first + 1])
    later = [later] if isinstance(later, int) else list(later)
    slack = spec.get("slack", 0.005)
    margin = spec.get("mer_margin", 1.0)
    found, shift = delivered(checker, outdir)
    symbols = spec.get("symbols")
    if symbols is None:
        symbols = [int(r[2]) for r in checker.table[checker.table[:, 0] == first]]
    entries = history_entries(checker, shift, found) if spec.get("mer", True) else {}
    names = " and ".join("%d" % frame for frame in later)
    misses = []
    rows = []
    for sym in symbols:
        absent = [frame for frame in [first] + later if (frame, sym) not in found]
        if absent:
            misses.append("frame %d symbol %d not delivered" % (absent[0], sym))
            continue
        count, wrong = llr_signs(checker, first, sym, found[(first, sym)])
        wrong_later = max(llr_signs(checker, frame, sym, found[(frame, sym)])[1] for frame in later)
        line = "symbol %d: %d of %d cells wrong against %d" % (sym, wrong, count, wrong_later)
        if count and wrong > wrong_later + slack * count:
            misses.append("frame %d symbol %d leaves %d of %d cells with a wrong LLR sign, frames %s at most %d"
                          % (first, sym, wrong, count, names, wrong_later))
        if spec.get("mer", True):
            got = entries.get((first, sym))
            want = [entries.get((frame, sym)) for frame in later]
            if got is None or None in want:
                misses.append("no MER history entry of frame %d or %s symbol %d logged" % (first, names, sym))
            else:
                line += ", MER %.2f dB against %.2f dB" % (got, min(want))
                if got < min(want) - margin:
                    misses.append("frame %d symbol %d MER %.2f dB is more than %.2f dB below frames %s (%.2f dB)"
                                  % (first, sym, got, margin, names, min(want)))
        rows.append(line)
    report.append("frame %d against frames %s, %s, target at most %.3f of the cells more with a wrong sign and "
                  "MER within %.2f dB: %s"
                  % (first, names, "; ".join(rows), slack, margin, "ok" if not misses else "MISS"))
    if misses:
        worse = len({miss.split(" leaves")[0].split(" MER")[0].split(" not")[0] for miss in misses})
        raise Miss("first frame: %d of %d symbols of frame %d below frames %s, first %s"
                   % (worse, len(symbols), first, names, misses[0]))


# =============================================================================
# Entry
# =============================================================================


def run(checker, outdir, failure):
    """Checks of this file named in the case's check section.

    The frame index and P1 timing checks stop at the first miss. The P1
    decode, P1 end, profile count and first-frame checks run after them
    whatever they gave, so that a run also shows which P1 failed and how its
    cells came out.
    """
    steps = []
    if "frame_index" in checker.check:
        steps.append(frame_index)
    if "p1_timing" in checker.check:
        steps.append(p1_timing)
    misses = []
    try:
        for step in steps:
            step(checker, outdir, checker.report)
    except Miss as miss:
        misses.append(str(miss))
    for key, step in (("p1_decode", p1_decode), ("p1_path_end", p1_path_end), ("profiles", profiles),
                      ("first_frame", first_frame)):
        if key in checker.check:
            try:
                step(checker, outdir, checker.report)
            except Exception as miss:
                if type(miss).__name__ != "Miss":
                    raise
                misses.append(str(miss))
    if misses:
        raise failure("; ".join(misses))
