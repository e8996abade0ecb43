# =============================================================================
# float_rx.py : floating-point receiver with ideal timing
# =============================================================================

import numpy as np

from . import carrier_bin
from . import input_cond
from . import tables
from . import window
from . import eq_demap
from .tx import (CAR_CONT, CAR_DATA, CAR_EDGE, CAR_P2, CAR_SCAT, constellation,
                 labels_to_bits, pilot_values)

# =============================================================================
# Front end
# =============================================================================


# TD sample k lies at input position k R - 2 (Input Conditioning, section
# 3.1). The float front end keeps that phase, because at the transmitter's own
# instants the signal carries no tail of the neighbouring symbol, which costs
# a guard of 8 samples up to 1.6 dB of MER. Whole samples are dropped to keep
# the index within half a sample of the transmitter's.
RESAMPLER_LEAD = 2


def front_start(ratio):
    """Input position of TD sample 0 of the float front end."""
    return np.round(RESAMPLER_LEAD / ratio) * ratio - RESAMPLER_LEAD


def farrow_resample(x, ratio, count=None, start=0.0):
    """Eight-tap Farrow interpolation at input positions start + k * ratio.

    This is the floating-point form of the input-conditioning resampler, so
    the float receiver sees the same interpolation error as the design.
    """
    x = np.asarray(x, dtype=complex)
    if count is None:
        count = int(np.floor((len(x) - 5 - start) / ratio))
    return farrow_at(x, start + np.arange(count) * ratio)


def farrow_at(x, position):
    """Farrow interpolation of x at the given input positions."""
    coef = np.array(input_cond.FARROW_C, dtype=float) / 65536.0
    base = np.floor(position).astype(np.int64)
    base = np.clip(base, -input_cond.TAPS, len(x))
    mu = (position - base)[:, None]
    weights = coef[0] + mu * (coef[1] + mu * (coef[2] + mu * coef[3]))
    padded = np.concatenate([np.zeros(input_cond.TAPS + 3, complex), x, np.zeros(5, complex)])
    taps = padded[base[:, None] + input_cond.TAPS + np.arange(input_cond.TAPS)[None, :]]
    return np.sum(weights * taps, axis=1)


# =============================================================================
# Demodulation
# =============================================================================


def fft_symbol(samples, first, cfg):
    """Active carriers of the N samples from first, at the transmitter scale."""
    block = samples[first:first + cfg.n]
    spectrum = np.fft.fft(block) * np.sqrt(cfg.k_total) / cfg.n
    return spectrum[carrier_bin(np.arange(cfg.k_total), cfg.size, cfg.ext)]


def pilot_grid(cls):
    return (cls == CAR_SCAT) | (cls == CAR_EDGE) | (cls == CAR_P2)


def freq_interpolate(grid_values, dx, taps, first_tap, k_total):
    """Every carrier from values on carriers 0, dx, 2dx, ...

    Grid indices outside the band take the nearest grid value.
    """
    k = np.arange(k_total)
    base = k // dx
    phase = k % dx
    out = np.zeros(k_total, dtype=complex)
    last = len(grid_values) - 1
    for tap in range(taps.shape[1]):
        index = np.clip(base + first_tap + tap, 0, last)
        out += taps[phase, tap] * grid_values[index]
    return out


# =============================================================================
# Channel estimation
# =============================================================================


class FrameEstimator:
    """LS pilots, linear time interpolation and tap-based frequency interpolation."""

    def __init__(self, cfg, taps_by_dx, first_tap=-3):
        self.cfg = cfg
        self.taps = taps_by_dx
        self.first_tap = first_tap

    def ls(self, slot, sym_idx, carriers_rx):
        cls, values = pilot_values(self.cfg, slot, sym_idx)
        mask = pilot_grid(cls)
        ls = np.zeros(self.cfg.k_total, dtype=complex)
        ls[mask] = carriers_rx[mask] / values[mask]
        return ls, mask

    def own_pilots(self, ls, mask, dx):
        grid = np.arange(0, self.cfg.k_total, dx)
        values = ls[grid]
        if not np.all(mask[grid]):
            raise ValueError("grid carrier without a pilot")
        return freq_interpolate(values, dx, self.taps[dx], self.first_tap, self.cfg.k_total)

    def estimate(self, symbols_rx):
        """symbols_rx: list of (slot, sym_idx, carriers) for one frame in order."""
        cfg = self.cfg
        dx = cfg.dx
        grid = np.arange(0, cfg.k_total, dx)
        count = len(symbols_rx)
        ls_list = [self.ls(slot, l, y) for slot, l, y in symbols_rx]
        slots = [slot for slot, _, _ in symbols_rx]

        # pilot occurrences on the Dx grid, seeded by the last P2 and closed by FC
        values = np.array([ls[0][grid] for ls in ls_list])
        present = np.array([ls[1][grid] for ls in ls_list])
        rows = np.arange(count)[:, None]
        is_data = np.array([s == "DATA" for s in slots])
        past_ok = present & is_data[:, None]
        future_ok = past_ok.copy()
        p2_rows = [i for i, s in enumerate(slots) if s == "P2"]
        fc_rows = [i for i, s in enumerate(slots) if s == "FC"]
        if p2_rows:
            past_ok[p2_rows[-1]] = True
        if fc_rows:
            future_ok[fc_rows[0]] = True
        past = np.maximum.accumulate(np.where(past_ok, rows, -1), axis=0)
        future = np.minimum.accumulate(np.where(future_ok, rows, count)[::-1], axis=0)[::-1]

        estimates = []
        for index, (slot, l, _) in enumerate(symbols_rx):
            ls, mask = ls_list[index]
            if slot == "P2":
                estimates.append(self.own_pilots(ls, mask, 3))
                continue
            if slot == "FC":
                estimates.append(self.own_pilots(ls, mask, dx))
                continue
            p = past[index].copy()
            f = future[index].copy()
            f = np.where(f >= count, p, f)
            p = np.where(p < 0, f, p)
            column = np.arange(len(grid))
            h_past = values[p, column]
            h_future = values[f, column]
            span = np.where(f == p, 1, f - p)
            weight = np.where(f == p, 0.0, (index - p) / span)
            grid_values = h_past + (h_future - h_past) * weight
            estimate = freq_interpolate(grid_values, dx, self.taps[dx], self.first_tap, cfg.k_total)
            edge = cfg.k_total - 1
            estimate[edge] = ls[edge]
            estimates.append(estimate)
        return estimates


# =============================================================================
# Equalizer and demapper
# =============================================================================


def mmse(y, h, noise_var):
    """MMSE point, unbiased point and CSI (|H|^2 / noise)."""
    power = np.abs(h) ** 2
    product = np.conj(h) * y
    point = product / (power + noise_var)
    unbiased = product / np.maximum(power, 1e-30)
    csi = power / max(noise_var, 1e-30)
    return point, unbiased, csi


def matching_point(point, unbiased, csi_default):
    """Float point to compare with a design cell.

    A cell taken before any measured noise variance is equalized without the
    noise term, so its float counterpart is the zero-forcing point.
    """
    return unbiased if csi_default else point


def receiver_constellation(cons, rotated=False):
    """Points the demapper decides on, rotated by the angles of its document."""
    if not rotated or cons == "BPSK":
        return constellation(cons)
    return constellation(cons) * np.exp(1j * np.radians(eq_demap.ROTATION[cons][0]))


def maxlog_llr(x, csi_i, csi_q, cons, rotated=False):
    """Exhaustive max-log LLRs, positive for a 0 bit.

    x holds the equalized (I, Q) pairs already realigned for rotation, and
    each component carries its own CSI.
    """
    points = receiver_constellation(cons, rotated)
    bits = labels_to_bits(np.arange(len(points)), cons)
    llr = np.zeros((len(x), bits.shape[1]))
    for first in range(0, len(x), 4096):
        part = slice(first, first + 4096)
        dist = (csi_i[part, None] * (x.real[part, None] - points.real[None, :]) ** 2
                + csi_q[part, None] * (x.imag[part, None] - points.imag[None, :]) ** 2)
        for b in range(bits.shape[1]):
            one = bits[:, b] == 1
            llr[part, b] = np.min(dist[:, one], axis=1) - np.min(dist[:, ~one], axis=1)
    return llr


def maxlog_winners(x, csi_i, csi_q, cons, rotated=False):
    """Labels of the nearest point with each bit at 0 and at 1, shape (n, bits, 2)."""
    points = receiver_constellation(cons, rotated)
    bits = labels_to_bits(np.arange(len(points)), cons)
    dist = (csi_i[:, None] * (x.real[:, None] - points.real[None, :]) ** 2
            + csi_q[:, None] * (x.imag[:, None] - points.imag[None, :]) ** 2)
    winners = np.zeros((len(x), bits.shape[1], 2), dtype=np.int64)
    for b in range(bits.shape[1]):
        for value in (0, 1):
            labels = np.flatnonzero(bits[:, b] == value)
            winners[:, b, value] = labels[np.argmin(dist[:, labels], axis=1)]
    return winners


def realign_rotated(equalized, csi, fec_cells):
    """Pair the I of cell i with the Q of cell i + 1, cyclic in each block."""
    count = len(equalized)
    block = fec_cells if fec_cells > 0 else count
    x = np.zeros(count, dtype=complex)
    csi_q = np.zeros(count)
    for first in range(0, count, block):
        part = equalized[first:first + block]
        part_csi = csi[first:first + block]
        x[first:first + block] = part.real + 1j * np.roll(part.imag, -1)
        csi_q[first:first + block] = np.roll(part_csi, -1)
    return x, csi.copy(), csi_q


def mer_db(received, reference):
    error = np.sum(np.abs(received - reference) ** 2)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(error, 1e-30))


# =============================================================================
# Carrier and timing loops
# =============================================================================
# Updates reach the front end at the slot boundary two symbols after the
# measured one, which is where the design's FFT and tracking latency put them
# at every FFT size.
LOOP_DELAY = 2
# a sum is coherent where the amplitudes of its group sums reach 0.875 of
# its norm, the groups holding the carriers of one band of 512
GROUP_RATIO = 0.875
GROUP_LOG2 = 9
# FFT output LSBs squared of the smallest pilot product that a norm counts
PRODUCT_FLOOR = 4 << 11


def amplitude(terms):
    """Amplitude estimate max + min / 2 of each term of a sum."""
    high = np.maximum(np.abs(terms.real), np.abs(terms.imag))
    low = np.minimum(np.abs(terms.real), np.abs(terms.imag))
    return high + 0.5 * low


def coherent_groups(carriers, terms, floors):
    """The amplitudes of the group sums of a sum reach GROUP_RATIO of the
    norm of its terms, each counted at its floor or more."""
    norm = float(np.sum(np.maximum(amplitude(terms), floors)))
    groups = np.asarray(carriers) >> GROUP_LOG2
    sums = np.zeros(int(groups.max()) + 1 if len(groups) else 0, complex)
    np.add.at(sums, groups, terms)
    return norm > 0 and float(np.sum(amplitude(sums))) >= GROUP_RATIO * norm


class TrackedFrontEnd:
    """Resampler and NCO steered by the loops of the Pilot Tracking document.

    Same errors and integrator gains as the design (sections 5.1, 5.4, 6.3),
    in floating point: C += delta / 4N cycles per sample, and
    R = clamp(R - e ratio / 4N, +-ratio / 2048), with delta and e in turns.
    A symbol updates the loops only when it is the next symbol of the same
    frame as the previous one and its own sum is coherent (section 6.5),
    while the common phase chains across frames. Every sum is judged by the
    sums of its bands of 512 carriers. The model has no integer carrier
    check, so it keeps no checkpoint.

    floor is the product of two pilots, in carriers squared, that the norm
    counts at least for every term, PRODUCT_FLOOR over the square of the
    design's FFT output LSBs per carrier.
    """

    def __init__(self, x, ratio, cfo, hold=False, start=0.0, floor=0.0):
        self.x = np.asarray(x, dtype=complex)
        self.ratio = float(ratio)
        self.cfo = float(cfo)
        self.hold = hold
        self.floor = float(floor)
        self.carrier = 0.0
        self.timing = 0.0
        self.applied_carrier = 0.0
        self.applied_timing = 0.0
        self.position = float(start)
        self.phase = 0.0
        self.td = np.zeros(0, complex)
        # The integrators run ahead of the front end, which takes their
        # values only at the slot boundary each update reaches.
        self.pending = []           # (TD index, carrier, timing)
        self.previous = None        # (cfg, frame_idx, slot, sym_idx, y)
        self.cpe = 0.0
        self.history = []

    def generate(self, stop):
        chunks = [self.td]
        count = len(self.td)
        while count < stop:
            while self.pending and self.pending[0][0] <= count:
                _, self.applied_carrier, self.applied_timing = self.pending.pop(0)
            end = stop if not self.pending else min(stop, self.pending[0][0])
            length = end - count
            step = self.ratio + self.applied_timing
            freq = self.cfo + self.applied_carrier
            k = np.arange(length)
            samples = farrow_at(self.x, self.position + step * k)
            chunks.append(samples * np.exp(-2j * np.pi * (self.phase + freq * k)))
            self.position += step * length
            self.phase = (self.phase + freq * length) % 1.0
            count = end
        self.td = np.concatenate(chunks)

    def symbol(self, cfg, frame_idx, slot, sym_idx, first, boundary_ahead):
        """Carriers of one window, derotated by the common phase."""
        self.generate(first + cfg.n)
        block = self.td[first:first + cfg.n]
        spectrum = np.fft.fft(block) * np.sqrt(cfg.k_total) / cfg.n
        y = spectrum[carrier_bin(np.arange(cfg.k_total), cfg.size, cfg.ext)]
        cls, values = pilot_values(cfg, slot, sym_idx)

        delta, slope = None, None
        steer = False
        judged = False
        if self.previous is not None:
            p_cfg, p_frame, p_slot, p_idx, p_y = self.previous
            steer = frame_idx == p_frame and sym_idx == p_idx + 1
            p_cls, p_values = pilot_values(p_cfg, p_slot, p_idx)
            size = min(len(y), len(p_y))
            terms = (y[:size] * values[:size]) * np.conj(p_y[:size] * p_values[:size])
            floors = self.floor * np.abs(values[:size] * p_values[:size])
            if slot == "DATA" and p_slot == "DATA" and p_cfg is cfg:
                used = (cls[:size] == CAR_CONT) & (p_cls[:size] == CAR_CONT)
                upper = used & (np.arange(size) >= cfg.k_total >> 1)
                total = np.sum(terms[used])
                high = np.sum(terms[upper])
                low = total - high
                if high != 0 and low != 0:
                    slope = (np.angle(high) - np.angle(low)) / (2 * np.pi)
                    slope = (slope + 0.5) % 1.0 - 0.5
                judged = coherent_groups(np.flatnonzero(used), terms[used], floors[used])
            else:
                used = (values[:size] != 0) & (p_values[:size] != 0)
                total = np.sum(terms[used])
                judged = coherent_groups(np.flatnonzero(used), terms[used], floors[used])
            if total != 0:
                delta = np.angle(total) / (2 * np.pi)
                self.cpe += delta
        else:
            self.cpe = 0.0

        # loop filters
        gated = not judged
        if not self.hold and steer and not gated:
            if delta is not None:
                self.carrier += delta / (4 * cfg.n)
            if slope is not None:
                limit = self.ratio / 2048
                self.timing = float(np.clip(self.timing - slope * self.ratio / (4 * cfg.n),
                                            -limit, limit))
        if not self.hold and boundary_ahead is not None:
            self.pending.append((boundary_ahead, self.carrier, self.timing))
            self.pending.sort(key=lambda item: item[0])
        self.history.append(dict(cpe=self.cpe, delta=delta, slope=slope, steer=steer, gated=gated,
                                 carrier=self.carrier, timing=self.timing))
        self.previous = (cfg, frame_idx, slot, sym_idx, y)
        return y * np.exp(-2j * np.pi * self.cpe)


# =============================================================================
# Receiver
# =============================================================================


class FloatResult:
    def __init__(self):
        self.symbols = []   # dicts per delivered symbol
        self.cells = []     # per frame: MMSE points
        self.unbiased = []  # per frame: unbiased points
        self.csi = []
        self.llr = []       # per frame: list of arrays per segment


def receive(samples, tx_out, noise_var, window_offset=0, cfo=0.0, first_tap=-3,
            taps_by_dx=None, frames=None, loops=None, remove_slope=True):
    """Run the floating-point receiver over the elementary-rate samples.

    samples must be time-aligned with the transmitter output to within half a
    sample (front_start). window_offset moves every FFT window from the start
    of the useful part, either one value for every frame or a function of the
    frame's configuration, and cfo (cycles per sample) is removed before the
    FFT. noise_var is per sample. Without
    remove_slope the phase slope of the window offset is left to the channel
    estimate, as in the design.

    With loops (a dict of the input-rate samples, the nominal ratio and
    hold), the samples are ignored and the front end is a TrackedFrontEnd
    run over every symbol of the stream in order.
    """
    offset_of = window_offset if callable(window_offset) else (lambda cfg: window_offset)
    tracked = {}
    if loops is not None:
        tracked = tracked_spectra(tx_out, loops, cfo, offset_of)
    elif cfo:
        samples = samples * np.exp(-2j * np.pi * cfo * np.arange(len(samples)))
    result = FloatResult()
    result.loops = tracked.get("history", [])

    for frame in tx_out.frames:
        if frames is not None and frame.frame_idx not in frames:
            continue
        cfg = frame.cfg
        if not frame.symbols:
            continue
        taps = taps_by_dx
        if taps is None:
            taps = {}
            for dx in sorted({3, cfg.dx}):
                re, im = tables.fi_taps(dx, cfg.size, cfg.guard, first_tap)
                taps[dx] = (re + 1j * im) / tables.Q14
        carrier_noise = noise_var * cfg.k_total / cfg.n
        offset = offset_of(cfg)

        received = []
        for sym in frame.symbols:
            if loops is not None:
                y = tracked[(frame.frame_idx, sym.slot, sym.sym_idx)]
            else:
                y = fft_symbol(samples, sym.useful + offset, cfg)
            if offset and remove_slope:
                bins = carrier_bin(np.arange(cfg.k_total), cfg.size, cfg.ext)
                signed = np.where(bins >= cfg.n // 2, bins - cfg.n, bins)
                y = y * np.exp(-2j * np.pi * signed * offset / cfg.n)
            received.append((sym.slot, sym.sym_idx, y))
        estimates = FrameEstimator(cfg, taps, first_tap).estimate(received)

        cells = []
        unbiased = []
        csi = []
        for sym, (_, _, y), h in zip(frame.symbols, received, estimates):
            data = sym.cls == CAR_DATA
            point, plain, cell_csi = mmse(y[data], h[data], carrier_noise)
            cells.append(point)
            unbiased.append(plain)
            csi.append(cell_csi)
            result.symbols.append(dict(frame=frame.frame_idx, slot=sym.slot, sym_idx=sym.sym_idx,
                                       mer=mer_db(point, sym.carriers[data]),
                                       h=h, y=y))
        cells = np.concatenate(cells) if cells else np.zeros(0, complex)
        unbiased = np.concatenate(unbiased) if unbiased else np.zeros(0, complex)
        csi = np.concatenate(csi) if csi else np.zeros(0)
        result.cells.append(cells)
        result.unbiased.append(unbiased)
        result.csi.append(csi)
        result.llr.append(frame_llrs(cfg, unbiased, csi))
    return result


def frame_llrs(cfg, cells, csi):
    llrs = []
    starts = [s.start for s in cfg.segments] + [len(cells)]
    for index, seg in enumerate(cfg.segments):
        low = min(seg.start, len(cells))
        high = min(starts[index + 1], len(cells))
        if high <= low or seg.cell_form:
            llrs.append(None)
            continue
        if seg.rotated and seg.cons != "BPSK":
            x, csi_i, csi_q = realign_rotated(cells[low:high], csi[low:high], seg.fec_cells)
        else:
            x, csi_i, csi_q = cells[low:high], csi[low:high], csi[low:high]
        llrs.append(maxlog_llr(x, csi_i, csi_q, seg.cons, seg.rotated))
    return llrs


def tracked_spectra(tx_out, loops, cfo, offset_of):
    """Carriers of every symbol through the tracked front end, keyed by symbol."""
    front = TrackedFrontEnd(loops["input"], loops["ratio"], cfo, loops.get("hold", False),
                            front_start(loops["ratio"]), loops.get("floor", 0.0))
    ordered = [(frame, sym) for frame in tx_out.frames for sym in frame.symbols]
    out = {}
    for index, (frame, sym) in enumerate(ordered):
        ahead = None
        if index + LOOP_DELAY < len(ordered):
            later = ordered[index + LOOP_DELAY]
            ahead = later[1].useful - later[0].cfg.g
        out[(frame.frame_idx, sym.slot, sym.sym_idx)] = front.symbol(
            frame.cfg, frame.frame_idx, sym.slot, sym.sym_idx, sym.useful + offset_of(frame.cfg), ahead)
    out["history"] = front.history
    return out
