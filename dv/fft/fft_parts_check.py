#!/usr/bin/env python3
# =============================================================================
# fft_parts_check.py : checks the sweep of the shared FFT modules
# =============================================================================
"""Compare parts.txt with the twiddle model and the index rules.

Twiddles come from zb_model.fft. Sample positions and twiddle indices are
recomputed from the pass structure rules of the datapath document.
Usage: fft_parts_check.py <directory>
"""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from zb_model import fft as fft_model  # noqa: E402

LOG2N = 10


def main():
    errors = []
    twiddles = 0
    butterflies = 0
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
    if twiddles != 1 << LOG2N or butterflies != ((LOG2N + 1) // 2) << (LOG2N - 2):
        errors.append(f"sweep incomplete: {twiddles} twiddles, {butterflies} butterflies")
    for line in errors[:20]:
        print("FAIL", line)
    print(f"parts: {twiddles} twiddles, {butterflies} butterflies, {len(errors)} errors")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
