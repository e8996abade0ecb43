# =============================================================================
# check_flow.py : soft-bit quality, latency and overflow checks
# =============================================================================

import os

import numpy as np

from . import SLOT_CODE, float_rx, tx
from .cases import frame_configs
from .check import LLR_UNIT, SLOT_NAME, Checker, Miss, cell_beats, closing_beat, group_symbols, read_beats

CELL_UNIT = 4096.0
LLR_MAX = 32767 / LLR_UNIT
CSI_SIGN_LIMIT = 4096.0
CSI_LSB = 1 / 16
ZERO_AGREE = 1 / 32
ROTATED_SIGN_MIN = 1.0
CSI_TIE = 1 / 8  # tuser.csi resolution is 1/16
LEVEL_SLACK = 0.02  # levels, rebuilt u against the design's own
FARROW_LEAD = 3  # input samples between a symbol's last sample and its last Farrow tap
FADE_RATIO = 0.01  # a component with CSI below this share of the other's counts as faded

# =============================================================================
# Delivered cells
# =============================================================================


def delivered(checker, outdir):
    """Symbols of out.hex by transmitted (frame, symbol), with their cells."""
    beats = read_beats(os.path.join(outdir, "out.hex"))
    symbols = group_symbols(beats, checker.open_end)
    if not symbols:
        raise Miss("%s: no symbol delivered" % outdir)
    shift = checker.align_frames(symbols)
    found = {}
    for symbol in symbols:
        user = symbol[0][2]
        key = (checker.tx_frame(user["frame_idx"] + shift), user["sym_idx"])
        if key in found:
            raise Miss("frame %d symbol %d delivered twice" % key)
        found[key] = cell_beats(symbol)
    return found, shift


def frame_complete(checker, found, frame):
    rows = checker.table[checker.table[:, 0] == frame]
    return len(rows) > 0 and all((frame, int(r[2])) in found for r in rows)


def segment_index(cfg, total):
    index = np.zeros(total, dtype=np.int64)
    for number, seg in enumerate(cfg.segments):
        index[min(seg.start, total):] = number
    return index


def frame_arrays(checker, found, frame, bits_max=8):
    """Per frame cell index: LLRs (nats), equalized cell, CSI, erased flag."""
    total = len(checker.model["tx%d" % frame])
    llr = np.full((total, bits_max), np.nan)
    cell = np.full(total, np.nan + 0j)
    csi = np.full(total, np.nan)
    erased = np.zeros(total, dtype=bool)
    for row in checker.table[checker.table[:, 0] == frame]:
        cells = found.get((frame, int(row[2])))
        if cells is None:
            continue
        expected = checker.expected_symbol(frame, int(row[2]))[1]
        got = np.array([c[0][2]["car"] for c in cells])
        if len(got) != len(expected) or np.any(got != expected):
            raise Miss("frame %d symbol %d: carriers differ from the transmitted symbol" % (frame, row[2]))
        for index, beats in enumerate(cells):
            at = int(row[3]) + index
            values = []
            for beat in beats:
                values += [beat[0], beat[1]]
            values = np.array(values[:bits_max], dtype=float)
            llr[at, :len(values)] = values / LLR_UNIT
            cell[at] = (beats[0][0] + 1j * beats[0][1]) / CELL_UNIT
            csi[at] = beats[0][2]["csi"] / 16.0
            erased[at] = any(b[2]["erased"] for b in beats)
    return llr, cell, csi, erased


# =============================================================================
# Cell flow of every case
# =============================================================================


def split_stream(beats):
    """Symbols closed by tlast, and the beats of a last symbol left open."""
    symbols = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat[3]:
            symbols.append(current)
            current = []
    return symbols, current


def rotated_cell(cfg, cell):
    seg = tx.segment_of(cfg, cell)
    return seg.rotated and seg.fec_cells > 0 and seg.cons != "BPSK" and not seg.cell_form


def block_partner(cfg, at, total):
    """Frame cell whose Q part the rotated cell at takes.

    Blocks are counted from the start of the segment in frame cell indices,
    and a short last block is closed by the next entry or by the frame end.
    """
    seg = tx.segment_of(cfg, at)
    later = [s.start for s in cfg.segments if s.start > seg.start] + [total]
    end = min(later)
    first = at - (at - seg.start) % seg.fec_cells
    last = min(first + seg.fec_cells, end)
    return at + 1 if at + 1 < last else first


def open_beyond(checker, symbol, key):
    """An open symbol after the last transmitted frame, against the last frame's plan."""
    cfg = checker.frames[-1]
    user = symbol[0][2]
    plan = cfg.symbol_plan()
    slots = [slot for slot, l in plan if l == user["sym_idx"]]
    if not slots or SLOT_CODE[slots[0]] != user["slot"]:
        raise Miss("frame %d symbol %d: open at the end and not in the frame plan" % key)
    cls, _ = tx.classify(cfg, slots[0], user["sym_idx"])
    cars = np.flatnonzero(cls == tx.CAR_DATA)
    counts = tx.data_cells_per_symbol(cfg)
    base = sum(counts[:[l for _, l in plan].index(user["sym_idx"])])
    got = np.array([c[0][2]["car"] for c in cell_beats(symbol)], dtype=np.int64)
    if len(got) != len(cars) - 1 or np.any(got != cars[:-1]):
        raise Miss("frame %d symbol %d: open at the end with %d cells, expected all but the last of %d"
                   % (key + (len(got), len(cars))))
    if not rotated_cell(cfg, base + len(cars) - 1):
        raise Miss("frame %d symbol %d left open at the end, but its last cell is not rotated" % key)


def cell_flow(checker, outdir):
    """Every data cell leaves once and in carrier order, erasures only where allowed.

    A delivered symbol carries exactly the data carriers of its transmitted
    symbol. It may stop short only with a closing beat, and the stream may
    end with one symbol left open only when a rotated block holds its last
    cell. An erased cell is the last delivered cell of its symbol and either
    a rotated cell whose block was cut, because the next symbol of its frame
    never came or a closing beat follows, or the first cell of a MISO pair
    cut by a closing beat. The last symbol of a frame closes its block, so
    its last cell is erased only when a closing beat follows.
    """
    beats = read_beats(os.path.join(outdir, "out.hex"))
    if not beats:
        return
    symbols, left = split_stream(beats)
    if left and not checker.open_end:
        raise Miss("%d beats after the last tlast" % len(left))
    stream = symbols + ([left] if left else [])
    shift = checker.align_frames(stream)
    gaps = checker.check.get("frame_gaps", [])

    delivered = {}
    order = []
    erased = []
    cells_in = {}
    closed = 0
    for number, symbol in enumerate(stream):
        user = symbol[0][2]
        frame = user["frame_idx"] + shift
        frame -= sum(1 for gap in gaps if frame > gap)
        frame = checker.tx_frame(frame)
        key = (frame, user["sym_idx"])
        is_open = bool(left) and number == len(stream) - 1
        for beat in symbol:
            tag = beat[2]
            if (tag["frame_idx"], tag["sym_idx"], tag["slot"]) != (user["frame_idx"], user["sym_idx"], user["slot"]):
                raise Miss("frame %d symbol %d: tags change inside the symbol" % key)
        if frame >= len(checker.frames):
            if is_open:
                open_beyond(checker, symbol, key)
            continue
        if key in delivered:
            raise Miss("frame %d symbol %d delivered twice" % key)
        if order and order[-1][0] == frame and key[1] <= order[-1][1]:
            raise Miss("frame %d symbol %d after symbol %d" % (key + (order[-1][1],)))
        expected = checker.expected_symbol(*key)
        if expected is None:
            raise Miss("frame %d symbol %d was not transmitted" % key)
        row, cars = expected
        if SLOT_NAME[int(row[1])] != SLOT_NAME.get(user["slot"], "?"):
            raise Miss("frame %d symbol %d: slot %d, expected %d" % (key + (user["slot"], row[1])))

        short = not is_open and closing_beat(symbol[-1], cell_beats(symbol[:-1]))
        cells = cell_beats(symbol)
        got = np.array([c[0][2]["car"] for c in cells], dtype=np.int64)
        closed += int(short)
        if is_open:
            want = cars[:len(cars) - 1]
        elif short:
            want = cars[:len(got)]
        else:
            want = cars
        if len(got) != len(want) or np.any(got != want):
            wrong = int(np.flatnonzero(np.concatenate([got[:len(want)] != want[:len(got)],
                                                       [True]]))[0])
            raise Miss("frame %d symbol %d: %d cells, expected %d%s, first difference at cell %d"
                       % (key + (len(got), len(want), " (open at the end)" if is_open else "", wrong)))
        cfg = checker.frames[frame]
        if is_open and not rotated_cell(cfg, int(row[3]) + len(cars) - 1):
            raise Miss("frame %d symbol %d left open at the end, but its last cell is not rotated" % key)
        for index, cell in enumerate(cells):
            flags = {beat[2]["erased"] for beat in cell}
            if len(flags) > 1:
                raise Miss("frame %d symbol %d carrier %d: erased on some beats only"
                           % (key + (cell[0][2]["car"],)))
            if 1 in flags:
                erased.append((key, index, len(cells), short, int(row[3]) + index, cell))
        delivered[key] = len(cells)
        cells_in.setdefault(frame, set()).update(range(int(row[3]), int(row[3]) + len(cells)))
        order.append(key)

    # Erased cells against the rules, with the next symbol of the frame known
    for key, index, count, short, at, cell in erased:
        frame, sym_idx = key
        cfg = checker.frames[frame]
        rows = checker.table[checker.table[:, 0] == frame]
        later = [int(r[2]) for r in rows if int(r[2]) > sym_idx]
        cut = short or (bool(later) and (frame, later[0]) not in delivered)
        where = "frame %d symbol %d carrier %d" % (key + (cell[0][2]["car"],))
        # a frame joined inside a rotated block has no partner for the last
        # cell of that block
        total = len(checker.model["tx%d" % frame])
        if rotated_cell(cfg, at) and block_partner(cfg, at, total) not in cells_in[frame]:
            continue
        if index != count - 1:
            raise Miss("%s: erased cell is not the last delivered cell of its symbol" % where)
        if rotated_cell(cfg, at) and cut:
            continue
        if cfg.miso and short and index % 2 == 0:
            if any(beat[0] or beat[1] or beat[2]["csi"] for beat in cell):
                raise Miss("%s: erased half pair with nonzero LLR or CSI" % where)
            continue
        raise Miss("%s: erased cell where no block or pair was cut" % where)

    checker.report.append("cell flow: %d symbols, %d cells in carrier order, each once; %d erased, "
                          "%d symbols closed early, %s: ok"
                          % (len(delivered), sum(delivered.values()), len(erased), closed,
                             "last symbol open on a rotated cell" if left else "no symbol left open"))


# =============================================================================
# Frame joined inside a rotated segment
# =============================================================================


def rotated_join(checker, outdir):
    """Partner and erased flag of every delivered rotated cell.

    Blocks count from the start of their segment in frame cell indices. A
    cell whose partner was delivered must leave whole and be paired with it,
    which is judged against the float receiver's unbiased points paired that
    way and paired as a walk from the first delivered cell would pair them.
    A cell whose partner was not delivered must be erased with zero CSI.
    """
    found, _ = delivered(checker, outdir)
    margin = checker.check.get("llr_margin", 1.0)
    compared = agree = 0
    cut = cut_ok = 0
    moved = moved_ok = 0
    problems = []
    for frame in sorted({f for f, _ in found}):
        if frame >= len(checker.frames):
            continue
        cfg = checker.frames[frame]
        llr, _, csi, erased = frame_arrays(checker, found, frame)
        present = ~np.isnan(llr[:, 0])
        total = len(present)
        model = checker.model["llr%d" % frame]
        points = checker.model["unb%d" % frame]
        weights = checker.model["fcsi%d" % frame]
        starts = [seg.start for seg in cfg.segments] + [total]
        for number, seg in enumerate(cfg.segments):
            low, high = min(seg.start, total), min(starts[number + 1], total)
            if high <= low or not rotated_cell(cfg, low):
                continue
            bits = tx.BITS_PER_CELL[seg.cons]
            walked = {}
            for first, last in walk_blocks(low, high, seg.fec_cells, present):
                for at in range(first, last):
                    walked[at] = at + 1 if at + 1 < last else first
            for at in np.flatnonzero(present[low:high]) + low:
                partner = block_partner(cfg, at, total)
                where = "frame %d cell %d" % (frame, at)
                if not present[partner]:
                    cut += 1
                    if erased[at] and csi[at] == 0:
                        cut_ok += 1
                    else:
                        problems.append("%s: partner %d not delivered, erased %d, CSI %.2f"
                                        % (where, partner, erased[at], csi[at]))
                    continue
                if erased[at]:
                    problems.append("%s: erased although partner %d was delivered" % (where, partner))
                    continue
                got = llr[at, :bits]
                ref = model[at, :bits]
                sure = np.abs(ref) >= margin
                if np.any(sure):
                    compared += 1
                    agree += int(np.all(np.sign(got[sure]) == np.sign(ref[sure])))
                other = walked.get(at, partner)
                if other == partner:
                    continue
                pairs = []
                for mate in (partner, other):
                    x = np.array([points[at].real + 1j * points[mate].imag])
                    pairs.append(float_rx.maxlog_llr(x, weights[at:at + 1], weights[mate:mate + 1],
                                                     seg.cons, True)[0])
                # The LLR scale follows each receiver's noise variance and
                # either side may saturate, so the pairs are told apart by the
                # signs of the bits on which they differ.
                differ = (np.sign(pairs[0]) != np.sign(pairs[1])) & (np.abs(pairs[0]) >= margin) \
                    & (np.abs(pairs[1]) >= margin)
                if not np.any(differ):
                    continue
                moved += 1
                right, wrong = (int(np.sum(np.sign(got[differ]) == np.sign(pair[differ]))) for pair in pairs)
                if right > wrong:
                    moved_ok += 1
                else:
                    problems.append("%s: %d of %d differing bit signs follow the pair with cell %d and %d the pair "
                                    "with cell %d of a walk from the first delivered cell"
                                    % (where, right, int(np.sum(differ)), partner, wrong, other))
    # The sign figure of these cells is printed, and the checker's own LLR
    # figure over every cell gates it.
    rate = agree / max(compared, 1)
    checker.report.append("rotated join: %d cells whose partner was not delivered, %d of them erased with zero "
                          "CSI; %d cells whose partner differs from a walk from the first delivered cell, "
                          "%d of them paired by frame cell index, target all: %s; signs of %d paired rotated "
                          "cells agree with the float receiver on %.5f"
                          % (cut, cut_ok, moved, moved_ok, "ok" if not problems and cut else "MISS",
                             compared, rate))
    if not cut:
        raise Miss("no delivered rotated cell lacks its partner, so no frame was joined inside a block")
    if problems:
        raise Miss("rotated join: %d cells wrong, first %s" % (len(problems), problems[0]))


# =============================================================================
# Reference demapper on the design's own equalizer output
# =============================================================================


def levels(cons):
    points = tx.constellation(cons) * np.sqrt(tx.CONST_E[cons])
    return np.round(points.real).astype(int), np.round(points.imag).astype(int)


def candidate_mask(u, csi_i, csi_q, cons):
    """Labels inside the reduced 16-candidate set, shape (cells, points).

    tuser.csi is coarser than the weights that pick the dominant axis, and u
    is rebuilt from the equalized cell, so a label counts as a candidate only
    where it stays one for either axis near a weight tie and for a small
    shift of the dominant component.
    """
    level_i, level_q = levels(cons)
    count = len(u)
    if cons in ("QPSK", "16QAM"):
        return np.ones((count, len(level_i)), dtype=bool)
    theta = np.radians(tx.ROTATION[cons])
    top = {"64QAM": 7, "256QAM": 15}[cons]
    tie = np.abs(csi_i - csi_q) <= CSI_TIE
    result = np.ones((count, len(level_i)), dtype=bool)
    for prefer_i in (True, False):
        i_dominant = np.where(tie, prefer_i, csi_i >= csi_q)
        for shift in (-LEVEL_SLACK, 0.0, LEVEL_SLACK):
            dominant = np.where(i_dominant, u.real, u.imag) / np.cos(theta) + shift
            mask = np.zeros((count, len(level_i)), dtype=bool)
            for other in range(-top, top + 1, 2):
                t = dominant + np.where(i_dominant, other, -other) * np.tan(theta)
                if cons == "256QAM":
                    chosen = [np.clip(2 * np.floor(t / 2) + 1, -15, 15)]
                else:
                    low = np.clip(2 * np.floor((t - 1) / 2) + 1, -7, 5)
                    chosen = [low, low + 2]
                for level in chosen:
                    hit_i = np.where(i_dominant[:, None], level_i[None, :] == level[:, None],
                                     level_i[None, :] == other)
                    hit_q = np.where(i_dominant[:, None], level_q[None, :] == other,
                                     level_q[None, :] == level[:, None])
                    mask |= hit_i & hit_q
            result &= mask
    return result


def blocks(low, high, fec_cells):
    step = fec_cells if fec_cells > 0 else high - low
    return [(first, min(first + step, high)) for first in range(low, high, step)]


def frame_blocks(low, high, fec_cells, present):
    """Blocks of the segment cells [low, high) at multiples of fec_cells from
    the segment start that hold a delivered cell."""
    return [(first, last) for first, last in blocks(low, high, fec_cells) if np.any(present[first:last])]


def walk_blocks(low, high, fec_cells, present):
    """Blocks of the segment cells [low, high) that were delivered.

    The walk opens a block at the first delivered cell of every contiguous
    run, so a frame joined in mid-segment has its blocks counted from there,
    and a run cut by a drop ends with a short block.
    """
    found = []
    inside = np.concatenate([[False], present[low:high], [False]]).astype(np.int8)
    edges = np.flatnonzero(np.diff(inside))
    for start, stop in zip(edges[0::2], edges[1::2]):
        found += blocks(low + int(start), low + int(stop), fec_cells)
    return found


class Quality:
    """Sign and magnitude figures of one constellation group."""

    def __init__(self):
        self.cells = 0
        self.model_compared = 0
        self.model_agree = 0
        self.sign_compared = 0
        self.sign_agree = 0
        self.bits_bounded = 0
        self.bits_over = 0
        self.worst = -np.inf
        self.first_over = None
        self.as_sent = 0

    def add_model(self, got, ref, margin):
        sure = np.abs(ref) >= margin
        use = np.any(sure, axis=1)
        agree = np.all(~sure | (np.sign(got) == np.sign(ref)), axis=1)
        self.model_compared += int(np.sum(use))
        self.model_agree += int(np.sum(agree & use))

    def add_reference(self, got, ref, counted, bound, bounded, where):
        agree_bit = np.where(got == 0, np.abs(ref) < ZERO_AGREE, np.sign(got) == np.sign(ref))
        use = np.any(counted, axis=1)
        self.sign_compared += int(np.sum(use))
        self.sign_agree += int(np.sum(np.all(agree_bit | ~counted, axis=1) & use))
        excess = np.abs(got - ref) - bound
        over = bounded & (excess > 0)
        self.bits_bounded += int(np.sum(bounded))
        self.bits_over += int(np.sum(over))
        if np.any(bounded):
            self.worst = max(self.worst, float(np.max(np.where(bounded, excess, -np.inf))))
        if np.any(over) and self.first_over is None:
            cell, bit = np.argwhere(over)[0]
            self.first_over = (where[cell], int(bit), float(got[cell, bit]), float(ref[cell, bit]),
                               float(bound[cell, bit]))


def llr_quality(checker, outdir):
    companion = os.path.join(os.path.dirname(os.path.abspath(outdir)), checker.check["cells_case"])
    if not os.path.exists(os.path.join(companion, "out.hex")):
        raise Miss("equalized-cell run %s has no out.hex" % companion)
    cells_checker = Checker(companion)
    found, _ = delivered(checker, outdir)
    cells_found, _ = delivered(cells_checker, companion)
    margin = checker.check.get("llr_margin", 1.0)

    groups = {}
    csi_differ = 0
    frames_used = []
    labels = None
    if checker.check.get("fade_points"):
        case = checker.case
        labels = tx.transmit(frame_configs(case), seed=case.get("seed", 1), lead=case.get("lead", 4000),
                             tail=case.get("tail", 4000)).frames
    for frame in range(len(checker.frames)):
        if not (frame_complete(checker, found, frame) and frame_complete(checker, cells_found, frame)):
            continue
        frames_used.append(frame)
        llr, _, csi_llr, erased = frame_arrays(checker, found, frame)
        _, y, csi, _ = frame_arrays(cells_checker, cells_found, frame)
        if np.any(erased):
            raise Miss("frame %d: %d erased cells without a stall" % (frame, int(np.sum(erased))))
        model = checker.model["llr%d" % frame]
        cfg = checker.frames[frame]
        sent = labels[frame].labels if labels is not None else None
        starts = [s.start for s in cfg.segments] + [len(y)]
        for index, seg in enumerate(cfg.segments):
            low, high = min(seg.start, len(y)), min(starts[index + 1], len(y))
            if high <= low or seg.cell_form:
                continue
            rotated = seg.rotated and seg.cons != "BPSK" and seg.fec_cells > 0
            name = seg.cons + (" rotated" if rotated else "")
            group = groups.setdefault(name, Quality())
            bits = tx.BITS_PER_CELL[seg.cons]
            got = llr[low:high, :bits]
            group.cells += high - low
            group.add_model(got, model[low:high, :bits], margin)

            # z = P / A from y = P / (A + s2) and CSI = A / s2 of the same cell
            c = csi[low:high]
            z = y[low:high] * (1 + 1 / np.maximum(c, 1 / 16.0))
            scale = np.sqrt(tx.CONST_E[seg.cons])
            if not rotated:
                csi_differ += int(np.sum(csi_llr[low:high] != c))
                ref = np.clip(float_rx.maxlog_llr(z, c, c, seg.cons), -LLR_MAX, LLR_MAX)
                # z cannot be rebuilt from a CSI below one tuser.csi LSB
                known = (c < CSI_SIGN_LIMIT) & (c >= CSI_LSB)
                counted = np.broadcast_to(known[:, None], ref.shape)
                bound = np.abs(ref) / 64 + c[:, None] / 64 + 1 / 8
                inside = (np.abs(z.real) * scale < 128) & (np.abs(z.imag) * scale < 128) & known
                inside &= (np.abs(y[low:high].real) < 7.99) & (np.abs(y[low:high].imag) < 7.99)
                bounded = np.broadcast_to(inside[:, None], ref.shape)
                group.add_reference(got, ref, counted, bound, bounded, np.arange(low, high))
                continue

            for first, last in blocks(low, high, seg.fec_cells):
                part = z[first - low:last - low]
                c_i = c[first - low:last - low]
                c_q = np.roll(c_i, -1)
                x = part.real + 1j * np.roll(part.imag, -1)
                ref = np.clip(float_rx.maxlog_llr(x, c_i, c_q, seg.cons, True), -LLR_MAX, LLR_MAX)
                winners = float_rx.maxlog_winners(x, c_i, c_q, seg.cons, True)
                candidates = candidate_mask(x * scale, c_i, c_q, seg.cons)
                rows = np.arange(len(x))[:, None]
                inside = candidates[rows, winners[:, :, 0]] & candidates[rows, winners[:, :, 1]]
                y_part = y[first:last]
                sane = (np.abs(y_part.real) < 7.99) & (np.abs(np.roll(y_part.imag, -1)) < 7.99)
                block_got = llr[first:last, :bits]
                unsaturated = (np.maximum(c_i, c_q) < CSI_SIGN_LIMIT)[:, None]
                counted = (np.abs(ref) > ROTATED_SIGN_MIN) & unsaturated
                inside &= unsaturated
                bound = np.abs(ref) / 64 + (c_i + c_q)[:, None] / 64 + 1 / 8
                group.add_reference(block_got, ref, counted, bound, inside & sane[:, None],
                                    np.arange(first, last))

                # points with one component in a deep fade, the second figure of
                # the rotated sign bound
                faded = np.minimum(c_i, c_q) < FADE_RATIO * np.maximum(c_i, c_q)
                if np.any(faded):
                    fade = groups.setdefault(name + " faded", Quality())
                    fade.cells += int(np.sum(faded))
                    fade.add_model(block_got[faded], model[first:last, :bits][faded], margin)
                    fade.add_reference(block_got[faded], ref[faded], counted[faded], bound[faded],
                                       (inside & sane[:, None])[faded], np.arange(first, last)[faded])
                    if sent is not None:
                        bits_sent = 1 - 2 * tx.labels_to_bits(sent[first:last][faded], seg.cons).astype(int)
                        fade.as_sent += int(np.sum(np.all(np.sign(block_got[faded]) == bits_sent, axis=1)))

    if not frames_used:
        raise Miss("no frame delivered whole in both runs")
    checker.report.append("frames %s delivered whole in both runs; tuser.csi of unrotated cells differs "
                          "between the runs on %d cells" % (frames_used, csi_differ))
    need = checker.check.get("demapper_agree", 0.999)
    receiver_need = checker.check.get("receiver_agree", 0.0)
    misses = []
    names = []
    for cons in ("BPSK", "QPSK", "16QAM", "64QAM", "256QAM"):
        names += [cons, cons + " rotated", cons + " rotated faded"]
    for name in names:
        group = groups.get(name)
        if group is None:
            continue
        model_rate = group.model_agree / max(group.model_compared, 1)
        sign_rate = group.sign_agree / max(group.sign_compared, 1)
        checker.report.append(
            "%-14s %6d cells: signs %.5f of %d against the float receiver, %.5f of %d against max-log "
            "on its own cells; magnitude over the bound on %d of %d bits (largest excess %+.2f nat)"
            % (name, group.cells, model_rate, group.model_compared, sign_rate, group.sign_compared,
               group.bits_over, group.bits_bounded, group.worst))
        if name.endswith("faded") and labels is not None:
            checker.report.append("%-14s every bit as sent on %.4f of the faded points" % ("", group.as_sent / group.cells))
        if sign_rate < need:
            misses.append("%s sign agreement %.5f below %.5f" % (name, sign_rate, need))
        if model_rate < receiver_need:
            misses.append("%s sign agreement with the float receiver %.5f below %.5f"
                          % (name, model_rate, receiver_need))
        if group.bits_over:
            at, bit, got, ref, bound = group.first_over
            misses.append("%s magnitude: first at frame cell %d bit %d, L %.3f against %.3f nat, bound %.3f"
                          % (name, at, bit, got, ref, bound))
    if csi_differ:
        misses.append("the two runs give different CSI, so the reference is not the same input")
    for name in checker.check.get("fade_groups", []):
        group = groups.get(name + " rotated faded")
        count = group.sign_compared if group else 0
        if count < checker.check["fade_points"]:
            misses.append("%s rotated: %d compared points with one component below %.0f%% of the other's CSI, "
                          "target %d or more" % (name, count, 100 * FADE_RATIO, checker.check["fade_points"]))
    if misses:
        raise Miss("; ".join(misses))


# =============================================================================
# Latency
# =============================================================================


def symbol_ends(checker):
    """Last elementary sample of every transmitted symbol by (frame, symbol)."""
    case = checker.case
    out = tx.transmit(frame_configs(case), seed=case.get("seed", 1), lead=case.get("lead", 4000),
                      tail=case.get("tail", 4000))
    return {(s.frame_idx, s.sym_idx): (s.useful + s.n, s.n + s.g) for s in out.symbols()}


def latency(checker, outdir, cfg):
    path = os.path.join(outdir, "symbols.txt")
    if not os.path.exists(path):
        raise Miss("missing symbols.txt")
    found, shift = delivered(checker, outdir)
    ends = symbol_ends(checker)
    ratio = checker.case.get("downconverter", {}).get("ratio", 1.4)
    spacing = int(cfg["spacing"])
    dy = checker.frames[0].dy
    budget = checker.check.get("latency_symbols", dy + 2)
    rows = []
    with open(path) as handle:
        for line in handle:
            rows.append([int(v) for v in line.split()])

    # Strobes are exactly spacing clocks apart, so a symbol end seen while the
    # input still runs gives the clock of the first sample.
    total = max(r[1] for r in rows) if rows else 0
    running = [r for r in rows if r[1] < total]
    if not running:
        raise Miss("no symbol left while the input ran, so the sample clock is unknown")
    first_clock = running[0][0] - (running[0][1] - 1) * spacing
    worst = None
    values = []
    for cycle, _, frame, sym in rows:
        key = (checker.tx_frame(frame + shift), sym)
        if key not in ends:
            continue
        end, period = ends[key]
        last_sample = int(np.ceil(end * ratio)) + FARROW_LEAD
        clocks = cycle - (first_clock + last_sample * spacing)
        symbols = clocks / (period * ratio * spacing)
        values.append(symbols)
        if worst is None or symbols > worst[0]:
            worst = (symbols, clocks, key)
    if not values:
        raise Miss("no delivered symbol in symbols.txt")
    checker.report.append("latency from the last input sample of a symbol to its tlast over %d symbols: "
                          "median %.2f, worst %.2f symbol periods (%d clocks, frame %d symbol %d), "
                          "budget Dy + 2 = %d: %s"
                          % ((len(values), float(np.median(values))) + (worst[0], worst[1]) + worst[2]
                             + (budget, "ok" if worst[0] <= budget else "MISS")))
    if worst[0] > budget:
        raise Miss("latency %.2f symbol periods exceeds %d" % (worst[0], budget))


# =============================================================================
# Sink stall
# =============================================================================


class OwnCells:
    """Signs and CSI of the accepted cells against the equalized-cell run."""

    def __init__(self):
        self.compared = 0
        self.agree = 0
        self.cells = 0
        self.csi_differ = 0
        self.csi_worst = 0.0
        self.misses = []
        self.problems = []

    def add(self, frame, cfg, llr, csi_llr, present, erased, cells_checker, cells_found):
        _, y, csi, _ = frame_arrays(cells_checker, cells_found, frame)
        missing = present & np.isnan(y)
        if np.any(missing):
            self.problems.append("frame %d: %d accepted cells missing from the equalized-cell run"
                                 % (frame, int(np.sum(missing))))
            present = present & ~missing
        starts = [s.start for s in cfg.segments] + [len(y)]
        for index, seg in enumerate(cfg.segments):
            low, high = min(seg.start, len(y)), min(starts[index + 1], len(y))
            if high <= low or seg.cell_form:
                continue
            rotated = seg.rotated and seg.cons != "BPSK" and seg.fec_cells > 0
            bits = tx.BITS_PER_CELL[seg.cons]
            spans = frame_blocks(low, high, seg.fec_cells, present) if rotated else walk_blocks(low, high, 0, present)
            for first, last in spans:
                c = csi[first:last]
                z = y[first:last] * (1 + 1 / np.maximum(c, 1 / 16.0))
                if rotated:
                    c_q = np.roll(c, -1)
                    x = z.real + 1j * np.roll(z.imag, -1)
                    ref = float_rx.maxlog_llr(x, c, c_q, seg.cons, True)
                    want_csi = np.minimum(c, c_q)
                    counted = np.abs(ref) > ROTATED_SIGN_MIN
                else:
                    c_q = c
                    ref = float_rx.maxlog_llr(z, c, c, seg.cons)
                    want_csi = c
                    counted = np.broadcast_to((c >= CSI_LSB)[:, None], ref.shape)
                ref = np.clip(ref, -LLR_MAX, LLR_MAX)
                counted = counted & (np.maximum(c, c_q) < CSI_SIGN_LIMIT)[:, None]
                keep = ~erased[first:last] & present[first:last]
                got = llr[first:last, :bits][keep]
                ref, counted = ref[keep], counted[keep]
                self.cells += int(np.sum(keep))
                deviation = np.abs(csi_llr[first:last][keep] - want_csi[keep]) / np.maximum(want_csi[keep], 1)
                self.csi_worst = max(self.csi_worst, float(np.max(deviation, initial=0.0)))
                self.csi_differ += int(np.sum(deviation > 0))
                agree_bit = np.where(got == 0, np.abs(ref) < ZERO_AGREE, np.sign(got) == np.sign(ref))
                use = np.any(counted, axis=1)
                self.compared += int(np.sum(use))
                good = np.all(agree_bit | ~counted, axis=1)
                self.agree += int(np.sum(use & good))
                self.misses += [(frame, first + int(at)) for at in np.flatnonzero(keep)[np.flatnonzero(use & ~good)]]


def sink_stall(checker, outdir):
    found, _ = delivered(checker, outdir)
    stall_frame = checker.case["host"]["sink_stall"]["frame"]
    cells_checker = cells_found = None
    own = OwnCells()
    if "cells_case" in checker.check:
        companion = os.path.join(os.path.dirname(os.path.abspath(outdir)), checker.check["cells_case"])
        if not os.path.exists(os.path.join(companion, "out.hex")):
            raise Miss("equalized-cell run %s has no out.hex" % companion)
        cells_checker = Checker(companion)
        cells_found, _ = delivered(cells_checker, companion)
    # frames after the stalled one that an overflow may also cut or drop
    spill = checker.check.get("stall_spill_frames", [])
    margin = checker.check.get("llr_margin", 1.0)
    first_frame = min(f for f, _ in found)
    compared = agree = 0
    cut = joined = 0
    truncated = []
    for frame in range(first_frame, len(checker.frames)):
        rows = checker.table[checker.table[:, 0] == frame]
        present = [int(r[2]) for r in rows if (frame, int(r[2])) in found]
        indices = [int(r[2]) for r in rows]
        if not present and frame in spill:
            continue
        if not present:
            raise Miss("frame %d: no symbol delivered" % frame)
        start = indices.index(present[0])
        if present != indices[start:start + len(present)]:
            raise Miss("frame %d: delivered symbols %s are not a run" % (frame, present[:8]))
        if frame != first_frame and start:
            raise Miss("frame %d: starts at symbol %d" % (frame, present[0]))
        if len(present) < len(indices) - start:
            truncated.append(frame)
            if frame != stall_frame and frame not in spill:
                raise Miss("frame %d: symbols %d onward missing outside the stall"
                           % (frame, indices[start + len(present)]))

        llr, _, csi_llr, erased = frame_arrays(checker, found, frame)
        cfg = checker.frames[frame]
        last_cell = max(int(r[3] + r[4]) for r in rows if (frame, int(r[2])) in found) - 1
        present = ~np.isnan(llr[:, 0])
        for at in np.flatnonzero(erased):
            seg = tx.segment_of(cfg, at)
            if frame in truncated and at == last_cell and seg.rotated:
                cut += 1
            elif rotated_cell(cfg, at) and not present[block_partner(cfg, at, len(erased))]:
                joined += 1
            else:
                raise Miss("frame %d: erased cell at frame cell %d" % (frame, at))
        model = checker.model["llr%d" % frame]
        delivered_cells = present & ~erased
        for seg_index, seg in enumerate(cfg.segments):
            bits = tx.BITS_PER_CELL[seg.cons]
            mask = delivered_cells & (segment_index(cfg, len(llr)) == seg_index)
            if not np.any(mask):
                continue
            got, ref = llr[mask, :bits], model[mask, :bits]
            sure = np.abs(ref) >= margin
            use = np.any(sure, axis=1)
            compared += int(np.sum(use))
            agree += int(np.sum(use & np.all(~sure | (np.sign(got) == np.sign(ref)), axis=1)))
        if cells_found is not None:
            own.add(frame, cfg, llr, csi_llr, present, erased, cells_checker, cells_found)

        if frame in truncated:
            expect_cut = False
            seg = tx.segment_of(cfg, last_cell)
            if rotated_cell(cfg, last_cell):
                # blocks count from the segment start in frame cell indices
                expect_cut = block_partner(cfg, last_cell, len(erased)) == last_cell + 1
            if expect_cut != bool(erased[last_cell]):
                raise Miss("frame %d: last delivered cell %d erased %d, expected %d"
                           % (frame, last_cell, erased[last_cell], expect_cut))
    if stall_frame not in truncated:
        raise Miss("frame %d: no symbol dropped by the stall" % stall_frame)
    rate = agree / max(compared, 1)
    need = checker.check.get("llr_agree", 0.999)
    checker.report.append("stall drops frame %d from a symbol boundary, frames %d to %d otherwise whole, "
                          "%d cut rotated cells flagged erased, %d last cells of joined blocks erased; LLR "
                          "signs of the accepted cells agree on %.5f of %d cells with the float receiver"
                          % (stall_frame, first_frame, len(checker.frames) - 1, cut, joined, rate, compared))
    if cells_found is None:
        if rate < need:
            raise Miss("LLR sign agreement %.5f of the accepted cells" % rate)
        return

    # The float receiver has its own channel estimate, so with an
    # equalized-cell run its figure is gated only by receiver_agree. The
    # channel estimate of the symbols just before the drop, and of the
    # frames after it, need not match the run without the stall, so CSI is
    # reported rather than compared.
    own_rate = own.agree / max(own.compared, 1)
    checker.report.append("accepted cells against max-log on the equalized-cell run: signs agree on %.5f of "
                          "%d cells, target %.5f or more; tuser.csi differs on %d of %d cells, by at most "
                          "%.1f%%" % (own_rate, own.compared, need, own.csi_differ, own.cells,
                                      100 * own.csi_worst))
    if own.misses:
        checker.report.append("first sign differences at frame cells %s"
                              % ", ".join("%d:%d" % miss for miss in own.misses[:4]))
    if own.problems:
        raise Miss("; ".join(own.problems[:3]))
    if not own.compared or own_rate < need:
        raise Miss("LLR sign agreement %.5f of the accepted cells against their own equalized cells" % own_rate)
    if rate < checker.check.get("receiver_agree", 0.0):
        raise Miss("LLR sign agreement %.5f of the accepted cells with the float receiver" % rate)


# =============================================================================
# Entry
# =============================================================================


def run(checker, cfg, failure):
    """Checks named by check.flow; False when the case names none.

    The caller's Miss class is passed in because the checker runs as
    __main__, so its Miss differs from the one imported here.
    """
    flow = checker.check.get("flow")
    if flow is None:
        return False
    from . import check_track
    problems = []
    # Signs against the float receiver are printed and gated only by
    # receiver_agree, because its channel estimate is not the design's.
    if flow in ("llr_quality", "throughput"):
        checker.check["llr_agree"] = checker.check.get("receiver_agree", 0.0)
    steps = {"llr_quality": [checker.run, lambda: llr_quality(checker, checker.outdir)],
             "throughput": [checker.run, lambda: latency(checker, checker.outdir, cfg)],
             "sink_stall": [lambda: sink_stall(checker, checker.outdir)],
             "loss": [lambda: check_track.loss_flow(checker)],
             "track_status": [checker.run, lambda: check_track.status_flow(checker)]}
    if flow not in steps:
        raise failure("check.flow %s unknown" % flow)
    for step in steps[flow]:
        try:
            step()
        except (Miss, failure) as miss:
            problems.append(str(miss))
    if problems:
        raise failure("; ".join(problems))
    return True
