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
    missing = sorted(set(want) - set(seen))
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
# Entry
# =============================================================================


def run(checker, outdir, failure):
    """Checks of this file named in the case's check section."""
    steps = []
    if "frame_index" in checker.check:
        steps.append(frame_index)
    if "p1_timing" in checker.check:
        steps.append(p1_timing)
    for step in steps:
        try:
            step(checker, outdir, checker.report)
        except Miss as miss:
            raise failure(str(miss))
