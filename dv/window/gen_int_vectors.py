#!/usr/bin/env python3
# =============================================================================
# gen_int_vectors.py : integer carrier check stimulus
# =============================================================================
"""Write the data symbols and expected decisions of the integer check.

The expected values follow the Pilot Tracking datasheet, section 7, from the
NumPy model in zb_model.pilot_track. Each run of symbols has its own FFT
size, CP list, channel and sampling drift, and a gap in seq starts it afresh.

Usage: gen_int_vectors.py OUTDIR
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from zb_model import pilot_track  # noqa: E402

K_1K = 853
K_32K = 27265
NUM_CP = 14
CP_STRATUM = 66
BOOST = 4.0 / 3.0
LEVEL = 4000.0
ECHO_DELAY = 188
ECHO_DRAWS = 41
TICK_AHEAD = 2


def qam16(rng, count):
    levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    return rng.choice(levels, count) + 1j * rng.choice(levels, count)


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.check = pilot_track.IntCheck()
        self.rows = []
        self.seq = 0
        self.sym = 0
        self.level_ref = 0
        self.correction = 0
        self.pending = None
        self.air_base = 0
        self.slips = []
        self.false_slips = 0

    def run(self, cp, channel, plan, snr_db=35.0, name="", log2n=10, drift=0.0):
        """plan holds (carriers on air, hold, sym_idx step) per symbol.

        drift is the delay in samples that each symbol gains on the one
        before it, which turns carrier k by -k drift / N turns per symbol.
        """
        rng = self.rng
        cars = len(channel)
        car_ref = rng.choice([-1, 1], cars)
        phase = rng.random() * 2 * np.pi
        turn = -(np.arange(cars) - (cars - 1) / 2.0) / (1 << log2n)
        delay = 0.0
        first = True
        noise = LEVEL * np.sqrt(np.mean(np.abs(channel) ** 2) / 2) * 10 ** (-snr_db / 20)
        for shift_air, hold, sym_step in plan:
            seq = self.seq
            tick_seq = (seq + TICK_AHEAD) & 0xFF
            step = self.check.tick(tick_seq)
            if step is not None:
                self.pending = (tick_seq, (step + (1 << 31)) % (1 << 32) - (1 << 31))
            if self.pending is not None and ((seq - self.pending[0]) & 0xFF) < 128:
                self.correction += self.pending[1] >> (32 - log2n)
                self.pending = None
            shift = self.air_base + shift_air - self.correction

            cells = qam16(rng, cars)
            sym_ref = rng.choice([-1, 1])
            cells[cp] = BOOST * car_ref[cp] * sym_ref
            phase += 0.3 * rng.standard_normal()
            cells = cells * channel * np.exp(1j * phase)
            air = np.zeros(cars, complex)
            if shift >= 0:
                air[shift:] = cells[:cars - shift]
            else:
                air[:shift] = cells[-shift:]
            air = air * np.exp(2j * np.pi * turn * delay)
            delay += drift
            air = air * LEVEL + noise * (rng.standard_normal(cars) +
                                         1j * rng.standard_normal(cars))
            re = np.clip(np.round(air.real), -32768, 32767).astype(np.int64)
            im = np.clip(np.round(air.imag), -32768, 32767).astype(np.int64)

            floor = self.level_ref >> 1
            sums, w, moved, slip = self.check.symbol(seq, self.sym, 0, 1, re, im, cp, log2n,
                                                     hold, floor)
            if sums is not None:
                # the floor never decides here, so its reference may be approximate
                if pilot_track.int_decide(sums, 0) != w:
                    raise SystemExit("%s symbol %d: the floor decides" % (name, seq))
                s, _, _, n = sums
                if s >= n[0] and n[0] != 0:
                    self.level_ref = n[0]
            if slip:
                self.slips.append((name, seq, w))
                if shift == 0:
                    self.false_slips += 1
            self.rows.append((seq, self.sym, hold, tick_seq, cp if first else None, int(moved),
                              w, int(slip), log2n, re, im))
            first = False
            print("int %s symbol %d: shift %d decision %d slip %d" % (name, seq, shift, w,
                                                                       int(slip)))
            self.seq = (self.seq + 1) & 0xFF
            self.sym = (self.sym + sym_step) & 0xFFF
        # a gap in seq and sym_idx ends the run, and the next one starts aligned
        self.air_base = self.correction
        self.seq = (self.seq + 1) & 0xFF
        self.sym = (self.sym + 2) & 0xFFF

    def write(self, path, step_total):
        with open(path, "w") as f:
            f.write("%d %d\n" % (len(self.rows), step_total & 0xFFFFFFFF))
            for seq, sym, hold, tick_seq, cp, moved, w, slip, log2n, re, im in self.rows:
                ncp = 0 if cp is None else len(cp)
                f.write("%d %d %d %d %d %d %d %d %d %d\n" % (seq, sym, hold, tick_seq, ncp, moved,
                                                             w, slip, log2n, len(re)))
                if cp is not None:
                    f.write(" ".join(str(int(k)) for k in cp) + "\n")
                for r, q in zip(re, im):
                    f.write("%d %d\n" % (r, q))


def echo(delay, phase, cars=K_1K, log2n=10):
    k = np.arange(cars)
    return 1.0 + np.exp(-1j * (2 * np.pi * k * delay / (1 << log2n) + phase))


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20261223)
    out = Writer(rng)

    # Flat channel, CPs on the band edges among them. A slip of +1 and its
    # correction, -1 later, then -2 with the loops held (declared twice,
    # nothing applied), and a pair of shifted symbols with a gap in sym_idx.
    cp = np.sort(np.concatenate(([0, 1, K_1K - 2, K_1K - 1],
                                 rng.choice(np.arange(3, K_1K - 3), NUM_CP - 4,
                                            replace=False))))
    flat = np.ones(K_1K)
    plan = [(0, 0, 1)] * 3 + [(1, 0, 1)] * 7 + [(0, 0, 1)] * 6
    plan += [(-2, 1, 1)] * 4 + [(0, 0, 1)] * 3 + [(1, 0, 3), (1, 0, 1), (0, 0, 1)]
    out.run(cp, flat, plan, 25.0, "flat")
    expected = [("flat", 1), ("flat", -1), ("flat", -2), ("flat", -2)]

    # 0 dB echo at 188 samples, a new CP list and echo phase in every run,
    # then a slip that must be declared and removed
    base = len(out.slips)
    for draw in range(ECHO_DRAWS):
        cp = np.sort(rng.choice(np.arange(1, K_1K - 1), NUM_CP, replace=False))
        channel = echo(ECHO_DELAY, rng.random() * 2 * np.pi)
        w = (1, -1, 2, -2)[draw % 4]
        plan = [(0, 0, 1)] * 8 + [(w, 0, 1)] * 6
        before = len(out.slips)
        out.run(cp, channel, plan, 35.0, "echo%d" % draw)
        slips = out.slips[before:]
        if [s[2] for s in slips] != [w]:
            raise SystemExit("echo draw %d: slips %s, expected one of %d" % (draw, slips, w))
        # the second shifted symbol is the ninth after the start of the run
        if slips[0][1] != (out.rows[-14][0] + 9) & 0xFF:
            print("echo draw %d: slip declared late, at seq %d" % (draw, slips[0][1]))
        expected.append(("echo", w))
    echo_slips = len(out.slips) - base

    # The last CPs alone in the upper band, so that the band changes on the
    # last beat or the one before it, just ahead of the decision
    for edge, w in (([K_1K - 1], -1), ([K_1K - 2, K_1K - 1], 1)):
        name = "edge%d" % len(edge)
        cp = np.sort(np.concatenate((rng.choice(np.arange(1, 500), NUM_CP - len(edge),
                                                replace=False), edge)))
        plan = [(0, 0, 1)] * 6 + [(w, 0, 1)] * 6
        before = len(out.slips)
        out.run(cp, np.ones(K_1K), plan, 25.0, name)
        slips = out.slips[before:]
        if [s[2] for s in slips] != [w] or slips[0][1] != (out.rows[-12][0] + 7) & 0xFF:
            raise SystemExit("%s: slips %s, expected one of %d" % (name, slips, w))
        expected.append(("edge", w))

    # 32K guard 1/4 at +50 and -50 ppm, where the drift turns the band edges
    # 1.7 turns apart from symbol to symbol, the second run under a 0 dB
    # echo at 4,096 samples. Each slip must be declared at the second moved
    # symbol.
    for ppm, w, channel_kind, snr_db in ((50.0, 1, "flat", 25.0), (-50.0, -1, "echo", 35.0)):
        name = "drift32k%+d" % ppm
        strata = np.arange(1, K_32K - CP_STRATUM, CP_STRATUM)
        cp = np.sort(strata + rng.integers(0, CP_STRATUM, len(strata)))
        if channel_kind == "flat":
            channel = np.ones(K_32K)
        else:
            channel = echo(4096, rng.random() * 2 * np.pi, K_32K, 15)
        drift = ppm * 1.0e-6 * (1 << 15) * 1.25
        plan = [(0, 0, 1)] * 8 + [(w, 0, 1)] * 6
        before = len(out.slips)
        out.run(cp, channel, plan, snr_db, name, 15, drift)
        slips = out.slips[before:]
        if [s[2] for s in slips] != [w]:
            raise SystemExit("%s: slips %s, expected one of %d" % (name, slips, w))
        if slips[0][1] != (out.rows[-14][0] + 9) & 0xFF:
            raise SystemExit("%s: slip declared late, at seq %d" % (name, slips[0][1]))
        expected.append(("drift32k", w))

    if out.false_slips:
        raise SystemExit("%d slips on symbols that did not move" % out.false_slips)
    got = [(s[0].rstrip("+-0123456789"), s[2]) for s in out.slips]
    if got != expected:
        raise SystemExit("slips %s, expected %s" % (got, expected))
    print("integer check: %d symbols, %d slips, %d in the echo runs" % (
        len(out.rows), len(out.slips), echo_slips))
    out.write(outdir / "int_check.txt", out.check.word)


if __name__ == "__main__":
    main()
