# =============================================================================
# selftest.py : reference model self-checks
# =============================================================================

import os
import sys
import tempfile

import numpy as np
import yaml

from . import carriers, fft_n
from . import cases, check, eq_demap, fft, float_rx, tables, tx, window

FAILURES = []


def expect(condition, text):
    print("%s %s" % ("ok  " if condition else "FAIL", text))
    if not condition:
        FAILURES.append(text)


# =============================================================================
# Tables
# =============================================================================


def test_tables():
    expect(int(tables.p1_cds().sum()) == tables.P1_ACTIVE, "P1 carrier distribution has 384 carriers")
    s1 = tables.p1_s1()
    s2 = tables.p1_s2()
    d1 = min(int((s1[a] ^ s1[b]).sum()) for a in range(8) for b in range(a))
    d2 = min(int((s2[a] ^ s2[b]).sum()) for a in range(16) for b in range(a))
    expect(d1 == 32 and d2 == 128, "S1 and S2 patterns at distance 32 and 128")
    for size in ("1K", "8K", "32K"):
        k_total = carriers(size)
        cp = tables.cp_positions(size, False, 6, 4)
        share = len(cp) / k_total
        expect(0.01 <= share <= 0.03 and 0 not in cp and k_total - 1 not in cp,
               "%s continual pilots: %d (%.1f%%), none on the edges" % (size, len(cp), 100 * share))

    # interpolation taps against a pure delay, with the channel model's sign
    for dx, size, guard in ((3, "1K", "1/16"), (6, "8K", "1/8"), (12, "8K", "1/32"), (6, "32K", "1/128")):
        n_fft = fft_n(size)
        low, high = tables.fi_delay_band(size, guard, dx)
        taps = tables.fi_taps_float(dx, n_fft, low, high)
        worst = -np.inf
        for delay in np.linspace(low, high, 97):
            for phase in range(dx):
                offset = (-3 + np.arange(tables.FI_TAPS)) * dx - phase
                response = np.sum(taps[phase] * np.exp(-2j * np.pi * offset * delay / n_fft))
                worst = max(worst, 20 * np.log10(abs(response - 1) + 1e-12))
        text = "%s %s Dx %d taps: error %.1f dB over delays %.1f to %.1f" % (size, guard, dx, worst, low, high)
        # Eight taps cannot flatten a band near N/Dx, so such bands are only
        # printed. The README lists the figure.
        if (high - low) * dx <= 2 * n_fft / 3:
            expect(worst < -40, text)
        else:
            print("info %s, band %.0f%% of N/Dx" % (text, 100 * (high - low) * dx / n_fft))


# =============================================================================
# Delay profile reading
# =============================================================================
# size, guard, Dx, paths (delay, amplitude); the profile axis of each is
# shorter than about two guards, so an alias reading also fits the cap
READING_CHANNELS = (
    ("1K", "1/4", 3, ((0.0, 1.0), (218.0, 0.316))),
    ("2K", "1/4", 3, ((0.0, 1.0), (461.0, 1.0))),
    ("2K", "1/4", 3, ((0.0, 1.0), (230.4, 1.0))),
    ("4K", "1/16", 12, ((0.0, 1.0), (230.4, 1.0))),
    ("8K", "19/128", 6, ((0.0, 1.0), (1094.4, 1.0))),
    ("16K", "1/4", 3, ((0.0, 0.501), (3686.0, 1.0))),
    ("16K", "19/256", 12, ((0.0, 1.0), (972.8, 0.316))),
    ("32K", "1/4", 3, ((0.0, 1.0), (7372.8, 1.0))),
)
READING_ADVANCE = 128
READING_STEPS = 12


def profile_grid(n, k_total, spacing_log2, delays, gains):
    step = 3 << spacing_log2
    k = np.arange((k_total - 1) // step + 1) * step
    return sum(g * np.exp(-2j * np.pi * k * d / n) for d, g in zip(delays, gains))


def test_prefix_mean():
    """The mean delay of integer tracking windows over a two-path channel
    follows the noise-free bins."""
    rng = np.random.default_rng(43)
    n, g, stride = 1024, 256, 2
    delays, gains = (0, 180), (1.0, 0.7)
    symbols = []
    for _ in range(window.PREFIX_WINDOWS + 2):
        useful = rng.normal(size=n) + 1j * rng.normal(size=n)
        symbols.append(np.concatenate([useful[-g:], useful]))
    sent = np.concatenate(symbols)
    received = sum(a * np.concatenate([np.zeros(d), sent[:len(sent) - d]]) for d, a in zip(delays, gains))
    td = np.round(received * 500 * np.exp(0.7j))
    boundary = 60
    prefix = window.PrefixMean()
    for index in range(1, window.PREFIX_WINDOWS + 1):
        start = index * (n + g) + boundary
        prefix.publish(*window.prefix_bins(td.real.astype(np.int64), td.imag.astype(np.int64), start, n, g,
                                           stride))
    ideal = window.PrefixMean()
    bins = window.ideal_prefix_bins(g, [d - boundary for d in delays], [a * a for a in gains])
    for _ in range(window.PREFIX_WINDOWS):
        ideal.publish(*bins)
    got, want = prefix.delay(g), ideal.delay(g)
    expect(prefix.ready and abs(got - want) <= g / 16,
           "prefix mean of 1K guard 1/4 windows over paths at -60 and +120: %d samples, noise-free %d" % (got, want))


def test_profile_reading():
    """The reading of section 7.5 finds the true paths wherever the P1 end
    lies among them, with the prefix mean of noise-free tracking windows."""
    threshold = cases.read_header()["ZB_DP_CFG_RESET"] >> 16
    for size, guard, dx, paths in READING_CHANNELS:
        n = fft_n(size)
        g = window.guard_len(size, window.GUARD_NAMES.index(guard))
        sl = int(dx // 3).bit_length() - 1
        m = window.profile_decimation(guard, sl)
        e = window.bin_exponent(n, sl, m)
        advance = min(READING_ADVANCE, g >> 1)
        tolerance = window.path_tolerance(size, guard, dx)
        delays = [d for d, _ in paths]
        powers = [a * a for _, a in paths]
        worst = 0.0
        misread = None
        for boundary in np.linspace(min(delays), max(delays), READING_STEPS + 1):
            prefix = window.PrefixMean()
            bins = window.ideal_prefix_bins(g, [d - boundary for d in delays], powers)
            for _ in range(window.PREFIX_WINDOWS):
                prefix.publish(*bins)
            shown = [d - boundary + advance for d in delays]
            grid = profile_grid(n, carriers(size), sl, shown, [a for _, a in paths])
            power = window.profile_power(grid, m)
            count = min(window.AUX_N, (len(grid) + (1 << m) - 1) >> m)
            br = window.reference_bin(window.scan_reference(prefix.delay(g), advance, 0), e)
            read = window.scan_paths(power, br, threshold, e, g, count,
                                     boundary_bin=window.reference_bin(advance, e))
            error = np.inf if read is None else max(abs(read[0] - min(shown)), abs(read[1] - max(shown)))
            if error > worst:
                worst = error
                misread = (boundary, read)
        expect(worst <= tolerance,
               "%s %s Dx %d, paths at %s: every P1 end between them reads the true paths, worst %.1f "
               "samples off (target %.1f)%s"
               % (size, guard, dx, ", ".join("%.1f" % d for d in delays), worst, tolerance,
                  "" if worst <= tolerance else ", P1 end at %.1f reads %s" % misread))


# =============================================================================
# Transmitter against the float receiver
# =============================================================================


def test_tx_float_rx():
    segments = [dict(start=0, cons="BPSK"), dict(start=300, cons="QPSK"),
                dict(start=16 * 568, cons="16QAM"), dict(start=16 * 568 + 2000, cons="64QAM"),
                dict(start=16 * 568 + 4000, cons="256QAM")]
    cfg = tx.FrameConfig(size="1K", guard="1/16", dx=3, dy=4, l_data=8, fc_present=True,
                         segments=segments)
    out = tx.transmit([cfg, cfg], seed=7, lead=500, tail=500)
    result = float_rx.receive(out.samples, out, 1e-9)
    worst = min(s["mer"] for s in result.symbols)
    expect(worst > 50, "ideal channel MER of every symbol above 50 dB (worst %.1f dB)" % worst)

    exact = True
    for frame, llrs in zip(out.frames, result.llr):
        starts = [s.start for s in cfg.segments] + [len(frame.cells)]
        for index, seg in enumerate(cfg.segments):
            bits = tx.labels_to_bits(frame.labels[starts[index]:starts[index + 1]], seg.cons)
            exact &= bool(np.all((llrs[index] < 0) == (bits == 1)))
    expect(exact, "ideal channel cells recovered exactly (every bit of every segment)")

    counts = tx.data_cells_per_symbol(cfg)
    data = counts[cfg.n_p2:cfg.n_p2 + cfg.l_data]
    expect(len(set(data)) == 1, "data cells per data symbol constant (%d)" % data[0])


def test_loops():
    from . import channel
    cfg = tx.FrameConfig(size="1K", guard="1/8", l_data=4)
    out = tx.transmit([cfg, cfg], seed=9, lead=500, tail=3000)
    signal = channel.carrier_offset(out.samples, 0.01 / 1024)
    front = float_rx.TrackedFrontEnd(signal, 1.0, 0.0)

    # one data symbol of the first frame gets no window
    ordered = [(frame, sym) for frame in out.frames for sym in frame.symbols]
    gap = cfg.n_p2 + 1
    taken = ordered[:gap] + ordered[gap + 1:]
    for frame, sym in taken:
        front.symbol(frame.cfg, frame.frame_idx, sym.slot, sym.sym_idx, sym.useful, None)

    right = True
    for index in range(1, len(taken)):
        (frame, sym), (p_frame, p_sym) = taken[index], taken[index - 1]
        entry, before = front.history[index], front.history[index - 1]
        steer = frame.frame_idx == p_frame.frame_idx and sym.sym_idx == p_sym.sym_idx + 1
        moved = entry["carrier"] != before["carrier"] or entry["timing"] != before["timing"]
        right &= entry["delta"] is not None and entry["steer"] == steer and moved == (steer and not entry["gated"])
    first = len(ordered[0][0].symbols) - 1
    opened = not any(entry["gated"] for entry in front.history[1:])
    expect(right and opened and front.history[first]["cpe"] != 0,
           "loops skip a symbol after a gap or a frame start, the common phase chains on")

    # twelve symbols replaced by noise at the signal's power, shortest 1K guard
    cfg = tx.FrameConfig(size="1K", guard="1/128", l_data=12)
    out = tx.transmit([cfg], seed=11, lead=500, tail=3000)
    ordered = [(frame, sym) for frame in out.frames for sym in frame.symbols]
    start = ordered[4][1].useful - cfg.g
    stop = ordered[16][1].useful - cfg.g
    signal = channel.carrier_offset(out.samples, 0.01 / 1024)
    power = np.mean(np.abs(signal[start:stop]) ** 2)
    rng = np.random.default_rng(12)
    signal[start:stop] = ((rng.standard_normal(stop - start) + 1j * rng.standard_normal(stop - start))
                          * np.sqrt(power / 2))
    front = float_rx.TrackedFrontEnd(signal, 1.0, 0.0)
    for frame, sym in ordered:
        front.symbol(frame.cfg, frame.frame_idx, sym.slot, sym.sym_idx, sym.useful, None)
    history = front.history
    noise = [entry["gated"] for entry in history[4:17]]
    kept = all((entry["carrier"], entry["timing"]) == (history[3]["carrier"], history[3]["timing"])
               for entry in history[4:17])
    expect(all(noise) and kept and not any(entry["gated"] for entry in history[1:4] + history[17:]),
           "noise symbols and the one after them gated, gate open on the signal before and after")

    # a fade to the noise floor under a 0 dB echo, shortest 1K guard
    cfg = tx.FrameConfig(size="1K", guard="1/128", dx=24, dy=4, l_data=12)
    out = tx.transmit([cfg], seed=13, lead=500, tail=3000)
    ordered = [(frame, sym) for frame in out.frames for sym in frame.symbols]
    signal = channel.multipath(out.samples, [(0.0, 1.0), (4.0, 1j)])
    signal = channel.carrier_offset(signal, 0.01 / 1024)
    start = ordered[21][1].useful - cfg.g
    stop = ordered[25][1].useful - cfg.g
    signal[start:stop] = 0
    signal = channel.awgn(signal, 37.0, 2 * out.power, rng)
    front = float_rx.TrackedFrontEnd(signal, 1.0, 0.0)
    for frame, sym in ordered:
        front.symbol(frame.cfg, frame.frame_idx, sym.slot, sym.sym_idx, sym.useful, None)
    gated = [index for index, entry in enumerate(front.history) if entry["gated"]]
    expect(gated == [0] + list(range(21, 26)),
           "a fade gates its symbols and the one after, whatever their power, and a 0 dB echo does not")

    # updates applied at later slot boundaries, every one kept
    cfg = tx.FrameConfig(size="1K", guard="1/8", l_data=12)
    out = tx.transmit([cfg], seed=15, lead=500, tail=3000)
    ordered = [(frame, sym) for frame in out.frames for sym in frame.symbols]
    signal = channel.carrier_offset(out.samples, 0.05 / 1024)
    front = float_rx.TrackedFrontEnd(signal, 1.0, 0.0)
    for index, (frame, sym) in enumerate(ordered):
        later = index + float_rx.LOOP_DELAY
        ahead = ordered[later][1].useful - cfg.g if later < len(ordered) else None
        front.symbol(frame.cfg, frame.frame_idx, sym.slot, sym.sym_idx, sym.useful, ahead)
    kept = True
    for entry, before in zip(front.history[1:], front.history[:-1]):
        step = entry["delta"] / (4 * cfg.n) if entry["steer"] and not entry["gated"] else 0.0
        kept &= abs(entry["carrier"] - before["carrier"] - step) < 1e-15
    expect(kept and front.history[-1]["carrier"] > 0.02 / 1024,
           "every loop update adds to the integrator while the front end takes it later")


# =============================================================================
# FFT model against numpy
# =============================================================================


def test_fft():
    rng = np.random.default_rng(5)
    for size in ("1K", "2K", "4K", "8K", "16K", "32K"):
        log2n = fft_n(size).bit_length() - 1
        n = 1 << log2n
        k_total = carriers(size)
        worst = True
        for rms in (8192 / 16, 8192 / 3):
            re = np.clip(np.round(rng.standard_normal(n) * rms / np.sqrt(2)), -8192, 8191).astype(np.int64)
            im = np.clip(np.round(rng.standard_normal(n) * rms / np.sqrt(2)), -8192, 8191).astype(np.int64)
            out_re, out_im, sat, _ = fft.transform(re, im, log2n, k_total)
            ref = fft.reference(re, im, log2n, k_total)
            err = out_re + 1j * out_im - ref
            ref_rms = np.sqrt(np.mean(np.abs(ref) ** 2))
            err_rms = np.sqrt(np.mean(np.abs(err) ** 2))
            worst &= bool(err_rms <= ref_rms * 2 ** -9 + 1)
            worst &= bool(np.max(np.abs(err)) <= ref_rms * 2 ** -5 + 4)
            worst &= not bool(np.any(sat))
        expect(worst, "%s FFT within the stated bound of numpy" % size)

    # pure tone lands on its carrier at the fixed scale
    n = 1024
    k_total = 853
    car = 500
    f = (car - (k_total - 1) // 2) % n
    t = np.arange(n)
    re = np.round(500 * np.cos(2 * np.pi * f * t / n)).astype(np.int64)
    im = np.round(500 * np.sin(2 * np.pi * f * t / n)).astype(np.int64)
    out_re, out_im, _, _ = fft.transform(re, im, 10, k_total)
    expect(abs(out_re[car] - 500 * 32) <= 8 and abs(out_im[car]) <= 8,
           "1K tone at carrier 500 gives 500 * 2^5 (%d, %d)" % (out_re[car], out_im[car]))


# =============================================================================
# Equalizer and demapper against the exhaustive float demapper
# =============================================================================


def test_eq_demap():
    rng = np.random.default_rng(9)
    llr_ok = True
    cell_ok = True
    worst = 0.0
    for cons in ("BPSK", "QPSK", "16QAM", "64QAM", "256QAM"):
        count = 400
        points = tx.constellation(cons)
        labels = rng.integers(0, len(points), count)
        amplitude = rng.uniform(600, 2500, count)
        h = amplitude * np.exp(2j * np.pi * rng.uniform(0, 1, count))
        phase = rng.integers(0, 65536, count)
        s2 = 2000.0
        noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * np.sqrt(s2 / 2)
        r = (h * points[labels] + noise) * np.exp(2j * np.pi * phase / 65536)
        r_re = np.round(r.real).astype(np.int64)
        r_im = np.round(r.imag).astype(np.int64)
        h_re = np.round(h.real).astype(np.int64)
        h_im = np.round(h.imag).astype(np.int64)
        desc = dict(slot="DATA", sym_idx=20, frame_idx=0, cell_base=0, bank_valid=True)
        model = eq_demap.EqDemap(hold_noise=True, noise_var=int(s2))
        beats, _ = model.symbol(r_re, r_im, h_re, h_im, phase, np.arange(count), desc, [(0, cons)])
        cells = eq_demap.EqDemap(hold_noise=True, noise_var=int(s2), cell_form=True)
        cell_beats, _ = cells.symbol(r_re, r_im, h_re, h_im, phase, np.arange(count), desc, [(0, cons)])

        hq = h_re + 1j * h_im
        rq = (r_re + 1j * r_im) * np.exp(-2j * np.pi * phase / 65536)
        y_ref = np.conj(hq) * rq / (np.abs(hq) ** 2 + s2)
        y_got = np.array([b[0] + 1j * b[1] for b in cell_beats]) / 4096
        bound = 2 ** -12 + 2 ** -16 * np.abs(y_ref) + 0.25 / np.abs(hq)
        cell_ok &= bool(np.all(np.abs((y_got - y_ref).real) <= bound)
                        and np.all(np.abs((y_got - y_ref).imag) <= bound))

        z = np.conj(hq) * rq / np.abs(hq) ** 2
        csi = np.abs(hq) ** 2 / s2
        ref = float_rx.maxlog_llr(z, csi, csi, cons)
        got = np.zeros_like(ref)
        k = eq_demap.DIM_BITS[cons]
        for cell in range(count):
            for pair, beat in enumerate(beats[cell * k:(cell + 1) * k]):
                got[cell, 2 * pair] = beat[0] / 16.0
                if cons != "BPSK":
                    got[cell, 2 * pair + 1] = beat[1] / 16.0
        ref = np.clip(ref, -32767 / 16, 32767 / 16)
        bound = np.abs(ref) / 64 + csi[:, None] / 64 + 1 / 8
        excess = np.abs(got - ref) - bound
        worst = max(worst, float(np.max(excess)))
        llr_ok &= bool(np.all(excess <= 1e-9))
    expect(llr_ok, "demapper LLRs within the section 9 bound (worst excess %.4f nat)" % worst)
    expect(cell_ok, "equalized cells within the section 9 bound")


# =============================================================================
# Checker on model-made output
# =============================================================================


def fake_output(outdir, drop=None):
    model = np.load(os.path.join(outdir, "model.npz"))
    case = yaml.safe_load(str(model["case"]))
    frames = cases.frame_configs(case)
    table = model["symbols"]
    cars = model["data_carriers"]
    offsets = np.concatenate([[0], np.cumsum(table[:, 4])])
    lines = []
    cell_form = case.get("host", {}).get("cell_form", False)
    for row_index, row in enumerate(table):
        frame, slot, sym_idx, base, count = (int(v) for v in row)
        if frame == 0 and sym_idx < 2:
            continue
        eq = model["eq%d" % frame]
        llr = model["llr%d" % frame]
        symbol_lines = []
        for index in range(count):
            car = int(cars[offsets[row_index] + index])
            seg = check.Checker.segment(type("c", (), {"frames": frames})(), frame, base + index)
            user = dict(csi=100, car=car, sym_idx=sym_idx, frame_idx=frame + 5, slot=slot, pair=0,
                        cell_form=0, erased=0)
            if cell_form or seg.cell_form:
                cell = eq[base + index] * 4096
                user["cell_form"] = 1
                symbol_lines.append([int(round(cell.real)), int(round(cell.imag)), user])
                continue
            bits = tx.BITS_PER_CELL[seg.cons]
            values = np.clip(np.round(llr[base + index, :bits] * 16), -32767, 32767).astype(int)
            for pair in range(max(1, bits // 2)):
                q = int(values[2 * pair + 1]) if bits > 1 else 0
                symbol_lines.append([int(values[2 * pair]), q, dict(user, pair=pair)])
        if drop == (frame, sym_idx):
            symbol_lines.pop(len(symbol_lines) // 2)
        for index, (i_val, q_val, user) in enumerate(symbol_lines):
            lines.append(eq_demap.beat_line(i_val, q_val, user, int(index == len(symbol_lines) - 1)))
    with open(os.path.join(outdir, "out.hex"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def test_checker():
    here = os.path.dirname(os.path.abspath(__file__))
    case_dir = os.path.join(here, "..", "..", "tests", "cases")
    with tempfile.TemporaryDirectory() as tmp:
        for name in ("backpressure_1k", "awgn_1k"):
            with open(os.path.join(case_dir, name + ".yaml")) as handle:
                case = yaml.safe_load(handle)
            case["frames"] = 2
            outdir = os.path.join(tmp, name)
            cases.write_case(case, outdir)
            fake_output(outdir)
            expect(check.main(["check", outdir]) == 0, "checker passes model-made output (%s)" % name)
            fake_output(outdir, drop=(1, 20))
            expect(check.main(["check", outdir]) == 1, "checker fails on a missing beat (%s)" % name)

        # short and empty output, and the bit-true comparison
        fake_output(outdir)
        out_path = os.path.join(outdir, "out.hex")
        with open(out_path) as handle:
            lines = handle.readlines()
        ends = [i for i, line in enumerate(lines) if line.split()[2] == "1"]
        with open(os.path.join(outdir, "expect.hex"), "w") as handle:
            handle.writelines(lines)
        with open(out_path, "w") as handle:
            handle.writelines(lines[:ends[-2] + 1])
        expect(check.main(["check", outdir]) == 1, "checker fails on an out.hex short by one symbol")
        open(out_path, "w").close()
        expect(check.main(["check", outdir]) == 1, "checker fails on an empty out.hex")
        cfg_path = os.path.join(outdir, "case.cfg")
        with open(cfg_path) as handle:
            cfg_text = handle.read()
        with open(cfg_path, "w") as handle:
            handle.write(cfg_text.replace("mode = metric", "mode = bittrue"))
        with open(out_path, "w") as handle:
            handle.writelines(lines)
        expect(check.main(["check", outdir]) == 0, "bit-true checker passes an equal out.hex")
        with open(out_path, "w") as handle:
            handle.writelines(lines[:-1])
        expect(check.main(["check", outdir]) == 1, "bit-true checker fails on a missing last beat")
        changed = lines[0].split()
        changed[0] = "%08x" % (int(changed[0], 16) ^ 1)
        with open(out_path, "w") as handle:
            handle.writelines([" ".join(changed) + "\n"] + lines[1:])
        expect(check.main(["check", outdir]) == 1, "bit-true checker fails on one LLR bit")
        os.remove(out_path)
        expect(check.main(["check", outdir]) == 1, "checker fails on a missing out.hex")


# =============================================================================
# Front end, P1 and guard models
# =============================================================================


def test_front_end():
    from . import channel, input_cond, p1, window
    cfg = tx.FrameConfig(size="1K", guard="1/4", l_data=3)
    out = tx.transmit([cfg], seed=3, lead=3000, tail=3000)
    signal = channel.carrier_offset(out.samples, 2.3 / 1024)
    signal = channel.awgn(signal, 15, out.power, np.random.default_rng(1))
    ratio = 2.8
    resampled, _ = channel.downconvert(signal, ratio)
    re, im, gain, _ = channel.quantize(resampled, -14, out.power)

    cond = input_cond.InputCond(ratio=int(round(ratio * (1 << 28))))
    td_re, td_im, _, _ = cond.run(re, im)
    # TD sample k is the Farrow value at input position k * ratio - 2
    scaled = np.concatenate([np.zeros(2), (re + 1j * im) * 4.0])
    count = min(len(td_re), int((len(scaled) - 4) / ratio))
    reference = float_rx.farrow_resample(scaled, ratio, count)
    error = (td_re + 1j * td_im)[:count] - reference
    rel = 10 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(reference) ** 2))
    expect(rel < -60, "input conditioning matches the float Farrow resampler (%.1f dB)" % rel)

    corr = p1.correlate(td_re, td_im)
    peaks = p1.peaks(corr, 0x8000)
    decoded = [p1.decode(corr, pk, p1.team_tables()) for pk in peaks]
    good = [d for d in decoded if d["ok"]]
    expect(len(good) == 1 and good[0]["s1"] == cfg.s1 and good[0]["s2"] == cfg.s2
           and good[0]["int_off"] == 2 and abs(good[0]["frac_off"] - 0.3 * 65536) < 600,
           "P1 decode: S1, S2, 2 carriers and 0.3 carrier of offset (%s)" % good)
    if good:
        result = window.search(td_re, td_im, good[0]["end_idx"], good[0]["s2"], 500)
        expect(result["found"] == 1 and result["guard"] == 6, "guard search finds 1/4")

    silent = p1.correlate(np.zeros(6000, np.int64), np.zeros(6000, np.int64))
    expect(not p1.peaks(silent, 0x8000), "P1 detector raises no peak on silence")


# =============================================================================
# Bit-true chain against the transmitter
# =============================================================================


def test_chain():
    from . import rx_chain
    here = os.path.dirname(os.path.abspath(__file__))
    with open(os.path.join(here, "..", "..", "tests", "cases", "p1_to_llr_1k_ideal.yaml")) as handle:
        case = yaml.safe_load(handle)
    case["frames"] = 2
    case["frame"]["l_data"] = 4
    built = cases.build(case)
    values = np.asarray(built["input"], dtype=np.int64)
    in_re = (values & 0xFFF) - ((values & 0x800) << 1)
    in_im = ((values >> 12) & 0xFFF) - (((values >> 12) & 0x800) << 1)
    result = rx_chain.run(in_re, in_im, built["frames"], 2 << 28, noise_var=1000)
    expect(not result["note"], "bit-true chain runs (%s)" % (result["note"] or "ok"))
    if result["note"]:
        return
    worst = 99.0
    for symbol in result["symbols"]:
        entry = symbol["entry"]
        cell = symbol["cell"]
        frame = built["tx"].frames[entry["tx_frame"]]
        sent = [s for s in frame.symbols if s.sym_idx == entry["sym_idx"]][0]
        h = cell["h_re"] + 1j * cell["h_im"]
        y = (cell["re"] + 1j * cell["im"]) * np.exp(-2j * np.pi * cell["phase"] / 65536)
        worst = min(worst, float_rx.mer_db(y / h, sent.carriers[cell["car"]]))
    expect(worst > 40, "bit-true chain on the ideal channel: every symbol above 40 dB (worst %.1f dB)" % worst)


def main():
    test_tables()
    test_prefix_mean()
    test_profile_reading()
    test_tx_float_rx()
    test_loops()
    test_fft()
    test_eq_demap()
    test_front_end()
    test_chain()
    test_checker()
    if FAILURES:
        print("%d self-test failures" % len(FAILURES))
        return 1
    print("all self-tests passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
