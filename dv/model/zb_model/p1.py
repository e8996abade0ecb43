# =============================================================================
# p1.py : bit-true P1 detector
# =============================================================================
"""Bit-true model of the P1 detector.

Follows the P1 Detector datapath document: correlator (3.2, 3.3), peak
search and fractional offset (4), part A read-back (5), aux transform (6),
integer offset search (7), S1 and S2 decode (8) and result (9). A decode
runs from its decision for WINDOW_CLOCKS, and the caller gives the clock of
every TD strobe so that the window can be turned into TD samples.
"""

import numpy as np

from . import cordic, fft

HOLD = 64
WINDOW_CLOCKS = 4102  # decision to result, section 4.1
GAIN_Q14 = 26981
EDGE_SPAN = 128  # section 3.2
EDGE_STEPS = 4  # section 4.2
EDGE_OFFSET = 48
EDGE_NEAR = 48
EDGE_REACH = 200
EDGE_LATE = 16


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


# =============================================================================
# Correlator
# =============================================================================


def window_sum(values, first, last):
    """sum of values[n] for n = i-first .. i-last, for every i."""
    total = np.concatenate([[0], np.cumsum(values)])
    i = np.arange(len(values))
    high = np.clip(i - last + 1, 0, len(values))
    low = np.clip(i - first, 0, len(values))
    return total[high] - total[low]


def correlate(td_re, td_im):
    r_re = sat(rnd(np.asarray(td_re, np.int64), 2), 12)
    r_im = sat(rnd(np.asarray(td_im, np.int64), 2), 12)
    count = len(r_re)
    lag_re = np.concatenate([np.zeros(1024, np.int64), r_re[:-1024]])[:count]
    lag_im = np.concatenate([np.zeros(1024, np.int64), r_im[:-1024]])[:count]
    p_re = r_re * lag_re + r_im * lag_im
    p_im = r_im * lag_re - r_re * lag_im
    ps_re = sat(rnd(p_re, 8), 16)
    ps_im = sat(rnd(p_im, 8), 16)
    w = (r_re * r_re + r_im * r_im + 128) >> 8
    rho = (np.arange(count) & 1023) * 64
    q1_re, q1_im = cordic.rotate(ps_re, ps_im, rho)
    q2_re, q2_im = cordic.rotate(ps_re, ps_im, (-rho) & 0xFFFF)

    big_q1_re = window_sum(q1_re, 1023, 482)
    big_q1_im = window_sum(q1_im, 1023, 482)
    big_q2_re = window_sum(q2_re, 481, 0)
    big_q2_im = window_sum(q2_im, 481, 0)
    energy = window_sum(w, 1023, 0)

    m1, a1 = cordic.vector_array(big_q1_re, big_q1_im, 27, 14)
    m2, a2 = cordic.vector_array(big_q2_re, big_q2_im, 27, 14)
    metric = m1 + m2
    scaled = (energy * GAIN_Q14 + (1 << 13)) >> 14

    # early part of the C-A window
    first = 1024 - EDGE_SPAN
    early, _ = cordic.vector_array(window_sum(q1_re, 1023, first), window_sum(q1_im, 1023, first),
                                   27, 14)
    return dict(r_re=r_re, r_im=r_im, c=metric, eg=scaled, a1=a1, a2=a2, early=early, align={})


# =============================================================================
# Peak search
# =============================================================================


def above_threshold(corr, threshold):
    """Section 3.3: the whole metric above the threshold, or the early metric
    above it with the whole metric above 7/8 of it."""
    c = corr["c"].astype(object)
    level = int(threshold) * corr["eg"].astype(object)
    early = corr["early"].astype(object)
    above = (c * 65536 >= level) | ((early * 524288 >= level) & (c * 524288 >= 7 * level))
    return np.asarray(above, dtype=bool) & (corr["c"] != 0) & (np.arange(len(c)) >= 2047)


def level(value):
    """Leading one position and the two bits after it."""
    value = int(value)
    top = value.bit_length() - 1 if value else 0
    return top * 4 + (((value << 2) >> top) & 3)


def timing_shift(corr, pk):
    """Samples by which the angles of pk place the P1 end before pk + 1."""
    phi = ((pk + 1) % 1024) * 64
    a = (int(corr["a1"][pk]) - phi) & 0xFFFF
    b = (int(corr["a2"][pk]) + phi) & 0xFFFF
    d = ((b - a + 32768) & 0xFFFF) - 32768
    return d >> 7


def edge_index(corr, first, last, pk, restart=False):
    """Last P1 sample of the search that peaked at pk, over the samples from
    first to last. Part A is read at the same end."""
    levels = [level(v) for v in corr["early"][first:last + 1]]
    top = max(levels)
    edge = first + next(n for n, v in enumerate(levels) if v >= top - EDGE_STEPS)
    lead = (pk - edge - EDGE_OFFSET) % 2048
    if lead <= EDGE_NEAR or (lead >= 2048 - EDGE_LATE and not restart):
        return pk
    if lead <= EDGE_REACH:
        return pk - lead
    return pk - timing_shift(corr, pk)


def decisions(corr, threshold, search_en=None, strobes=None):
    """(pk, abandoned) per peak decision, in order.

    A decode is taken as running for WINDOW_CLOCKS after the strobe of the
    sample that decided it, and its result leaves at the end of that window.
    A decision inside the window abandons it, and then it gives no result.
    strobes holds the clock of every TD strobe (5 clocks apart by default).
    """
    c = corr["c"]
    above = above_threshold(corr, threshold)
    count = len(c)
    if strobes is None:
        strobes = np.arange(count) * 5
    found = []
    last_c = None
    below_seen = True
    held = False
    window_end = None

    def busy(k):
        return window_end is not None and strobes[k] <= window_end

    i = 0
    while i < count:
        if not above[i]:
            below_seen = True
            held = False
            i += 1
            continue
        enabled = search_en is None or search_en[i]
        free = below_seen and not busy(i)
        if not enabled or not (last_c is None or free or c[i] > last_c):
            i += 1
            continue
        # a search that starts before a sample below the threshold continues
        # the edge of the decided one before it
        restart = held or busy(i)
        if not held:
            first = i
        best = i
        hold = 0
        j = i + 1
        while j < count and hold < HOLD:
            if search_en is not None and not search_en[j]:
                best = None
                break
            if c[j] > c[best]:
                best = j
                hold = 0
            else:
                hold += 1
            j += 1
        if best is None or hold < HOLD:
            held = False
            i = j
            continue
        if found and busy(j - 1):
            found[-1] = (found[-1][0], True)
        corr["align"][best] = edge_index(corr, first, j - 1, best, restart)
        found.append((best, False))
        last_c = c[best]
        below_seen = False
        held = True
        window_end = strobes[j - 1] + WINDOW_CLOCKS
        i = j
    return found


def end_index(corr, pk):
    """P1 end given by the decision that peaked at pk."""
    return corr["align"].get(pk, pk) + 1


def peaks(corr, threshold, search_en=None, strobes=None):
    """Decided peak samples pk whose decode gives a result."""
    return [pk for pk, abandoned in decisions(corr, threshold, search_en, strobes)
            if not abandoned]


def frac_offset(corr, pk):
    phi = ((pk + 1) % 1024) * 64
    a = (int(corr["a1"][pk]) - phi) & 0xFFFF
    b = (int(corr["a2"][pk]) + phi) & 0xFFFF
    d = ((b - a + 32768) & 0xFFFF) - 32768
    frac = (a + (d >> 1)) & 0xFFFF
    return frac - 65536 if frac >= 32768 else frac


# =============================================================================
# Decode
# =============================================================================


def decode(corr, pk, tables, p1_range=8, s_threshold=0x8000):
    """Result of one decision; tables holds cds, mss, s1 and s2 bit arrays.
    Part A is read at the alignment of the decision that found pk."""
    frac = frac_offset(corr, pk)
    k = np.arange(1024)
    align = corr["align"].get(pk, pk)
    a_re = corr["r_re"][align - 1505 + k]
    a_im = corr["r_im"][align - 1505 + k]
    step = (frac << 6) & 0xFFFFFFFF
    ph = (k * step) & 0xFFFFFFFF
    x_re, x_im = cordic.rotate(8 * a_re, 8 * a_im, (-(ph >> 16)) & 0xFFFF)

    re, im, _ = fft.passes(x_re, x_im, 10)
    pos = fft.bin_position(10)
    bins_re = re[pos]
    bins_im = im[pos]

    power = (bins_re * bins_re + bins_im * bins_im + 128) >> 8
    active = np.flatnonzero(np.asarray(tables["cds"]) == 1)
    limit = min(int(p1_range), 32)
    best_shift = None
    best_value = None
    for shift in range(-limit, limit + 1):
        value = int(np.sum(power[(active - 426 + shift) % 1024]))
        if best_value is None or value > best_value:
            best_shift, best_value = shift, value

    x_i_re = bins_re[(active - 426 + best_shift) % 1024][:384]
    x_i_im = bins_im[(active - 426 + best_shift) % 1024][:384]
    y = x_i_re[1:] * x_i_re[:-1] + x_i_im[1:] * x_i_im[:-1]
    z = rnd(y, 8)
    mss = np.asarray(tables["mss"][1:384], np.int64)
    u = np.where(mss == 1, -z, z)
    index = np.arange(1, 384)

    s1_sel = (index < 64) | (index >= 320)
    s1_bit = np.where(index < 64, index, index - 320)
    s2_sel = (index >= 64) & (index < 320)
    s2_bit = index - 64

    def best_pattern(patterns, select, bit):
        used = u[select]
        den = int(np.sum(np.abs(used)))
        best = None
        for p, pattern in enumerate(patterns):
            signs = 1 - 2 * np.asarray(pattern, np.int64)[bit[select]]
            corr_p = int(np.sum(used * signs))
            if best is None or corr_p > best[1]:
                best = (p, corr_p)
        if best[1] <= 0 or den == 0:
            metric = 0
        else:
            metric = min(65535, (best[1] << 16) // den)
        return best[0], metric

    s1, m1 = best_pattern(tables["s1"], s1_sel, s1_bit)
    s2, m2 = best_pattern(tables["s2"], s2_sel, s2_bit)
    metric = min(m1, m2)
    return dict(end_idx=align + 1, peak=pk, s1=s1, s2=s2, int_off=best_shift, frac_off=frac, metric=metric,
                ok=int(m1 >= s_threshold and m2 >= s_threshold))


def team_tables():
    from . import tables
    return dict(cds=tables.p1_cds(), mss=tables.p1_mss(), s1=tables.p1_s1(), s2=tables.p1_s2())
