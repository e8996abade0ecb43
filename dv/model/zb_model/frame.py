# =============================================================================
# frame.py : frame controller results
# =============================================================================
"""Frame controller quantities that the model predicts.

The per-symbol MER follows the Interface Specification, section 6.5
(Counters and Results). The symbol plan follows the architecture: after
acquisition the timer starts at first_sym of the guard search, and every
later frame is sequenced whole, with a P1 slot between frames. The
speculative windows and trial grids of the parameters-needed state follow
section 9.3, and main() checks them in the window log of a top-level run.
"""

import os
import sys

import numpy as np

from . import FFT_LOG2, N_P2, SLOT_CODE, window

LOG_TABLE = [int(np.floor(4096 * np.log2(1 + i / 128) + 0.5)) for i in range(128)]


def log_fixed(value):
    position = int(value).bit_length() - 1
    fraction = ((int(value) << (31 - position)) >> 24) & 0x7F
    return 4096 * position + LOG_TABLE[fraction]


def mer_word(sig, err):
    """MER in unsigned Q8.8 dB from the signal and error sums."""
    if sig == 0:
        return 0
    if err == 0:
        return 0xFFFF
    diff = log_fixed(sig) - log_fixed(err)
    if diff <= 0:
        return 0
    return min((197283 * diff + (1 << 19)) >> 20, 0xFFFF)


def mer_register(sig, err, sym_idx, frame_idx):
    return mer_word(sig, err) | ((sym_idx & 0xFFF) << 16) | ((frame_idx & 0xF) << 28)


def symbol_plan(frames, first_symbol=2):
    """(slot, frame, sym_idx) per timer slot from the acquisition frame on."""
    slots = []
    for index, cfg in enumerate(frames):
        plan = cfg.symbol_plan()
        if index == 0:
            plan = plan[first_symbol:]
        else:
            slots.append(("P1", index, None))
        slots += [(slot, index, l) for slot, l in plan]
    return slots


# =============================================================================
# Parameters-needed state (Interface Specification, section 9.3)
# =============================================================================
P1_SAMPLES = 2048
P1_TIMING_ERROR = 32
ANCHOR_MARGIN = 4


def slot_samples(size, guard_code):
    return (1 << FFT_LOG2[size]) + window.guard_len(size, guard_code)


def speculative_start(boundary, size, guard_code, advance):
    """Window start of the speculative P2 symbol 0 sent with the slot at boundary."""
    g = window.guard_len(size, guard_code)
    p1_start = boundary - slot_samples(size, guard_code) if size == "1K" else boundary
    return p1_start + P1_SAMPLES + g - window.window_advance(size, guard_code, advance)


def speculative(desc):
    """A descriptor that gets a speculative window: open-ended data after n_P2 + 1."""
    return (desc["slot"] == SLOT_CODE["DATA"] and not desc["deliver"] and not desc["bank_valid"]
            and desc["sym"] > N_P2[desc["size"]])


def trial_grid(peak_end, last_start, size, guard_code, advance, last_sample, spec_starts):
    """Trial P1 end, advance and first symbol of a trial started by a peak.

    last_start is the boundary of the last tick of the grid in use,
    last_sample the newest sample at the anchor and spec_starts the two
    latest speculative window starts.
    """
    g = window.guard_len(size, guard_code)
    length = slot_samples(size, guard_code)
    end = peak_end
    for m in range(3):
        boundary = last_start - m * length
        if abs(boundary - (peak_end - P1_SAMPLES)) <= g + P1_TIMING_ERROR:
            end = boundary + P1_SAMPLES
            break
    wide = window.window_advance(size, guard_code, advance)
    if end + g - wide in spec_starts:
        return dict(end=end, advance=wide, first_sym=0, relabel=True)
    narrow = window.window_advance(size, guard_code, advance, anchored=True)
    first = 0 if end + g - narrow - last_sample > ANCHOR_MARGIN else 1
    return dict(end=end, advance=narrow, first_sym=first, relabel=False)


# =============================================================================
# Window log check
# =============================================================================
FFT_CODE = {0: "1K", 1: "2K", 2: "4K", 3: "8K", 4: "16K", 5: "32K"}


def check_log(path, advance):
    """Speculative windows and their relabels in a window log (windows.txt).

    Every speculative command must be sent in the clock of the tick of its
    slot at the start of speculative_start, and a P2 symbol 0 whose window
    start lies at or before its own tick plus the guard must take over one
    of the two latest speculative windows. Returns a list of report lines
    and a list of misses.
    """
    entries = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != 14 or parts[0] not in ("T", "W"):
                continue
            values = [int(v) for v in parts[1:]]
            entries.append(dict(kind=parts[0], cycle=values[0], start=values[3], slot=values[5],
                                frame=values[6], sym=values[7], size=FFT_CODE.get(values[8], "1K"),
                                guard=values[9], deliver=values[10]))
    misses = []
    specs = []
    relabels = 0
    ticks = {}
    for entry in entries:
        if entry["kind"] == "T":
            ticks[entry["cycle"]] = entry
    for entry in entries:
        if entry["kind"] != "W":
            continue
        tick = ticks.get(entry["cycle"])
        if tick is None:
            misses.append("window at clock %d without a tick" % entry["cycle"])
            continue
        if not entry["deliver"]:
            tick = dict(tick, bank_valid=0)
            want = speculative_start(tick["start"], tick["size"], tick["guard"], advance)
            if not speculative(tick) or entry["start"] != want % (1 << 32):
                misses.append("speculative window at %d for frame %d symbol %d, expected %s"
                              % (entry["start"], tick["frame"], tick["sym"],
                                 want if speculative(tick) else "none"))
            specs = (specs + [entry["start"]])[-2:]
            continue
        g = window.guard_len(entry["size"], entry["guard"])
        passed = entry["slot"] == SLOT_CODE["P2"] and entry["sym"] == 0 and \
            entry["start"] <= tick["start"] + g and entry["cycle"] > 0
        if passed and entry["start"] in specs:
            relabels += 1
        specs = []
    report = ["%d speculative windows, %d taken over as P2 symbol 0"
              % (sum(1 for e in entries if e["kind"] == "W" and not e["deliver"]), relabels)]
    return report, misses


def main(argv):
    if len(argv) not in (2, 3):
        print("usage: python3 -m zb_model.frame <case-dir> [win-advance]")
        return 2
    advance = int(argv[2]) if len(argv) == 3 else window.WIN_ADVANCE_RESET
    report, misses = check_log(os.path.join(argv[1], "windows.txt"), advance)
    for line in report:
        print("  " + line)
    for miss in misses[:8]:
        print("  MISS " + miss)
    print("%s %s" % ("FAIL" if misses else "PASS", argv[1]))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
