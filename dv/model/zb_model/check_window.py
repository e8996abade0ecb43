# =============================================================================
# check_window.py : FFT windows against the ISI-free zone
# =============================================================================

import os
import sys

import numpy as np
import yaml

from . import SLOT_CODE, window
from . import check
from .cases import frame_configs, read_header
from .check import group_symbols, read_beats

SLOT_NAME = {v: k for k, v in SLOT_CODE.items()}
FFT_NAME = {0: "1K", 1: "2K", 2: "4K", 3: "8K", 4: "16K", 5: "32K"}


class Miss(Exception):
    pass


# =============================================================================
# Monitor log
# =============================================================================


def read_log(path):
    """Ticks and windows of windows.txt as lists of dicts."""
    ticks = []
    windows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if parts[0] not in ("T", "W") or len(parts) != 14:
                raise Miss("%s:%d: unparsed line" % (path, number))
            values = [int(v) for v in parts[1:]]
            entry = dict(cycle=values[0], strobes=values[1], strobe_cycle=values[2], start=values[3],
                         move=values[4] - ((values[4] & 0x8000) << 1), slot=values[5],
                         frame=values[6], sym=values[7], fft=values[8], guard=values[9],
                         deliver=values[10], seq=values[11], last=values[12])
            (ticks if parts[0] == "T" else windows).append(entry)
    return ticks, windows


# =============================================================================
# Check
# =============================================================================


def all_leads(case_dir):
    """Every window command of windows.txt with its lead, the samples from
    the window start to the end of the guard of its slot (A + Dt)."""
    ticks, windows = read_log(os.path.join(case_dir, "windows.txt"))
    by_clock = {(t["seq"], t["cycle"]): t for t in ticks if t["slot"] != SLOT_CODE["P1"]}
    out = []
    for win in windows:
        tick = by_clock.get((win["seq"], win["cycle"]))
        if tick is None:
            raise Miss("window seq %d at clock %d has no tick in its clock" % (win["seq"], win["cycle"]))
        guard = window.guard_len(FFT_NAME[win["fft"]], win["guard"])
        out.append(dict(win, lead=guard - ((win["start"] - tick["start"]) % (1 << 32))))
    return out


def unwrap(values, width=32):
    """TD indices as a rising sequence across the 32-bit wrap."""
    out = []
    base = 0
    previous = None
    for value in values:
        if previous is not None and value + base < previous - (1 << (width - 1)):
            base += 1 << width
        out.append(value + base)
        previous = out[-1]
    return out


def path_delays(case):
    """Delays of every path, of both transmitter groups in MISO."""
    channel = case.get("channel", {})
    paths = channel.get("paths", [[0, 1]]) + channel.get("paths2", [])
    return [float(d) for d, _ in paths]


def point_key(point):
    """Order of a P1 or symbol start of a channel change, as (frame, symbol)."""
    if not isinstance(point, dict):
        return (int(point), -1)
    symbol = point.get("symbol", "p1")
    return (int(point["frame"]), -1 if symbol == "p1" else int(symbol))


def path_schedule(case, table):
    """Delays of the paths on air around every transmitted symbol.

    A path is on air from its path_from point on and while its gain after
    the last path step is not zero, in either transmitter group. A window can
    take samples of the symbols before and after its own, so the zone of a
    symbol is formed from the paths of all three.
    """
    from .cases import gain_of
    channel = case.get("channel", {})
    groups = {1: [(float(d), gain_of(g)) for d, g in channel.get("paths", [[0, 1]])],
              2: [(float(d), gain_of(g)) for d, g in channel.get("paths2", [])]}
    starts = channel.get("path_from", [None] * len(groups[1]))
    steps = sorted(channel.get("path_steps", []), key=point_key)
    every = path_delays(case)
    on = []
    for row in table:
        key = (int(row[0]), int(row[2]))
        active = []
        for group, paths in groups.items():
            for index, (delay, gain) in enumerate(paths):
                for step in steps:
                    if step.get("group", 1) == group and step["path"] == index and point_key(step) <= key:
                        gain = gain_of(step["gain"])
                if group == 1 and starts[index] is not None and key < point_key(starts[index]):
                    continue
                if abs(gain) > 0:
                    active.append(delay)
        on.append(active)
    around = []
    for index in range(len(on)):
        near = on[max(0, index - 1)] + on[index] + on[min(len(on) - 1, index + 1)]
        around.append(sorted(set(near)) or every)
    return around


def locate(case_dir, report):
    """Every delivered window on the transmitter timeline.

    Returns the case, the rows (frame, symbol, offset, zone low, zone high,
    lead, guard, tick order, symbol row), the ticks with their TD indices and
    the path delays around every symbol, or None when no window was sent for
    a case without signal.
    """
    model = np.load(os.path.join(case_dir, "model.npz"), allow_pickle=False)
    case = yaml.safe_load(str(model["case"]))
    if "useful" not in model:
        raise Miss("model.npz holds no symbol positions")
    spacing = int(case.get("tb", {}).get("spacing", 5))
    dc = case.get("downconverter", {})
    rate = dc.get("ratio", 1.4) * (1 + dc.get("ppm", 0.0) * 1e-6)

    path = os.path.join(case_dir, "windows.txt")
    if not os.path.exists(path):
        raise Miss("no windows.txt from the bench")
    ticks, windows = read_log(path)

    # Windows of symbols that left on m_axis. A window collected after a P1
    # that changes the mode is dropped with its symbol, and where one frame
    # and symbol index was windowed twice the later window is the one whose
    # cells left.
    # A stream that ends inside a rotated block leaves its last symbol open,
    # and the flow check judges that symbol.
    left = set()
    for symbol in group_symbols(read_beats(os.path.join(case_dir, "out.hex")), open_end=True):
        user = symbol[0][2]
        if not user["aborted"]:
            left.add((user["frame_idx"], user["sym_idx"]))
    latest = {}
    for index, win in enumerate(windows):
        if win["deliver"] and (win["frame"], win["sym"]) in left:
            latest[(win["frame"], win["sym"])] = index
    delivered = [windows[index] for index in sorted(latest.values())]
    if len(latest) != len(left):
        missing = sorted(left - set(latest))[:4]
        raise Miss("%d delivered symbols have no window command, first %s" % (len(left) - len(latest), missing))
    if not delivered:
        if int(model["noise_only"]):
            report.append("no window command, no signal sent: ok")
            return None
        raise Miss("no window command for a delivered symbol")

    table = model["symbols"]
    schedule = path_schedule(case, table)
    useful = model["useful"]
    guards = model["guard_len"]
    if not ticks:
        raise Miss("window commands without slot ticks")

    # TD index to input sample at every tick
    tick_index = unwrap([t["start"] for t in ticks])
    tick_input = [window.input_sample(t["cycle"], t["strobes"], t["strobe_cycle"], spacing) for t in ticks]
    tick_input = window.late_ticks(tick_index, tick_input, dc.get("ratio", 1.4))
    by_seq = {}
    for order, tick in enumerate(ticks):
        if tick["slot"] != SLOT_CODE["P1"]:
            by_seq.setdefault(tick["seq"], []).append(order)

    results = []
    frames_seen = {}
    fft_lens = model["fft_len"]
    size_of = {1 << (10 + code): name for code, name in FFT_NAME.items()}
    beyond = 0
    tail_start = useful[-1] + model["fft_len"][-1]
    for win in delivered:
        candidates = [o for o in by_seq.get(win["seq"], []) if ticks[o]["cycle"] == win["cycle"]]
        if len(candidates) != 1:
            raise Miss("window seq %d at clock %d has no tick in its clock" % (win["seq"], win["cycle"]))
        order = candidates[0]
        start = tick_index[order] + ((win["start"] - ticks[order]["start"] + (1 << 31)) % (1 << 32)) - (1 << 31)
        slope = window.local_ratio(tick_index, tick_input, order)
        position = tick_input[order] + (start - tick_index[order]) * slope
        when = position / rate

        # The receiver flywheels past the last frame into the tail, which
        # carries no symbol.
        if when >= tail_start:
            beyond += 1
            continue
        row = int(np.argmin(np.abs(useful - when)))
        frame, slot, sym_idx = int(table[row, 0]), int(table[row, 1]), int(table[row, 2])
        if FFT_NAME.get(win["fft"]) != size_of[int(fft_lens[row])]:
            raise Miss("window of frame %d %s symbol %d is a %s window over a %s symbol"
                       % (win["frame"], SLOT_NAME.get(win["slot"], "?"), win["sym"],
                          FFT_NAME.get(win["fft"], "?"), size_of[int(fft_lens[row])]))
        if (slot, sym_idx) != (win["slot"], win["sym"]):
            raise Miss("window of frame %d %s symbol %d starts %.1f samples from %s symbol %d of frame %d"
                       % (win["frame"], SLOT_NAME.get(win["slot"], "?"), win["sym"], when - useful[row],
                          SLOT_NAME.get(slot, "?"), sym_idx, frame))
        # The frame index may skip at a restart, but one frame index never
        # spans two transmitted frames.
        if frames_seen.setdefault(win["frame"], frame) != frame:
            raise Miss("windows of frame %d lie in transmitted frames %d and %d, a frame slip"
                       % (win["frame"], frames_seen[win["frame"]], frame))
        low, high = window.isi_free_zone(int(guards[row]), schedule[row])
        offset = when - useful[row]
        lead = int(guards[row]) - (start - tick_index[order])
        results.append((frame, sym_idx, offset, low, high, lead, int(guards[row]), order, row))

    if not results:
        raise Miss("no window of a delivered symbol lies on a transmitted symbol")
    if beyond:
        report.append("%d windows after the last transmitted symbol not checked" % beyond)
    return case, results, ticks, tick_index, schedule


def run(case_dir, report):
    found = locate(case_dir, report)
    if found is None:
        return
    case, results, ticks, tick_index, schedule = found
    tolerance = case.get("check", {}).get("isi_tolerance", window.ISI_TOLERANCE)
    offsets = np.array([r[2] for r in results])
    inside = [r[3] - tolerance <= r[2] <= r[4] + tolerance for r in results]

    # A path that starts or steps during the run changes the zone under a
    # placed window, and only the next delay profile can follow it (Window
    # Control, section 7.6). Windows from such a change to the first move
    # after it, at most to the end of the next frame, are counted apart.
    channel = case.get("channel", {})
    changes = sorted({point_key(point) for point in channel.get("path_from", []) if point is not None}
                     | {point_key(step) for step in channel.get("path_steps", [])})
    exempt = [False] * len(results)
    for change in changes:
        lead = None
        for index, result in enumerate(results):
            if (result[0], result[1]) < change:
                continue
            lead = result[5] if lead is None else lead
            if result[5] != lead or result[0] > change[0] + 1:
                break
            exempt[index] = not inside[index]
    outside = [r for index, r in enumerate(results) if not inside[index] and not exempt[index]]
    continued = kept_anchors(case, results)
    misses = []
    try:
        check_placement(case, results, ticks, tick_index, schedule, report, continued)
    except Miss as miss:
        misses.append(str(miss))
    if "searched_middle" in case.get("check", {}):
        try:
            check_searched_middle(case, results, ticks, tick_index, schedule, report, continued)
        except Miss as miss:
            misses.append(str(miss))
    if case.get("check", {}).get("fef_keeps_window", False):
        try:
            check_kept(results, continued, report)
        except Miss as miss:
            misses.append(str(miss))
    if any(exempt):
        report.append("%d windows between a change of the paths and the next move lie outside the zone, as "
                      "allowed until a delay profile follows the change" % sum(exempt))

    low = min(r[3] for r in results)
    high = max(r[4] for r in results)
    verdict = "ok" if not outside else "MISS"
    report.append("ISI-free zone: %d delivered windows from %.1f to %.1f samples against the useful part, "
                  "zone %.1f to %.1f (tolerance %.1f), target every window inside: %s"
                  % (len(results), offsets.min(), offsets.max(), low, high, tolerance, verdict))
    if outside:
        first = outside[0]
        misses.append("%d of %d windows leave the ISI-free zone, first frame %d symbol %d at %.1f "
                      "(zone %.1f to %.1f)" % ((len(outside), len(results)) + first[:5]))
    if misses:
        raise Miss("; ".join(misses))


def slot_length(tick):
    """Samples to the next boundary after a tick, None for a FEF slot."""
    if tick["slot"] == SLOT_CODE["P1"]:
        return 2048
    if tick["slot"] == SLOT_CODE["FEF"]:
        return None
    size = FFT_NAME[tick["fft"]]
    return (1 << window.FFT_LOG2[size]) + window.guard_len(size, tick["guard"])


def restart_possible(ticks, tick_index, before, after):
    """A timer start may lie between the ticks of orders before and after.

    A start follows a P1 (a guard search or an anchor), so it needs a P1 or
    FEF slot between the two, a boundary off the grid or a change of guard.
    """
    if ticks[before]["guard"] != ticks[after]["guard"] or ticks[before]["fft"] != ticks[after]["fft"]:
        return True
    for k in range(before + 1, after + 1):
        length = slot_length(ticks[k - 1])
        if length is None or ticks[k - 1]["slot"] == SLOT_CODE["P1"]:
            return True
        if tick_index[k] != tick_index[k - 1] + length:
            return True
    return False


def kept_anchors(case, results):
    """Windows that follow a timed FEF interval directly.

    The anchor after a timed interval keeps the advance and the placement of
    the grid that it continues, so such a window is not the first of a new
    timer run. Only a case whose bank times its FEF intervals before the
    first P1 (BANK_FEF_LEN of 4,096 or more, committed before CTRL.RUN) is
    known to take that anchor at every FEF. A lead too long for the FEF may
    fail the first-symbol test, and a changed lead there is a timer start.
    """
    host = case.get("host", {})
    fef_len = host.get("fef_len", 0)
    timed = (host.get("commit", "before_p1" if host.get("commit_before_p1", True) else "never") == "before_p1"
             and fef_len >= 4096)
    if not timed:
        return [False] * len(results)
    fef = [cfg.fef for cfg in frame_configs(case)]
    kept = [False]
    for before, after in zip(results[:-1], results[1:]):
        between = range(before[0] + 1, after[0])
        across = bool(between) and all(fef[frame] for frame in between)
        kept.append(across and (window.anchor_keeps(before[5], fef_len) or after[5] == before[5]))
    return kept


def check_kept(results, continued, report):
    """The first window after every timed FEF keeps the lead of the last
    window before it."""
    pairs = [(results[index - 1], results[index]) for index in range(1, len(results)) if continued[index]]
    if not pairs:
        raise Miss("no window on both sides of a timed FEF interval")
    changed = [(b[0], b[1], b[5], a[0], a[1], a[5]) for a, b in pairs if b[5] != a[5]]
    verdict = "ok" if not changed else "MISS"
    report.append("%d timed FEF intervals with a window on both sides, %d with the lead changed across the "
                  "anchor, target the lead kept: %s" % (len(pairs), len(changed), verdict))
    if changed:
        raise Miss("window of frame %d symbol %d has lead %d, the last window before the FEF (frame %d "
                   "symbol %d) had %d" % changed[0])


def check_searched_middle(case, results, ticks, tick_index, schedule, report, continued=None):
    """The first window of every grid from a guard search lies in the middle
    of the ISI-free zone.

    A timer run whose first lead is not the anchored advance
    min(WIN_ADVANCE, G >> 1, 128) was started by a guard search, and its
    windows are placed in the middle of the zone of the paths (Interface,
    section 6.5). The limit is a share of the zone width, a quarter unless
    the case gives another.
    """
    spec = case.get("check", {}).get("searched_middle") or {}
    share = spec.get("zone", 0.25)
    advance = case.get("host", {}).get("win_advance", read_header()["ZB_WIN_ADVANCE_RESET"])
    fresh, started, _ = timer_starts(results, ticks, tick_index, advance, continued)
    # An anchor that keeps the grid keeps the lead, so only a changed lead
    # after a possible timer start is a new grid.
    # The grid of the acquisition comes from a guard search, so its first
    # window counts even when its lead happens to equal the anchored advance.
    firsts = []
    for index, result in enumerate(results):
        if index and (not fresh[index] or started[index] or result[5] == results[index - 1][5]):
            continue
        middle = window.placement_target(schedule[result[8]], result[6])
        firsts.append((result[0], result[1], result[2], middle, share * (result[4] - result[3])))
    if not firsts:
        raise Miss("no window of a grid from a guard search delivered")
    worst = max(firsts, key=lambda f: abs(f[2] - f[3]) - f[4])
    off = [f for f in firsts if abs(f[2] - f[3]) > f[4]]
    verdict = "ok" if not off else "MISS"
    report.append("%d grids from a guard search, worst first window frame %d symbol %d at %.1f against the "
                  "middle of the zone %.1f, target within %.1f: %s" % ((len(firsts),) + worst + (verdict,)))
    if off:
        raise Miss("searched grids: %d of %d start off the middle of the zone, first frame %d symbol %d at %.1f "
                   "against %.1f (limit %.1f)" % ((len(off), len(firsts)) + off[0]))


def timer_starts(results, ticks, tick_index, advance, continued=None):
    """Per window: a start may precede it, it is the first of a timer run,
    and the advance A of its run where known."""
    advances = [None] * len(results)
    fresh = [True] + [restart_possible(ticks, tick_index, a[7], b[7]) for a, b in zip(results[:-1], results[1:])]
    if continued is not None:
        fresh = [f and not c for f, c in zip(fresh, continued)]
    started = [False] * len(results)
    for index, result in enumerate(results):
        if fresh[index] and result[5] == min(advance, result[6] >> 1, window.ANCHOR_ADVANCE_CAP):
            advances[index] = result[5]
            started[index] = True
        elif not fresh[index]:
            advances[index] = advances[index - 1]
    return fresh, started, advances


def check_placement(case, results, ticks, tick_index, schedule, report, continued=None):
    """Every move of the window ends at the clamped middle of the zone.

    lead is A + Dt, the samples from the window start to the end of the
    guard. A timer start resets Dt to 0, so its first window has lead A,
    min(WIN_ADVANCE, G >> 1, 128) on an anchored grid. The anchor after a
    timed FEF keeps A and Dt, so its window continues the run before it.
    Any other change of lead is a placement.
    """
    frame = case.get("frame", {})
    size = frame.get("size", "1K")
    guard = frame.get("guard", "1/4")
    n = 1 << window.FFT_LOG2[size]
    limit = window.placement_tolerance(n, guard, frame.get("dx", 3), frame.get("miso", False))
    advance = case.get("host", {}).get("win_advance", read_header()["ZB_WIN_ADVANCE_RESET"])

    fresh, started, advances = timer_starts(results, ticks, tick_index, advance, continued)

    # placements
    moves = []
    kept = []
    blank_moves = []
    for index in range(1, len(results)):
        before, after = results[index - 1], results[index]
        if after[5] == before[5] or started[index] or (continued and continued[index]):
            continue
        if in_blank(case, after[0], after[1]):
            blank_moves.append((after[0], after[1], before[2], after[2]))
            continue
        g = after[6]
        middle = window.placement_target(schedule[after[8]], g)
        base = after[2] + after[5]
        candidates = [advances[index]] if advances[index] is not None else \
            [min(advance, g >> 1, window.ANCHOR_ADVANCE_CAP), min(advance, g >> 3)]
        expected = min((base - float(np.clip(base - middle, a - (g >> 1), g - 1)) for a in candidates),
                       key=lambda value: abs(after[2] - value))
        moves.append((after[0], after[1], after[2], expected))

        # A window is moved only when a path lies within G >> 4 of an edge.
        if not fresh[index]:
            margin = g >> 4
            if before[3] + margin + limit <= before[2] <= before[4] - margin - limit:
                kept.append((after[0], after[1], before[2], before[3] + margin, before[4] - margin))

    report.append("%d timer starts seen, WIN_ADVANCE %d" % (sum(started), advance))
    # A profile of noise must never move the window, so no window of a
    # span without signal, nor the few after it, may move.
    verdict = "ok" if not blank_moves else "MISS"
    report.append("%d window moves in spans without signal: %s" % (len(blank_moves), verdict))
    if blank_moves:
        raise Miss("window moved in frame %d symbol %d from %.1f to %.1f in a span without signal"
                   % blank_moves[0])
    if not moves:
        report.append("no window move seen")
        return
    worst = max(moves, key=lambda m: abs(m[2] - m[3]))
    verdict = "ok" if abs(worst[2] - worst[3]) <= limit else "MISS"
    report.append("%d window moves, worst frame %d symbol %d at %.1f against %.1f from the placement model, "
                  "target within %.1f: %s" % ((len(moves),) + worst + (limit, verdict)))
    if verdict != "ok":
        raise Miss("window moved to %.1f in frame %d symbol %d, %.1f from the placement target %.1f"
                   % (worst[2], worst[0], worst[1], abs(worst[2] - worst[3]), worst[3]))
    verdict = "ok" if not kept else "MISS"
    report.append("%d moves of a window that lay inside the keep band: %s" % (len(kept), verdict))
    if kept:
        raise Miss("window moved in frame %d symbol %d from %.1f, inside the keep band %.1f to %.1f"
                   % kept[0])


BLANK_LAG = 4  # symbols from a profiled symbol to the window its move reaches


def in_blank(case, frame, symbol):
    """A window that a profile of a symbol without signal may have moved."""
    for span in case.get("channel", {}).get("blank", []):
        start = (span["start"]["frame"], span["start"].get("symbol", 0))
        end = span.get("end", {"frame": float("inf")})
        if start <= (frame, symbol) <= (end["frame"], end.get("symbol", 0) + BLANK_LAG):
            return True
    return False


def main(argv):
    if len(argv) != 2:
        print("usage: python3 -m zb_model.check_window <case-dir>")
        return 2
    report = []
    try:
        run(argv[1], report)
    except (Miss, check.Miss) as miss:
        for line in report:
            print("  " + line)
        print("FAIL %s: %s" % (argv[1], miss))
        return 1
    for line in report:
        print("  " + line)
    print("PASS %s" % argv[1])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
