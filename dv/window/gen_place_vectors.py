#!/usr/bin/env python3
# =============================================================================
# gen_place_vectors.py : delay profile and placement vectors
# =============================================================================
"""Grid values and expected placements for tb_win_place.

The expected paths and offsets follow the Window Control datapath document,
section 7, written out here independently of the RTL. The aux transform is
the bit-true FFT pass model of dv/model.
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from zb_model import fft  # noqa: E402

GUARD_CODES = {"1/128": 0, "1/32": 1, "1/16": 2, "19/256": 3, "1/8": 4, "19/128": 5, "1/4": 6}
SIZE_CODES = {"1K": 0, "2K": 1, "4K": 2, "8K": 3, "16K": 4, "32K": 5}
P2_GRID_LAST = {"1K": 284, "2K": 568, "4K": 1136, "8K": 2272, "16K": 4544, "32K": 9088}
BINS = 1024
THIRD = 21846
CAP_GUARD = 51
CAP_LOBES = 192
CAP_AXIS = 896
QUALITY_COUNT = 128


def guard_len(size, guard):
    n = 1024 << SIZE_CODES[size]
    return {0: n >> 7, 1: n >> 5, 2: n >> 4, 3: (n >> 8) * 19, 4: n >> 3,
            5: (n >> 7) * 19, 6: n >> 2}[GUARD_CODES[guard]]


def sat16(value):
    return max(-32768, min(32767, value))


# =============================================================================
# Section 7 of the window control document
# =============================================================================


class Placer:
    """Placement state of one timer run: offset Dt, reference Dr, placed."""

    def __init__(self, advance):
        self.advance = advance
        # the bench drives the quiet-span advance as half the window advance
        self.zone_advance = advance >> 1
        self.offset = 0
        self.reference = 0
        self.placed = False
        self.pending = False
        self.earliest = 0
        self.last_guard = 0

    def relatch(self, miso):
        """Dr taken at the first P2 window of a frame (section 7.6)."""
        self.reference = self.miso_reference() if miso else self.offset
        self.pending = False

    def miso_reference(self):
        """Dr that a MISO frame start would take now (section 7.6)."""
        if not self.placed:
            return self.offset - self.advance + self.zone_advance
        return max(self.offset - self.last_guard, min(self.offset + self.last_guard, -self.earliest))

    def job(self, values, size, guard, spacing_log2, grid_last, threshold, prefix_mean,
            miso=False):
        """One job on the grid values and the prefix mean dm (samples from the
        slot boundary); returns (done, path_first, path_last).

        A done job also sets self.earliest, the peak of its earliest path
        against the grid."""
        g_len = guard_len(size, guard)
        base = {"1/128": 3, "1/32": 1}.get(guard, 0)
        decim = max(1 if miso else 0, base - spacing_log2)
        step = 1 << decim
        count = min(BINS, (grid_last >> decim) + 1)
        a_re = np.zeros(BINS, dtype=np.int64)
        a_im = np.zeros(BINS, dtype=np.int64)
        for j in range(count):
            re, im = values[j * step]
            a_re[j] = re
            a_im[j] = sat16(-im)
        out_re, out_im, _ = fft.passes(a_re, a_im, 10)
        pos = fft.bin_position(10)
        y_re = out_re[pos]
        y_im = out_im[pos]
        power = [int(r) * int(r) + int(i) * int(i) for r, i in zip(y_re, y_im)]
        strongest = max(power)
        factor = 16 if count >= QUALITY_COUNT else 12
        if strongest == 0 or strongest * BINS < factor * sum(power):
            return False, None, None

        e = SIZE_CODES[size] - spacing_log2 - decim
        move = self.offset - self.reference
        r = prefix_mean + self.advance + self.reference
        ref_bin = (3 * r * 64) >> (e + 6)
        limit = threshold * strongest
        scan = [power[(ref_bin + q) % BINS] for q in range(BINS)]
        hits = [q for q in range(BINS) if (scan[q] << 16) >= limit]
        cap = min(CAP_AXIS, (CAP_GUARD * g_len + CAP_LOBES) >> (e + 4))

        # hit sums of the second pass
        total = sum(scan[q] for q in hits)
        upto = []
        running = 0
        for q in range(BINS):
            if q in hits:
                running += scan[q]
            upto.append(running)
        moment = sum(upto)

        # readings: inner gaps in scan order, then the outer gap
        readings = []
        for before, after in zip(hits, hits[1:]):
            if BINS - (after - before) <= cap:
                readings.append((upto[before], after - BINS, before))
        if hits[-1] - hits[0] <= cap:
            readings.append((total, hits[0], hits[-1]))
        if not readings:
            return False, None, None
        best = None
        second = None
        for under, first, last in readings:
            cost = BINS * under - moment
            if cost >= 512 * total:
                cost -= BINS * total
                first -= BINS
                last -= BINS
            elif cost < -512 * total:
                cost += BINS * total
                first += BINS
                last += BINS
            if best is None or abs(cost) < best[0]:
                best, second = (abs(cost), first, last), best
            elif second is None or abs(cost) < second[0]:
                second = (abs(cost), first, last)
        _, first, last = best

        # clip pass: each reading weighed by the mean that the tracking
        # windows would give for it
        if second is not None and cap >= BINS // 2:
            offset = ref_bin - ((3 * (self.advance + self.reference) * 64) >> (e + 6))
            half = (3 * g_len * 64) >> (e + 7)
            shift = max(0, strongest.bit_length() - 8)
            sums = []
            for _, _, arc_last in (best, second):
                d_sum = n_sum = 0
                for q in hits:
                    p = q + BINS * ((arc_last - q) // BINS)
                    y = p + offset
                    cover = max(0, 2 * half - max(0, y - half) - max(0, -half - y))
                    twice = (y + half - 2 * offset if y > half else
                             y - half - 2 * offset if y < -half else 2 * p)
                    weighted = (scan[q] >> shift) * cover
                    d_sum += weighted
                    n_sum += weighted * twice
                sums.append((d_sum, n_sum))
            (d_best, n_best), (d_next, n_next) = sums
            if d_next > 0 and (d_best == 0 or abs(n_next) * d_best < abs(n_best) * d_next):
                _, first, last = second

        # peak of the earliest path, from the first bin of the arc within
        # 9 dB of the strongest
        peak = first
        if miso:
            q = first
            while not ((power[(ref_bin + q) % BINS] << 16) >= limit and
                       power[(ref_bin + q) % BINS] * 8 >= strongest):
                q += 1
            while power[(ref_bin + q + 1) % BINS] >= power[(ref_bin + q) % BINS]:
                q += 1
            peak = q

        def samples(v):
            return (v * THIRD * (1 << (e + 6)) + (1 << 21)) >> 22

        pf = samples(ref_bin + first)
        pl = samples(ref_bin + last)
        self.earliest = samples(ref_bin + peak) - self.reference
        first_out = pf - self.advance - self.reference
        last_out = pl - self.advance - self.reference
        margin = g_len >> 4
        keep = pf + move >= margin and pl + move <= g_len - margin
        if not keep:
            half = (2 * ref_bin + first + last) * THIRD * (1 << (e + 6)) + (1 << 22) >> 23
            centre = (g_len >> 1) - half
            target = self.reference + centre
            self.offset = max(-(g_len >> 1) - self.advance,
                              min(g_len - self.advance - 1, self.offset + g_len, target))
        # a MISO reference follows at the next P2 window, which the bench
        # does not send between jobs
        self.pending = self.pending or (not self.placed and miso)
        self.placed = True
        self.last_guard = g_len
        return True, first_out, last_out


# =============================================================================
# Channels
# =============================================================================


def grid_values(size, spacing_log2, paths, rng, amplitude=3000.0, noise=0.02, paths2=()):
    """Grid values of a channel with paths (delay from the phase reference,
    gain), and of a second MISO transmitter whose sign alternates over the
    grid."""
    n = 1024 << SIZE_CODES[size]
    grid_last = P2_GRID_LAST[size] >> spacing_log2
    car = np.arange(grid_last + 1) * (3 << spacing_log2)
    sign = 1 - 2 * (np.arange(grid_last + 1) % 2)
    h = np.zeros(len(car), dtype=complex)
    for delay, gain in paths:
        h += gain * np.exp(-2j * np.pi * car * delay / n)
    for delay, gain in paths2:
        h += sign * gain * np.exp(-2j * np.pi * car * delay / n)
    h = amplitude * h
    h += amplitude * noise * (rng.standard_normal(len(car)) + 1j * rng.standard_normal(len(car)))
    values = [(sat16(int(round(v.real))), sat16(int(round(v.imag)))) for v in h]
    return grid_last, values


# =============================================================================
# Cases
# =============================================================================

# (name, restart advance or None to continue, size, guard, sl, paths, threshold)
# Path delays are samples from the window of the restart. A path list of
# None stands for a grid of noise alone.
CASES = [
    ("q50_inside", 128, "1K", "1/4", 0, [(118, 1.0), (246, 1j)], 0x0800),
    ("q90_late", 128, "1K", "1/4", 0, [(71, 1.0), (301, 1j)], 0x0800),
    ("q90_again", None, "1K", "1/4", 0, [(71, 1.0), (301, 1j)], 0x0800),
    ("q90_early", 128, "1K", "1/4", 0, [(-44, 1.0), (186, 1j)], 0x0800),
    ("g128_ideal", 4, "1K", "1/128", 0, [(4, 1.0)], 0x0800),
    ("g8_dx6", 64, "1K", "1/8", 1, [(20, 1.0), (90, -0.7)], 0x0800),
    ("anchor_late", 4, "1K", "1/8", 0, [(-36, 1.0), (24, 0.8j)], 0x0800),
    ("anchor_kept", None, "1K", "1/8", 0, [(-36, 1.0), (24, 0.8j)], 0x0800),
    ("anchor_drift", None, "1K", "1/8", 0, [(-100, 1.0), (-20, 0.8j)], 0x0800),
    ("k8_long", 512, "8K", "1/8", 0, [(212, 1.0), (912, 1.0)], 0x0800),
    ("k8_dx12", 256, "8K", "1/16", 2, [(300, 1.0)], 0x4000),
    ("k32_short", 128, "32K", "1/128", 0, [(40, 1.0), (250, 1j)], 0x0800),
    ("k2_19_128", 152, "2K", "19/128", 0, [(10, 1.0), (200, 0.9), (290, 0.5j)], 0x2000),
    ("silent", 128, "1K", "1/4", 0, [], 0x0800),
    # weak post-echo on an axis shorter than two guards, then with the
    # reference between the paths
    ("weak_alias", 128, "1K", "1/4", 0, [(128, 1.0), (346, 0.316j)], 0x0800),
    ("weak_again", None, "1K", "1/4", 0, [(128, 1.0), (346, 0.316j)], 0x0800),
    ("noise_after", None, "1K", "1/4", 0, None, 0x0800),
    # no reading within one guard: a spread beyond the guard, and a grid
    # whose every fourth value is not a pilot, as after a carrier slip
    ("wide_spread", 64, "1K", "1/8", 0, [(20, 1.0), (210, 0.7j)], 0x0800),
    ("slip_grid", None, "1K", "1/8", 0, [(64, 1.0)], 0x0800),
    # axis shorter than 5/4 of the guard: a path just off the reference,
    # then a 10 dB echo inside the guard, then both too early
    ("k8_gi19_path", 255, "8K", "19/128", 1, [(262, 1.0)], 0x0800),
    ("k8_gi19_echo", None, "8K", "19/128", 1, [(262, 1.0), (962, 0.316j)], 0x0800),
    ("k8_gi19_early", None, "8K", "19/128", 1, [(40, 1.0), (740, 0.316j)], 0x0800),
    ("k16_gi19_path", 255, "16K", "19/256", 2, [(250, 1.0)], 0x0800),
    ("k16_gi19_echo", None, "16K", "19/256", 2, [(250, 1.0), (850, 0.316j)], 0x0800),
    ("k16_gi19_noise", None, "16K", "19/256", 2, None, 0x0800),
    ("k32_gi19_path", 255, "32K", "19/128", 1, [(270, 1.0)], 0x0800),
    ("k32_gi19_echo", None, "32K", "19/128", 1, [(270, 1.0), (3270, 0.316j)], 0x0800),
    ("k32_gi19_early", None, "32K", "19/128", 1, [(-100, 1.0), (2900, 0.316j)], 0x0800),
    # axis shorter than two guards: a 0 dB echo at 90 percent of the guard
    # with the grid on the first path, and a pre-echo 6 dB down with the
    # grid on the main path, each read again after its placement
    ("k2_gi4_echo", 256, "2K", "1/4", 0, [(256, 1.0), (717, 1j)], 0x0800),
    ("k2_gi4_again", None, "2K", "1/4", 0, [(256, 1.0), (717, 1j)], 0x0800),
    ("k16_gi4_pre", 128, "16K", "1/4", 0, [(-3558, 0.5j), (128, 1.0)], 0x0800),
    ("k16_gi4_again", None, "16K", "1/4", 0, [(-3558, 0.5j), (128, 1.0)], 0x0800),
    # the same with the grid just before the first path and just after the
    # main path, where a reading through the grid takes the alias
    ("k2_gi4_late", 256, "2K", "1/4", 0, [(262, 1.0), (723, 1j)], 0x0800),
    ("k16_gi4_early", 128, "16K", "1/4", 0, [(-3578, 0.5j), (108, 1.0)], 0x0800),
    # first jobs without a prefix mean, on axes with room for one reading
    ("lone_k8", 512, "8K", "1/8", 0, [(212, 1.0), (912, 1.0)], 0x0800),
    ("lone_1k", 32, "1K", "1/16", 0, [(-10, 1.0), (40, 0.5j)], 0x0800),
    # a zone more than half a guard past the window of a large advance, as
    # after a P1 end reported early, reached at the first job and kept
    ("late_zone", 114, "2K", "1/8", 1, [(156, 1.0), (389, 1j)], 0x0800),
    ("late_again", None, "2K", "1/8", 1, [(156, 1.0), (389, 1j)], 0x0800),
    # a weak echo with the slot boundary more than a hundred samples before
    # the first path, where the tracking windows clip the echo
    ("weak_clip_2k", 128, "2K", "1/4", 0, [(278, 1.0), (739, 0.316j)], 0x0800),
    ("weak_clip_1k", 128, "1K", "1/4", 0, [(228, 1.0), (446, 0.316j)], 0x0800),
]

# cases read before the tracking windows give a prefix mean
NO_PREFIX_CASES = {"lone_k8", "lone_1k"}

# MISO cases: second transmitter paths of each
MISO_PATHS = {
    "miso_p2": [(-4, 0.8j), (-1, 0.3 + 0.2j)],
    "miso_late": [(40, 0.9), (52, -0.4j)],
    "miso_dx12": [(16, 0.8j), (18.2, 0.3 + 0.2j)],
    "miso_dx24": [(16, 0.8j), (18, 0.3 + 0.2j)],
    "miso_dx24_g128": [(4, 0.8j), (6, 0.3 + 0.2j)],
}
CASES += [
    ("miso_p2", 64, "1K", "1/8", 0, [(-4, 1.0), (-1, 0.25)], 0x0800),
    ("miso_late", 64, "1K", "1/8", 0, [(30, 1.0), (44, 0.5j)], 0x0800),
    ("miso_dx12", 16, "1K", "1/32", 2, [(16, 1.0), (19.1, 0.25)], 0x0800),
    # bins of 1/48 sample (e = -4), on an axis shorter than the guard and
    # on one of 2.7 guards
    ("miso_dx24", 16, "1K", "1/32", 3, [(16, 1.0), (17.4, 0.3)], 0x0800),
    ("miso_dx24_g128", 4, "1K", "1/128", 3, [(4, 1.0), (5.4, 0.3)], 0x0800),
    # a frame start puts the reference on the earliest path, and the next job
    # keeps the window, whose move Dt - Dr holds the paths inside the zone
    ("miso_ref_first", 64, "1K", "1/8", 0, [(30, 1.0), (44, 0.5j)], 0x0800),
    ("miso_ref_moved", None, "1K", "1/8", 0, [(30, 1.0), (44, 0.5j)], 0x0800),
]
MISO_PATHS["miso_ref_first"] = MISO_PATHS["miso_late"]
MISO_PATHS["miso_ref_moved"] = MISO_PATHS["miso_late"]

# cases that follow a MISO frame start, which moves the reference first
RELATCH_CASES = {"miso_ref_moved"}

# Ten equal paths stand out of the mean bin power by about 13.8, between the
# quality factors of a short and a long grid, so a grid of exactly the
# quality count of values places nothing and one value fewer places.
TEN_PATHS = [(25 * i, np.exp(0.7j * i)) for i in range(10)]
CASES += [
    ("count_128", 128, "1K", "1/4", 0, TEN_PATHS, 0x0800),
    ("count_127", 128, "1K", "1/4", 0, TEN_PATHS, 0x0800),
]

# grids cut short to a given last index
GRID_LAST = {"count_128": QUALITY_COUNT - 1, "count_127": QUALITY_COUNT - 2}


def prefix_stream(paths, advance, rng, size="1K", guard="1/4", symbols=8, rms=1200.0):
    """One period of a time-domain stream of random symbols with their
    cyclic prefixes, through paths given as in CASES, so that the tracking
    windows of a grid that starts at index 0 see them at delay - advance."""
    n = 1024 << SIZE_CODES[size]
    g_len = guard_len(size, guard)
    parts = []
    for _ in range(symbols):
        cells = (rng.integers(0, 2, n) * 2 - 1) + 1j * (rng.integers(0, 2, n) * 2 - 1)
        body = np.fft.ifft(cells) * np.sqrt(n) * rms / np.sqrt(2)
        parts.append(np.concatenate([body[-g_len:], body]))
    x = np.concatenate(parts)
    y = np.zeros(len(x), dtype=complex)
    for delay, gain in paths:
        y += gain * np.roll(x, delay - advance)
    y += 0.02 * rms * (rng.standard_normal(len(y)) + 1j * rng.standard_normal(len(y)))
    re = np.clip(np.round(y.real), -8191, 8191).astype(int)
    im = np.clip(np.round(y.imag), -8191, 8191).astype(int)
    return re, im


def prefix_mean(paths, advance, g_len):
    """Power-weighted mean delay from the slot boundary, as the tracking
    windows measure it (section 7.5): each path counts over the part of
    its prefix inside the window, G/2 before to 3G/2 after the boundary."""
    weight = 0.0
    moment = 0.0
    for delay, gain in paths:
        x = delay - advance
        low = max(-g_len, x - g_len / 2)
        high = min(g_len, x + g_len / 2)
        if high > low:
            weight += abs(gain) ** 2 * (high - low)
            moment += abs(gain) ** 2 * (high - low) * (low + high) / 2
    return int(round(moment / weight))


def main(outdir):
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(29)
    placer = None
    mean = 0
    with open(os.path.join(outdir, "place_cases.txt"), "w") as index:
        for seq, (name, advance, size, guard, sl, paths, threshold) in enumerate(CASES):
            if advance is not None:
                placer = Placer(advance)
            if name in RELATCH_CASES:
                placer.relatch(miso=True)
            # delays are given for a reference at the starting advance, so a
            # moved phase reference shows the same channel later by its offset
            noise_only = paths is None
            shifted = [(delay + placer.reference, gain) for delay, gain in paths or []]
            shifted2 = [(delay + placer.reference, gain) for delay, gain in MISO_PATHS.get(name, [])]
            miso = name in MISO_PATHS
            grid_last, values = grid_values(size, sl, shifted, rng, noise=0.02 if paths else 0.0,
                                            paths2=shifted2)
            if noise_only:
                _, values = grid_values(size, sl, [], rng, amplitude=1.0, noise=3000.0)
            if name == "slip_grid":
                _, wrong = grid_values(size, sl, [], rng, amplitude=1.0, noise=3000.0)
                values = [wrong[g] if g % 4 == 0 else values[g] for g in range(len(values))]
            if name in GRID_LAST:
                grid_last = GRID_LAST[name]
                values = values[:grid_last + 1]
            if paths:
                mean = prefix_mean(list(paths) + MISO_PATHS.get(name, []), placer.advance,
                                   guard_len(size, guard))
            if name in NO_PREFIX_CASES:
                mean = 0
            done, first, last = placer.job(values, size, guard, sl, grid_last, threshold, mean,
                                           miso)
            with open(os.path.join(outdir, name + ".txt"), "w") as handle:
                for re, im in values:
                    handle.write("%04x %04x\n" % (re & 0xFFFF, im & 0xFFFF))
            start = 2 if name in RELATCH_CASES else int(advance is not None)
            index.write("%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                name, start, advance or 0, SIZE_CODES[size],
                GUARD_CODES[guard], sl, grid_last, (seq % 16) * 8, threshold, int(done),
                first if done else 0, last if done else 0, placer.offset, int(miso),
                placer.miso_reference(), mean, int(name not in NO_PREFIX_CASES)))
            if name == "q90_late":
                re, im = prefix_stream(paths, advance, np.random.default_rng(31))
                with open(os.path.join(outdir, "q90_late_td.txt"), "w") as handle:
                    for sample_re, sample_im in zip(re, im):
                        handle.write("%04x %04x\n" % (sample_re & 0x3FFF, sample_im & 0x3FFF))
            print("%-14s done %d paths %s..%s offset %d reference %d" % (
                name, done, first, last, placer.offset, placer.miso_reference()))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/window/place")
