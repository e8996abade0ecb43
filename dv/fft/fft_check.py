#!/usr/bin/env python3
# =============================================================================
# fft_check.py : checks the FFT testbench output of one case
# =============================================================================
"""Compare out.txt of one case with the bit-true model and with numpy.

Order, flags and descriptors are checked against expect.json. Every symbol
is compared bit for bit with zb_model.fft and, as a second check, with
numpy.fft within the bound below. Exits non-zero on any miss.

Numpy bound. Each pass rounds once to the 16-bit store, and the block shift
keeps at least 12 significant bits in the largest component, so with white
input each pass adds rounding noise below 2^-10 of the output RMS. Over P
passes the RMS error over the active carriers must stay within
1 + sqrt(P) * 2^-9 * RMS(reference), twice the noise estimate, and every
carrier within 6 times that. A phase ramp adds 2 LSB to both for the CORDIC.
Saturated carriers are compared with the clipped reference.
Usage: fft_check.py <directory>
"""

import json
import math
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

try:
    from zb_model import fft as fft_model
except ImportError:
    fft_model = None


def load_out(path):
    beats = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = [int(v) for v in line.split()]
            if len(fields) == 10:
                beats.append(fields)
    return beats


def group(beats, wanted):
    """Split the beat list into markers and symbols, following the expected order.

    A symbol cut by a reset keeps the beats that carry its descriptor.
    """
    items = []
    index = 0
    while index < len(beats):
        beat = beats[index]
        number = len(items)
        if number < len(wanted) and wanted[number]["kind"] == "cut":
            want = wanted[number]
            end = index
            while end < len(beats) and beats[end][6:9] == [want["frame"], want["sym"], want["seq"]]:
                end += 1
            items.append(beats[index:end])
            index = end
            continue
        if beat[0] != 0 or beat[2] == 1 and beat[3] == 1:
            items.append([beat])
            index += 1
            continue
        end = index
        while end < len(beats) and beats[end][3] == 0 and beats[end][0] == 0:
            end += 1
        items.append(beats[index:end + 1])
        index = end + 1
    return items


def reference(td, item):
    log2n = item["log2n"]
    n = 1 << log2n
    window = td[item["start"]:item["start"] + n]
    spectrum = np.fft.fft(window[:, 0] + 1j * window[:, 1]) / 2 ** ((log2n + 1) // 2)
    k_total = item["carriers"]
    half = (k_total - 1) // 2
    car = np.arange(k_total)
    ref = spectrum[(car - half) % n]
    if item["move"]:
        ref = ref * np.exp(2j * np.pi * (car - half) * item["move"] / n)
    ref = np.clip(ref.real, -32768, 32767) + 1j * np.clip(ref.imag, -32768, 32767)
    return window, ref


def main():
    directory = sys.argv[1]
    expect = json.load(open(os.path.join(directory, "expect.json"), encoding="ascii"))
    td = np.loadtxt(os.path.join(directory, "td.txt"), dtype=np.int64, ndmin=2)
    beats = load_out(os.path.join(directory, "out.txt"))
    summary = {}
    computes = []
    with open(os.path.join(directory, "sim.log"), encoding="ascii", errors="replace") as handle:
        for line in handle:
            timed = re.search(r"COMPUTE log2n=(\d+) cycles=(\d+)", line)
            if timed:
                computes.append((int(timed.group(1)), int(timed.group(2))))
            found = re.search(r"SUMMARY (.*)", line)
            if found:
                summary = {k: int(v) for k, v in (f.split("=") for f in found.group(1).split())}
    errors = []
    if not summary:
        errors.append("simulation did not finish (no SUMMARY line)")
    if fft_model is None:
        errors.append("bit-true model zb_model.fft not found")

    wanted = expect["items"]
    items = group(beats, wanted)
    if len(items) != len(wanted):
        errors.append(f"{len(items)} items left the unit, {len(wanted)} expected")
    model_sat = 0
    for number, (got, want) in enumerate(zip(items, wanted)):
        tag = f"item {number} (frame {want['frame']} sym {want['sym']} seq {want['seq']})"
        if want["kind"] == "cut":
            if [b[1] for b in got] != list(range(len(got))):
                errors.append(f"{tag}: cut symbol out of carrier order")
            elif fft_model is not None and got:
                window, _ = reference(td, want)
                m_re, m_im, _, _ = fft_model.transform(window[:, 0], window[:, 1], want["log2n"],
                                                       want["carriers"], want["move"])
                if any(b[4] != m_re[b[1]] or b[5] != m_im[b[1]] for b in got):
                    errors.append(f"{tag}: cut symbol differs from the model")
            print(f"{tag}: cut by reset after {len(got)} carriers")
            continue
        first = got[0]
        if [first[6], first[7], first[8]] != [want["frame"], want["sym"], want["seq"]]:
            errors.append(f"{tag}: descriptor {first[6:9]}")
        if want["kind"] == "mark":
            if len(got) != 1 or first[0] != want["mark"] or first[2:6] != [1, 1, 0, 0]:
                errors.append(f"{tag}: marker beat {first[:6]}, mark {want['mark']} expected")
            continue
        k_total = want["carriers"]
        cars = [beat[1] for beat in got]
        if cars != list(range(k_total)):
            errors.append(f"{tag}: {len(got)} beats, carrier order broken")
            continue
        if got[0][2] != 1 or any(b[2] for b in got[1:]) or got[-1][3] != 1:
            errors.append(f"{tag}: sos/eos flags wrong")
        if any(b[6:9] != first[6:9] for b in got):
            errors.append(f"{tag}: descriptor changes inside the symbol")
        out = np.array([b[4] for b in got]) + 1j * np.array([b[5] for b in got])

        window, ref = reference(td, want)
        passes = (want["log2n"] + 1) // 2
        ramp = 2.0 if want["move"] else 0.0
        rms_bound = 1.0 + ramp + math.sqrt(passes) * 2.0 ** -9 * np.sqrt(np.mean(np.abs(ref) ** 2))
        err = np.abs(out - ref)
        rms = float(np.sqrt(np.mean(err ** 2)))
        peak = float(err.max())
        if rms > rms_bound or peak > 6 * rms_bound:
            errors.append(f"{tag}: numpy error rms {rms:.2f} peak {peak:.2f}, "
                          f"bound {rms_bound:.2f} / {6 * rms_bound:.2f}")

        if fft_model is not None:
            m_re, m_im, m_sat, _ = fft_model.transform(window[:, 0], window[:, 1], want["log2n"],
                                                       k_total, want["move"])
            model_sat += int(np.count_nonzero(m_sat))
            diff = np.nonzero((np.array([b[4] for b in got]) != m_re)
                              | (np.array([b[5] for b in got]) != m_im))[0]
            if len(diff):
                c = int(diff[0])
                errors.append(f"{tag}: {len(diff)} carriers differ from the model, first car {c} "
                              f"got ({got[c][4]},{got[c][5]}) model ({m_re[c]},{m_im[c]})")
        print(f"{tag}: N=2^{want['log2n']} K={k_total} move={want['move']} "
              f"numpy rms {rms:.2f} peak {peak:.2f} bound {rms_bound:.2f} "
              f"unload {got[-1][9] - got[0][9] + 1} clocks")

    if summary:
        if summary.get("overflow") != expect["overflows"]:
            errors.append(f"overflow pulses {summary.get('overflow')}, {expect['overflows']} expected")
        if fft_model is not None and summary.get("sat") != model_sat:
            errors.append(f"saturation pulses {summary.get('sat')}, model {model_sat}")

    # compute budget: N/4 butterfly clocks and 8 drain clocks per pass
    for log2n, cycles in computes:
        passes = (log2n + 1) // 2
        budget = passes * ((1 << (log2n - 2)) + 8) + 16
        if cycles > budget:
            errors.append(f"compute of 2^{log2n} took {cycles} clocks, budget {budget}")
    for log2n in sorted({c[0] for c in computes}):
        worst = max(c[1] for c in computes if c[0] == log2n)
        print(f"compute 2^{log2n}: {worst} clocks at most")

    for line in errors:
        print("FAIL", line)
    print(f"{os.path.basename(directory)}: {len(wanted)} items expected, {len(errors)} errors")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
