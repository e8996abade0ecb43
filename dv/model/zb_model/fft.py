# =============================================================================
# fft.py : bit-true FFT with block floating point
# =============================================================================
"""Bit-true model of the FFT unit datapath.

Follows the FFT datapath document, section 4 (Datapath Arithmetic): input
scaling (4.1), pass structure (4.2), butterfly (4.3), twiddles (4.4), block
floating point (4.5) and output scaling (4.6). The phase ramp of section 4.7
uses zb_cordic_rot with the arithmetic of the Input Conditioning datapath
document, section 4.2.

The entry point is transform(td_re, td_im, log2n, k_total, move=0). It
returns the exact 16-bit carrier outputs for active carriers 0..K-1 (carrier
stream order), the saturation flag per carrier and the block exponent.

Accuracy against numpy (checked by the self-test): for Gaussian windows with
an RMS of 1/16 to 1/3 of the 14-bit full scale, the error of each output
against DFT / 2^ceil(L/2) has an RMS of at most 2^-9 of the output RMS plus
1 LSB, and a peak of at most 2^-5 of the output RMS plus 4 LSB.
"""

import numpy as np

from . import cordic

TABLE_BITS = 15
_ANGLES = np.arange(4097)
COS_TABLE = np.floor(32768 * np.cos(2 * np.pi * _ANGLES / 32768) + 0.5).astype(np.int64)
SIN_TABLE = np.floor(32768 * np.sin(2 * np.pi * _ANGLES / 32768) + 0.5).astype(np.int64)

# octant -> (re from C or S, re sign, im from C or S, im sign)
_OCTANT = {
    0: ("C", 1, "S", -1),
    1: ("S", 1, "C", -1),
    2: ("S", -1, "C", -1),
    3: ("C", -1, "S", -1),
    4: ("C", -1, "S", 1),
    5: ("S", -1, "C", 1),
    6: ("S", 1, "C", 1),
    7: ("C", 1, "S", 1),
}

# =============================================================================
# Arithmetic helpers
# =============================================================================


def rnd(value, shift):
    """Round half to even, section 4."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1)) - 1 + ((value >> shift) & 1)) >> shift


def sat16(value):
    return np.clip(value, -32768, 32767)


def twiddle(table_index):
    """W = exp(-j 2 pi t / 32768) as 17-bit components, section 4.4."""
    t = np.asarray(table_index, dtype=np.int64) & 0x7FFF
    octant = t >> 12
    r = t & 0xFFF
    a = np.where(octant & 1, 4096 - r, r)
    c = COS_TABLE[a]
    s = SIN_TABLE[a]
    w_re = np.zeros_like(t)
    w_im = np.zeros_like(t)
    for o, (re_src, re_sign, im_src, im_sign) in _OCTANT.items():
        sel = octant == o
        w_re = np.where(sel, re_sign * (c if re_src == "C" else s), w_re)
        w_im = np.where(sel, im_sign * (c if im_src == "C" else s), w_im)
    return w_re, w_im


def block_shift(re, im, radix2):
    mask = 0
    for comp in (re, im):
        folded = (comp ^ (comp >> 15)) & 0x7FFF
        mask |= int(np.bitwise_or.reduce(folded)) if len(folded) else 0
    bits = mask.bit_length()
    return max(0, bits - (14 if radix2 else 12))


def bin_position(log2n):
    """pos(f) for every bin f, section 4.2."""
    n = 1 << log2n
    f = np.arange(n)
    passes4 = log2n // 2
    pos = np.zeros(n, dtype=np.int64)
    rest = f.copy()
    for p in range(passes4):
        pos += (rest & 3) << (log2n - 2 - 2 * p)
        rest >>= 2
    if log2n % 2:
        pos += rest & 1
    return pos


# =============================================================================
# Transform
# =============================================================================


def passes(re, im, log2n):
    """All passes in place; returns the final block and the exponent E."""
    n = 1 << log2n
    re = np.asarray(re, dtype=np.int64).copy()
    im = np.asarray(im, dtype=np.int64).copy()
    exponent = 0

    for p in range(log2n // 2):
        shift = block_shift(re, im, False)
        exponent += shift
        q = log2n - 2 - 2 * p
        quarter = 1 << q
        b = np.arange(n // 4)
        g = b >> q
        j = b & (quarter - 1)
        idx = [(g << (q + 2)) + m * quarter + j for m in range(4)]
        x_re = [re[i] for i in idx]
        x_im = [im[i] for i in idx]

        a0 = (x_re[0] + x_re[2], x_im[0] + x_im[2])
        a1 = (x_re[0] - x_re[2], x_im[0] - x_im[2])
        a2 = (x_re[1] + x_re[3], x_im[1] + x_im[3])
        a3 = (x_re[1] - x_re[3], x_im[1] - x_im[3])
        y = [
            (a0[0] + a2[0], a0[1] + a2[1]),
            (a1[0] + a3[1], a1[1] - a3[0]),
            (a0[0] - a2[0], a0[1] - a2[1]),
            (a1[0] - a3[1], a1[1] + a3[0]),
        ]

        re[idx[0]] = sat16(rnd(y[0][0], shift))
        im[idx[0]] = sat16(rnd(y[0][1], shift))
        for k in range(1, 4):
            exponent_k = k * j * (1 << (2 * p))
            w_re, w_im = twiddle(exponent_k << (TABLE_BITS - log2n))
            z_re = y[k][0] * w_re - y[k][1] * w_im
            z_im = y[k][0] * w_im + y[k][1] * w_re
            re[idx[k]] = sat16(rnd(z_re, 15 + shift))
            im[idx[k]] = sat16(rnd(z_im, 15 + shift))

    if log2n % 2:
        shift = block_shift(re, im, True)
        exponent += shift
        even = np.arange(0, n, 2)
        odd = even + 1
        s_re = sat16(rnd(re[even] + re[odd], shift))
        s_im = sat16(rnd(im[even] + im[odd], shift))
        d_re = sat16(rnd(re[even] - re[odd], shift))
        d_im = sat16(rnd(im[even] - im[odd], shift))
        re[even], im[even], re[odd], im[odd] = s_re, s_im, d_re, d_im

    return re, im, exponent


def unload(re, im, exponent, log2n, k_total):
    """Active carriers at the fixed output scale, section 4.6."""
    n = 1 << log2n
    half = (k_total - 1) // 2
    car = np.arange(k_total)
    pos = bin_position(log2n)[(car - half) % n]
    x_re = re[pos]
    x_im = im[pos]
    r = exponent - 2 - (log2n + 1) // 2
    if r < 0:
        out_re = rnd(x_re, -r)
        out_im = rnd(x_im, -r)
    else:
        out_re = x_re << r
        out_im = x_im << r
    sat = (out_re != sat16(out_re)) | (out_im != sat16(out_im))
    return sat16(out_re), sat16(out_im), sat


def phase_ramp(out_re, out_im, log2n, k_total, move):
    """Rotation by exp(+j 2 pi (car - H) D / N), section 4.7."""
    half = (k_total - 1) // 2
    car = np.arange(k_total)
    phase = ((car - half) * move * (1 << (16 - log2n))) % 65536
    return cordic.rotate(out_re, out_im, phase)


def transform(td_re, td_im, log2n, k_total, move=0):
    """14-bit window samples to 16-bit active carriers.

    Returns (re, im, sat, exponent). Input n is the sample win.start + n.
    """
    n = 1 << log2n
    td_re = np.asarray(td_re, dtype=np.int64)
    td_im = np.asarray(td_im, dtype=np.int64)
    if len(td_re) != n or len(td_im) != n:
        raise ValueError("window must hold exactly N samples")
    re, im, exponent = passes(td_re * 4, td_im * 4, log2n)
    out_re, out_im, sat = unload(re, im, exponent, log2n, k_total)
    if move:
        out_re, out_im = phase_ramp(out_re, out_im, log2n, k_total, move)
    return out_re, out_im, sat, exponent


def reference(td_re, td_im, log2n, k_total):
    """Floating-point value of the fixed output scale, DFT / 2^ceil(L/2)."""
    n = 1 << log2n
    spectrum = np.fft.fft(np.asarray(td_re, float) + 1j * np.asarray(td_im, float))
    half = (k_total - 1) // 2
    car = np.arange(k_total)
    return spectrum[(car - half) % n] / 2 ** ((log2n + 1) // 2)
