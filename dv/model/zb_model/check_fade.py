# =============================================================================
# check_fade.py : cells around a short fade of the signal
# =============================================================================

import os

import numpy as np

from . import SLOT_CODE
from .check import DEFAULT_LLR_MARGIN, LLR_UNIT, Miss, cell_beats, group_symbols, read_beats
from .tx import BITS_PER_CELL, constellation, labels_to_bits, pilot_values
from .float_rx import pilot_grid

SLOT_NAME = {v: k for k, v in SLOT_CODE.items()}

# =============================================================================
# Symbols that hold or read the fade
# =============================================================================


def span_key(point):
    """Order key of a blank span edge: (frame, symbol), a P1 before symbol 0."""
    symbol = point.get("symbol", "p1")
    return (point["frame"], -1 if symbol == "p1" else symbol)


def faded_symbols(case, table):
    """Frame and symbol of every symbol sent inside a blank span."""
    faded = set()
    for span in case.get("channel", {}).get("blank", []):
        low = span_key(span["start"])
        high = span_key(span["end"]) if "end" in span else (1 << 30, 0)
        for row in table:
            key = (int(row[0]), int(row[2]))
            if low <= key < high:
                faded.add(key)
    return faded


def pilot_reads(cfg, rows):
    """Symbols whose scattered pilots enter the estimate of each symbol.

    The rule follows the time interpolation of the Channel Estimator: a data
    symbol reads, on every carrier of the Dx grid, the latest pilot
    occurrence at or before it and the first at or after it. The last P2
    symbol seeds the past and an FC symbol closes the future. A P2 or FC
    symbol reads its own pilots alone.
    """
    slots = [SLOT_NAME[int(r[1])] for r in rows]
    indices = [int(r[2]) for r in rows]
    grid = np.arange(0, cfg.k_total, cfg.dx)
    present = np.array([pilot_grid(pilot_values(cfg, slot, index)[0])[grid]
                        for slot, index in zip(slots, indices)])
    count = len(rows)
    order = np.arange(count)[:, None]
    is_data = np.array([s == "DATA" for s in slots])[:, None]
    past_ok = present & is_data
    future_ok = past_ok.copy()
    if "P2" in slots:
        past_ok[len(slots) - 1 - slots[::-1].index("P2")] = True
    if "FC" in slots:
        future_ok[slots.index("FC")] = True
    past = np.maximum.accumulate(np.where(past_ok, order, -1), axis=0)
    future = np.minimum.accumulate(np.where(future_ok, order, count)[::-1], axis=0)[::-1]

    reads = {}
    for position, (slot, index) in enumerate(zip(slots, indices)):
        if slot != "DATA":
            reads[index] = {index}
            continue
        used = set(past[position][past[position] >= 0]) | set(future[position][future[position] < count])
        reads[index] = {indices[u] for u in used} | {index}
    return reads


def reads_fade(checker, faded):
    """Frame and symbol of every symbol that holds or reads a faded symbol."""
    hit = set()
    for frame in sorted({f for f, _ in faded}):
        # a recursive average over Dy 16 reads every pilot before it
        if checker.frames[frame].dy not in (2, 4):
            raise Miss("fade check at Dy %d: only Dy 2 and 4 interpolate between two occurrences"
                       % checker.frames[frame].dy)
        rows = checker.table[checker.table[:, 0] == frame]
        for index, used in pilot_reads(checker.frames[frame], rows).items():
            if any((frame, u) in faded for u in used):
                hit.add((frame, index))
    return hit


# =============================================================================
# Cells against the float model and the sent bits
# =============================================================================


def sent_bits(points, cons):
    """Bits of the nearest point of each sent cell, first cell bit first."""
    table = constellation(cons)
    labels = np.argmin(np.abs(points[:, None] - table[None, :]), axis=1)
    return labels_to_bits(labels, cons)


def wrong_cells(checker, frame, row, cells, margin):
    """Cells of one delivered symbol with an LLR sign off the float model on a
    bit the model is sure of (margin nats or more from 0), and the cells of
    the design and of the model with any sign off the sent bits. A zero LLR
    counts as wrong."""
    base, count = int(row[3]), int(row[4])
    sent = checker.model["tx%d" % frame][base:base + count]
    model = checker.model["llr%d" % frame][base:base + count]
    counts = np.zeros(4, dtype=np.int64)
    for index, cell in enumerate(cells):
        tag = cell[0][2]
        if tag["erased"]:
            continue
        if tag["cell_form"]:
            raise Miss("frame %d symbol %d: equalized cell where LLRs are needed" % (frame, int(row[2])))
        seg = checker.segment(frame, base + index)
        if seg.rotated and seg.cons != "BPSK":
            raise Miss("frame %d symbol %d: rotated cells are not compared with the sent bits"
                       % (frame, int(row[2])))
        bits = BITS_PER_CELL[seg.cons]
        want = 1 - 2 * sent_bits(sent[index:index + 1], seg.cons)[0].astype(float)
        ref = model[index, :bits]
        if np.any(np.isnan(ref)):
            raise Miss("frame %d symbol %d carrier %d: no model LLR" % (frame, int(row[2]), tag["car"]))
        got = []
        for beat in cell:
            got += [beat[0], beat[1]]
        got = np.array(got[:bits], dtype=float) / LLR_UNIT
        sure = np.abs(ref) >= margin
        counts += (1, bool(np.any(np.sign(got[sure]) != np.sign(ref[sure]))),
                   bool(np.any(np.sign(got) != want)), bool(np.any(np.sign(ref) != want)))
    return counts


def run(checker):
    """Every delivered symbol of the checked frames that neither holds nor
    reads a faded symbol differs from the float model on no more cells than
    the limit."""
    spec = checker.check["fade"]
    limit = spec.get("wrong_cells", 0)
    margin = checker.check.get("llr_margin", DEFAULT_LLR_MARGIN)
    low = spec["from_frame"]
    high = spec.get("to_frame", len(checker.frames) - 1)
    faded = faded_symbols(checker.case, checker.table)
    if not faded:
        raise Miss("fade check without a blank span in the channel")
    skipped = reads_fade(checker, faded)

    symbols = group_symbols(read_beats(os.path.join(checker.outdir, "out.hex")), checker.open_end)
    if not symbols:
        raise Miss("no symbol delivered")
    shift = checker.align_frames(symbols)
    rows = []
    for symbol in symbols:
        user = symbol[0][2]
        key = (user["frame_idx"] + shift, user["sym_idx"])
        if not low <= key[0] <= high or key in skipped:
            continue
        expected = checker.expected_symbol(*key)
        if expected is None:
            raise Miss("frame %d symbol %d was not sent" % key)
        row = expected[0]
        rows.append((key, wrong_cells(checker, key[0], row, cell_beats(symbol), margin)))

    wanted = [(f, int(r[2])) for f in range(low, high + 1) for r in checker.table[checker.table[:, 0] == f]
              if (f, int(r[2])) not in skipped]
    missing = sorted(set(wanted) - {key for key, _ in rows})
    if missing:
        raise Miss("fade: symbols %s not delivered" % ", ".join("%d/%d" % key for key in missing[:8]))

    over = [(key, counts) for key, counts in rows if counts[1] > limit]
    worst = max(rows, key=lambda r: r[1][1])
    totals = tuple(int(v) for v in np.sum([counts for _, counts in rows], axis=0))
    checker.report.append("fade: %d symbols sent inside it (%s), %d more read its pilots and are left out"
                          % (len(faded), ", ".join("%d/%d" % key for key in sorted(faded)),
                             len(skipped - faded)))
    checker.report.append("cells off the sent bits in frames %d to %d: design %d, float model %d, of %d"
                          % (low, high, totals[2], totals[3], totals[0]))
    checker.report.append("cells with an LLR sign off the float model in frames %d to %d: %d symbols, %d "
                          "cells, %d differ, worst frame %d symbol %d with %d, target %d or fewer per symbol: %s"
                          % ((low, high, len(rows), totals[0], totals[1]) + worst[0]
                             + (worst[1][1], limit, "ok" if not over else "MISS")))
    if over:
        checker.report.append("symbols over the limit: %s"
                              % ", ".join("frame %d symbol %d %d" % (key + (counts[1],)) for key, counts in over))
        raise Miss("fade: %d cells off the float model in frame %d symbol %d, the worst of %d symbols over %d"
                   % ((worst[1][1],) + worst[0] + (len(over), limit)))
