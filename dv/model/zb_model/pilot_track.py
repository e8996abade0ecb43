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


# =============================================================================
# Integer carrier check, section 7
# =============================================================================
SHIFTS = (-2, -1, 1, 2)
BEAT_DROP = 4
# the shift sums are formed over bands of 512 carriers
BAND_LOG2 = 9
# shift and sum of each step of the decision after the CP sum
ORDER = ((-1, "e"), (-1, "d"), (1, "e"), (1, "d"), (-2, "e"), (-2, "d"), (2, "e"), (2, "d"))


def amplitude(re, im):
    a_re = abs(int(re))
    a_im = abs(int(im))
    return max(a_re, a_im) + (min(a_re, a_im) >> 1)


def sign_term(x_re, x_im, y_re, y_im):
    """x times the conjugate of the quadrant of y, section 7.2."""
    a = -1 if y_re < 0 else 1
    b = -1 if y_im < 0 else 1
    return a * x_re + b * x_im, a * x_im - b * x_re


def band_sum(bands):
    """Sum of the magnitudes of the band sums of one shift sum (7.2)."""
    return sum(amplitude(re, im) for re, im in bands.values())


def int_sums(re, im, prev_re, prev_im, cp):
    """CP sum, shift sums against the previous symbol and levels (7.2).

    re, im are the beats of a symbol, prev_re, prev_im those of the symbol
    before it, cp the CP positions in beats. Every beat drops its 4 LSBs.
    Each sum is formed per band of CP positions and returned as the sum of
    the magnitudes of its band sums. Returns s, d, e and n, where d and e
    are keyed by shift and n by shift including 0.
    """
    re = np.asarray(re, np.int64) >> BEAT_DROP
    im = np.asarray(im, np.int64) >> BEAT_DROP
    prev_re = np.asarray(prev_re, np.int64) >> BEAT_DROP
    prev_im = np.asarray(prev_im, np.int64) >> BEAT_DROP
    size = len(re)
    s = {}
    d = {k: {} for k in SHIFTS}
    e = {k: {} for k in SHIFTS}
    n = {k: 0 for k in (-2, -1, 0, 1, 2)}

    def add(bands, band, t):
        old = bands.get(band, (0, 0))
        bands[band] = (old[0] + t[0], old[1] + t[1])

    for c in cp:
        c = int(c)
        if c >= size:
            continue
        band = c >> BAND_LOG2
        y0 = (int(prev_re[c]), int(prev_im[c]))
        for k in (-2, -1, 0, 1, 2):
            b = c + k
            if b < 0 or b >= size:
                continue
            x_re, x_im = int(re[b]), int(im[b])
            n[k] += amplitude(x_re, x_im)
            t = sign_term(x_re, x_im, int(prev_re[b]), int(prev_im[b]))
            if k == 0:
                add(s, band, t)
                continue
            add(d[k], band, t)
            add(e[k], band, sign_term(x_re, x_im, *y0))
    return (band_sum(s), {k: band_sum(v) for k, v in d.items()},
            {k: band_sum(v) for k, v in e.items()}, n)


def int_decide(sums, floor):
    """Winner of a checked symbol, section 7.3."""
    s, d, e, n = sums
    best = None
    best_amp = -1
    for k, kind in ORDER:
        value = e[k] if kind == "e" else d[k]
        if value > best_amp:
            best, best_amp = k, value
    if s >= n[0] and n[0] != 0 and 4 * s >= best_amp:
        return 0
    if best_amp >= n[best] and n[best] >= floor and n[best] != 0:
        return best
    return 0


class IntCheck:
    """Pairing, slip history, muting and correction of section 7.

    Symbols are given as beats with their descriptor fields. floor is the
    level a winner needs (7.3); the reference of the floor is kept by the
    caller.
    """

    def __init__(self):
        self.prev = None          # (seq, sym, frame, bank, re, im, had_cp)
        self.hist = None
        self.pend = None
        self.wait_seq = None
        self.word = 0

    def tick(self, seq):
        """A slot boundary whose window carries seq; returns a step applied."""
        step = self.pend
        if step is not None:
            self.word = (self.word + step) & 0xFFFFFFFF
            self.pend = None
            self.wait_seq = seq & 0xFF
        return step

    def symbol(self, seq, sym, frame, bank, re, im, cp, log2n, hold, floor):
        """Decision of one symbol: (sums or None, winner, moved, slip)."""
        prev = self.prev
        chained = prev is not None and seq == (prev[0] + 1) % 256
        adjacent = chained and frame == prev[2] and sym == (prev[1] + 1) % 4096
        paired = chained and prev[6] and bank == prev[3]
        has_cp = len(cp) > 0
        self.prev = (seq, sym, frame, bank, re, im, has_cp)
        muted = self.pend is not None or (
            self.wait_seq is not None and ((seq - self.wait_seq) & 0xFF) >= 128)
        checked = has_cp and paired and not muted
        if self.wait_seq is not None and not muted:
            self.wait_seq = None
        if not checked:
            self.hist = None
            return None, 0, False, False
        sums = int_sums(re, im, prev[4], prev[5], cp)
        w = int_decide(sums, floor)
        slip = self.hist is not None and adjacent and w != 0 and w == self.hist
        self.hist = None if slip else w
        if slip and not hold:
            self.pend = (w << (32 - log2n)) & 0xFFFFFFFF
        return sums, w, w != 0, slip
