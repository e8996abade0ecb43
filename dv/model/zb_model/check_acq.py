# =============================================================================
# check_acq.py : first valid data symbol of a cold start
# =============================================================================

import os
import re
import sys

import numpy as np

from . import SLOT_CODE
from .check import Checker, Miss, cell_beats, group_symbols, read_beats
from .float_rx import mer_db

VALID_SLACK = 0.05  # sign agreement below the median of the last frame
VALID_MER_MARGIN = 1.0  # dB below the float model, for equalized-cell symbols


def symbol_quality(checker, frame, sym_idx, cells):
    """LLR sign agreement, or 1/0 from the MER of equalized cells."""
    row = checker.expected_symbol(frame, sym_idx)[0]
    llr_ref = checker.model["llr%d" % frame][row[3]:row[3] + row[4]]
    eq_ref = checker.model["eq%d" % frame][row[3]:row[3] + row[4]]
    sent = checker.model["tx%d" % frame][row[3]:row[3] + row[4]]
    agree = compared = 0
    got_cells, ref_cells, sent_cells = [], [], []
    for index, cell in enumerate(cells):
        if cell[0][2]["cell_form"]:
            got_cells.append((cell[0][0] + 1j * cell[0][1]) / 4096.0)
            ref_cells.append(eq_ref[index])
            sent_cells.append(sent[index])
            continue
        values = []
        for beat in cell:
            values += [beat[0], beat[1]]
        ref = llr_ref[index]
        ref = ref[~np.isnan(ref)]
        got = np.array(values[:len(ref)], dtype=float)
        sure = np.abs(ref) >= 1.0
        if np.any(sure):
            compared += 1
            agree += int(np.all(np.sign(got[sure]) == np.sign(ref[sure])))
    if compared:
        return agree / compared
    if got_cells:
        rtl = mer_db(np.array(got_cells), np.array(sent_cells))
        ref = mer_db(np.array(ref_cells), np.array(sent_cells))
        return 1.0 if rtl >= ref - VALID_MER_MARGIN else 0.0
    return 0.0


def delivered(checker, case_dir):
    """Cells of every closed symbol by transmitted (frame, symbol).

    A symbol still open when the run ends is left out, because the last
    symbols of the input may wait for a P1 that never comes.
    """
    beats = read_beats(os.path.join(case_dir, "out.hex"))
    while beats and not beats[-1][3]:
        beats.pop()
    symbols = group_symbols(beats)
    if not symbols:
        raise Miss("no symbol delivered")
    shift = checker.align_frames(symbols)
    found = {}
    for symbol in symbols:
        user = symbol[0][2]
        found[(user["frame_idx"] + shift, user["sym_idx"])] = cell_beats(symbol)
    return found, shift


def first_valid(case_dir):
    """(frames after the first P1, frame, symbol) of the first valid data symbol."""
    checker = Checker(case_dir)
    with open(os.path.join(case_dir, "host.txt")) as handle:
        match = re.search(r"^WAITDATA (\d+) (\d+) (\d+)$", handle.read(), re.M)
    if match is None:
        raise Miss("host script without WAITDATA")
    p1_sample, frame_samples = int(match.group(1)), int(match.group(2))
    ends = {}
    with open(os.path.join(case_dir, "symbols.txt")) as handle:
        for line in handle:
            _, samples, frame_idx, sym_idx = (int(v) for v in line.split())
            ends.setdefault((frame_idx, sym_idx), samples)
    found, shift = delivered(checker, case_dir)
    order = sorted(found, key=lambda key: ends.get((key[0] - shift, key[1]), 0))
    quality = {}
    for frame, sym_idx in order:
        cells = found[(frame, sym_idx)]
        if frame >= len(checker.frames) or checker.expected_symbol(frame, sym_idx) is None:
            continue
        if cells[0][0][2]["slot"] == SLOT_CODE["DATA"]:
            quality[(frame, sym_idx)] = symbol_quality(checker, frame, sym_idx, cells)
    if not quality:
        return None

    # A data symbol is valid once its agreement with the float model reaches
    # that of the last frame, where the estimator has long settled, because
    # the float and fixed-point soft bits of a dense constellation differ on
    # some sure bits even then.
    last = max(frame for frame, _ in quality)
    settled = float(np.median([q for (frame, _), q in quality.items() if frame == last]))
    for key in order:
        if key in quality and quality[key] >= settled - VALID_SLACK:
            samples = ends[(key[0] - shift, key[1])]
            return (samples - p1_sample) / frame_samples, key[0], key[1], settled
    return None


def main(argv):
    if len(argv) != 2:
        print("usage: python3 -m zb_model.check_acq <case-dir>")
        return 2
    try:
        result = first_valid(argv[1])
    except Miss as miss:
        print("no valid data symbol: %s" % miss)
        return 1
    if result is None:
        print("no valid data symbol")
        return 1
    print("first valid data symbol %.3f frames after the first P1 (frame %d symbol %d, sign agreement "
          "settles at %.3f)" % result)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
