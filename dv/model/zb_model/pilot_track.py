# =============================================================================
# pilot_track.py : bit-true common phase and NCO steering
# =============================================================================
"""Bit-true model of pilot tracking.

Follows the Pilot Tracking datapath document: symbol kinds (4.1), CP walk
and store (4.2), pilot sign (4.3), angle of a sum (5.1), accumulation (5.3)
and NCO steering (6.1). Symbols are the dicts of the channel estimator
model with their carrier-stream values; banks give cp and sym_ref.
"""

import numpy as np

from . import cordic


def angle(re, im):
    if re == 0 and im == 0:
        return 0
    return cordic.vector(re, im, 32, 14)[1]


class PilotTrack:
    def __init__(self, banks):
        self.banks = banks
        self.previous = None      # (seq, slot, bank, sym_idx)
        self.cp_store = {}
        self.phase = 0

    def symbol(self, symbol, diff=None):
        """Common phase of one symbol; diff is the channel estimator sum."""
        bank = self.banks[symbol["bank"]]
        chained = self.previous is not None and symbol["seq"] == (self.previous[0] + 1) % 256
        if not chained:
            kind = "first"
        elif symbol["slot"] == "DATA" and self.previous[1] == "DATA" and self.previous[2] == symbol["bank"]:
            kind = "cp"
        else:
            kind = "diff"

        total_re = 0
        total_im = 0
        if symbol["slot"] == "DATA":
            cp = [int(k) for k in bank["cp"]][:1024]
            re = np.asarray(symbol["re"], np.int64)
            im = np.asarray(symbol["im"], np.int64)
            for j, k in enumerate(cp):
                if k >= len(re):
                    continue
                x_re, x_im = int(re[k]), int(im[k])
                if kind == "cp" and j in self.cp_store:
                    y_re, y_im = self.cp_store[j]
                    total_re += (x_re * y_re + x_im * y_im + 1024) >> 11
                    total_im += (x_im * y_re - x_re * y_im + 1024) >> 11
                self.cp_store[j] = (x_re, x_im)
            if kind == "cp":
                sym_ref = bank["sym_ref"]
                if int(sym_ref[symbol["sym_idx"]]) != int(sym_ref[self.previous[3]]):
                    total_re, total_im = -total_re, -total_im

        if kind == "first":
            self.phase = 0
        elif kind == "cp":
            self.phase = (self.phase + angle(total_re, total_im)) & 0xFFFF
        else:
            if diff is None:
                raise ValueError("symbol %d needs a differential sum" % symbol["seq"])
            self.phase = (self.phase + angle(*diff)) & 0xFFFF
        self.previous = (symbol["seq"], symbol["slot"], symbol["bank"], symbol["sym_idx"])
        return self.phase, kind


def nco_word(host_freq, frac_events, int_events):
    """NCO word after fractional and integer corrections, section 6.1."""
    word = host_freq
    for frac in frac_events:
        word += frac << 6
    for int_off in int_events:
        word += int_off << 22
    return word & 0xFFFFFFFF
