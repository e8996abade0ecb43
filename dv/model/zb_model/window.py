# =============================================================================
# window.py : bit-true guard search and window placement
# =============================================================================
"""Bit-true model of window control.

Follows the Window Control datapath document: mode of a search and stride
(3.1), late search (3.2), correlation (4.1), candidate metric (4.2),
decision (4.3), vectoring CORDIC (4.4), guard result (5) and slot boundaries
and window commands (6). The window starts WIN_ADVANCE samples before the
end of the guard, at most half a guard.
"""

import numpy as np

from . import cordic

GUARD_NAMES = ("1/128", "1/32", "1/16", "19/256", "1/8", "19/128", "1/4")
S2_FFT = {0: "2K", 1: "8K", 2: "4K", 3: "1K", 4: "16K", 5: "32K", 6: "8K", 7: "32K"}
S2_GUARD_MASK = {1: 0b1010110, 5: 0b0010110, 6: 0b0101001, 7: 0b0101001}
FFT_LOG2 = {"1K": 10, "2K": 11, "4K": 12, "8K": 13, "16K": 14, "32K": 15}


def guard_len(size, guard_code):
    n = 1 << FFT_LOG2[size]
    return {0: n >> 7, 1: n >> 5, 2: n >> 4, 3: (n >> 8) * 19, 4: n >> 3,
            5: (n >> 7) * 19, 6: n >> 2}[guard_code]


def search(td_re, td_im, end, s2, start_offset, depth=4096):
    """Guard result for a P1 ending at index end.

    start_offset is A before the stride rule, the offset from end of the
    first sample after acq_start_i. Returns found, guard code and the
    candidate metrics.
    """
    mode = (s2 >> 1) & 7
    size = S2_FFT[mode]
    n = 1 << FFT_LOG2[size]
    mask = S2_GUARD_MASK.get(mode, 0b1111111)
    candidates = [g for g in range(7) if mask >> g & 1]
    lengths = {g: guard_len(size, g) for g in candidates}
    longest = max(lengths.values())
    if longest <= depth:
        stride = 1
    elif longest <= 3 * depth // 2:
        stride = 2
    else:
        stride = 4

    first = start_offset + (-start_offset) % stride
    late = (first >= n or (first < longest and first + (longest - first) // stride > depth)
            or (first >= longest and first > depth))
    if late:
        return dict(found=0, guard=0, late=True, metrics={}, size=size)

    offsets = np.arange(0, longest, stride)
    a_re = np.asarray(td_re[end + offsets], np.int64)
    a_im = np.asarray(td_im[end + offsets], np.int64)
    b_re = np.asarray(td_re[end + n + offsets], np.int64)
    b_im = np.asarray(td_im[end + n + offsets], np.int64)
    c_re = np.cumsum(a_re * b_re + a_im * b_im)
    c_im = np.cumsum(a_im * b_re - a_re * b_im)
    energy = np.cumsum(a_re * a_re + a_im * a_im + b_re * b_re + b_im * b_im)

    best = None
    metrics = {}
    for g in candidates:
        last = lengths[g] // stride - 1
        magnitude, _ = cordic.vector(int(c_re[last]), int(c_im[last]), 41, 12)
        phi = int(energy[last])
        metric = magnitude - ((13 * phi) >> 5)
        metrics[g] = (metric, phi)
        if best is None or metric > metrics[best][0]:
            best = g
    found = int(metrics[best][0] + (metrics[best][1] >> 3) > 0)
    return dict(found=found, guard=best, late=False, metrics=metrics, size=size)


def window_advance(size, guard_code, advance):
    """Samples that the window moves into the guard, at most half of it."""
    return min(int(advance), guard_len(size, guard_code) // 2)


def window_starts(end, size, guard_code, slots, advance=4):
    """Window start per slot, first slot at symbol 2 after P1.

    slots is a list of slot names; each symbol slot advances by N + G, a P1
    slot by 2048. advance is WIN_ADVANCE. Returns (slot, boundary, window
    start or None).
    """
    n = 1 << FFT_LOG2[size]
    g = guard_len(size, guard_code)
    offset = g - window_advance(size, guard_code, advance)
    boundary = end + 2 * (n + g)
    out = []
    for slot in slots:
        if slot == "P1":
            out.append((slot, boundary, None))
            boundary += 2048
        else:
            out.append((slot, boundary, boundary + offset))
            boundary += n + g
    return out
