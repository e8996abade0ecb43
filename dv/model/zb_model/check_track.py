# =============================================================================
# check_track.py : loss of signal and tracking status checks
# =============================================================================

import os

import numpy as np

from . import SLOT_CODE, window
from .cases import decided_cells, read_header
from .check import Miss
from .check_window import read_log, unwrap

METRIC_SLACK = 0.06      # Q0.16 metric as a fraction, noise and CORDIC rounding
FRAC_LIMIT = 0.03        # carriers of residual offset while the loops run
TIMING_SLACK = 1.0       # samples, tick to transmitter mapping
GRID_TICKS = 4           # ticks before a read that give the grid offset
SYMBOL_SLOTS = (SLOT_CODE["P2"], SLOT_CODE["DATA"], SLOT_CODE["FC"])

# =============================================================================
# Loss of signal
# =============================================================================
LOSS_WINDOWS = 8


def loss_complete(checker):
    """Completeness rule for a stream cut by a loss, in place of check_complete.

    Frames before the cut run whole after the first one, which starts late.
    The cut frame runs from symbol 0 without a gap and ends between the
    first symbol without signal and the last one that may leave before the
    loss takes effect. The frame after it is acquired again and runs to its
    end, and every later frame runs whole. With late_frames the acquisition
    may take that many frames after the cut, all but the last of which may
    deliver nothing.
    """
    loss = checker.check["loss"]
    cut = loss["frame"]
    late = range(cut + 1, cut + 1 + loss.get("late_frames", 1))
    # the loss test sums LOSS_WINDOWS windows, so the last window with signal
    # leaves it LOSS_WINDOWS - 1 windows after the signal is gone
    last_delivered = loss.get("last_delivered",
                              loss["first_noise"] + LOSS_WINDOWS - 1 + loss_setting(checker.case)[0] + 1)

    def complete(seen, frame_shift):
        table = checker.table
        first = min(f for f, _ in seen)
        last = checker.check.get("complete_to_frame", len(checker.frames) - 1)
        if first >= cut:
            raise Miss("first delivered frame %d is not before the cut frame %d" % (first, cut))
        for frame in range(first, last + 1):
            rows = [int(r[2]) for r in table[table[:, 0] == frame]]
            got = sorted(s for f, s in seen if f == frame)
            if frame == cut:
                if not got or got != list(range(len(got))):
                    raise Miss("cut frame %d: delivered symbols %s do not run from symbol 0" % (frame, got[:8]))
                if not loss["first_noise"] <= got[-1] + 1 <= last_delivered + 1:
                    raise Miss("cut frame %d ends after symbol %d, expected between symbols %d and %d"
                               % (frame, got[-1], loss["first_noise"] - 1, last_delivered))
                checker.report.append("cut frame %d: symbols 0 to %d delivered, signal gone from symbol %d, "
                                      "target last symbol %d to %d: ok"
                                      % (frame, got[-1], loss["first_noise"], loss["first_noise"] - 1,
                                         last_delivered))
                continue
            if not got and frame in late[:-1]:
                continue
            if frame == first or frame in late:
                if not got or got != rows[rows.index(got[0]):]:
                    raise Miss("frame %d: delivered symbols %s do not run to the end of the frame"
                               % (frame, got[:8]))
                continue
            missing = [s for s in rows if s not in got]
            if missing:
                raise Miss("frame %d: symbols %s not delivered" % (frame, missing[:8]))
        return first, last

    return complete


def loss_setting(case):
    """LOSS_CFG symbols and threshold, as written by the host or at reset."""
    loss = case.get("host", {}).get("loss_cfg")
    if loss is not None:
        return loss["syms"], loss["thresh"]
    regs = read_header()
    word = regs["ZB_LOSS_CFG_RESET"]
    return ((word & regs["ZB_LOSS_CFG_SYMS_MASK"]) >> regs["ZB_LOSS_CFG_SYMS_SHIFT"],
            (word & regs["ZB_LOSS_CFG_THRESH_MASK"]) >> regs["ZB_LOSS_CFG_THRESH_SHIFT"])


def window_still(checker):
    """No window of the cut frame moves after its last symbol with signal.

    Every window command of the cut frame from that symbol on, delivered or
    not, must keep the lead of that symbol's window, up to the loss report
    that ends the frame.
    """
    from .check import group_symbols, read_beats
    from . import check_window
    loss = checker.check["loss"]
    symbols = group_symbols(read_beats(os.path.join(checker.outdir, "out.hex")), checker.open_end)
    shift = checker.align_frames(symbols)
    signal = loss.get("last_signal", {"frame": loss["frame"], "symbol": loss["first_noise"] - 1})
    tag = signal["frame"] - shift
    last = signal["symbol"]
    try:
        leads = check_window.all_leads(checker.outdir)
    except check_window.Miss as miss:
        raise Miss(str(miss))
    leads = [w for w in leads if (w["frame"], w["sym"]) >= (tag, last) and w["frame"] <= loss["frame"] - shift]
    if not leads or (leads[0]["frame"], leads[0]["sym"]) != (tag, last):
        raise Miss("no window command of frame %d symbol %d, the last with signal" % (signal["frame"], last))
    moved = [w for w in leads if w["lead"] != leads[0]["lead"]]
    verdict = "ok" if not moved else "MISS"
    checker.report.append("windows from frame %d symbol %d, the last with signal, to frame %d symbol %d: lead %d "
                          "samples, %d windows at another lead, target none: %s"
                          % (signal["frame"], last, leads[-1]["frame"] + shift, leads[-1]["sym"], leads[0]["lead"],
                             len(moved), verdict))
    if moved:
        raise Miss("window of frame %d symbol %d moved by %+d samples after the signal was gone"
                   % (moved[0]["frame"] + shift, moved[0]["sym"], leads[0]["lead"] - moved[0]["lead"]))


def loss_flow(checker):
    """Order, carriers and MER of the case with a loss cut in its stream, no
    window move on the noise, and the logged guard metrics on the right side
    of LOSS_CFG.THRESH."""
    checker.check_complete = loss_complete(checker)
    problems = []
    for step in (checker.run, lambda: window_still(checker)):
        try:
            step()
        except Miss as miss:
            problems.append(str(miss))
    if problems:
        raise Miss("; ".join(problems))

    kinds = checker.check["loss"].get("metric_reads", [])
    if not kinds:
        return
    regs = read_header()
    threshold = loss_setting(checker.case)[1]
    # THRESH is in noise standard deviations over a sum of LOSS_WINDOWS
    # windows of G / s terms each. Noise does not add up over the windows and
    # a prefix does, so a weak window must lie below it with the terms of one
    # window and a strong one above it with the terms of the full sum.
    frame = checker.case.get("frame", {})
    g = window.guard_len(frame.get("size", "1K"), window.GUARD_NAMES.index(frame.get("guard", "1/4")))
    depth = 2048 if checker.case.get("build") == "small" else 4096
    one = g // next(s for s in window.STRIDES if 4 * g <= s * depth)
    metrics = [(value & 0xFFFF, sample) for addr, value, sample in read_values(checker.outdir)
               if addr == regs["ZB_REG_WIN_METRIC"]]
    if len(metrics) != len(kinds):
        raise Miss("%d WIN_METRIC reads logged, expected %d" % (len(metrics), len(kinds)))
    for kind, (metric, sample) in zip(kinds, metrics):
        terms = one if kind == "weak" else LOSS_WINDOWS * one
        weak = metric * metric * terms < (threshold * threshold) << 8
        verdict = "ok" if weak == (kind == "weak") else "MISS"
        checker.report.append("guard metric 0x%04x at input sample %d, LOSS_CFG.THRESH 0x%04x, target %s: %s"
                              % (metric, sample, threshold, kind, verdict))
        if verdict != "ok":
            raise Miss("guard metric 0x%04x at input sample %d is not %s against 0x%04x"
                       % (metric, sample, kind, threshold))


# =============================================================================
# Tracking status registers
# =============================================================================


def read_values(case_dir):
    """Reads logged by the host: (address, value, input sample) in order."""
    path = os.path.join(case_dir, "reads.txt")
    if not os.path.exists(path):
        raise Miss("no reads.txt from the host")
    reads = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != 3:
                raise Miss("%s:%d: unparsed line" % (path, number))
            reads.append((int(parts[0], 16), int(parts[1], 16), int(parts[2])))
    return reads


def signed(value, bits=16):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def grid_offsets(checker, case_dir):
    """Per tick of a symbol slot: input sample of the tick and the offset f of
    the transmitted prefix (delay 0) against the boundary, in samples."""
    case = checker.case
    dc = case.get("downconverter", {})
    spacing = int(case.get("tb", {}).get("spacing", 5))
    rate = dc.get("ratio", 1.4) * (1 + dc.get("ppm", 0.0) * 1e-6)
    ticks, _ = read_log(os.path.join(case_dir, "windows.txt"))
    if len(ticks) < 3:
        raise Miss("too few slot ticks in windows.txt")
    index = unwrap([t["start"] for t in ticks])
    position = [window.input_sample(t["cycle"], t["strobes"], t["strobe_cycle"], spacing) for t in ticks]
    position = window.late_ticks(index, position, dc.get("ratio", 1.4))
    starts = checker.model["useful"] - checker.model["guard_len"]
    out = []
    for order, tick in enumerate(ticks):
        if tick["slot"] not in SYMBOL_SLOTS:
            continue
        when = position[order] / rate
        row = int(np.argmin(np.abs(starts - when)))
        out.append((position[order], float(starts[row] - when), row))
    return out


def expected_metric(offset, guard, paths, snr_db):
    """Guard metric of each moving sum j = 0..8 from the path delays and gains.

    Sum j covers the offsets j G/8 - G/2 to j G/8 + G/2 against the
    boundary, and path p correlates over its own prefix, offset + tau_p to
    offset + tau_p + G.
    """
    power = np.array([abs(g) ** 2 for _, g in paths])
    delays = np.array([d for d, _ in paths])
    noise = 0.0 if snr_db is None else 10 ** (-snr_db / 10)
    values = []
    for j in range(9):
        low = j * guard / 8 - guard / 2
        overlap = np.clip(np.minimum(low + guard, offset + delays + guard) - np.maximum(low, offset + delays),
                          0, None)
        values.append(float(np.sum(power * overlap) / (guard * (np.sum(power) + noise))))
    return values


def status_flow(checker):
    """WIN_TIMING, WIN_METRIC and WIN_PATHS against the channel model, after
    the cell checks of the run, so that a run whose cells fail still reports
    its registers."""
    case = checker.case
    case_dir = checker.outdir
    regs = read_header()
    frame = case.get("frame", {})
    n = 1 << window.FFT_LOG2[frame.get("size", "1K")]
    guard = int(checker.model["guard_len"][0])
    ch = case.get("channel", {})
    from .cases import gain_of
    paths = [(float(d), gain_of(g)) for d, g in ch.get("paths", [[0, 1]])]
    tau_min = min(d for d, _ in paths)
    tau_max = max(d for d, _ in paths)
    tolerance = window.path_tolerance(frame.get("size", "1K"), frame.get("guard", "1/4"), frame.get("dx", 3))

    ticks = grid_offsets(checker, case_dir)
    reads = read_values(case_dir)
    values = {}
    for addr, value, sample in reads:
        values.setdefault(sample, {})[addr] = value
    if not values:
        raise Miss("no tracking status read logged")

    problems = []
    for sample in sorted(values):
        got = values[sample]
        before = [t for t in ticks if t[0] < sample][-GRID_TICKS:]
        if len(before) < GRID_TICKS:
            problems.append("read at input sample %d comes before %d symbol ticks" % (sample, GRID_TICKS))
            continue
        offset = float(np.median([t[1] for t in before]))
        lines = []

        if regs["ZB_REG_WIN_TIMING"] in got:
            word = got[regs["ZB_REG_WIN_TIMING"]]
            fine = signed(word)
            frac = signed(word >> 16) / 65536.0
            low = max(-(guard >> 1), offset + tau_min - guard / 8 - TIMING_SLACK)
            high = min(guard >> 1, offset + tau_max + guard / 8 + TIMING_SLACK)
            low, high = min(low, high), max(low, high)
            fine_ok = low <= fine <= high
            frac_ok = abs(frac) <= FRAC_LIMIT
            lines.append("fine timing %d, expected %.1f to %.1f: %s" % (fine, low, high,
                                                                      "ok" if fine_ok else "MISS"))
            lines.append("carrier phase %+.4f carrier, target within %.2f: %s"
                         % (frac, FRAC_LIMIT, "ok" if frac_ok else "MISS"))
            if not fine_ok or not frac_ok:
                problems.append("WIN_TIMING %08x at input sample %d: fine %d against %.1f to %.1f, "
                                "carrier phase %+.4f" % (word, sample, fine, low, high, frac))

        if regs["ZB_REG_WIN_METRIC"] in got:
            metric = (got[regs["ZB_REG_WIN_METRIC"]] & 0xFFFF) / 65536.0
            model = max(expected_metric(offset, guard, paths, ch.get("snr_db")))
            metric_ok = abs(metric - model) <= METRIC_SLACK
            lines.append("guard metric %.3f, model %.3f, target within %.2f: %s"
                         % (metric, model, METRIC_SLACK, "ok" if metric_ok else "MISS"))
            if not metric_ok:
                problems.append("WIN_METRIC %.3f at input sample %d against %.3f from the channel"
                                % (metric, sample, model))

        if regs["ZB_REG_WIN_PATHS"] in got:
            word = got[regs["ZB_REG_WIN_PATHS"]]
            first, last = signed(word), signed(word >> 16)
            want_first, want_last = offset + tau_min, offset + tau_max
            paths_ok = abs(first - want_first) <= tolerance and abs(last - want_last) <= tolerance
            lines.append("paths %d and %d, channel %.1f and %.1f, target within %.1f: %s"
                         % (first, last, want_first, want_last, tolerance, "ok" if paths_ok else "MISS"))
            if not paths_ok:
                problems.append("WIN_PATHS %d and %d at input sample %d against %.1f and %.1f from the "
                                "channel (tolerance %.1f)" % (first, last, sample, want_first, want_last,
                                                              tolerance))

        checker.report.append("status at input sample %d, prefix %.1f samples from the grid: %s"
                              % (sample, offset, "; ".join(lines)))
    if problems:
        raise Miss("; ".join(problems))


# =============================================================================
# Status published around a P1 and the MER registers
# =============================================================================


def status_change(checker):
    """Logged status reads that must differ, so that a window was published
    between them.

    Each pair names two groups of reads (a group ends where a register is
    read again) and the registers compared. Any difference in a
    named register counts, because a published window changes the metric
    and the phase with the noise of its own symbol.
    """
    regs = read_header()
    groups = []
    for addr, value, sample in read_values(checker.outdir):
        if not groups or addr in groups[-1][1]:
            groups.append((sample, {}))
        groups[-1][1][addr] = value
    order = [sample for sample, _ in groups]
    misses = []
    for pair in checker.check["status_change"]:
        first, second = pair["reads"]
        if max(first, second) >= len(groups):
            raise Miss("%d groups of status reads logged, %s named" % (len(groups), pair["reads"]))
        names = pair.get("regs", ["WIN_TIMING", "WIN_METRIC"])
        before = [groups[first][1].get(regs["ZB_REG_" + name]) for name in names]
        after = [groups[second][1].get(regs["ZB_REG_" + name]) for name in names]
        if None in before or None in after:
            raise Miss("status reads %d and %d do not both hold %s" % (first, second, " ".join(names)))
        changed = before != after
        checker.report.append("%s: %s %s at input sample %d, %s at input sample %d, target a new window "
                              "between them: %s"
                              % (pair.get("name", "status"), " ".join(names),
                                 " ".join("%08x" % v for v in before), order[first],
                                 " ".join("%08x" % v for v in after), order[second],
                                 "ok" if changed else "MISS"))
        if not changed:
            misses.append("%s: %s unchanged from input sample %d to %d, so no window was published between them"
                          % (pair.get("name", "status"), " ".join(names), order[first], order[second]))
    if misses:
        raise Miss("; ".join(misses))


def mer_register(checker):
    """MER_LAST read after the run against the float model's MER of the
    symbols of the last frame."""
    from .float_rx import mer_db
    regs = read_header()
    values = [value for addr, value, _ in read_values(checker.outdir) if addr == regs["ZB_REG_MER_LAST"]]
    if not values:
        raise Miss("no MER_LAST read logged")
    got = (values[-1] & 0xFFFF) / 256.0
    frame = len(checker.frames) - 1
    rows = checker.table[checker.table[:, 0] == frame]
    sent = checker.model["tx%d" % frame]
    model = checker.model["eq%d" % frame]
    figures = [mer_db(model[r[3]:r[3] + r[4]], sent[r[3]:r[3] + r[4]]) for r in rows]
    want = float(np.median(figures))
    margin = checker.check["mer_register"].get("margin", 1.5)
    verdict = "ok" if abs(got - want) <= margin else "MISS"
    checker.report.append("MER_LAST %.2f dB after the run, float model %.2f dB (median over frame %d), target "
                          "within %.2f dB: %s" % (got, want, frame, margin, verdict))
    if verdict != "ok":
        raise Miss("MER_LAST %.2f dB is %.2f dB from the float model (%.2f dB)" % (got, got - want, want))


def mer_history(checker):
    """Logged MER history entries against the float model on the decided
    cells of the symbol each entry names. A symbol without a decided cell
    must read 0."""
    from .check_flow import delivered
    from .float_rx import mer_db
    regs = read_header()
    depth = regs["ZB_MER_HIST_DEPTH"]
    history = range(regs["ZB_REG_MER_HIST0"], regs["ZB_REG_MER_HIST0"] + 4 * depth, 4)
    words = [(value, sample) for addr, value, sample in read_values(checker.outdir) if addr in history]
    if not words:
        raise Miss("no MER history read logged")
    found, shift = delivered(checker, checker.outdir)
    margin = checker.check["mer_history"].get("margin", 1.0)
    rows = []
    misses = []
    for word, sample in words:
        got = (word & regs["ZB_MER_VALUE_MASK"]) / 256.0
        sym = (word & regs["ZB_MER_SYM_MASK"]) >> regs["ZB_MER_SYM_SHIFT"]
        low_bits = (word & regs["ZB_MER_FRAME_MASK"]) >> regs["ZB_MER_FRAME_SHIFT"]
        frames = [f for f in range(len(checker.frames)) if (f - shift) & 15 == low_bits and (f, sym) in found]
        if len(frames) != 1:
            misses.append("MER entry %08x at input sample %d names a symbol that was not delivered" % (word, sample))
            continue
        frame = frames[0]
        row = checker.expected_symbol(frame, sym)[0]
        base, count = int(row[3]), int(row[4])
        mask = decided_cells(checker.frames[frame], base, base + count)
        if not np.any(mask):
            want = 0.0
            ok = got == 0
        else:
            sent = checker.model["tx%d" % frame][base:base + count][mask]
            want = mer_db(checker.model["eq%d" % frame][base:base + count][mask], sent)
            ok = abs(got - want) <= margin
        rows.append((abs(got - want), got, want, int(np.sum(mask)), frame, sym))
        if not ok:
            misses.append("MER entry of frame %d symbol %d reads %.2f dB against %.2f dB over its %d decided cells"
                          % (frame, sym, got, want, int(np.sum(mask))))
    if rows:
        worst = max(rows)
        empty = sum(1 for r in rows if not r[3])
        checker.report.append("MER history: %d entries, %d of symbols without a decided cell, worst frame %d "
                              "symbol %d at %.2f dB against %.2f dB from the float model over %d decided cells, "
                              "target within %.2f dB and 0 without a decided cell: %s"
                              % (len(rows), empty, worst[4], worst[5], worst[1], worst[2], worst[3], margin,
                                 "ok" if not misses else "MISS"))
    if misses:
        raise Miss("%d MER history entries wrong, first %s" % (len(misses), misses[0]))


def p1_frac(checker):
    """Logged P1_LAST1 reads: a passed result with FRAC within the bound.
    With passed_only false a result that failed its decode counts too."""
    regs = read_header()
    limit = checker.check["p1_frac"]["limit"]
    passed_only = checker.check["p1_frac"].get("passed_only", True)
    words = [(value, sample) for addr, value, sample in read_values(checker.outdir)
             if addr == regs["ZB_REG_P1_LAST1"]]
    if not words:
        raise Miss("no P1_LAST1 read logged")
    misses = []
    for word, sample in words:
        frac = signed(word & regs["ZB_P1_LAST1_FRAC_MASK"])
        ok = bool(word & regs["ZB_P1_LAST1_OK"])
        passed = bool(word & regs["ZB_P1_LAST1_VALID"]) and (ok or not passed_only)
        verdict = "ok" if passed and abs(frac) <= limit else "MISS"
        checker.report.append("P1_LAST1 %08x at input sample %d: FRAC %+d LSB, OK %d, target %s P1 "
                              "within %d LSB: %s" % (word, sample, frac, int(ok),
                                                     "a passed" if passed_only else "any", limit, verdict))
        if not passed:
            misses.append("P1_LAST1 at input sample %d holds no passed P1 (FRAC %+d LSB)" % (sample, frac))
        elif verdict != "ok":
            misses.append("P1_LAST1 at input sample %d reads |FRAC| %d LSB, outside %d LSB (FRAC %+d)"
                          % (sample, abs(frac), limit, frac))
    if misses:
        raise Miss("; ".join(misses))


# =============================================================================
# Resampler ratio
# =============================================================================


def ratio_pull(checker):
    """Resampler ratio over a span of transmitted symbols against the
    sampling offset of the channel.

    The slot ticks give the TD index of every boundary and the input sample
    behind it, so a straight-line fit of input samples against TD index over
    the ticks of the span is the mean ratio that the resampler used there.
    The span names transmitted frames and symbols, from and to inclusive.
    """
    spec = checker.check["ratio_pull"]
    case = checker.case
    dc = case.get("downconverter", {})
    host_ratio = dc.get("ratio", 1.4)
    spacing = int(case.get("tb", {}).get("spacing", 5))
    ticks, _ = read_log(os.path.join(checker.outdir, "windows.txt"))
    if len(ticks) < 3:
        raise Miss("too few slot ticks in windows.txt")
    index = unwrap([t["start"] for t in ticks])
    position = [window.input_sample(t["cycle"], t["strobes"], t["strobe_cycle"], spacing) for t in ticks]
    position = window.late_ticks(index, position, host_ratio)
    rate = host_ratio * (1 + dc.get("ppm", 0.0) * 1e-6)
    starts = checker.model["useful"] - checker.model["guard_len"]
    low = (spec["from"]["frame"], spec["from"].get("symbol", 0))
    high = (spec["to"]["frame"], spec["to"].get("symbol", 1 << 30))
    chosen = []
    for order, tick in enumerate(ticks):
        if tick["slot"] not in SYMBOL_SLOTS:
            continue
        row = int(np.argmin(np.abs(starts - position[order] / rate)))
        key = (int(checker.table[row, 0]), int(checker.table[row, 2]))
        if low <= key <= high:
            chosen.append(order)
    if len(chosen) < 4:
        raise Miss("%d slot ticks from frame %d symbol %d to frame %d symbol %d, too few to measure the ratio"
                   % ((len(chosen),) + low + (spec["to"]["frame"], spec["to"].get("symbol", 0))))
    span = np.array([index[o] for o in chosen], dtype=float)
    inputs = np.array([position[o] for o in chosen], dtype=float)
    slope = float(np.polyfit(span - span[0], inputs - inputs[0], 1)[0])
    got = (slope / host_ratio - 1) * 1e6
    want = spec.get("ppm", dc.get("ppm", 0.0))
    limit = spec.get("limit", 10.0)
    verdict = "ok" if abs(got - want) <= limit else "MISS"
    checker.report.append("resampler ratio %.7f over %d slot ticks of frames %d to %d, %+.1f ppm from RATIO "
                          "%.4f, channel %+.1f ppm, target within %.1f ppm: %s"
                          % (slope, len(chosen), low[0], high[0], got, host_ratio, want, limit, verdict))
    if verdict != "ok":
        raise Miss("resampler ratio %+.1f ppm from RATIO over frames %d to %d against a channel offset of "
                   "%+.1f ppm" % (got, low[0], high[0], want))


def mer_floor(checker):
    """MER of every equalized symbol of a span against the transmitted
    points, with no reference to the float model.

    A loop fault that the float model shares leaves both receivers equally
    wrong, so the comparison with the model passes. The floor in dB holds
    for each symbol with equalized cells from the first named symbol to the
    last, inclusive.
    """
    from .check import cell_beats, group_symbols, read_beats
    from .float_rx import mer_db
    spec = checker.check["mer_floor"]
    low = (spec["from"]["frame"], spec["from"].get("symbol", 0))
    high = (spec["to"]["frame"], spec["to"].get("symbol", 1 << 30))
    symbols = group_symbols(read_beats(os.path.join(checker.outdir, "out.hex")), checker.open_end)
    if not symbols:
        raise Miss("no symbol delivered for the MER floor")
    shift = checker.align_frames(symbols)
    rows = []
    for symbol in symbols:
        user = symbol[0][2]
        key = (user["frame_idx"] + shift, user["sym_idx"])
        if not low <= key <= high:
            continue
        expected = checker.expected_symbol(*key)
        if expected is None:
            continue
        row = expected[0]
        sent = checker.model["tx%d" % key[0]][row[3]:row[3] + row[4]]
        got = []
        points = []
        for index, cell in enumerate(cell_beats(symbol)):
            tag = cell[0][2]
            if tag["cell_form"] and not tag["erased"] and index < len(sent):
                got.append((cell[0][0] + 1j * cell[0][1]) / 4096.0)
                points.append(sent[index])
        if got:
            rows.append((mer_db(np.array(got), np.array(points)), key, len(got)))
    if not rows:
        raise Miss("no equalized cell delivered from frame %d symbol %d for the MER floor" % low)
    worst = min(rows)
    floor = spec["db"]
    below = [r for r in rows if r[0] < floor]
    verdict = "ok" if not below else "MISS"
    checker.report.append("MER against the transmitted points: %d equalized symbols from frame %d symbol %d, "
                          "worst frame %d symbol %d at %.2f dB, median %.2f dB, target %.2f dB or more: %s"
                          % ((len(rows),) + rows[0][1] + worst[1] + (worst[0], float(np.median([r[0] for r in rows])),
                                                                    floor, verdict)))
    if below:
        raise Miss("MER floor: %d of %d equalized symbols below %.2f dB, worst frame %d symbol %d at %.2f dB"
                   % ((len(below), len(rows), floor) + worst[1] + (worst[0],)))


def extra(checker):
    """Checks of this file named in the case's check section, outside any flow."""
    problems = []
    for key, step in (("status_change", status_change), ("mer_register", mer_register),
                      ("p1_frac", p1_frac), ("mer_history", mer_history), ("ratio_pull", ratio_pull),
                      ("mer_floor", mer_floor)):
        if key in checker.check:
            try:
                step(checker)
            except Miss as miss:
                problems.append(str(miss))
    if problems:
        raise Miss("; ".join(problems))
