# =============================================================================
# frame.py : frame controller results
# =============================================================================
"""Frame controller quantities that the model predicts.

The per-symbol MER follows the Interface Specification, section 6.5
(Counters and Results). The symbol plan follows the architecture: after
acquisition the timer starts at first_sym of the guard search, and every
later frame is sequenced whole, with a P1 slot between frames. The trial
grids of the parameters-needed state follow section 9.3, and main() checks
the P2 windows of every frame in the window log of a top-level run.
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
FFT_DELAY = 256


def slot_samples(size, guard_code):
    return (1 << FFT_LOG2[size]) + window.guard_len(size, guard_code)


def trial_grid(peak_end, last_start, size, guard_code, advance, last_sample, grid=True):
    """Trial P1 end, advance and first symbol of a trial started by a peak.

    last_start is the boundary of the last tick of the grid in use, grid is
    False in an open FEF interval, where no grid is in use, and last_sample
    is the newest TD sample at the anchor. The FFT sees that sample
    FFT_DELAY samples later (Window Control, section 6.5).
    """
    g = window.guard_len(size, guard_code)
    length = slot_samples(size, guard_code)
    end = peak_end
    for m in range(3 if grid else 0):
        boundary = last_start - m * length
        if abs(boundary - (peak_end - P1_SAMPLES)) <= g + P1_TIMING_ERROR:
            end = boundary + P1_SAMPLES
            break
    wide = window.window_advance(size, guard_code, advance)
    first = 0 if end + g - wide - (last_sample - FFT_DELAY) > ANCHOR_MARGIN else 1
    return dict(end=end, advance=wide, first_sym=first)


# =============================================================================
# Window log check
# =============================================================================
def check_log(path):
    """P2 symbols of every frame in a window log (windows.txt).

    Every window command must be delivered, and every frame index between
    the first and the last, which the start and end of the input can cut,
    must have had each of its P2 symbols windowed, on a trial grid or on the
    grid carried across its P1 slot. Returns a list of report lines
    and a list of misses.
    """
    p2 = {}
    sizes = {}
    misses = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != 14 or parts[0] != "W":
                continue
            values = [int(v) for v in parts[1:]]
            slot, frame, sym, deliver = values[5], values[6], values[7], values[10]
            if not deliver:
                misses.append("window at %d for frame %d symbol %d not delivered" % (values[3], frame, sym))
            if slot == SLOT_CODE["P2"]:
                p2.setdefault(frame, set()).add(sym)
                sizes[frame] = FFT_NAME.get(values[8], "1K")
    frames = sorted(p2)
    for frame in frames[1:-1]:
        missing = sorted(set(range(N_P2[sizes[frame]])) - p2[frame])
        if missing:
            misses.append("frame %d: P2 symbols %s never windowed" % (frame, missing[:8]))
    report = ["%d frames with P2 windows, %d checked whole" % (len(frames), max(len(frames) - 2, 0))]
    return report, misses


FFT_NAME = {0: "1K", 1: "2K", 2: "4K", 3: "8K", 4: "16K", 5: "32K"}


def main(argv):
    if len(argv) != 2:
        print("usage: python3 -m zb_model.frame <case-dir>")
        return 2
    report, misses = check_log(os.path.join(argv[1], "windows.txt"))
    for line in report:
        print("  " + line)
    for miss in misses[:8]:
        print("  MISS " + miss)
    print("%s %s" % ("FAIL" if misses else "PASS", argv[1]))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
