#!/usr/bin/env python3
# =============================================================================
# gen_track_vectors.py : guard tracking stimulus
# =============================================================================
"""Write the stimulus and expected values of the tracking unit tests.

The expected values follow the Window Control datasheet, section 10, and the
Pilot Tracking datasheet, section 6.5, computed here with NumPy and the model
CORDIC. Each case is also checked against the offsets it was built with.

Usage: gen_track_vectors.py OUTDIR [--small]
       gen_track_vectors.py --noise-spread [WINDOWS]
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from zb_model import cordic  # noqa: E402

GUARD_NUM = {0: (1, 128), 1: (1, 32), 2: (1, 16), 3: (19, 256), 4: (1, 8), 5: (19, 128),
             6: (1, 4)}
SLOT_P1 = 0
SLOT_DATA = 2
LOSS_SYMS = 2
LOSS_THRESHOLD = 0x2400
LOSS_WINDOWS = 8
# coherent recursive average of the moving sums that bounds the loss choice
AVG_DROP = 10
AVG_SHIFT = 3


def guard_len(log2n, guard):
    num, den = GUARD_NUM[guard]
    return (1 << log2n) * num // den


# =============================================================================
# Guard tracking model
# =============================================================================
def stride(g_len, depth):
    for s in (1, 2, 4, 8, 16):
        if 4 * g_len <= s * depth:
            return s
    raise ValueError("guard too long for the buffer")


def measure(x, first_idx, bound, log2n, g_len, depth):
    """Fields of one window around the prefix that starts at bound."""
    n = 1 << log2n
    s = stride(g_len, depth)
    start = bound - g_len // 2
    offs = np.arange(0, 2 * g_len, s)
    a = x[start + offs - first_idx]
    b = x[start + offs + n - first_idx]
    c_re = a[:, 0] * b[:, 0] + a[:, 1] * b[:, 1]
    c_im = a[:, 1] * b[:, 0] - a[:, 0] * b[:, 1]
    e = (a * a).sum(axis=1) + (b * b).sum(axis=1)
    bins = (8 * offs) // g_len
    r_re = np.bincount(bins, c_re, 16).astype(np.int64)
    r_im = np.bincount(bins, c_im, 16).astype(np.int64)
    r_e = np.bincount(bins, e, 16).astype(np.int64)
    # exact sums: bincount works in floats, so repeat in integers
    for i in range(16):
        sel = bins == i
        r_re[i] = int(c_re[sel].sum())
        r_im[i] = int(c_im[sel].sum())
        r_e[i] = int(e[sel].sum())
    best = None
    moving = []
    for j in range(9):
        m_re = int(r_re[j:j + 8].sum())
        m_im = int(r_im[j:j + 8].sum())
        f = int(r_e[j:j + 8].sum())
        mag, phase = cordic.vector(m_re, m_im, 46, 12)
        moving.append((m_re, m_im, f, mag))
        if best is None or mag > best[0]:
            best = (mag, phase, f, j)
    mag, phase, f, j = best
    metric = ratio(mag, f)
    fine = ((j * g_len) >> 3) - (g_len >> 1)
    frac = (-phase) & 0xFFFF
    if frac >= 32768:
        frac -= 65536
    done_idx = start + 2 * g_len - s + n
    return fine, frac, metric, done_idx, moving


def ratio(mag, f):
    """2 |M| / F in Q0.16 through the half CORDIC gain, saturated."""
    den = (f * 843) >> 10
    if den == 0:
        return 0
    if mag >= den:
        return 65535
    return (mag << 16) // den


def below_threshold(metric, windows, g_len, depth):
    """A correlation of windows coherent windows under LOSS_THRESHOLD noise
    standard deviations."""
    terms = (g_len // stride(g_len, depth)) * windows
    return metric * metric * terms < (LOSS_THRESHOLD * LOSS_THRESHOLD) << 8


def sum_below(history, g_len, depth):
    """The coherent sum of the history under the threshold."""
    m_re = sum(h[0] for h in history)
    m_im = sum(h[1] for h in history)
    f = sum(h[2] for h in history)
    mag, _ = cordic.vector(m_re, m_im, 46, 12)
    return below_threshold(ratio(mag, f), len(history), g_len, depth)


class LossPosition:
    """Choice of the moving sum that enters the loss sum: the largest of the
    window among the positions whose coherent recursive average of the
    moving sums of the windows before reaches 3/4 of the largest in
    magnitude."""

    def __init__(self):
        self.restart()

    def restart(self):
        self.avg = [(0, 0)] * 9

    def take(self, moving):
        """The loss term of a published window, then the averages move on."""
        size = [cordic.vector(re, im, 46, 12)[0] for re, im in self.avg]
        top = max(size)
        floor = top - (top >> 2)
        pick = None
        for j, (_, _, _, mag) in enumerate(moving):
            if size[j] >= floor and (pick is None or mag > moving[pick][3]):
                pick = j
        for j, (m_re, m_im, _, _) in enumerate(moving):
            re, im = self.avg[j]
            self.avg[j] = (re - (re >> AVG_SHIFT) + (m_re >> AVG_DROP),
                           im - (im >> AVG_SHIFT) + (m_im >> AVG_DROP))
        return moving[pick][:3]


def weak(history, g_len, depth):
    """Loss test of the newest window over the coherent sum of the history,
    which counts only once the sum holds LOSS_WINDOWS windows."""
    if len(history) < LOSS_WINDOWS:
        return False
    return sum_below(history, g_len, depth)


def ofdm_stream(rng, log2n, g_len, symbols, signal, rms=1200.0):
    """Symbols of random body with their cyclic prefix, or noise."""
    n = 1 << log2n
    parts = []
    for live in signal[:symbols]:
        body = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) / np.sqrt(2)
        if live:
            parts.append(np.concatenate([body[-g_len:], body]))
        else:
            parts.append((rng.standard_normal(n + g_len) + 1j * rng.standard_normal(n + g_len))
                         / np.sqrt(2))
    return np.concatenate(parts) * rms


def resample(sig, ppm, taps=16):
    """The stream as sampled ppm fast, by a Hann-windowed sinc."""
    t = np.arange(sig.size) / (1.0 + ppm * 1e-6)
    base = np.floor(t).astype(np.int64)
    frac = t - base
    out = np.zeros(sig.size, complex)
    for d in range(1 - taps, taps + 1):
        x = frac - d
        weight = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / taps))
        out += sig[np.clip(base + d, 0, sig.size - 1)] * weight
    return out


def write_guard_case(outdir, name, rng, log2n, guard, signal, grid_err, carrier, snr_db,
                     depth, p1_after=None, cut=None, echo=None, echo_turn=0.0, ppm=0.0):
    """One run of symbols, optionally split by a P1 slot, then checked.

    signal holds one flag per symbol (True for an OFDM symbol, False for
    noise alone). The ticks lie grid_err samples after the true prefix
    starts. p1_after puts a 2048-sample P1 slot after that symbol. cut is
    (symbol, offset, kind): a reset (kind 1) or an abort (kind 2) right
    after the sample that lies offset samples after that symbol's tick.
    echo adds a copy of the stream delayed by that many samples at 0 dB,
    turned by echo_turn, and the fine timing and metric of its windows are
    then not checked. A ppm other than 0 samples the stream that much fast,
    so the prefixes drift late against the ticks.
    An snr_db of None adds no noise, so every prefix repeats exactly.
    """
    n = 1 << log2n
    g_len = guard_len(log2n, guard)
    period = n + g_len
    first_idx = 5000
    lead = 700
    nsym = len(signal)

    # stream: lead noise, symbols, optional P1 slot in the middle, tail noise
    pieces = [(rng.standard_normal(lead) + 1j * rng.standard_normal(lead)) / np.sqrt(2) * 1200.0]
    starts = []
    pos = first_idx + lead
    for k in range(nsym):
        if p1_after is not None and k == p1_after + 1:
            p1 = (rng.standard_normal(2048) + 1j * rng.standard_normal(2048)) / np.sqrt(2) * 1200.0
            pieces.append(p1)
            pos += 2048
        pieces.append(ofdm_stream(rng, log2n, g_len, 1, [signal[k]]))
        starts.append(pos)
        pos += period
    tail = n + 2 * g_len
    pieces.append((rng.standard_normal(tail) + 1j * rng.standard_normal(tail)) / np.sqrt(2)
                  * 1200.0)
    sig = np.concatenate(pieces)
    idx = first_idx + np.arange(sig.size)
    if echo is not None:
        late = np.concatenate([np.zeros(echo, complex), sig[:-echo]])
        sig = (sig + late * np.exp(2j * np.pi * echo_turn)) / np.sqrt(2)
    if ppm:
        sig = resample(sig, ppm)
    sig = sig * np.exp(2j * np.pi * carrier * idx / n)
    if snr_db is not None:
        noise = (rng.standard_normal(sig.size) + 1j * rng.standard_normal(sig.size)) / np.sqrt(2)
        sig = sig + noise * 1200.0 * 10 ** (-snr_db / 20)
    x = np.stack([np.round(sig.real), np.round(sig.imag)], axis=1)
    x = np.clip(x, -8192, 8191).astype(np.int64)

    # ticks on the grid, with a P1 slot tick where one is placed
    ticks = []
    for k in range(nsym):
        if p1_after is not None and k == p1_after + 1:
            ticks.append((starts[k] - 2048 + grid_err, SLOT_P1))
        ticks.append((starts[k] + grid_err, SLOT_DATA))

    # windows: armed by symbol ticks, kept when the tick at their boundary
    # arms the next one, voided by a restart before their last term
    stream_end = first_idx + x.shape[0]
    cut_idx, cut_kind = -1, 0
    if cut is not None:
        cut_idx = starts[cut[0]] + grid_err + cut[1]
        cut_kind = cut[2]
    windows = []
    run_bound = None
    cut_done = cut is None
    for start, slot in ticks:
        if not cut_done and start > cut_idx:
            for w in windows:
                if w["done"] == cut_idx:
                    raise SystemExit("%s: cut in the clock of a last term" % name)
                if w["done"] > cut_idx:
                    w["void"] = True
            run_bound = None
            cut_done = True
        if slot != SLOT_DATA:
            continue
        if run_bound is not None and start == run_bound:
            for w in windows:
                if w["bound"] == start:
                    w["keep"] = True
        else:
            # a kept window still being read after a P1 slot is read to its end
            for w in windows:
                if w["done"] == start:
                    raise SystemExit("%s: restart in the clock of a last term" % name)
                if w["done"] > start and not w["keep"]:
                    w["void"] = True
        bound = start + period
        fine, frac, metric, done, moving = measure(x, first_idx, bound, log2n, g_len, depth) \
            if bound + n + 2 * g_len < stream_end else (0, 0, 0, stream_end, None)
        windows.append({"bound": bound, "fine": fine, "frac": frac, "metric": metric,
                        "done": done, "keep": False, "void": False, "moving": moving})
        run_bound = bound
    expect = []
    count = 0
    history = []
    position = LossPosition()
    for w in windows:
        if cut_kind == 1 and w["done"] > cut_idx:
            count = 0
            history = []
            position.restart()
            cut_kind = -1
        if w["keep"] and not w["void"] and w["done"] < stream_end:
            lost = 0
            history = (history + [position.take(w["moving"])])[-LOSS_WINDOWS:]
            if weak(history, g_len, depth):
                count += 1
                if count >= LOSS_SYMS:
                    lost = 1
                    count = 0
                    history = []
                    position.restart()
            else:
                count = 0
            expect.append((w["fine"], w["frac"], w["metric"], lost, w["bound"]))

    # checks against the offsets the case was built with
    step = max(g_len // 8, g_len // 4 if g_len < 64 else 0)
    live = []
    for fine, frac, metric, lost, bound in expect:
        k = next((k for k in range(nsym) if starts[k] + grid_err == bound), None)
        live.append(k is not None and signal[k])
        if k is None or not signal[k]:
            continue
        if lost:
            raise SystemExit("%s: loss on a window of signal" % name)
        if echo is not None:
            continue
        if abs(fine + grid_err) > step:
            raise SystemExit("%s: fine timing %d for a grid %d late" % (name, fine, grid_err))
        turn = (frac / 65536.0 - carrier + 0.5) % 1.0 - 0.5
        if abs(turn) > (0.02 if g_len >= 64 else 0.06):
            raise SystemExit("%s: carrier phase %d for %.3f carriers" % (name, frac, carrier))
        if metric < (0xE000 if g_len >= 64 else 0xA000):
            raise SystemExit("%s: metric %d at %s dB" % (name, metric, snr_db))

    # a loss within seven windows and LOSS_SYMS of the last one of signal
    if cut is None and True in live and not live[-1]:
        last = len(live) - 1 - live[::-1].index(True)
        late = [e[3] for e in expect[last + 1:last + LOSS_WINDOWS + LOSS_SYMS]]
        if len(late) == LOSS_WINDOWS + LOSS_SYMS - 1 and not any(late):
            raise SystemExit("%s: no loss within %d windows of the signal" % (name, len(late)))

    with open(outdir / ("gt_%s.txt" % name), "w") as f:
        f.write("%d %d %d %d %d %d %d %d %d %d\n" % (
            log2n, guard, LOSS_SYMS, LOSS_THRESHOLD, first_idx, x.shape[0], len(ticks),
            len(expect), cut_idx, cut[2] if cut is not None else 0))
        for re, im in x:
            f.write("%d %d\n" % (re, im))
        for seq, (start, slot) in enumerate(ticks):
            f.write("%d %d %d\n" % (start, slot, seq & 0xFF))
        for fine, frac, metric, lost, bound in expect:
            f.write("%d %d %d %d %d\n" % (fine, frac, metric, lost, bound))
    losses = sum(e[3] for e in expect)
    print("guard case %s: %d windows, %d losses, metrics %s" % (
        name, len(expect), losses, [e[2] for e in expect]))
    return name


# =============================================================================
# Main
# =============================================================================
def noise_spread(count):
    """Scores of the loss test on noise alone at 1K, guard 1/128, for sums
    of one to eight windows in a row, and of the guard metric alone."""
    rng = np.random.default_rng(20261226)
    log2n, g_len, depth = 10, 8, 4096
    n = 1 << log2n
    period = n + g_len
    first_idx = 0
    size = (count + 2) * period
    x = rng.standard_normal((size, 2)) * (1200.0 / np.sqrt(2))
    x = np.clip(np.round(x), -8192, 8191).astype(np.int64)
    terms_of = []
    alone = []
    position = LossPosition()
    for k in range(count):
        _, _, metric, _, moving = measure(x, first_idx, g_len + k * period, log2n, g_len, depth)
        terms_of.append(position.take(moving))
        alone.append(metric)
    terms = g_len // stride(g_len, depth)
    bar = LOSS_THRESHOLD / 4096.0
    print("noise alone, 1K guard 1/128, %d windows, threshold %.2f" % (count, bar))
    print("guard metric of one window: median %.2f, 99th percentile %.2f" % (
        np.median(alone) / 65536.0 * np.sqrt(terms),
        np.percentile(alone, 99) / 65536.0 * np.sqrt(terms)))
    for w in range(1, LOSS_WINDOWS + 1):
        scores = []
        for k in range(max(w - 1, LOSS_WINDOWS), count):
            part = terms_of[k - w + 1:k + 1]
            mag, _ = cordic.vector(sum(h[0] for h in part), sum(h[1] for h in part), 46, 12)
            metric = ratio(mag, sum(h[2] for h in part))
            scores.append(metric / 65536.0 * np.sqrt(w * terms))
        scores = np.array(scores)
        passing = scores >= bar
        three = passing[2:] & passing[1:-1] & passing[:-2]
        print("w %d: median %.2f, 99th percentile %.2f, at or above threshold %.1f %%, "
              "three in a row %.2f %%" % (w, np.median(scores), np.percentile(scores, 99),
                                          100.0 * passing.mean(), 100.0 * three.mean()))


def term_amplitude(re, im):
    """max + min / 2 of a sum term, before the floor of Pilot Tracking 4.2."""
    a_re = np.abs(re)
    a_im = np.abs(im)
    return np.maximum(a_re, a_im) + (np.minimum(a_re, a_im) >> 1)


def coherent(pilots, previous):
    """Loop gate test of Pilot Tracking 6.5 on the CP sum of two symbols."""
    prod = pilots * np.conj(previous)
    t_re = (np.round(prod.real).astype(np.int64) + 1024) >> 11
    t_im = (np.round(prod.imag).astype(np.int64) + 1024) >> 11
    norm = int(np.maximum(term_amplitude(t_re, t_im), 4).sum())
    half = len(pilots) // 2
    mag = 0
    for part in (slice(0, half), slice(half, None)):
        m, _ = cordic.vector(int(t_re[part].sum()), int(t_im[part].sum()), 32, 14)
        mag += m
    return mag >= norm + (norm >> 2)


def coherence_spread(count):
    """Pass rate of the loop gate test on noise alone against a pilot symbol,
    and its result under a sampling drift, for a few CP counts."""
    rng = np.random.default_rng(20261230)
    amp = 6000.0
    for cps in (8, 14, 20, 30):
        place = np.sort(rng.choice(853, cps, replace=False)) / 1024.0
        passed = 0
        for _ in range(count):
            previous = amp * np.exp(2j * np.pi * rng.random(cps))
            noise = (rng.standard_normal(cps) + 1j * rng.standard_normal(cps)) * 300.0
            passed += coherent(noise, previous)
        drift = []
        for turn in (0.2, 0.42, 0.6):
            previous = amp * np.exp(2j * np.pi * rng.random(cps))
            pilots = previous * np.exp(-2j * np.pi * turn * place / place[-1])
            drift.append("%.2f turn %s" % (turn, "passes" if coherent(pilots, previous)
                                           else "gated"))
        print("%d CPs: noise passes in %.3f %% of %d symbols, band edge turned by %s" % (
            cps, 100.0 * passed / count, count, ", ".join(drift)))


def main():
    if sys.argv[1] == "--noise-spread":
        noise_spread(int(sys.argv[2]) if len(sys.argv) > 2 else 10000)
        return
    if sys.argv[1] == "--coherence-spread":
        coherence_spread(int(sys.argv[2]) if len(sys.argv) > 2 else 100000)
        return
    outdir = Path(sys.argv[1])
    small = "--small" in sys.argv[2:]
    depth = 2048 if small else 4096
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20261222)

    names = []
    signal = [True] * 8 + [False] * 10
    names.append(write_guard_case(outdir, "1k_16", rng, 10, 2, signal, -5, 0.13, 25.0, depth,
                                  p1_after=3))
    names.append(write_guard_case(outdir, "1k_128", rng, 10, 0, [True] * 6, 2, -0.21, 25.0,
                                  depth))
    names.append(write_guard_case(outdir, "8k_4", rng, 13, 6, [True] * 5, -300, -0.31, 25.0,
                                  depth))
    if not small:
        names.append(write_guard_case(outdir, "32k_4", rng, 15, 6, [True] * 4, 700, 0.42, 25.0,
                                      depth))
        # the kept window before a P1 slot ends after the first tick behind it
        names.append(write_guard_case(outdir, "32k_4_p1", rng, 15, 6, [True] * 5, -40, 0.07,
                                      25.0, depth, p1_after=1))
        names.append(write_guard_case(outdir, "32k_19_p1", rng, 15, 5, [True] * 4, 20, -0.11,
                                      25.0, depth, p1_after=1))
    # a reset inside a signal window, then noise, and an abort inside a window
    names.append(write_guard_case(outdir, "1k_16_reset", rng, 10, 2, [True] * 5 + [False] * 9,
                                  -5, 0.13, 25.0, depth, cut=(2, 300, 1)))
    names.append(write_guard_case(outdir, "1k_32_abort", rng, 10, 1, [True] * 3 + [False] * 14,
                                  3, -0.05, 25.0, depth, cut=(5, 1040, 2)))
    # the loss test on noise at the shortest guard and at a stride of 2 in
    # Small, the same stimulus in both builds
    noise_rng = np.random.default_rng(20261224)
    names.append(write_guard_case(outdir, "1k_128_noise", noise_rng, 10, 0,
                                  [True] * 4 + [False] * 12, 2, 0.18, 25.0, depth))
    names.append(write_guard_case(outdir, "4k_4_noise", noise_rng, 12, 6,
                                  [True] * 3 + [False] * 11, -20, -0.09, 25.0, depth))
    # a 0 dB echo at 90 percent of a guard of 8 terms, on the loss sum
    names.append(write_guard_case(outdir, "1k_128_echo", noise_rng, 10, 0,
                                  [True] * 14 + [False] * 12, 1, 0.11, 34.0, depth, echo=7))
    # a 0 dB echo at half a guard of 8 terms, sampled 50 ppm fast, with the
    # prefix drifting from 3 to 5 samples late, over six echo phases
    for turn in (20, 95, 160, 215, 290, 335):
        names.append(write_guard_case(outdir, "1k_128_echo4_%03d" % turn,
                                      np.random.default_rng(13000 + turn), 10, 0,
                                      [True] * 40 + [False] * 12, -3, 0.07, 34.0, depth,
                                      echo=4, echo_turn=turn / 360.0, ppm=50.0))
    # the same channel with the echo at -2.92 rad and -0.038 carriers, where
    # averages of the magnitudes kept every position above the floor and the
    # pick moved to position 0, which holds only the self-noise of the echo
    names.append(write_guard_case(outdir, "1k_128_echo4_m292", np.random.default_rng(50100),
                                  10, 0, [True] * 40 + [False] * 12, -3, -0.038, 34.0, depth,
                                  echo=4, echo_turn=-2.92 / (2 * np.pi), ppm=50.0))
    # an ideal channel on the grid, where the first windows and their loss
    # sums saturate the metric, then noise alone
    ideal_rng = np.random.default_rng(20261225)
    names.append(write_guard_case(outdir, "1k_16_ideal", ideal_rng, 10, 2,
                                  [True] * 10 + [False] * 10, 0, 0.0, None, depth))
    with open(outdir / "gt_cases.txt", "w") as f:
        f.write("\n".join(names) + "\n")



if __name__ == "__main__":
    main()
