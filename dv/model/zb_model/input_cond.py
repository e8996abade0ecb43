# =============================================================================
# input_cond.py : bit-true resampler and NCO derotator
# =============================================================================
"""Bit-true model of input conditioning.

Follows the Input Conditioning datapath document: resampler timing (3.1),
Farrow interpolation (3.2), NCO phase (4.1), rotation (4.2) and loads (5).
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


def farrow(xm1, x0, x1, x2, mu):
    d3 = -xm1 + 3 * x0 - 3 * x1 + x2
    d2 = 3 * xm1 - 6 * x0 + 3 * x1
    d1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2
    e2 = d2 + rnd(d3 * mu, 16)
    e1 = d1 + rnd(e2 * mu, 16)
    e0 = rnd(e1 * mu, 14)
    return sat(4 * x0 + rnd(e0 * 10923, 16), 14)


class InputCond:
    def __init__(self, ratio=ONE, freq=0):
        self.taps_re = [0, 0, 0, 0]
        self.taps_im = [0, 0, 0, 0]
        self.t = 0
        self.ratio = ratio
        self.freq = freq & 0xFFFFFFFF
        self.phase = 0
        self.index = 0

    def run(self, in_re, in_im, loads=None):
        """Process input strobes; loads maps strobe number to (ratio, freq).

        Either value may be None to keep the register. Returns the TD samples
        (re, im), the input strobe that made each one and the phases.
        """
        loads = loads or {}
        out_re = []
        out_im = []
        source = []
        phases = []
        for n, (sample_re, sample_im) in enumerate(zip(in_re, in_im)):
            if n in loads:
                ratio, freq = loads[n]
                if ratio is not None:
                    self.ratio = ratio
                if freq is not None:
                    self.freq = freq & 0xFFFFFFFF
            self.taps_re = self.taps_re[1:] + [int(sample_re)]
            self.taps_im = self.taps_im[1:] + [int(sample_im)]
            if self.t < ONE:
                mu = (self.t >> 12) & 0xFFFF
                out_re.append(farrow(*self.taps_re, mu))
                out_im.append(farrow(*self.taps_im, mu))
                self.t = self.t + self.ratio - ONE
                self.phase = (self.phase + self.freq) & 0xFFFFFFFF
                phases.append(self.phase)
                source.append(n)
            else:
                self.t -= ONE
        out_re = np.array(out_re, dtype=np.int64)
        out_im = np.array(out_im, dtype=np.int64)
        phases = np.array(phases, dtype=np.int64)
        angle = (-(phases >> 16)) & 0xFFFF
        rot_re, rot_im = cordic.rotate(4 * out_re, 4 * out_im, angle)
        td_re = np.clip(rnd(rot_re, 2), -8192, 8191)
        td_im = np.clip(rnd(rot_im, 2), -8192, 8191)
        self.index += len(td_re)
        return td_re, td_im, np.array(source, dtype=np.int64), phases
