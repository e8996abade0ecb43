#!/usr/bin/env python3
# =============================================================================
# fft_parts_check.py : checks the sweep of the shared FFT modules
# =============================================================================
"""Compare parts.txt with the twiddle model and the index rules.

Twiddles come from zb_model.fft. Sample positions and twiddle indices are
recomputed from the pass structure rules of the datapath document, and the
butterfly results and saturation flags from its butterfly rules.
Usage: fft_parts_check.py <directory>
"""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from zb_model import fft as fft_model  # noqa: E402

LOG2N = 10
BUTTERFLIES = 11 + 512


def butterfly(radix2, shift, x_re, x_im, w_re, w_im):
    """Outputs and saturation flag of one butterfly, FFT datapath 4.3."""
    if radix2:
        pairs = [(x_re[0], x_im[0], x_re[1], x_im[1]), (x_re[2], x_im[2], x_re[3], x_im[3])]
        wide = []
        for a_re, a_im, b_re, b_im in pairs:
            wide += [rounded(a_re + b_re, shift), rounded(a_im + b_im, shift),
                     rounded(a_re - b_re, shift), rounded(a_im - b_im, shift)]
    else:
        a0 = (x_re[0] + x_re[2], x_im[0] + x_im[2])
        a1 = (x_re[0] - x_re[2], x_im[0] - x_im[2])
        a2 = (x_re[1] + x_re[3], x_im[1] + x_im[3])
        a3 = (x_re[1] - x_re[3], x_im[1] - x_im[3])
        y = [(a0[0] + a2[0], a0[1] + a2[1]),
             (a1[0] + a3[1], a1[1] - a3[0]),
             (a0[0] - a2[0], a0[1] - a2[1]),
             (a1[0] - a3[1], a1[1] + a3[0])]
        wide = [rounded(y[0][0] * 32768, 15 + shift), rounded(y[0][1] * 32768, 15 + shift)]
        for k in range(1, 4):
            z_re = y[k][0] * w_re[k - 1] - y[k][1] * w_im[k - 1]
            z_im = y[k][0] * w_im[k - 1] + y[k][1] * w_re[k - 1]
            wide += [rounded(z_re, 15 + shift), rounded(z_im, 15 + shift)]
    clipped = [int(fft_model.sat16(value)) for value in wide]
    return clipped + [int(clipped != wide)]


def rounded(value, shift):
    return int(fft_model.rnd(value, shift))


def main():
    errors = []
    twiddles = 0
    butterflies = 0
    issued = []
    results = []
    with open(os.path.join(sys.argv[1], "parts.txt"), encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            values = [int(v) for v in fields[1:]]
            if fields[0] == "T":
                index, w_re, w_im = values
                m_re, m_im = fft_model.twiddle(index << (15 - LOG2N))
                if (w_re, w_im) != (int(m_re), int(m_im)):
                    errors.append(f"twiddle {index}: ({w_re},{w_im}), model ({m_re},{m_im})")
                twiddles += 1
            elif fields[0] == "B":
                issued.append(values)
            elif fields[0] == "O":
                results.append(values)
            else:
                p, b = values[0], values[1]
                radix2 = LOG2N % 2 == 1 and p == LOG2N // 2
                q = max(LOG2N - 2 - 2 * p, 0)
                g, j = b >> q, b & ((1 << q) - 1)
                want = [(g << (q + 2)) + m * (1 << q) + j for m in range(4)]
                unit = 0 if radix2 else (j * 4 ** p)
                want += [unit, 2 * unit, 3 * unit, int(radix2)]
                if values[2:] != want:
                    errors.append(f"pass {p} butterfly {b}: {values[2:]}, expected {want}")
                butterflies += 1
    for number, (stimulus, result) in enumerate(zip(issued, results)):
        radix2, shift = stimulus[0], stimulus[1]
        x_re, x_im = stimulus[2:10:2], stimulus[3:10:2]
        w_re, w_im = stimulus[10::2], stimulus[11::2]
        want = butterfly(radix2, shift, x_re, x_im, w_re, w_im)
        if result != want:
            errors.append(f"butterfly {number} {stimulus}: {result}, expected {want}")
    if len(issued) != BUTTERFLIES or len(results) != BUTTERFLIES:
        errors.append(f"butterflies: {len(issued)} issued, {len(results)} results")
    if twiddles != 1 << LOG2N or butterflies != ((LOG2N + 1) // 2) << (LOG2N - 2):
        errors.append(f"sweep incomplete: {twiddles} twiddles, {butterflies} butterflies")
    for line in errors[:20]:
        print("FAIL", line)
    print(f"parts: {twiddles} twiddles, {butterflies} butterflies, {len(results)} butterfly "
          f"results, {len(errors)} errors")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
