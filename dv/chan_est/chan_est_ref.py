#!/usr/bin/env python3
# =============================================================================
# chan_est_ref.py : channel estimator unit cases and reference
# =============================================================================
"""Write one channel estimator unit case and its expected outputs.

Usage: chan_est_ref.py <case> <outdir>
"""

import os
import sys

import numpy as np

# =============================================================================
# Constants
# =============================================================================
CARRIERS = {0: 853, 1: 1705, 2: 3409, 3: 6817, 4: 13633, 5: 27265}
CARRIERS_EXT = {3: 6913, 4: 13921, 5: 27841}
SLOT_P2, SLOT_DATA, SLOT_FC = 1, 2, 3
MARK_NONE, MARK_EOF, MARK_DROP = 0, 1, 2
DX_VALUE = [3, 6, 12, 24]
DY_VALUE = [2, 4, 16]
TBL_CAR_REF, TBL_SYM_REF, TBL_CP_POS, TBL_RES_POS, TBL_FI_TAPS = 5, 6, 7, 8, 9
ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]
FLAG = -2048


def carriers(size, ext):
    return CARRIERS_EXT[size] if ext and size in CARRIERS_EXT else CARRIERS[size]


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


# =============================================================================
# Arithmetic of the datapath document
# =============================================================================
def quantize(value):
    return max(-2047, min(2047, (value + 8) >> 4))


def reciprocal(amp):
    amp = max(amp, 8192)
    shift = 15 - (amp.bit_length() - 1)
    mant = amp << shift
    index = (mant >> 9) & 63
    recip = (1 << 32) // (32768 + 512 * index + 256)
    for _ in range(2):
        error = (1 << 33) - mant * recip
        recip = (recip * error) >> 32
    return recip, shift


def least_squares(value, recip, shift):
    amount = 14 - shift
    return tuple(sat((v * recip + (1 << (amount - 1))) >> amount, 16) for v in value)


def rotate(value, angle):
    x, y = value[0] << 4, value[1] << 4
    z = angle & 0xFFFF
    if ((z >> 15) & 1) != ((z >> 14) & 1):
        x, y, z = -x, -y, (z + 32768) & 0xFFFF
    for i, step in enumerate(ATAN):
        if not (z >> 15) & 1:
            x, y, z = x - (y >> i), y + (x >> i), (z - step) & 0xFFFF
        else:
            x, y, z = x + (y >> i), y - (x >> i), (z + step) & 0xFFFF
    return sat((x * 19898 + (1 << 18)) >> 19, 16), sat((y * 19898 + (1 << 18)) >> 19, 16)


def blend(past, value, weight, shift):
    return tuple(sat(p + (((v - p) * weight + (1 << (shift - 1))) >> shift), 16)
                 for p, v in zip(past, value))


LINEAR_WEIGHT = {(2, 1): 8192, (3, 1): 5461, (3, 2): 10923,
                 (4, 1): 4096, (4, 2): 8192, (4, 3): 12288}


# =============================================================================
# Classification
# =============================================================================
class Tables:
    def __init__(self, car_ref, sym_ref, cp_pos, res_pos, taps):
        self.car_ref = car_ref
        self.sym_ref = sym_ref
        self.cp_pos = set(cp_pos)
        self.res_pos = set(res_pos)
        self.taps = taps


def classify(sym, k, tables):
    last = sym['K'] - 1
    dx = DX_VALUE[sym['dx']]
    dy = DY_VALUE[sym['dy']]
    if sym['slot'] == SLOT_P2:
        return 'p2' if k % 3 == 0 or k == last else 'data'
    if sym['slot'] == SLOT_FC:
        if k % dx == 0:
            return 'scat'
        return 'edge' if k == last else 'data'
    if k % (dx * dy) == dx * (sym['sym_idx'] % dy):
        return 'scat'
    if k in (0, last):
        return 'edge'
    if k in tables.cp_pos:
        return 'cont'
    if k in tables.res_pos:
        return 'res'
    return 'data'


def pilot_ref(sym, k, tables):
    return tables.car_ref[k] ^ tables.sym_ref[sym['sym_idx']]


# =============================================================================
# Writer
# =============================================================================
def store_symbol(sym, beats, tables):
    stored = []
    for k, (re, im) in enumerate(beats):
        cls = classify(sym, k, tables)
        q = (quantize(re), quantize(im))
        if cls in ('cont', 'res'):
            q = (FLAG, 0)
        elif cls in ('scat', 'edge', 'p2') and pilot_ref(sym, k, tables):
            q = (-q[0], -q[1])
        stored.append(q)
    return stored


def is_pilot(sym, k, tables):
    return classify(sym, k, tables) in ('scat', 'edge', 'p2')


def diff_sum(cur, prev, tables):
    re = im = 0
    if cur['K'] == prev['K']:
        for k in range(cur['K']):
            if is_pilot(cur, k, tables) and is_pilot(prev, k, tables):
                c, v = cur['stored'][k], prev['stored'][k]
                re += c[0] * v[0] + c[1] * v[1]
                im += c[1] * v[0] - c[0] * v[1]
    return sat((re + 8) >> 4, 32), sat((im + 8) >> 4, 32)


def writer(entries, tables):
    diffs = []
    prev = None
    for entry in entries:
        if entry['marker']:
            continue
        if prev is not None and (prev['seq'] + 1) % 256 == entry['seq']:
            both_data = entry['slot'] == SLOT_DATA and prev['slot'] == SLOT_DATA
            if not (both_data and prev['bank'] == entry['bank']):
                diffs.append((entry['seq'],) + diff_sum(entry, prev, tables))
        prev = entry
    return diffs


# =============================================================================
# Reader
# =============================================================================
def run_key(sym):
    return (sym['frame_idx'], sym['bank'], sym['size'], sym['ext'], sym['dx'], sym['dy'])


def futures(entries, m):
    own = entries[m]
    future = {}
    dy = DY_VALUE[own['dy']]
    if own['slot'] != SLOT_DATA or dy == 16 or own['last']:
        return future
    closing = None
    for j in range(1, dy):
        if m + j >= len(entries):
            raise RuntimeError('stream ends while a symbol waits for its future')
        later = entries[m + j]
        if later['marker'] or run_key(later) != run_key(own):
            break
        if later['slot'] == SLOT_DATA and later['sym_idx'] == own['sym_idx'] + j:
            future[j] = later
            if later['last']:
                break
        elif later['slot'] == SLOT_FC:
            closing = later
            future[j] = later
            break
        else:
            break
    if closing is not None:
        for j in range(1, dy):
            if j not in future:
                future[j] = closing
    return future


def reader(entries, cfg, tables):
    cells = []
    store = {}
    new_run, key, seeded, run_start = True, None, False, 0
    for m, sym in enumerate(entries):
        if sym['marker']:
            cells.append(dict(marker=sym['mark'], seq=sym['seq']))
            new_run = True
            continue
        l = sym['sym_idx']
        if new_run or run_key(sym) != key:
            seeded, run_start = False, l
        new_run, key = False, run_key(sym)
        bank = cfg[sym['bank']]
        amp = bank['boost_p2'] if sym['slot'] == SLOT_P2 else bank['boost_sp']
        recip, shift = reciprocal(amp)
        dx = DX_VALUE[sym['dx']]
        dy = DY_VALUE[sym['dy']]
        spacing = 3 if sym['slot'] == SLOT_P2 else dx
        last = sym['K'] - 1
        grid = last // spacing + 1
        future = futures(entries, m)

        def derotated(source, k):
            return rotate(least_squares(source['stored'][k], recip, shift),
                          -source['phase'])

        values = []
        for g in range(grid):
            k = g * spacing
            if sym['slot'] != SLOT_DATA:
                value = derotated(sym, k)
                if sym['slot'] == SLOT_P2 and k % dx == 0:
                    store[k // dx] = (value, l)
                values.append(value)
                continue
            own = g == 0 or k == last or (g - l) % dy == 0
            usable = seeded or ((g - run_start) % dy) < (l - run_start)
            past = store.get(g) if usable else None
            if usable and past is None:
                raise RuntimeError('past occurrence used before it was written')
            if dy == 16:
                if own:
                    value = derotated(sym, k)
                    if past is not None:
                        value = blend(past[0], value, bank['ti_weight'], 16)
                    store[g] = (value, l)
                else:
                    value = past[0] if past is not None else (0, 0)
            elif own:
                value = derotated(sym, k)
                store[g] = (value, l)
            else:
                source = future.get((g - l) % dy)
                fut = derotated(source, k) if source is not None else None
                if past is not None and fut is not None:
                    span, age = source['sym_idx'] - past[1], l - past[1]
                    if 1 <= age < span <= 4:
                        value = blend(past[0], fut, LINEAR_WEIGHT[(span, age)], 14)
                    else:
                        value = past[0]
                elif past is not None:
                    value = past[0]
                elif fut is not None:
                    value = fut
                else:
                    value = (0, 0)
            values.append(value)

        data = [k for k in range(sym['K']) if classify(sym, k, tables) == 'data']
        for n, k in enumerate(data):
            centre, phase = k // spacing, k % spacing
            taps = tables.taps[sym['bank']][24 + phase if sym['slot'] == SLOT_P2 else phase]
            acc_re = acc_im = 0
            for i in range(8):
                v = values[min(max(centre - 3 + i, 0), grid - 1)]
                a = taps[i]
                acc_re += a[0] * v[0] - a[1] * v[1]
                acc_im += a[0] * v[1] + a[1] * v[0]
            q = sym['stored'][k]
            cells.append(dict(marker=0, car=k, re=q[0] * 16, im=q[1] * 16,
                              h=(sat((acc_re + 8192) >> 14, 16), sat((acc_im + 8192) >> 14, 16)),
                              phase=sym['phase'], sos=int(n == 0), eos=int(n == len(data) - 1),
                              seq=sym['seq']))
        if sym['slot'] == SLOT_P2:
            seeded = True
    return cells


# =============================================================================
# Cases
# =============================================================================
def frame(size, n_p2, n_data, fc, frame_idx, bank, dx, dy, ext=0, first=0):
    plan = [(SLOT_P2, l) for l in range(n_p2)]
    plan += [(SLOT_DATA, first + n_p2 + l) for l in range(n_data)]
    if fc:
        plan.append((SLOT_FC, first + n_p2 + n_data))
    syms = []
    for i, (slot, l) in enumerate(plan):
        syms.append(dict(marker=False, mark=0, slot=slot, sym_idx=l, frame_idx=frame_idx,
                         size=size, ext=ext, dx=dx, dy=dy, bank=bank,
                         last=int(i == len(plan) - 1), K=carriers(size, ext)))
    return syms


def marker(mark):
    return dict(marker=True, mark=mark, slot=0, sym_idx=0, frame_idx=0, size=0, ext=0,
                dx=0, dy=0, bank=0, last=0, K=0)


CASES = {
    'dy4_1k': lambda: frame(0, 4, 12, False, 0, 0, 0, 1),
    'dy2_fc_1k': lambda: frame(0, 16, 8, True, 0, 0, 1, 0),
    'dy16_marker_1k': lambda: (frame(0, 2, 20, False, 0, 0, 2, 2)[:14] + [marker(MARK_EOF)]
                               + frame(0, 2, 6, False, 1, 1, 0, 1)),
    'dy2_2k': lambda: frame(1, 8, 4, False, 0, 0, 1, 0),
    'dy4_4k_fc': lambda: frame(2, 4, 5, True, 0, 0, 2, 1),
    'dy4_8k': lambda: frame(3, 2, 6, True, 0, 0, 1, 1),
    'dy4_16k_ext': lambda: frame(4, 1, 5, True, 0, 0, 3, 1, ext=1),
    'unseeded_1k': lambda: ([marker(MARK_DROP)] + frame(0, 0, 9, False, 3, 1, 0, 1, first=7)
                            + frame(0, 0, 20, False, 4, 0, 1, 2, first=3)),
    'dy2_32k_ext': lambda: frame(5, 1, 4, False, 0, 0, 3, 0, ext=1),
}

BANK_CFG = [dict(boost_sp=21845, boost_p2=18022, boost_cp=22938, ti_weight=16384),
            dict(boost_sp=23170, boost_p2=16384, boost_cp=24576, ti_weight=8192)]


def make_taps(rng, spacing_by_bank):
    """Linear taps on the grid of each bank with small random side taps."""
    taps = []
    for spacing in spacing_by_bank:
        phases = []
        for p in range(27):
            grid, offset = (3, p - 24) if p >= 24 else (spacing, p)
            frac = offset / grid if offset < grid else 0.0
            row = [(0, 0)] * 8
            row[2] = (int(rng.integers(-150, 150)), int(rng.integers(-60, 60)))
            row[3] = (int(round((1 - frac) * 16384)), int(rng.integers(-100, 100)))
            row[4] = (int(round(frac * 16384)), int(rng.integers(-100, 100)))
            row[5] = (int(rng.integers(-150, 150)), int(rng.integers(-60, 60)))
            phases.append(row)
        taps.append(phases)
    return taps


def build_case(case):
    """Symbols, tables and expected outputs of one case."""
    rng = np.random.default_rng(sum(map(ord, case)) * 7919)
    entries = CASES[case]()
    spacing = [3, 3]
    for e in entries:
        if not e['marker']:
            spacing[e['bank']] = DX_VALUE[e['dx']]
    kmax = max(e['K'] for e in entries)
    tables = Tables(car_ref=[int(b) for b in rng.integers(0, 2, kmax)],
                    sym_ref=[int(b) for b in rng.integers(0, 2, 4096)],
                    cp_pos=sorted(set(int(c) for c in rng.integers(1, kmax - 1, kmax // 40))),
                    res_pos=sorted(set(int(c) for c in rng.integers(1, kmax - 1, kmax // 90))),
                    taps=make_taps(rng, spacing))

    # channel: two paths, slowly turning, and one common phase per symbol
    scale = 2048
    delay = rng.uniform(0.5, 3.0)
    seq = int(rng.integers(0, 256))
    for index, entry in enumerate(entries):
        entry['seq'] = seq
        if entry['marker']:
            continue
        seq = (seq + 1) % 256
        entry['phase'] = int(rng.integers(0, 65536))
        kk = np.arange(entry['K'])
        h = 0.8 + 0.45 * np.exp(-2j * np.pi * kk * delay / entry['K'] + 0.08j * index)
        rot = np.exp(2j * np.pi * entry['phase'] / 65536)
        cfg = BANK_CFG[entry['bank']]
        qpsk = ((1 - 2 * rng.integers(0, 2, entry['K']))
                + 1j * (1 - 2 * rng.integers(0, 2, entry['K']))) / np.sqrt(2)
        boost = {'cont': cfg['boost_cp'], 'scat': cfg['boost_sp'], 'edge': cfg['boost_sp'],
                 'p2': cfg['boost_p2']}
        beats = []
        for k in range(entry['K']):
            cls = classify(entry, k, tables)
            if cls == 'res':
                x = 0
            elif cls == 'data':
                x = qpsk[k]
            else:
                x = boost[cls] / 16384 * (1 - 2 * pilot_ref(entry, k, tables))
            y = x * h[k] * rot * scale
            beats.append((sat(int(round(y.real)), 16), sat(int(round(y.imag)), 16)))
        entry['beats'] = beats
        entry['stored'] = store_symbol(entry, beats, tables)

    diffs = writer(entries, tables)
    cells = reader(entries, BANK_CFG, tables)
    return entries, tables, diffs, cells


def main():
    case, outdir = sys.argv[1], sys.argv[2]
    write_case(outdir, *build_case(case))


def write_case(outdir, entries, tables, diffs, cells):
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, 'tables.txt'), 'w') as f:
        for bank in range(2):
            words = [0] * ((len(tables.car_ref) + 31) // 32)
            for k, bit in enumerate(tables.car_ref):
                words[k // 32] |= bit << (k % 32)
            for addr, word in enumerate(words):
                f.write(f'{TBL_CAR_REF} {bank} {addr:x} {word:08x}\n')
            words = [0] * 128
            for l, bit in enumerate(tables.sym_ref):
                words[l // 32] |= bit << (l % 32)
            for addr, word in enumerate(words):
                f.write(f'{TBL_SYM_REF} {bank} {addr:x} {word:08x}\n')
            for tbl, pos in ((TBL_CP_POS, sorted(tables.cp_pos)),
                             (TBL_RES_POS, sorted(tables.res_pos))):
                for addr, car in enumerate(pos):
                    f.write(f'{tbl} {bank} {addr:x} {(1 << 31) | car:08x}\n')
                f.write(f'{tbl} {bank} {len(pos):x} 00000000\n')
            for p, row in enumerate(tables.taps[bank]):
                for t, (re, im) in enumerate(row):
                    f.write(f'{TBL_FI_TAPS} {bank} {8 * p + t:x} '
                            f'{((im & 0xFFFF) << 16) | (re & 0xFFFF):08x}\n')
    with open(os.path.join(outdir, 'cfg.txt'), 'w') as f:
        for bank in BANK_CFG:
            f.write(f"{bank['boost_sp']} {bank['boost_p2']} {bank['ti_weight']}\n")
    with open(os.path.join(outdir, 'beats.txt'), 'w') as f:
        for e in entries:
            desc = (f"{e['slot']} {e['sym_idx']} {e['frame_idx']} {e['size']} {e['ext']} "
                    f"{e['dx']} {e['dy']} {e['last']} {e['bank']} {e['seq']}")
            if e['marker']:
                f.write(f"{e['mark']} 1 1 0 0 0 {desc}\n")
                continue
            for k, (re, im) in enumerate(e['beats']):
                f.write(f"0 {int(k == 0)} {int(k == e['K'] - 1)} {k} {re} {im} {desc}\n")
    with open(os.path.join(outdir, 'cpe.txt'), 'w') as f:
        for e in entries:
            if not e['marker']:
                f.write(f"{e['seq']} {e['phase']}\n")
    with open(os.path.join(outdir, 'diff.txt'), 'w') as f:
        for seq, re, im in diffs:
            f.write(f'{seq} {re} {im}\n')
    with open(os.path.join(outdir, 'cells.txt'), 'w') as f:
        for c in cells:
            if c['marker']:
                f.write(f"{c['marker']} 1 1 0 0 0 0 0 0 {c['seq']}\n")
            else:
                f.write(f"0 {c['sos']} {c['eos']} {c['car']} {c['re']} {c['im']} "
                        f"{c['h'][0]} {c['h'][1]} {c['phase']} {c['seq']}\n")


if __name__ == '__main__':
    main()
