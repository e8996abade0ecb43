# =============================================================================
# window.py : bit-true guard search and window placement
# =============================================================================
"""Bit-true model of window control.

Follows the Window Control datapath document: mode of a search (3.1),
windows and stride (3.2), late search (3.3), correlation and window sums
(4.1, 4.2), balance angles and decision (4.3, 4.4), vectoring CORDIC (4.5),
guard result and placement of the first windows (5), slot boundaries and
window commands (6), and delay profile and placement (7).
"""

import numpy as np

from . import carriers, cordic

ANCHOR_ADVANCE_CAP = 128

GUARD_NAMES = ("1/128", "1/32", "1/16", "19/256", "1/8", "19/128", "1/4")
S2_FFT = {0: "2K", 1: "8K", 2: "4K", 3: "1K", 4: "16K", 5: "32K", 6: "8K", 7: "32K"}
S2_GUARD_MASK = {1: 0b1010110, 5: 0b0010110, 6: 0b0101001, 7: 0b0101001}
FFT_LOG2 = {"1K": 10, "2K": 11, "4K": 12, "8K": 13, "16K": 14, "32K": 15}
STRIDES = (1, 2, 4, 8, 16)
CORDIC_WIDTH = 46
CORDIC_ITER = 12
FIRST_SLOT_MARGIN = 64
SHARE_GATE = 2862
# floor(log2 G) = log2 N - GUARD_LOG[g]
GUARD_LOG = (7, 5, 4, 4, 3, 3, 2)


def guard_len(size, guard_code):
    n = 1 << FFT_LOG2[size]
    return {0: n >> 7, 1: n >> 5, 2: n >> 4, 3: (n >> 8) * 19, 4: n >> 3,
            5: (n >> 7) * 19, 6: n >> 2}[guard_code]


# =============================================================================
# Mode of a search
# =============================================================================


def search_mode(s2, depth=4096):
    """FFT size, candidate lengths, compared symbols C and stride for an S2 value."""
    mode = (s2 >> 1) & 7
    size = S2_FFT[mode]
    mask = S2_GUARD_MASK.get(mode, 0b1111111)
    lengths = {g: guard_len(size, g) for g in range(7) if mask >> g & 1}
    compared = 7 if len(lengths) == 7 else 3
    total = sum(2 * length for length in lengths.values())
    stride = next((s for s in STRIDES if total <= s * depth), STRIDES[-1])
    return dict(size=size, n=1 << FFT_LOG2[size], lengths=lengths, compared=compared,
                stride=stride)


def first_symbol(n, guard, longest, compared):
    """Smallest k >= 2 with k (N + G) at or past the end of the search plus 64."""
    period = n + guard
    limit = (3 + compared) * (n + longest) + FIRST_SLOT_MARGIN
    return max(2, -(-limit // period))


def first_symbol_for(s2, guard_code, depth=4096):
    mode = search_mode(s2, depth)
    return first_symbol(mode["n"], mode["lengths"][guard_code], max(mode["lengths"].values()),
                        mode["compared"])


# =============================================================================
# Guard search
# =============================================================================


def window_sums(td_re, td_im, end, n, period, length, stride, symbol, lag=0):
    """(pre, main) complex sums and main-half energy of one candidate window,
    each sample paired with the sample N + lag later."""
    offsets = np.arange(symbol * period - length, symbol * period + length, stride)
    index = end + offsets
    a_re = np.asarray(td_re[index], np.int64)
    a_im = np.asarray(td_im[index], np.int64)
    b_re = np.asarray(td_re[index + n + lag], np.int64)
    b_im = np.asarray(td_im[index + n + lag], np.int64)
    c_re = a_re * b_re + a_im * b_im
    c_im = a_im * b_re - a_re * b_im
    energy = a_re * a_re + a_im * a_im + b_re * b_re + b_im * b_im
    pre = offsets < symbol * period
    main = ~pre
    return (complex(int(np.sum(c_re[pre])), int(np.sum(c_im[pre]))),
            complex(int(np.sum(c_re[main])), int(np.sum(c_im[main]))),
            int(np.sum(energy[main])))


def lag_trial(td_re, td_im, end, mode, start_offset):
    """Partner lag of the search from the main halves of symbol 1.

    Lags -L to L with L = N / 16384 are tried. Each term goes to the trial
    sum of its lag, shifted right by floor(log2 G) - log2 s of the shortest
    candidate whose window holds it, and the lag of the largest sum, measured
    as max(h, h - h/8 + l/2), is taken. A tie keeps the later lag. A search
    that starts at offset N or later keeps lag 0.
    """
    n = mode["n"]
    span = n >> 14
    if span == 0 or start_offset >= n:
        return 0
    stride = mode["stride"]
    stride_log = stride.bit_length() - 1
    log2n = FFT_LOG2[mode["size"]]
    shift = {}
    for g in sorted(mode["lengths"], reverse=True):
        length = mode["lengths"][g]
        for m in range(n + length, n + 2 * length, stride):
            shift[m] = log2n - GUARD_LOG[g] - stride_log
    offsets = np.array(sorted(shift), np.int64)
    shifts = np.array([shift[m] for m in offsets], np.int64)
    index = end + offsets
    a_re = np.asarray(td_re[index], np.int64)
    a_im = np.asarray(td_im[index], np.int64)
    mags = []
    for lag in range(span, -span - 1, -1):
        b_re = np.asarray(td_re[index + n + lag], np.int64)
        b_im = np.asarray(td_im[index + n + lag], np.int64)
        c_re = int(np.sum((a_re * b_re + a_im * b_im) >> shifts))
        c_im = int(np.sum((a_im * b_re - a_re * b_im) >> shifts))
        mags.append(int(corr_magnitude(np.int64(c_re), np.int64(c_im))))
    return span - int(np.argmax(mags))


def magnitude(value):
    mag, _ = cordic.vector(int(value.real), int(value.imag), CORDIC_WIDTH, CORDIC_ITER)
    return mag


def angle(x, y):
    _, phase = cordic.vector(x, y, CORDIC_WIDTH, CORDIC_ITER)
    return phase - 65536 if phase >= 32768 else phase


def search(td_re, td_im, end, s2, start_offset, depth=4096):
    """Guard result for a P1 ending at index end.

    start_offset is the offset from end of the first TD sample strobed with
    or after acq_start_i. Returns found, guard code, first_sym, the partner
    lag and the per-candidate metrics (Ar, Aq, d, share angle, gate).
    """
    mode = search_mode(s2, depth)
    n = mode["n"]
    lengths = mode["lengths"]
    compared = mode["compared"]
    stride = mode["stride"]
    longest = max(lengths.values())
    if start_offset >= 2 * n:
        return dict(found=0, guard=0, first_sym=0, late=True, metrics={}, size=mode["size"],
                    stride=stride, compared=compared, lag=0)

    lag = lag_trial(td_re, td_im, end, mode, start_offset)
    metrics = {}
    for g in sorted(lengths, key=lambda code: lengths[code]):
        length = lengths[g]
        period = n + length
        rp, rm, _ = window_sums(td_re, td_im, end, n, period, length, stride, 2, lag)
        qp = qm = 0j
        energy = 0
        for k in range(3, 3 + compared):
            pre, main, e = window_sums(td_re, td_im, end, n, period, length, stride, k, lag)
            qp += pre
            qm += main
            energy += e

        main_mag = magnitude(qm)
        a_r = angle(magnitude(rp), magnitude(rm))
        a_q = angle(magnitude(qp), main_mag)
        metrics[g] = dict(ar=a_r, aq=a_q, d=abs(a_q - a_r), share=angle(energy, main_mag),
                          energy=energy)

    # gate and share of the strongest candidate, then the smallest distance
    strongest = max(m["share"] for m in metrics.values())
    best = None
    for g in sorted(lengths, key=lambda code: lengths[code]):
        m = metrics[g]
        m["gate"] = m["share"] > SHARE_GATE and 16 * m["share"] >= 13 * strongest
        if m["gate"] and (best is None or m["d"] < metrics[best]["d"]):
            best = g

    if best is None:
        return dict(found=0, guard=0, first_sym=0, late=False, metrics=metrics,
                    size=mode["size"], stride=stride, compared=compared, lag=lag)
    return dict(found=1, guard=best, first_sym=first_symbol(n, lengths[best], longest, compared),
                late=False, metrics=metrics, size=mode["size"], stride=stride, compared=compared,
                lag=lag)


# =============================================================================
# Acquisition placement
# =============================================================================
PLACE_MARGIN = 64


def placement_windows(length, stride):
    """Placement windows: eight where a bin holds one term a window."""
    return 2 if length >= 32 * stride else 8


def placement_symbol(n, length, freeze):
    """Smallest k whose window partners, from (k + 1)(N + G) - 2G, follow the freeze."""
    period = n + length
    return -(-(freeze + 2 * length) // period) - 1


PHASE_BITS = 8


def corr_magnitude(re, im):
    """|c| as max(h, h - h/8 + l/2) of the larger and smaller part."""
    high = np.maximum(np.abs(re), np.abs(im))
    low = np.minimum(np.abs(re), np.abs(im))
    return np.maximum(high, high - (high >> 3) + (low >> 1))


def zone_end(bins, top, low, high, length, log_bins):
    """End of the quiet span in samples from the window start: the start of
    the useful part of the earliest path. The part of the bin above the run
    that lies below the level of the next bin up gives the thirty-second of
    a bin."""
    count = len(bins)
    if top == count - 1:
        return 2 * length
    edge = int(bins[top + 1])
    loud = int(bins[top + 2]) if top + 2 < count else high
    rem = (loud - edge) << 5 if loud > edge else 0
    divisor = loud - low if loud > low else 0
    frac = min(rem // divisor, 31) if divisor else 0
    pos = ((top + 1) << 5) + frac
    return (pos * length + (1 << (log_bins + 4))) >> (log_bins + 5)


def placement(td_re, td_im, end, s2, guard_code, depth=4096):
    """Advance of the first windows from the prefix difference of the symbols
    after the search.

    Returns the advance A (samples before the end of the guard), the advance
    Az of the end of the quiet span, the offset from end of the first
    boundary that may carry a window, the bins and the quiet-span position u
    (half bins, 4 fraction bits).
    """
    mode = search_mode(s2, depth)
    n = mode["n"]
    stride = mode["stride"]
    compared = mode["compared"]
    length = mode["lengths"][guard_code]
    longest = max(mode["lengths"].values())
    freeze = (3 + compared) * (n + longest) + FIRST_SLOT_MARGIN
    period = n + length
    first = max(3 + compared, placement_symbol(n, length, freeze))
    log_bins = 4 if 16 * stride <= length else 3
    count = 2 << log_bins
    bins = np.zeros(count, dtype=np.int64)
    windows = placement_windows(length, stride)
    # compared main sum of the chosen guard, halved to 8 bits, and its magnitude
    phase = 0j
    for k in range(3, 3 + compared):
        phase += window_sums(td_re, td_im, end, n, period, length, stride, k)[1]
    phase_re, phase_im = int(phase.real), int(phase.imag)
    limit = 1 << (PHASE_BITS - 1)
    while not (-limit <= phase_re < limit and -limit <= phase_im < limit):
        phase_re >>= 1
        phase_im >>= 1
    scale = int(corr_magnitude(np.int64(phase_re), np.int64(phase_im)))
    for k in range(first, first + windows):
        offsets = np.arange(k * period - length, k * period + length, stride)
        a_re = np.asarray(td_re[end + offsets], np.int64)
        a_im = np.asarray(td_im[end + offsets], np.int64)
        b_re = np.asarray(td_re[end + offsets + n], np.int64)
        b_im = np.asarray(td_im[end + offsets + n], np.int64)
        energy = a_re ** 2 + a_im ** 2 + b_re ** 2 + b_im ** 2
        corr = (a_re * b_re + a_im * b_im) * phase_re + (a_im * b_re - a_re * b_im) * phase_im
        weigh = energy * scale - 2 * corr
        pos = offsets - (k * period - length)
        np.add.at(bins, (pos << log_bins) // length, np.where(weigh < 0, 0, weigh >> PHASE_BITS))
    low = int(bins.min())
    high = int(bins.max())
    run_level = 2 * low + ((high - low) >> 6)
    weight_level = low + ((high - low) >> 1)
    # the run below run_level around the first lowest bin, one bin each side
    top = bottom = int(np.argmin(bins))
    while top + 1 < count and bins[top + 1] < run_level:
        top += 1
    while bottom > 0 and bins[bottom - 1] < run_level:
        bottom -= 1
    span = range(max(bottom - 1, 0), min(top + 1, count - 1) + 1)
    quiet = [max(0, weight_level - int(bins[i])) if i in span else 0 for i in range(count)]
    q0 = sum(quiet)
    q1 = sum(i * v for i, v in enumerate(quiet))
    if q0 == 0:
        u = None
        advance = zone_advance = length >> 1
    else:
        u = (16 * (2 * q1 + q0)) // q0
        x = (u * length + (1 << (log_bins + 4))) >> (log_bins + 5)
        advance = min(max(2 * length - x, 0), length - 1)
        zone_advance = min(2 * length - zone_end(bins, top, low, high, length, log_bins), length - 1)
    ready = (first + windows) * period - stride + PLACE_MARGIN
    return dict(advance=advance, zone_advance=zone_advance, ready=ready, first=first, bins=bins,
                u=u, log_bins=log_bins)


# =============================================================================
# Symbol timer
# =============================================================================


def window_advance(size, guard_code, advance):
    """Samples that the window moves into the guard on an anchored grid, at
    most half of it and at most 128."""
    guard = guard_len(size, guard_code)
    return min(int(advance), guard >> 1, ANCHOR_ADVANCE_CAP)


KEPT_ANCHOR_SLACK = 888


def anchor_keeps(lead, fef_len):
    """The anchor after a timed FEF of BANK_FEF_LEN fef_len surely keeps a
    grid whose windows lead by A + Dt = lead. A longer lead can fail the
    first-symbol test, and the anchor then starts as a plain one."""
    return lead < fef_len - KEPT_ANCHOR_SLACK


def window_starts(end, size, guard_code, slots, advance, first_sym=2, ready=0):
    """Window start per slot of a searched grid, the first slot at symbol
    first_sym after P1.

    slots is a list of slot names; each symbol slot advances by N + G, a P1
    slot by 2048. advance is the placed advance A, and a slot whose
    boundary lies less than ready samples after end gets no window. Returns
    (slot, boundary, window start or None).
    """
    n = 1 << FFT_LOG2[size]
    g = guard_len(size, guard_code)
    offset = g - advance
    boundary = end + first_sym * (n + g)
    out = []
    for slot in slots:
        if slot == "P1":
            out.append((slot, boundary, None))
            boundary += 2048
        else:
            out.append((slot, boundary, boundary + offset if boundary - end >= ready else None))
            boundary += n + g
    return out


# =============================================================================
# Window against the transmitted symbol
# =============================================================================
# A TD sample leaves input conditioning 23 clocks after the input strobe that
# made it, and the timer sends its tick two clocks after the boundary sample.
TD_LATENCY = 25
WIN_ADVANCE_RESET = 255
FARROW_DELAY = 4
ISI_TOLERANCE = 1.0


def input_sample(cycle, strobes, strobe_cycle, spacing, latency=TD_LATENCY):
    """Input position of the TD sample that a tick in clock cycle stands for.

    strobes counts the input samples accepted before that clock and
    strobe_cycle is the clock of the newest one. Strobes are spacing clocks
    apart, so the TD sample was made by the newest strobe at or before
    cycle - latency. The Farrow output lies FARROW_DELAY input samples behind
    the strobe, plus a fraction mu taken as one half.
    """
    made = cycle - latency
    back = 0 if strobe_cycle <= made else -(-(strobe_cycle - made) // spacing)
    return strobes - 1 - back - FARROW_DELAY + 0.5


def late_ticks(tick_index, tick_input, ratio, slack=2.0):
    """Input positions with late ticks taken from the two ticks after them.

    The first boundary of an anchored grid normally lies in the past and is
    ticked at the next sample, so its clock stands for a later TD sample than
    its index. Such a tick lies more than slack input samples behind the line
    through the next two ticks, when those two agree with the nominal ratio
    within the tracking range.
    """
    fixed = list(tick_input)
    for i in range(len(tick_input) - 2):
        near, far = i + 1, i + 2
        span = tick_index[far] - tick_index[near]
        if tick_index[near] <= tick_index[i] or span <= 512:
            continue
        measured = (tick_input[far] - tick_input[near]) / span
        if abs(measured / ratio - 1) > 1e-3:
            continue
        predicted = tick_input[near] - (tick_index[near] - tick_index[i]) * measured
        if tick_input[i] - predicted > slack:
            fixed[i] = predicted
    return fixed


def local_ratio(tick_index, tick_input, order):
    """Input samples per TD sample around a tick, from the ticks beside it."""
    for other in (order + 1, order - 1):
        if 0 <= other < len(tick_index) and tick_index[other] != tick_index[order]:
            span = tick_index[other] - tick_index[order]
            if abs(span) > 512:
                return (tick_input[other] - tick_input[order]) / span
    raise ValueError("no tick beside tick %d to measure the ratio" % order)


def isi_free_zone(guard, delays):
    """Window starts against the useful part that hold no other symbol.

    Every path of delay d carries the symbol over [u - G + d, u + N + d), so
    the window [w, w + N) sees one symbol from every path exactly when
    u - G + max(d) <= w <= u + min(d).
    """
    return -guard + max(delays), min(delays)


# =============================================================================
# Prefix mean delay
# =============================================================================
PREFIX_BINS = 16
PREFIX_LEAK = 4
PREFIX_WINDOWS = 16
PREFIX_K_MAX = 511


def prefix_bins(td_re, td_im, boundary, n, guard, stride):
    """R(i), exact sums of the terms a conj(b) of the tracking window that
    starts G/2 before the boundary and holds the offsets o below 2G, in bins
    i = floor(8 o / G)."""
    offsets = np.arange(0, 2 * guard, stride)
    index = boundary - (guard >> 1) + offsets
    a_re = np.asarray(td_re[index], np.int64)
    a_im = np.asarray(td_im[index], np.int64)
    b_re = np.asarray(td_re[index + n], np.int64)
    b_im = np.asarray(td_im[index + n], np.int64)
    bins = (8 * offsets) // guard
    r_re = [0] * PREFIX_BINS
    r_im = [0] * PREFIX_BINS
    for i, c_re, c_im in zip(bins, a_re * b_re + a_im * b_im, a_im * b_re - a_re * b_im):
        r_re[i] += int(c_re)
        r_im[i] += int(c_im)
    return r_re, r_im


class PrefixMean:
    """Leaky sums W0 and W1 of the published tracking windows and the mean
    delay dm of the paths from the slot boundary. They are cleared at a
    guard search start and at a timer stop, except a stop with an anchor
    that continues the grid, and a reading waits for sixteen windows."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.w0 = 0
        self.w1 = 0
        self.count = 0

    def publish(self, r_re, r_im):
        """Bins of one published window, projected on the signs of their sums."""
        sum_re = sum(r_re)
        sum_im = sum(r_im)
        odd_re = sum((2 * i + 1) * v for i, v in enumerate(r_re))
        odd_im = sum((2 * i + 1) * v for i, v in enumerate(r_im))
        w0 = abs(sum_re) + abs(sum_im)
        w1 = (-odd_re if sum_re < 0 else odd_re) + (-odd_im if sum_im < 0 else odd_im)
        self.w0 = self.w0 - (self.w0 >> PREFIX_LEAK) + w0
        self.w1 = self.w1 - (self.w1 >> PREFIX_LEAK) + w1
        self.count = min(self.count + 1, PREFIX_WINDOWS)

    @property
    def ready(self):
        return self.count >= PREFIX_WINDOWS

    def delay(self, guard):
        """dm in samples from the slot boundary, resolution G / 256."""
        k = 0 if self.w1 <= 0 or self.w0 == 0 else min((16 * self.w1) // self.w0, PREFIX_K_MAX)
        return ((k * guard) >> 8) - guard


def ideal_prefix_bins(guard, delays, powers, scale=1 << 16):
    """Noise-free bins of a tracking window for paths of the given delays
    from the slot boundary, scaled to integers. A path adds its power over
    its own prefix, the offsets d + G/2 to d + 3G/2 of the window, clipped
    to the window."""
    edges = np.arange(PREFIX_BINS + 1) * guard / 8.0
    r_re = []
    for low, high in zip(edges[:-1], edges[1:]):
        total = 0.0
        for delay, power in zip(delays, powers):
            start = delay + guard / 2.0
            total += power * max(0.0, min(high, start + guard) - max(low, start))
        r_re.append(int(round(total * scale)))
    return r_re, [0] * PREFIX_BINS


# =============================================================================
# Delay profile and placement
# =============================================================================
AUX_N = 1024
DP_LEAD_SYMS = 2
PROFILE_M0 = {"1/128": 3, "1/32": 1}
PROFILE_SIDE_LOBE = 2.0
PROFILE_CAP_GUARD = 51
PROFILE_CAP_LOBES = 192
PROFILE_CAP_AXIS = 896
PROFILE_QUALITY_COUNT = 128
PROFILE_QUALITY_LONG = 16
PROFILE_QUALITY_SHORT = 12


def profile_decimation(guard, spacing_log2, miso=False):
    """m, so that the profile spans at least four guards where the grid
    allows. A MISO grid is taken on its even values only, where the second
    transmitter carries no alternating sign."""
    return max(1 if miso else 0, PROFILE_M0.get(guard, 0) - spacing_log2)


def bin_exponent(n, spacing_log2, m):
    """e, where one bin is 2^e / 3 samples."""
    return int(n).bit_length() - 1 - 10 - spacing_log2 - m


def profile_power(grid, m):
    """P(b) of the conjugated, decimated grid values through a 1K transform."""
    grid = np.asarray(grid, dtype=complex)
    step = 1 << m
    taken = np.conj(grid[::step][:AUX_N])
    loaded = np.zeros(AUX_N, dtype=complex)
    loaded[:len(taken)] = taken
    return np.abs(np.fft.fft(loaded)) ** 2


def reference_bin(r, e):
    return (3 * r * 64) >> (e + 6)


def bin_delay(v, e):
    """cv(v): scan position against bin 0 to samples, rounded as specified."""
    return (v * 21846 * (1 << (e + 6)) + (1 << 21)) >> 22


def scan_reference(mean_delay, advance, reference):
    """r, the prefix mean delay dm as the profile shows it: dm + A + Dr."""
    return mean_delay + advance + reference


def arc_cap(guard, e):
    """Largest path spread a reading may have, in bins: G + G/16 + 4
    samples, and never more than seven eighths of the axis."""
    return min(PROFILE_CAP_AXIS, (PROFILE_CAP_GUARD * guard + PROFILE_CAP_LOBES) >> (e + 4))


def profile_strong(peak, total, count):
    """The strongest bin stands out of the mean bin power by the quality
    factor of the load length, so a profile of noise places nothing."""
    factor = PROFILE_QUALITY_LONG if count >= PROFILE_QUALITY_COUNT else PROFILE_QUALITY_SHORT
    return peak > 0 and peak * AUX_N >= factor * total


def clip_weight(power, peak):
    """Power of a hit on the 8-bit scale of the clip pass."""
    return int(power) >> max(0, int(peak).bit_length() - 8)


def clipped_sums(hits, weights, first, last, offset, half):
    """(D, N) of a reading whose arc runs from first to last: D sums the
    weight of each hit times the part of the tracking window that its path
    covers, and N that product times twice the distance of the clipped path
    centre from the prefix mean. offset is the prefix mean in bins from the
    slot boundary and half the half guard in bins."""
    d_sum = 0
    n_sum = 0
    for q, w in zip(hits, weights):
        p = q + AUX_N * ((last - q) // AUX_N)
        y = p + offset
        cover = max(0, 2 * half - max(0, y - half) - max(0, -half - y))
        if y > half:
            twice = y + half - 2 * offset
        elif y < -half:
            twice = y - half - 2 * offset
        else:
            twice = 2 * p
        d_sum += w * cover
        n_sum += w * cover * twice
    return d_sum, n_sum


def scan_arc(power, br, threshold, e, guard, count=AUX_N, miso=False, boundary_bin=None):
    """(first, last, peak) scan positions of the path arc, or None for a
    profile without power, below the quality factor or with no reading
    inside the cap.

    A reading of the circular axis is the arc left by one gap between
    neighbouring hits. Of the readings within the cap, the one whose
    power-weighted mean of its hits, taken modulo the axis, lies nearest
    the reference is taken, the first in scan order on equal values and the
    gap from the last hit round to the first one last. Where two readings
    can fit, boundary_bin is the slot boundary as the profile shows it, and
    the runner-up replaces that reading when the mean that the tracking
    windows would give for it, with its paths clipped to the window, lies
    nearer the prefix mean. In a MISO profile the peak of the earliest path
    is climbed to from the first bin of the arc within 9 dB of the
    strongest.
    """
    power = np.asarray(power)
    peak = power.max()
    if not profile_strong(peak, power.sum(), count):
        return None
    order = (br + np.arange(AUX_N)) % AUX_N
    hit = power[order] * 65536 >= threshold * peak
    hits = [int(q) for q in np.flatnonzero(hit)]
    q0, q1 = hits[0], hits[-1]
    cap = arc_cap(guard, e)

    # hit sums of the second pass
    weights = [power[order[q]].item() for q in hits]
    total = sum(weights)
    spread_sum = sum(w * (AUX_N - q) for w, q in zip(weights, hits))
    readings = []
    below = 0
    for index in range(len(hits) - 1):
        below += weights[index]
        before, after = hits[index], hits[index + 1]
        if AUX_N - (after - before) <= cap:
            readings.append((AUX_N * below - spread_sum, after - AUX_N, before))
    if q1 - q0 <= cap:
        readings.append((AUX_N * total - spread_sum, q0, q1))
    if not readings:
        return None

    # mean of each reading modulo the axis, then the nearest to the
    # reference and the runner-up
    best = None
    second = None
    for centre, first, last in readings:
        if centre >= (AUX_N >> 1) * total:
            centre, first, last = centre - AUX_N * total, first - AUX_N, last - AUX_N
        elif centre < -(AUX_N >> 1) * total:
            centre, first, last = centre + AUX_N * total, first + AUX_N, last + AUX_N
        reading = (abs(centre), first, last)
        if best is None or reading[0] < best[0]:
            best, second = reading, best
        elif second is None or reading[0] < second[0]:
            second = reading
    _, first, last = best

    # clip pass
    if boundary_bin is not None and second is not None and cap >= AUX_N >> 1:
        offset = br - boundary_bin
        half = (3 * guard * 64) >> (e + 7)
        scaled = [clip_weight(w, peak) for w in weights]
        d_best, n_best = clipped_sums(hits, scaled, best[1], best[2], offset, half)
        d_next, n_next = clipped_sums(hits, scaled, second[1], second[2], offset, half)
        if d_next > 0 and (d_best == 0 or abs(n_next) * d_best < abs(n_best) * d_next):
            _, first, last = second

    top = first
    if miso:
        while not (hit[top % AUX_N] and power[order[top % AUX_N]] * 8 >= peak):
            top += 1
        while power[order[(top + 1) % AUX_N]] >= power[order[top % AUX_N]]:
            top += 1
    return first, last, top


def scan_paths(power, br, threshold, e, guard, count=AUX_N, boundary_bin=None):
    """(pf, pl, pm) in samples from the phase reference, or None (section
    7.5), where pm is the mean of the two, rounded once."""
    arc = scan_arc(power, br, threshold, e, guard, count, boundary_bin=boundary_bin)
    if arc is None:
        return None
    return (bin_delay(br + arc[0], e), bin_delay(br + arc[1], e),
            bin_delay(2 * br + arc[0] + arc[1], e - 1))


def place(first, last, mean, guard, advance, offset, reference):
    """New placement offset Dt for paths at first and last, whose mean is
    mean (section 7.6)."""
    move = offset - reference
    margin = guard >> 4
    if first + move >= margin and last + move <= guard - margin:
        return offset
    middle = (guard >> 1) - mean
    return int(np.clip(reference + middle, -(guard >> 1) - advance,
                       min(guard - advance - 1, offset + guard)))


def placement_target(delays, guard):
    """Window start against the useful part that a placement from the true
    path delays gives: the middle of the ISI-free zone."""
    low, high = isi_free_zone(guard, delays)
    return 0.5 * (low + high)


def placement_tolerance(n, guard, dx, miso=False):
    """Samples a placed window may lie from the target: the largest bin of a
    P2 or data profile, the side lobes and the index mapping."""
    sl = max(0, int(dx // 3).bit_length() - 1)
    e = max(bin_exponent(n, 0, profile_decimation(guard, 0, miso)),
            bin_exponent(n, sl, profile_decimation(guard, sl, miso)))
    return (2.0 ** e) / 3 + PROFILE_SIDE_LOBE + ISI_TOLERANCE


PROFILE_LOBE_CELLS = 2.5


def path_tolerance(size, guard, dx, miso=False):
    """Samples a measured path may lie from the channel's: the side lobes
    above dp_threshold reach up to 2.5 resolution cells of a P2 or data
    profile (the axis over the values loaded), and never less than the
    placement tolerance."""
    n = 1 << FFT_LOG2[size]
    widest = 0.0
    for spacing_log2 in {0, max(0, int(dx // 3).bit_length() - 1)}:
        m = profile_decimation(guard, spacing_log2, miso)
        step = 3 << spacing_log2
        loaded = min(AUX_N, (((carriers(size) - 1) // step) >> m) + 1)
        widest = max(widest, n / (step << m) / loaded)
    return max(PROFILE_LOBE_CELLS * widest + ISI_TOLERANCE, placement_tolerance(n, guard, dx, miso))


# =============================================================================
# Phase reference
# =============================================================================


def miso_reference(n, guard, guard_samples, grid, window_offset, threshold, mean_delay):
    """Start of the MISO phase reference window against the useful part.

    grid holds the P2 grid values of a window that starts window_offset
    samples from the useful part, and mean_delay is the power-weighted mean
    delay of the paths on the same scale, which the prefix mean gives. Their
    delay profile (sections 7.4 and 7.5, even values only) gives the peak of
    the earliest path, measured from that window, and the reference starts
    at it (section 7.6).
    """
    m = profile_decimation(guard, 0, miso=True)
    e = bin_exponent(n, 0, m)
    power = profile_power(grid, m)
    count = min(AUX_N, (len(grid) + (1 << m) - 1) >> m)
    br = reference_bin(int(np.floor(mean_delay - window_offset)), e)
    arc = scan_arc(power, br, threshold, e, guard_samples, count, miso=True)
    if arc is None:
        return window_offset
    return window_offset + bin_delay(br + arc[2], e)
