# =============================================================================
# input_cond.py : bit-true resampler and NCO derotator
# =============================================================================
"""Bit-true model of input conditioning.

Follows the Input Conditioning datapath document: resampler timing (3.1),
eight-tap Farrow interpolation (3.2), NCO phase (4.1), rotation (4.2) and loads (5).
A load given for input strobe n takes effect at strobe n, which is the first
strobe on a later clock than the load.
"""

import numpy as np

from . import cordic

ONE = 1 << 28


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


# Farrow coefficients in Q16, row p of the mu^p term, column t of tap x(t - 3)
FARROW_C = (
    (0, 0, 0, 65536, 0, 0, 0, 0),
    (-7449, 21775, -59607, -2429, 66527, -30933, 15296, -6011),
    (8888, -28254, 88280, -125223, 61126, 2260, -8817, 4572),
    (-1439, 6479, -28673, 62116, -62117, 28673, -6479, 1439),
)
TAPS = 8
DELAY = 2


def farrow_weights(mu):
    """Tap weights h(t) in Q16 for fractions mu (Q0.16), by Horner's rule."""
    mu = np.asarray(mu, dtype=np.int64)[..., None]
    coef = np.array(FARROW_C, dtype=np.int64)
    acc = coef[3] + 0 * mu
    acc = coef[2] + rnd(acc * mu, 16)
    acc = coef[1] + rnd(acc * mu, 16)
    return coef[0] + rnd(acc * mu, 16)


def farrow(taps, weights):
    """Interpolated sample times 4 from rows of eight taps and their weights."""
    total = np.sum(np.asarray(taps, dtype=np.int64) * weights, axis=-1)
    return np.clip(rnd(total, 14), -8192, 8191)


class InputCond:
    def __init__(self, ratio=ONE, freq=0):
        self.taps_re = [0] * TAPS
        self.taps_im = [0] * TAPS
        self.queue = [None] * DELAY
        self.t = 0
        self.ratio = ratio
        self.freq = freq & 0xFFFFFFFF
        self.phase = 0
        self.index = 0

    def run(self, in_re, in_im, loads=None):
        """Process input strobes; loads maps strobe number to (ratio, freq).

        Either value may be None to keep the register. Returns the TD samples
        (re, im), the input strobe that made each one and the phases. A
        sample is decided at one strobe and made DELAY strobes later, once
        its last tap has arrived.
        """
        loads = loads or {}
        padded_re = np.concatenate([self.taps_re, np.asarray(in_re, dtype=np.int64)])
        padded_im = np.concatenate([self.taps_im, np.asarray(in_im, dtype=np.int64)])
        source = []
        phases = []
        fractions = []
        for n in range(len(in_re)):
            if n in loads:
                ratio, freq = loads[n]
                if ratio is not None:
                    self.ratio = ratio
                if freq is not None:
                    self.freq = freq & 0xFFFFFFFF
            made = self.queue.pop(0)
            if made is not None:
                fractions.append(made[0])
                phases.append(made[1])
                source.append(n)
            if self.t < ONE:
                mu = (self.t >> 12) & 0xFFFF
                self.t = self.t + self.ratio - ONE
                self.phase = (self.phase + self.freq) & 0xFFFFFFFF
                self.queue.append((mu, self.phase))
            else:
                self.t -= ONE
                self.queue.append(None)
        self.taps_re = [int(v) for v in padded_re[-TAPS:]]
        self.taps_im = [int(v) for v in padded_im[-TAPS:]]

        # strobe n holds in(n - 7) .. in(n) in its taps
        source = np.array(source, dtype=np.int64)
        rows = source[:, None] + np.arange(1, TAPS + 1)[None, :]
        weights = farrow_weights(np.array(fractions, dtype=np.int64))
        out_re = farrow(padded_re[rows], weights)
        out_im = farrow(padded_im[rows], weights)
        phases = np.array(phases, dtype=np.int64)
        angle = (-(phases >> 16)) & 0xFFFF
        rot_re, rot_im = cordic.rotate(4 * out_re, 4 * out_im, angle)
        td_re = np.clip(rnd(rot_re, 2), -8192, 8191)
        td_im = np.clip(rnd(rot_im, 2), -8192, 8191)
        self.index += len(td_re)
        return td_re, td_im, np.array(source, dtype=np.int64), phases
