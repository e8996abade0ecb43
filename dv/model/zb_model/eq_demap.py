# =============================================================================
# eq_demap.py : bit-true equalizer and demapper
# =============================================================================
"""Bit-true model of the equalizer and demapper.

Follows the Equalizer and Demapper datapath document, sections 3 to 7
(constellations, arithmetic, noise variance, cell segments, output stream).
"""

import numpy as np

from . import SLOT_CODE

CONSTS = ("BPSK", "QPSK", "16QAM", "64QAM", "256QAM", "CELL")
DIM_BITS = {"BPSK": 1, "QPSK": 1, "16QAM": 2, "64QAM": 3, "256QAM": 4}
SQRT_E = {"BPSK": 4096, "QPSK": 5793, "16QAM": 12953, "64QAM": 26545, "256QAM": 53405}
INV_E = {"BPSK": 1048576, "QPSK": 524288, "16QAM": 104858, "64QAM": 24966, "256QAM": 6168}
STEP = {"BPSK": 65536, "QPSK": 46341, "16QAM": 20724, "64QAM": 10112, "256QAM": 5026}

RECIP_SEED = [int(np.floor(2 ** 21 / (513 + 2 * i) + 0.5)) for i in range(256)]
RECIP_MAX = (1 << 18) - 1

TC = [int(np.floor(2 ** 19 * np.cos(2 * np.pi * i / 512) + 0.5)) for i in range(128)]
TS = [int(np.floor(2 ** 19 * np.sin(2 * np.pi * i / 512) + 0.5)) for i in range(128)]
FC = [int(np.floor(2 ** 19 * np.cos(2 * np.pi * i / 65536) + 0.5)) for i in range(128)]
FS = [int(np.floor(2 ** 19 * np.sin(2 * np.pi * i / 65536) + 0.5)) for i in range(128)]

# =============================================================================
# Arithmetic helpers
# =============================================================================


def rnd(value, shift):
    """Round half up, then arithmetic shift right."""
    if shift <= 0:
        return value << (-shift) if isinstance(value, int) else value * (1 << (-shift))
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def usat(value, bits):
    return np.clip(value, 0, (1 << bits) - 1)


def recip(value):
    """Mantissa and exponent with 1/v = rm 2^-18 2^-re (zb_recip)."""
    value = max(int(value), 1)
    exponent = value.bit_length() - 1
    normal = (value << (31 - exponent)) & 0xFFFFFFFF
    seed = RECIP_SEED[(normal >> 23) & 0xFF]
    mantissa = normal >> 12
    diff = (1 << 32) - mantissa * seed
    quotient = seed * diff
    return min(rnd(quotient, 25), RECIP_MAX), exponent


RECIP_SEED_ARRAY = np.array(RECIP_SEED, dtype=np.int64)


def recip_vec(values):
    """recip() over an array."""
    value = np.maximum(np.asarray(values, dtype=np.int64), 1)
    exponent = np.zeros(len(value), dtype=np.int64)
    for shift in range(1, 33):
        exponent += (value >> shift) > 0
    normal = (value << (31 - exponent)) & 0xFFFFFFFF
    seed = RECIP_SEED_ARRAY[(normal >> 23) & 0xFF]
    mantissa = normal >> 12
    diff = (1 << 32) - mantissa * seed
    quotient = seed * diff
    return np.minimum((quotient + (1 << 24)) >> 25, RECIP_MAX), exponent


def rnd_vec(values, shifts):
    """Round half up with a per-element shift (shifts >= 1), int64."""
    values = np.asarray(values, dtype=np.int64)
    shifts = np.asarray(shifts, dtype=np.int64)
    return (values + np.left_shift(np.int64(1), shifts - 1)) >> shifts


# =============================================================================
# Pipeline steps
# =============================================================================


def derotate(re, im, phase):
    """Rotation by -phase, section 4.1; 4 fractional bits out."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    phase = np.broadcast_to(np.asarray(phase, dtype=np.int64) & 0xFFFF, re.shape)
    quarter = phase >> 14
    for _ in range(3):
        turn = quarter > 0
        re, im = np.where(turn, im, re), np.where(turn, -re, im)
        quarter = quarter - turn
    coarse = (phase >> 7) & 0x7F
    fine = phase & 0x7F
    c1 = np.array(TC, np.int64)[coarse]
    s1 = np.array(TS, np.int64)[coarse]
    c2 = np.array(FC, np.int64)[fine]
    s2 = np.array(FS, np.int64)[fine]
    c = rnd(c1 * c2 - s1 * s2, 19)
    s = rnd(s1 * c2 + c1 * s2, 19)
    return rnd(re * c + im * s, 15), rnd(im * c - re * s, 15)


def folds(u, k):
    """Folds g(0) .. g(k-1) of Q14 values."""
    out = [u]
    for j in range(1, k):
        out.append(np.abs(out[-1]) - ((1 << (k - j)) << 14))
    return out


def dim_llrs(u, k, w):
    """LLRs of the k bits of one dimension (Q14 levels u, Q14 weights w)."""
    g = folds(u, k)
    e = np.abs(np.abs(g[-1]) - (1 << 14))
    llrs = []
    for j in range(k):
        mag = np.abs(g[j]) + (1 << 14)
        d = usat(rnd(mag * mag - e * e, 18), 25)
        magnitude = np.minimum(rnd(w * d, 20), 32767)
        llrs.append(np.where(g[j] >= 0, magnitude, -magnitude))
    return llrs


def hard_level(u, k):
    level = 2 * np.floor_divide(u, 1 << 15) + 1
    limit = (1 << k) - 1
    return np.clip(level, -limit, limit)


# =============================================================================
# Unit model
# =============================================================================


class EqDemap:
    """Symbol-by-symbol model; state is the noise variance chain."""

    def __init__(self, hold_noise=False, noise_var=0, cell_form=False, l1pre_cells=0x730):
        self.hold_noise = hold_noise
        self.noise_var = noise_var
        self.cell_form = cell_form
        self.l1pre_cells = l1pre_cells
        self.last_noise = None   # (noise sum, cells) of the latest closed symbol

    def s2(self):
        if self.hold_noise or self.last_noise is None:
            return int(self.noise_var)
        total, cells = self.last_noise
        mantissa, exponent = recip(cells)
        return min(rnd(int(total) * mantissa, 18 + exponent), (1 << 32) - 1)

    def segment(self, index, slot, bank_valid, segments):
        if not bank_valid:
            if slot == "P2" and index < self.l1pre_cells:
                return "BPSK", False
            return "CELL", False
        if not segments or index < segments[0][0]:
            return "CELL", False
        current = segments[0]
        for seg in segments:
            if seg[0] <= index:
                current = seg
        return current[1], current[1] != "CELL"

    def symbol(self, r_re, r_im, h_re, h_im, phase, cars, desc, segments):
        """One symbol of cells.

        desc holds slot, sym_idx, frame_idx, cell_base and bank_valid;
        segments is a sorted list of (start, cons). Returns the beats as
        (llr_i, llr_q, user fields dict, last) and the error terms.
        """
        count = len(r_re)
        s2 = self.s2()
        noise_m, noise_e = recip(s2)
        rr, ri = derotate(np.asarray(r_re, np.int64), np.asarray(r_im, np.int64), phase)
        hr = np.asarray(h_re, np.int64)
        hi = np.asarray(h_im, np.int64)

        # products and reciprocals
        p_re = hr * rr + hi * ri
        p_im = hr * ri - hi * rr
        power = hr * hr + hi * hi
        m_sum, e_sum = recip_vec(np.minimum(power + s2, (1 << 32) - 1))
        m_a, e_a = recip_vec(power)
        y_re = sat(rnd_vec(p_re * m_sum, e_sum + 10), 16)
        y_im = sat(rnd_vec(p_im * m_sum, e_sum + 10), 16)
        csi = usat(rnd(power * noise_m, noise_e + 8), 26)
        csi_user = np.minimum(rnd(csi, 6), 65535)

        cons_of = [self.segment(desc["cell_base"] + i, desc["slot"], desc["bank_valid"], segments)[0]
                   for i in range(count)]
        cons_of = np.array(cons_of, dtype=object)

        llr = {}
        err_sum = 0
        sig_sum = 0
        noise_sum = 0
        decided = 0
        for cons in set(cons_of):
            if cons == "CELL":
                continue
            sel = np.flatnonzero(cons_of == cons)
            k = DIM_BITS[cons]
            scale = rnd(m_a[sel] * SQRT_E[cons], 14)
            u_re = sat(rnd_vec(p_re[sel] * scale, e_a[sel] + 6), 22)
            u_im = sat(rnd_vec(p_im[sel] * scale, e_a[sel] + 6), 22)
            if cons == "BPSK":
                u_im = np.zeros(len(sel), np.int64)
            a_re = hard_level(u_re, k)
            a_im = hard_level(u_im, k) if cons != "BPSK" else np.zeros(len(sel), np.int64)
            xh_re = a_re * STEP[cons]
            xh_im = a_im * STEP[cons]
            err_sum += int(np.sum(rnd((16 * y_re[sel] - xh_re) ** 2 + (16 * y_im[sel] - xh_im) ** 2, 16)))
            sig_sum += int(np.sum(rnd(xh_re ** 2 + xh_im ** 2, 16)))
            hx_re = rnd(hr[sel] * xh_re - hi[sel] * xh_im, 12)
            hx_im = rnd(hr[sel] * xh_im + hi[sel] * xh_re, 12)
            noise_sum += int(np.sum(rnd((rr[sel] - hx_re) ** 2 + (ri[sel] - hx_im) ** 2, 8)))
            decided += len(sel)
            w = np.minimum(rnd(csi[sel] * INV_E[cons], 16), (1 << 30) - 1)
            llr_i = dim_llrs(u_re, k, w)
            llr_q = [np.zeros(len(sel), np.int64)] if cons == "BPSK" else dim_llrs(u_im, k, w)
            for n, i in enumerate(sel):
                llr[i] = [(int(llr_i[p][n]), int(llr_q[p][n])) for p in range(k)]

        beats = []
        for i in range(count):
            user = dict(csi=int(csi_user[i]), car=int(cars[i]), sym_idx=desc["sym_idx"],
                        frame_idx=desc["frame_idx"], slot=SLOT_CODE[desc["slot"]],
                        pair=0, cell_form=0, erased=0)
            last = i == count - 1
            if cons_of[i] == "CELL" or self.cell_form:
                user["cell_form"] = 1
                beats.append((int(y_re[i]), int(y_im[i]), user, int(last)))
                continue
            pairs = llr[i]
            for pair, (llr_i, llr_q) in enumerate(pairs):
                beats.append((llr_i, llr_q, dict(user, pair=pair), int(last and pair == len(pairs) - 1)))

        err = dict(err=min(err_sum, (1 << 32) - 1), sig=min(sig_sum, (1 << 32) - 1), cells=decided,
                   sym_idx=desc["sym_idx"], frame_idx=desc["frame_idx"])
        if decided:
            self.last_noise = (noise_sum, decided)
        return beats, err


# =============================================================================
# Beat encoding
# =============================================================================


def pack_user(user):
    value = user["csi"] & 0xFFFF
    value |= (user["car"] & 0x7FFF) << 16
    value |= (user["sym_idx"] & 0xFFF) << 31
    value |= (user["frame_idx"] & 0xFF) << 43
    value |= (user["slot"] & 0x7) << 51
    value |= (user["pair"] & 0x3) << 54
    value |= (user["cell_form"] & 1) << 56
    value |= (user["erased"] & 1) << 57
    value |= (user.get("aborted", 0) & 1) << 58
    return value


def unpack_user(value):
    return dict(csi=value & 0xFFFF, car=(value >> 16) & 0x7FFF, sym_idx=(value >> 31) & 0xFFF,
                frame_idx=(value >> 43) & 0xFF, slot=(value >> 51) & 0x7, pair=(value >> 54) & 0x3,
                cell_form=(value >> 56) & 1, erased=(value >> 57) & 1, aborted=(value >> 58) & 1)


def beat_line(llr_i, llr_q, user, last):
    data = ((llr_q & 0xFFFF) << 16) | (llr_i & 0xFFFF)
    return "%08x %016x %d" % (data, pack_user(user), last)
