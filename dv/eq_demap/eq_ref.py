# =============================================================================
# eq_ref.py : equalizer and demapper unit case writer and checker
# =============================================================================
"""Write one equalizer and demapper unit case, or check its output.

Usage: eq_ref.py gen <dir> --case <case> | eq_ref.py check <dir>
"""

import argparse
import math
import pathlib
import sys

import numpy as np

from zb_model import eq_demap, float_rx, tx

# =============================================================================
# Constants
# =============================================================================
BPSK, QPSK, QAM16, QAM64, QAM256, CELL = range(6)
SLOT_P2, SLOT_DATA, SLOT_FC = 1, 2, 3
MARK_NONE, MARK_EOF, MARK_DROP = 0, 1, 2
SLOT_NAME = {SLOT_P2: "P2", SLOT_DATA: "DATA", SLOT_FC: "FC"}

POINTS = {code: tx.constellation(eq_demap.CONSTS[code]) for code in range(5)}
ROTATED = {code: float_rx.receiver_constellation(eq_demap.CONSTS[code], True)
           for code in range(1, 5)}

LLR_LSB = 1.0 / 16.0
LATENCY_MAX = 31
LATENCY_ROT_MAX = 45
LLR_FLOOR = 1.0
FADE_RATIO = 0.01
CHANNEL_TOLERANCE_DB = 1.5

# =============================================================================
# Case files
# =============================================================================
class Cfg:
    def __init__(self):
        self.hold_noise = 1
        self.noise_var = 0
        self.cell_form = 0
        self.l1pre_cells = 0
        self.n_seg = [0, 0]
        self.seg = [[], []]  # (start, cons, rotated, fec_cells)
        self.ready_pct = 70
        self.seed = 1
        self.min_rate = 0.0
        self.noise_change = None  # (line, value)
        self.default_syms = []  # (frame, sym) that must carry csi_default
        self.min_agree = 0.999
        self.min_faded = 0
        self.channel_noise = 0

    def write(self, path):
        lines = [
            f"hold_noise {self.hold_noise}",
            f"noise_var {self.noise_var}",
            f"cell_form {self.cell_form}",
            f"l1pre_cells {self.l1pre_cells}",
            f"ready_pct {self.ready_pct}",
            f"seed {self.seed}",
        ]
        for bank in (0, 1):
            lines.append(f"n_seg {bank} {self.n_seg[bank]}")
            for i, (start, cons, rot, fec) in enumerate(self.seg[bank]):
                lines.append(f"seg {bank} {i} {start} {cons} {rot} {fec}")
        lines.append(f"min_rate {self.min_rate}")
        lines.append(f"min_agree {self.min_agree}")
        if self.min_faded:
            lines.append(f"min_faded {self.min_faded}")
        if self.channel_noise:
            lines.append(f"channel_noise {self.channel_noise}")
        if self.noise_change:
            lines.append(f"noise_change {self.noise_change[0]} {self.noise_change[1]}")
        for frame, sym in self.default_syms:
            lines.append(f"default_sym {frame} {sym}")
        lines.append("end 0")
        pathlib.Path(path).write_text("\n".join(lines) + "\n")

    @staticmethod
    def read(path):
        cfg = Cfg()
        cfg.seg = [[None] * 16, [None] * 16]
        for line in pathlib.Path(path).read_text().splitlines():
            words = line.split()
            if not words:
                continue
            key = words[0]
            if key == "seg":
                bank, i, start, cons, rot, fec = map(int, words[1:])
                cfg.seg[bank][i] = (start, cons, rot, fec)
            elif key == "n_seg":
                cfg.n_seg[int(words[1])] = int(words[2])
            elif key == "min_rate":
                cfg.min_rate = float(words[1])
            elif key in ("min_agree", "channel_noise"):
                setattr(cfg, key, float(words[1]))
            elif key == "noise_change":
                cfg.noise_change = (int(words[1]), int(words[2]))
            elif key == "default_sym":
                cfg.default_syms.append((int(words[1]), int(words[2])))
            elif key != "end":
                setattr(cfg, key, int(words[1]))
        return cfg


CELL_FIELDS = [
    "re", "im", "h_re", "h_im", "phase", "car", "sos", "eos", "mark", "slot",
    "sym", "frame", "bank", "bank_valid", "cell_base", "gap", "reset",
    "h2_re", "h2_im", "miso", "last",
]
CELL_DEFAULTS = dict(h2_re=0, h2_im=0, miso=0, last=0)


def write_cells(path, cells):
    with open(path, "w") as f:
        for c in cells:
            c = dict(CELL_DEFAULTS, **c)
            f.write(" ".join(str(int(c[k])) for k in CELL_FIELDS) + "\n")


def read_cells(path):
    cells = []
    for line in pathlib.Path(path).read_text().splitlines():
        cells.append(dict(CELL_DEFAULTS, **dict(zip(CELL_FIELDS, map(int, line.split())))))
    return cells


# =============================================================================
# Stimulus
# =============================================================================
def sat16(v):
    return int(max(-32768, min(32767, round(v))))


class Source:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.cells = []

    def symbol(self, n, cons_of, sym, frame, slot, cell_base, h_scale, snr_db,
               bank=0, bank_valid=1, cut=None, fade_min=0.3, gap_max=3,
               h_fixed=None, x_of=None, h_of=None):
        """Append one symbol of n cells; cut ends it early without eos."""
        rng = self.rng
        phase = int(rng.integers(0, 65536))
        rot = np.exp(2j * np.pi * phase / 65536.0)
        sigma2 = h_scale ** 2 * 10 ** (-snr_db / 10.0) if snr_db is not None else 0.0
        count = n if cut is None else cut
        for i in range(count):
            index = cell_base + i
            cons = cons_of(index)
            if x_of is not None:
                x = x_of(index)
            elif cons in POINTS:
                vals = POINTS[cons]
                x = vals[rng.integers(0, len(vals))]
            else:
                vals = POINTS[QAM64]
                x = vals[rng.integers(0, len(vals))]
            if h_of is not None:
                h = h_of(index) * h_scale
            elif h_fixed is not None:
                h = h_fixed
            else:
                h = (rng.normal() + 1j * rng.normal()) / math.sqrt(2)
                if abs(h) < fade_min:
                    h = h / abs(h) * fade_min
                h = h * h_scale
            h = complex(round(h.real), round(h.imag))
            noise = (rng.normal() + 1j * rng.normal()) * math.sqrt(sigma2 / 2)
            r = (h * x + noise) * rot
            self.cells.append(dict(
                re=sat16(r.real), im=sat16(r.imag), h_re=int(h.real), h_im=int(h.imag),
                phase=phase, car=i * 3 + 1, sos=int(i == 0),
                eos=int(i == n - 1 and cut is None), mark=MARK_NONE, slot=slot,
                sym=sym, frame=frame, bank=bank, bank_valid=bank_valid,
                cell_base=cell_base, gap=int(rng.integers(0, gap_max + 1)), reset=0))
        return sigma2

    def miso_symbol(self, n, cons_of, sym, frame, slot, cell_base, h_scale, snr_db,
                    cut=None, fade_of=None, gap_max=3, last=0, x_of=None):
        """One MISO symbol of modified-Alamouti pairs over two group channels.

        fade_of(index) gives the gains of group 1 and group 2 for a cell.
        """
        rng = self.rng
        phase = int(rng.integers(0, 65536))
        rot = np.exp(2j * np.pi * phase / 65536.0)
        sigma2 = h_scale ** 2 * 10 ** (-snr_db / 10.0)
        x = []
        for i in range(n):
            cons = cons_of(cell_base + i)
            vals = POINTS[cons] if cons in POINTS else POINTS[QAM64]
            x.append(x_of(cell_base + i) if x_of else vals[rng.integers(0, len(vals))])
        sent2 = list(x)
        for i in range(0, n - 1, 2):
            sent2[i] = -np.conj(x[i + 1])
            sent2[i + 1] = np.conj(x[i])
        count = n if cut is None else cut
        for i in range(count):
            gains = fade_of(cell_base + i) if fade_of else (1.0, 1.0)
            h = []
            for gain in gains:
                value = (rng.normal() + 1j * rng.normal()) / math.sqrt(2)
                value = value / abs(value) * max(abs(value), 0.3) * gain * h_scale / math.sqrt(2)
                h.append(complex(round(value.real), round(value.imag)))
            noise = (rng.normal() + 1j * rng.normal()) * math.sqrt(sigma2 / 2)
            r = (h[0] * x[i] + h[1] * sent2[i] + noise) * rot
            self.cells.append(dict(
                re=sat16(r.real), im=sat16(r.imag), h_re=int(h[0].real), h_im=int(h[0].imag),
                h2_re=int(h[1].real), h2_im=int(h[1].imag), miso=1, last=last,
                phase=phase, car=i * 3 + 1, sos=int(i == 0),
                eos=int(i == n - 1 and cut is None), mark=MARK_NONE, slot=slot,
                sym=sym, frame=frame, bank=0, bank_valid=1,
                cell_base=cell_base, gap=int(rng.integers(0, gap_max + 1)), reset=0))
        return sigma2

    def marker(self, kind, sym, frame):
        self.cells.append(dict(
            re=0, im=0, h_re=0, h_im=0, phase=0, car=0, sos=1, eos=1, mark=kind,
            slot=SLOT_DATA, sym=sym, frame=frame, bank=0, bank_valid=0, cell_base=0,
            gap=0, reset=0))


def rotated_cells(rng, cons, start, count, fec):
    """Transmitted cells of a rotated segment, with the cyclic Q-delay per block."""
    values = ROTATED[cons]
    z = values[rng.integers(0, len(values), size=count)]
    x = {}
    for first in range(0, count, fec):
        size = min(fec, count - first)
        for n in range(size):
            previous = first + (n - 1) % size
            x[start + first + n] = complex(z[first + n].real, z[previous].imag)
    return x


def rotated_labelled(rng, cons, start, count, fec):
    """rotated_cells with the label of the point that each cell's I part carries."""
    values = ROTATED[cons]
    picks = rng.integers(0, len(values), size=count)
    z = values[picks]
    x = {}
    labels = {}
    for first in range(0, count, fec):
        size = min(fec, count - first)
        for n in range(size):
            previous = first + (n - 1) % size
            x[start + first + n] = complex(z[first + n].real, z[previous].imag)
            labels[start + first + n] = int(picks[first + n])
    return x, labels


def check_join(path, got, want, fail):
    """Erased flags and hard decisions of cells from a joined rotated segment.

    Each line of path gives a cell's line, whether its partner lies before
    the first delivered cell, its constellation and its transmitted label.
    """
    expect = {}
    for text in path.read_text().splitlines():
        line, lost, cons, label = map(int, text.split())
        expect[line] = (lost, cons, label)
    seen = {}
    for g, w in zip(got, want):
        line = w[4].get("line")
        if line not in expect:
            continue
        entry = seen.setdefault(line, dict(erased=set(), llrs={}))
        entry["erased"].add(g["erased"])
        entry["llrs"][2 * g["pair"]] = g["llr_i"]
        entry["llrs"][2 * g["pair"] + 1] = g["llr_q"]
    wrong_flag = 0
    wrong_bits = 0
    decided = 0
    for line, (lost, cons, label) in expect.items():
        if line not in seen:
            fail(f"join: cell of line {line} not delivered")
            continue
        if seen[line]["erased"] != {lost}:
            wrong_flag += 1
            fail(f"join: line {line} erased {sorted(seen[line]['erased'])}, expected {lost}")
            continue
        if lost:
            continue
        bits = tx.labels_to_bits(np.array([label]), eq_demap.CONSTS[cons])[0]
        decided += 1
        llrs = seen[line]["llrs"]
        if any((llrs[b] < 0) != bool(bits[b]) or llrs[b] == 0 for b in range(len(bits))):
            wrong_bits += 1
    print(f"join: {len(expect)} cells, {sum(e[0] for e in expect.values())} with a partner before "
          f"the first delivered cell, {wrong_flag} erased flags wrong, {wrong_bits} of {decided} "
          f"other cells decided off the transmitted point")
    if wrong_bits > 0.01 * max(1, decided):
        fail(f"join: {wrong_bits} of {decided} cells decided off the transmitted point")


def segment_lookup(cfg, bank):
    table = [s for s in cfg.seg[bank][:cfg.n_seg[bank]]]

    def cons_of(index):
        chosen = None
        for start, cons, _, _ in table:
            if start <= index:
                chosen = cons
        if chosen is None:
            return CELL
        return CELL if chosen > CELL else chosen
    return cons_of


def random_case(cfg, src):
    """Random tables, frames, cut symbols, markers, noise and backpressure."""
    rng = src.rng
    kinds = [BPSK, QPSK, QAM16, QAM64, QAM256, CELL, 6]
    for bank in (0, 1):
        count = int(rng.integers(0, 17))
        starts = sorted(int(v) for v in rng.integers(0, 800, size=count))
        cfg.seg[bank] = [(st, int(rng.choice(kinds, p=[.1, .2, .2, .2, .2, .05, .05])),
                          int(rng.integers(0, 2)), 0) for st in starts]
        cfg.n_seg[bank] = count
        if rng.random() < 0.2:
            # a count above the table size reads a full, still sorted table
            cfg.seg[bank] += [(800 + 50 * i, QAM16, 0, 0) for i in range(16 - count)]
            cfg.n_seg[bank] = int(rng.integers(16, 32))
    cfg.l1pre_cells = int(rng.integers(0, 200))
    cfg.hold_noise = int(rng.random() < 0.5)
    cfg.cell_form = int(rng.random() < 0.15)
    cfg.noise_var = int(4096 ** 2 * 10 ** (-rng.uniform(1.5, 3.5)))
    cfg.ready_pct = int(rng.integers(10, 101))
    for frame in range(int(rng.integers(3, 9))):
        bank = int(rng.integers(0, 2))
        bank_valid = int(rng.random() < 0.7)
        length = int(rng.integers(20, 400))
        base = 0
        for sym in range(int(rng.integers(1, 7))):
            slot = SLOT_P2 if sym == 0 else SLOT_DATA
            valid = bank_valid if sym > 0 else int(rng.random() < 0.5) * bank_valid
            if valid:
                cons_of = segment_lookup(cfg, bank)
            else:
                def cons_of(index, slot=slot):
                    return BPSK if (slot == SLOT_P2 and index < cfg.l1pre_cells) else CELL
            cut = int(rng.integers(1, length)) if rng.random() < 0.15 else None
            src.symbol(length, cons_of, sym, frame, slot, base, 4096.0,
                       float(rng.uniform(15.0, 35.0)), bank=bank, bank_valid=valid,
                       cut=cut, fade_min=0.05, gap_max=int(rng.integers(0, 6)))
            base += length + int(rng.integers(0, 3)) * length
            if cut is not None:
                src.marker(MARK_DROP, 0, 0)
                break
        if rng.random() < 0.5:
            src.marker(MARK_EOF, 0, 0)


def gen_case(name, outdir):
    out = pathlib.Path(outdir)
    out.mkdir(parents=True, exist_ok=True)
    cfg = Cfg()
    seeds = {"sweep": 11, "adaptive": 12, "defaults": 13, "markers": 14,
             "ideal": 15, "rate": 16, "reset": 17, "stall": 18, "walk": 19, "fade": 20,
             "bulk": 21, "extreme": 22, "frame_1k": 23}
    seeds.update({f"random{n}": 30 + n for n in range(1, 7)})
    seeds.update({"marker_noise": 63})
    seeds.update({"rot_qpsk": 41, "rot_16qam": 42, "rot_64qam": 43, "rot_256qam": 44,
                  "rot_fade": 45, "rot_marker": 46, "rot_rate": 47, "rot_random": 48,
                  "rot_reset": 49})
    seeds.update({"miso_pairs": 51, "miso_fade": 52, "miso_marker": 53, "miso_rotated": 54,
                  "miso_rate": 55, "sign_256qam": 56, "rot_short": 57, "rot_join": 58,
                  "zero_h": 59, "default_zf": 60, "rot_join_walk": 61,
                  "rot_cell_form": 62})
    src = Source(seeds[name])
    cfg.seed = seeds[name]
    h_scale = 4096.0

    if name in ("sweep", "stall"):
        # every constellation, segment changes inside symbols, one empty segment
        cfg.n_seg[0] = 7
        cfg.seg[0] = [(0, BPSK, 0, 0), (40, QPSK, 0, 0), (150, QAM16, 0, 0),
                      (300, QAM64, 0, 0), (500, QAM256, 0, 0), (500, QAM64, 0, 0),
                      (800, QAM256, 0, 0)]
        cfg.n_seg[1] = 1
        cfg.seg[1] = [(0, QAM16, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        for sym in range(4):
            sigma2 = src.symbol(250, cons_of, sym, 0, SLOT_DATA, sym * 250, h_scale, 24.0,
                                gap_max=3)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 70 if name == "sweep" else 15
        if name == "sweep":
            cfg.noise_change = (500, 2 * cfg.noise_var)
    elif name == "adaptive":
        cfg.n_seg[0] = 2
        cfg.seg[0] = [(0, QAM64, 0, 0), (1200, QAM256, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        for sym, snr in enumerate((22.0, 22.0, 28.0, 28.0, 28.0, 18.0)):
            src.symbol(300, cons_of, sym + 2, 3, SLOT_DATA, 200 + sym * 300, h_scale, snr)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(4 * h_scale ** 2 * 10 ** -2.2))
        cfg.ready_pct = 70
    elif name == "zero_h":
        # a symbol flagged by the channel estimator, H = 0 on every cell
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM64, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        for sym, h_fixed in enumerate((None, 0j, None, 0j, None)):
            src.symbol(300, cons_of, sym, 2, SLOT_DATA, sym * 300, h_scale, 22.0,
                       h_fixed=h_fixed)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.2))
        cfg.ready_pct = 70
    elif name == "defaults":
        cfg.l1pre_cells = 100
        cfg.n_seg[1] = 1
        cfg.seg[1] = [(0, QAM256, 0, 0)]

        def p2_default(index):
            return BPSK if index < 100 else CELL
        src.symbol(160, p2_default, 0, 5, SLOT_P2, 0, h_scale, 25.0, bank_valid=0)
        src.symbol(160, p2_default, 1, 5, SLOT_P2, 160, h_scale, 25.0, bank_valid=0)
        src.symbol(200, segment_lookup(cfg, 1), 2, 5, SLOT_DATA, 320, h_scale, 25.0,
                   bank=1, bank_valid=1)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 60
    elif name == "default_zf":
        # NOISE_VAR equal to the channel power, so that an MMSE point of the
        # first symbol would be shrunk by half
        cfg.l1pre_cells = 40

        def p2_default(index):
            return BPSK if index < 40 else CELL
        src.symbol(200, p2_default, 0, 3, SLOT_P2, 0, h_scale, 30.0, bank_valid=0)
        src.symbol(200, p2_default, 1, 3, SLOT_P2, 200, h_scale, 30.0, bank_valid=0)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2))
        cfg.ready_pct = 60
    elif name == "marker_noise":
        # Noise symbols end a frame, then a marker with no symbol open. A
        # later noise symbol is cut by a drop marker. The first symbol after
        # each marker runs on NOISE_VAR, which is set 10 dB away from the
        # noise of the signal.
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM16, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        for sym in range(2):
            src.symbol(150, cons_of, sym, 1, SLOT_DATA, sym * 150, h_scale, 30.0)
        for sym in range(2, 5):
            src.symbol(150, cons_of, sym, 1, SLOT_DATA, sym * 150, h_scale, -10.0)
        src.marker(MARK_EOF, 0, 0)
        for sym in range(2):
            src.symbol(150, cons_of, sym, 2, SLOT_DATA, sym * 150, h_scale, 30.0)
        src.symbol(150, cons_of, 2, 2, SLOT_DATA, 300, h_scale, -10.0, cut=90)
        src.marker(MARK_DROP, 0, 0)
        for sym in range(2):
            src.symbol(150, cons_of, sym, 3, SLOT_DATA, sym * 150, h_scale, 30.0)
        cfg.default_syms = [(1, 0), (2, 0), (3, 0)]
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.0))
        cfg.cell_form = 1
        cfg.ready_pct = 60
    elif name == "markers":
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM16, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        cfg.n_seg[1] = 2
        cfg.seg[1] = [(0, QPSK, 0, 0), (100, QAM64, 0, 0)]
        src.symbol(120, cons_of, 4, 7, SLOT_DATA, 0, h_scale, 25.0)
        src.symbol(120, cons_of, 5, 7, SLOT_DATA, 120, h_scale, 25.0, cut=70)
        src.marker(MARK_DROP, 0, 0)
        src.marker(MARK_EOF, 0, 0)
        src.symbol(150, segment_lookup(cfg, 1), 0, 8, SLOT_DATA, 0, h_scale, 25.0, bank=1)
        src.symbol(150, segment_lookup(cfg, 1), 1, 8, SLOT_DATA, 150, h_scale, 25.0, bank=1,
                   cut=1)
        src.marker(MARK_EOF, 0, 0)
        src.symbol(90, cons_of, 0, 9, SLOT_DATA, 0, h_scale, 25.0)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 50
    elif name == "ideal":
        cfg.n_seg[0] = 3
        cfg.seg[0] = [(0, QPSK, 0, 0), (100, QAM256, 0, 0), (300, QAM64, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        h = complex(3000, -2500)
        for sym in range(2):
            src.symbol(200, cons_of, sym, 1, SLOT_DATA, sym * 200, h_scale, None,
                       h_fixed=h)
        cfg.hold_noise = 1
        cfg.noise_var = 1
        cfg.cell_form = 1
        cfg.ready_pct = 80
    elif name == "rate":
        # sink always ready and cells back to back
        cfg.n_seg[0] = 2
        cfg.seg[0] = [(0, QPSK, 0, 0), (1000, QAM256, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        for sym in range(2):
            src.symbol(1000, cons_of, sym, 0, SLOT_DATA, sym * 1000, h_scale, 25.0,
                       gap_max=0)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 100
        cfg.min_rate = 0.25
    elif name == "reset":
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM64, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        src.symbol(200, cons_of, 0, 2, SLOT_DATA, 0, h_scale, 25.0)
        src.symbol(200, cons_of, 1, 2, SLOT_DATA, 200, h_scale, 25.0)
        first = len(src.cells)
        src.symbol(200, cons_of, 0, 3, SLOT_DATA, 0, h_scale, 25.0)
        src.symbol(200, cons_of, 1, 3, SLOT_DATA, 200, h_scale, 25.0)
        src.cells[first]["reset"] = 1
        # reset lands in mid-traffic of the second symbol
        src.cells[300]["reset"] = 2
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 70
    elif name == "walk":
        # full table with a count above it, cells before the first entry,
        # empty and invalid entries, a rotated entry, a mid-frame commit
        starts = [30, 60, 60, 90, 130, 131, 170, 200, 240, 240, 260, 300, 330, 360, 400, 430]
        kinds = [QPSK, QAM16, QAM64, 7, QAM256, BPSK, QAM64, QPSK, QAM16, QAM16, 6,
                 QAM256, QPSK, QAM64, QAM16, QAM256]
        cfg.n_seg[1] = 20
        cfg.seg[1] = [(st, k, int(i == 4), 96) for i, (st, k) in enumerate(zip(starts, kinds))]
        cfg.n_seg[0] = 0
        cfg.l1pre_cells = 50
        table = segment_lookup(cfg, 1)

        def p2_default(index):
            return BPSK if index < 50 else CELL
        src.symbol(120, p2_default, 0, 6, SLOT_P2, 0, h_scale, 25.0, bank=1, bank_valid=0)
        for sym in range(1, 5):
            src.symbol(120, table, sym, 6, SLOT_DATA, sym * 120, h_scale, 25.0, bank=1)
        src.symbol(60, segment_lookup(cfg, 0), 5, 6, SLOT_FC, 600, h_scale, 25.0, bank=0)
        src.symbol(100, table, 0, 7, SLOT_DATA, 0, h_scale, 25.0, bank=1)
        src.symbol(100, table, 1, 7, SLOT_DATA, 350, h_scale, 25.0, bank=1)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 90
    elif name == "fade":
        # deep fades down to a twentieth of the mean channel
        cfg.n_seg[0] = 3
        cfg.seg[0] = [(0, QPSK, 0, 0), (400, QAM16, 0, 0), (800, QAM256, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        fade_scale = 1024.0
        for sym in range(6):
            sigma2 = src.symbol(200, cons_of, sym, 0, SLOT_DATA, sym * 200, fade_scale, 25.0,
                                fade_min=0.05)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 70
    elif name == "bulk":
        # many 256QAM cells at the SFN use-case SNR for the sign statistic
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM256, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        for sym in range(8):
            src.symbol(2500, cons_of, sym, 0, SLOT_DATA, sym * 2500, h_scale, 25.0)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 70
    elif name == "extreme":
        # full-scale and zero channels and cells, zero and huge noise variance
        cfg.n_seg[0] = 5
        cfg.seg[0] = [(0, BPSK, 0, 0), (12, QPSK, 0, 0), (24, QAM16, 0, 0), (36, QAM64, 0, 0),
                      (48, QAM256, 0, 0)]
        corners = [-32768, -32767, -1, 0, 1, 32767]
        rng = src.rng
        for sym in range(2):
            for i in range(60):
                src.cells.append(dict(
                    re=int(rng.choice(corners)), im=int(rng.choice(corners)),
                    h_re=int(rng.choice(corners)), h_im=int(rng.choice(corners)),
                    phase=int(rng.integers(0, 65536)), car=i, sos=int(i == 0), eos=int(i == 59),
                    mark=MARK_NONE, slot=SLOT_DATA, sym=sym, frame=0, bank=0, bank_valid=1,
                    cell_base=0, gap=int(rng.integers(0, 3)), reset=0))
        cfg.hold_noise = 1
        cfg.noise_var = 0
        cfg.noise_change = (60, 2 ** 31 - 1)
        cfg.ready_pct = 50
        # saturated CSI on cells far below one level step, no sign statistic
        cfg.min_agree = 0.0
    elif name == "frame_1k":
        # 1K frame at the carrier-stream scale of the top level and 20 dB SNR.
        # Each symbol starts at its own frame-cell index. A counter that
        # restarted at zero would demap the P2 QPSK cells as BPSK and count
        # the missing Q component as noise.
        cfg.n_seg[0] = 3
        cfg.seg[0] = [(0, BPSK, 0, 0), (600, QPSK, 0, 0), (9088, QAM16, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        for sym in (0, 1, 2, 3, 15):
            src.symbol(568, cons_of, sym, 1, SLOT_P2, sym * 568, 1650.0, 20.0)
        for sym in (16, 17, 18):
            src.symbol(765, cons_of, sym, 1, SLOT_DATA, 9088 + (sym - 16) * 765, 1650.0, 20.0)
        cfg.hold_noise = 0
        cfg.noise_var = 0
        cfg.ready_pct = 90
    elif name.startswith("rot_") and name[4:] in ("qpsk", "16qam", "64qam", "256qam"):
        # one rotated segment after an unrotated one, blocks across symbols
        cons = {"qpsk": QPSK, "16qam": QAM16, "64qam": QAM64, "256qam": QAM256}[name[4:]]
        snr = {QPSK: 8.0, QAM16: 14.0, QAM64: 20.0, QAM256: 26.0}[cons]
        fec = {QPSK: 70, QAM16: 150, QAM64: 333, QAM256: 97}[cons]
        cfg.n_seg[0] = 2
        cfg.seg[0] = [(0, QAM16, 0, 0), (40, cons, 1, fec)]
        x = rotated_cells(src.rng, cons, 40, 5 * 300 - 40, fec)
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        for sym in range(5):
            sigma2 = src.symbol(300, cons_of, sym, 0, SLOT_DATA, sym * 300, h_scale, snr,
                                x_of=lambda i: x.get(i, POINTS[QAM16][i % 16]))
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 60
    elif name == "rot_fade":
        # every fifth cell in a deep fade, so one component of two pairs is nearly erased
        cfg.n_seg[0] = 3
        cfg.seg[0] = [(0, QAM16, 1, 60), (600, QAM64, 1, 120), (1200, QAM256, 1, 200)]
        x = {}
        x.update(rotated_cells(src.rng, QAM16, 0, 600, 60))
        x.update(rotated_cells(src.rng, QAM64, 600, 600, 120))
        x.update(rotated_cells(src.rng, QAM256, 1200, 600, 200))
        rng = src.rng

        def fade(index):
            h = (rng.normal() + 1j * rng.normal()) / math.sqrt(2)
            h = h / abs(h) * max(abs(h), 0.5)
            return h * (0.003 if index % 5 == 2 else 1.0)
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        for sym in range(6):
            sigma2 = src.symbol(300, cons_of, sym, 0, SLOT_DATA, sym * 300, h_scale, 30.0,
                                x_of=x.get, h_of=fade)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 70
        cfg.min_faded = 500
    elif name == "rot_marker":
        # markers inside open blocks, in and between symbols, and a frame change
        cfg.n_seg[0] = 2
        cfg.seg[0] = [(0, QAM64, 1, 500), (700, QPSK, 1, 3)]
        x = {}
        x.update(rotated_cells(src.rng, QAM64, 0, 700, 500))
        x.update(rotated_cells(src.rng, QPSK, 700, 300, 3))
        cons_of = segment_lookup(cfg, 0)
        src.symbol(200, cons_of, 0, 4, SLOT_DATA, 0, h_scale, 24.0, x_of=x.get)
        src.symbol(200, cons_of, 1, 4, SLOT_DATA, 200, h_scale, 24.0, x_of=x.get, cut=77)
        src.marker(MARK_DROP, 0, 0)
        src.symbol(200, cons_of, 0, 5, SLOT_DATA, 0, h_scale, 24.0, x_of=x.get)
        src.marker(MARK_EOF, 0, 0)
        src.symbol(200, cons_of, 0, 6, SLOT_DATA, 600, h_scale, 24.0, x_of=x.get)
        src.symbol(100, cons_of, 0, 7, SLOT_DATA, 0, h_scale, 24.0, x_of=x.get)
        src.symbol(200, cons_of, 1, 7, SLOT_DATA, 701, h_scale, 24.0, x_of=x.get, cut=4)
        src.marker(MARK_EOF, 0, 0)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.4))
        cfg.ready_pct = 40
    elif name == "rot_rate":
        # sink always ready and cells back to back, rotated 256QAM
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM256, 1, 240)]
        x = rotated_cells(src.rng, QAM256, 0, 2000, 240)
        cons_of = segment_lookup(cfg, 0)
        for sym in range(2):
            src.symbol(1000, cons_of, sym, 0, SLOT_DATA, sym * 1000, h_scale, 28.0,
                       gap_max=0, x_of=x.get)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.8))
        cfg.ready_pct = 100
        cfg.min_rate = 0.25
    elif name == "rot_reset":
        # reset in mid-traffic with a block open across the symbol boundary
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM64, 1, 150)]
        x = rotated_cells(src.rng, QAM64, 0, 400, 150)
        cons_of = segment_lookup(cfg, 0)
        src.symbol(200, cons_of, 0, 2, SLOT_DATA, 0, h_scale, 25.0, x_of=x.get)
        src.symbol(200, cons_of, 1, 2, SLOT_DATA, 200, h_scale, 25.0, x_of=x.get)
        first = len(src.cells)
        src.symbol(200, cons_of, 0, 3, SLOT_DATA, 0, h_scale, 25.0, x_of=x.get)
        src.symbol(200, cons_of, 1, 3, SLOT_DATA, 200, h_scale, 25.0, x_of=x.get)
        src.marker(MARK_EOF, 0, 0)
        src.cells[first]["reset"] = 1
        src.cells[230]["reset"] = 2
        cfg.hold_noise = 1
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 50
    elif name == "rot_random":
        # every rotated constellation, short blocks, segment ends and random backpressure
        cfg.n_seg[0] = 6
        cfg.seg[0] = [(0, QPSK, 1, 7), (100, QAM16, 1, 1), (130, QAM64, 1, 45),
                      (400, QAM256, 1, 64), (700, QAM64, 0, 0), (760, QAM256, 1, 33)]
        x = {}
        bounds = [0, 100, 130, 400, 700, 760, 1200]
        for (start, cons, rot, fec), end in zip(cfg.seg[0], bounds[1:]):
            if rot:
                x.update(rotated_cells(src.rng, cons, start, end - start, fec))
            else:
                values = POINTS[cons]
                x.update({i: values[src.rng.integers(0, len(values))]
                          for i in range(start, end)})
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        for sym in range(4):
            sigma2 = src.symbol(300, cons_of, sym, 0, SLOT_DATA, sym * 300, h_scale, 22.0,
                                x_of=x.get, fade_min=0.02)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 35
    elif name == "miso_pairs":
        # H2 unlike H1, every constellation, odd and even symbol lengths
        cfg.n_seg[0] = 4
        cfg.seg[0] = [(0, QPSK, 0, 0), (120, QAM16, 0, 0), (301, QAM64, 0, 0), (560, QAM256, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        base = 0
        sigma2 = 0.0
        for sym, length in enumerate((150, 151, 149, 200, 201)):
            sigma2 = src.miso_symbol(length, cons_of, sym, 0, SLOT_P2 if sym < 2 else SLOT_DATA,
                                     base, h_scale, 26.0)
            base += length
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 70
    elif name == "miso_fade":
        # one group in a deep fade on a third of the pairs, the other on another third
        cfg.n_seg[0] = 2
        cfg.seg[0] = [(0, QAM16, 0, 0), (400, QAM64, 0, 0)]
        cons_of = segment_lookup(cfg, 0)

        def fade(index):
            return {0: (1.0, 1.0), 1: (0.002, 1.4), 2: (1.4, 0.002)}[(index // 8) % 3]
        sigma2 = 0.0
        for sym in range(4):
            sigma2 = src.miso_symbol(200, cons_of, sym, 0, SLOT_DATA, sym * 200, h_scale, 26.0,
                                     fade_of=fade)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 60
    elif name == "miso_marker":
        # a drop inside a pair, an end of frame after a whole pair, SISO after MISO
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM16, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        src.miso_symbol(100, cons_of, 0, 2, SLOT_DATA, 0, h_scale, 25.0)
        src.miso_symbol(100, cons_of, 1, 2, SLOT_DATA, 100, h_scale, 25.0, cut=37)
        src.marker(MARK_DROP, 0, 0)
        src.miso_symbol(100, cons_of, 0, 3, SLOT_DATA, 0, h_scale, 25.0, cut=40)
        src.marker(MARK_EOF, 0, 0)
        src.miso_symbol(1, cons_of, 0, 4, SLOT_DATA, 0, h_scale, 25.0)
        src.symbol(60, cons_of, 1, 4, SLOT_DATA, 1, h_scale, 25.0, gap_max=0)
        src.miso_symbol(61, cons_of, 0, 5, SLOT_DATA, 0, h_scale, 25.0, gap_max=0)
        src.symbol(60, cons_of, 1, 5, SLOT_DATA, 61, h_scale, 25.0, gap_max=0)
        cfg.hold_noise = 0
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -2.5))
        cfg.ready_pct = 50
    elif name == "miso_rotated":
        # rotated 64QAM over MISO pairs, the frame ends inside a short block,
        # then a drop inside a pair of an open block
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM64, 1, 90)]
        x = rotated_cells(src.rng, QAM64, 0, 500, 90)
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        for sym in range(2):
            sigma2 = src.miso_symbol(250, cons_of, sym, 0, SLOT_DATA, sym * 250, h_scale, 28.0,
                                     last=int(sym == 1), x_of=x.get)
        x = rotated_cells(src.rng, QAM64, 0, 250, 90)
        src.miso_symbol(250, cons_of, 0, 1, SLOT_DATA, 0, h_scale, 28.0, cut=51, x_of=x.get)
        src.marker(MARK_DROP, 0, 0)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 70
    elif name == "miso_rate":
        # back-to-back MISO cells with an always-ready sink
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM256, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        for sym in range(2):
            src.miso_symbol(1001, cons_of, sym, 0, SLOT_DATA, sym * 1001, h_scale, 30.0,
                            gap_max=0)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(h_scale ** 2 * 10 ** -3.0))
        cfg.ready_pct = 100
        cfg.min_rate = 0.249
    elif name == "sign_256qam":
        # unrotated 256QAM at the SNR of the top-level soft-bit case
        cfg.n_seg[0] = 1
        cfg.seg[0] = [(0, QAM256, 0, 0)]
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        for sym in range(8):
            sigma2 = src.symbol(2500, cons_of, sym, 0, SLOT_DATA, sym * 2500, h_scale, 22.0)
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 90
    elif name == "rot_short":
        # rotated segments whose length is not a multiple of the block, the last
        # block closed by the next entry and by the last cell of the frame
        cfg.n_seg[0] = 3
        cfg.seg[0] = [(0, QAM16, 1, 64), (150, QAM256, 1, 40), (370, QPSK, 1, 50)]
        x = {}
        x.update(rotated_cells(src.rng, QAM16, 0, 150, 64))
        x.update(rotated_cells(src.rng, QAM256, 150, 220, 40))
        x.update(rotated_cells(src.rng, QPSK, 370, 31, 50))
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        for sym, (base, length) in enumerate(((0, 200), (200, 201))):
            sigma2 = src.symbol(length, cons_of, sym, 0, SLOT_DATA, base, h_scale, 26.0,
                                x_of=x.get)
        for cell in src.cells[-201:]:
            cell["last"] = 1
        x = rotated_cells(src.rng, QAM16, 0, 65, 64)
        src.symbol(65, cons_of, 0, 1, SLOT_DATA, 0, h_scale, 26.0, x_of=x.get)
        for cell in src.cells[-65:]:
            cell["last"] = 1
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 60
    elif name == "rot_join":
        # frames delivered from a symbol inside a rotated segment, at an offset
        # below one block, of several blocks, and in the second entry
        cfg.n_seg[0] = 2
        cfg.seg[0] = [(0, QAM64, 1, 64), (400, QAM16, 1, 50)]
        labels = {}
        x = {}
        for cons, start, count, fec in ((QAM64, 0, 400, 64), (QAM16, 400, 300, 50)):
            cells_x, cells_labels = rotated_labelled(src.rng, cons, start, count, fec)
            x.update(cells_x)
            labels.update(cells_labels)
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        expect = []
        for frame, symbols, lost in ((0, ((130, 200), (330, 200)), (191,)),
                                     (1, ((200, 61),), (255,)),
                                     (2, ((470, 120),), (499,))):
            for sym, (base, length) in enumerate(symbols):
                sigma2 = src.symbol(length, cons_of, sym, frame, SLOT_DATA, base, h_scale, 30.0,
                                    x_of=x.get)
                for index in range(base, base + length):
                    expect.append((len(src.cells) - base - length + index, int(index in lost),
                                   cons_of(index), labels[index]))
            src.cells[-1]["last"] = 1
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 70
        with open(out / "join.txt", "w") as handle:
            for line, lost, cons, label in expect:
                handle.write(f"{line} {lost} {cons} {label}\n")
    elif name == "rot_join_walk":
        # Frames joined several blocks into the entry that the walk reaches
        # after one, two or three moves. The idle gaps before the frames cover
        # the four window steps, so for every move count one frame has its
        # first cell taken in the first clock after the last move.
        cfg.n_seg[0] = 5
        cfg.seg[0] = [(0, BPSK, 0, 0), (100, QPSK, 1, 24), (600, QAM16, 1, 30),
                      (1100, QAM256, 1, 58), (1700, QAM64, 0, 0)]
        ends = [100, 600, 1100, 1700, 2000]
        cons_of = segment_lookup(cfg, 0)
        sigma2 = 0.0
        expect = []
        frame = 0
        for step in range(4):
            for entry in (1, 2, 3):
                start, cons, _, fec = cfg.seg[0][entry]
                x, labels = rotated_labelled(src.rng, cons, start, ends[entry] - start, fec)
                position = 1 + (7 * frame + 5) % (fec - 1)
                first = start + (2 + frame % 3) * fec + position
                lost = first - position + fec - 1
                line = len(src.cells)
                for sym in range(2):
                    base = first + 70 * sym
                    sigma2 = src.symbol(70, cons_of, sym, frame, SLOT_DATA, base, h_scale, 36.0,
                                        x_of=x.get, fade_min=0.5)
                for cell in src.cells[-70:]:
                    cell["last"] = 1
                src.cells[line]["gap"] = 200 + step
                for offset in range(140):
                    index = first + offset
                    expect.append((line + offset, int(index == lost), cons, labels[index]))
                frame += 1
        cfg.hold_noise = 1
        cfg.noise_var = int(round(sigma2))
        cfg.ready_pct = 90
        with open(out / "join.txt", "w") as handle:
            for line, lost, cons, label in expect:
                handle.write(f"{line} {lost} {cons} {label}\n")
    elif name == "rot_cell_form":
        # CTRL.CELL_FORM over symbols that are half unrotated and half rotated,
        # with a channel of constant magnitude, so that s2, CSI and the MER of
        # the decided cells follow from the noise alone
        rotated_kinds = [(QPSK, 50), (QAM16, 37), (QAM64, 64), (QAM256, 25), (QPSK, 1),
                         (QAM16, 200)]
        cfg.seg[0] = []
        x = {}
        for sym, (cons, fec) in enumerate(rotated_kinds):
            plain = QPSK if sym % 2 else QAM16
            cfg.seg[0] += [(400 * sym, plain, 0, 0), (400 * sym + 200, cons, 1, fec)]
            values = POINTS[plain]
            x.update({400 * sym + i: values[src.rng.integers(0, len(values))]
                      for i in range(200)})
            x.update(rotated_cells(src.rng, cons, 400 * sym + 200, 200, fec))
        cfg.n_seg[0] = len(cfg.seg[0])
        cons_of = segment_lookup(cfg, 0)
        rng = src.rng

        def unit_channel(index):
            return np.exp(2j * np.pi * rng.random())
        sigma2 = 0.0
        for sym in range(len(rotated_kinds)):
            sigma2 = src.symbol(400, cons_of, sym, 0, SLOT_DATA, 400 * sym, h_scale, 30.0,
                                x_of=x.get, h_of=unit_channel)
        cfg.cell_form = 1
        cfg.hold_noise = 0
        cfg.noise_var = int(round(10 * sigma2))
        cfg.channel_noise = sigma2
        cfg.ready_pct = 70
    elif name.startswith("random"):
        random_case(cfg, src)
    else:
        raise SystemExit(f"unknown case {name}")

    cfg.write(out / "cfg.txt")
    write_cells(out / "cells.txt", src.cells)


# =============================================================================
# MISO pairs
# =============================================================================
def tag_miso_pairs(items):
    """Mark the meta of every MISO cell with its pair for the float reference.

    A pair is ("pair", first line, second line, position), an unpaired last
    cell ("single", line, None) and a first cell ended by a marker ("erased",).
    """
    held = None
    position = 0
    for item in items:
        if "mark" in item:
            if held is not None:
                held["meta"]["miso"] = ("erased",)
            held = None
            continue
        if "noise_var" in item:
            continue
        position = 0 if item["sos"] else position + 1
        if not item["miso"]:
            continue
        line = item["meta"]["line"]
        if position % 2 == 0 and not item["eos"]:
            held = item
        elif position % 2 == 1:
            first = held["meta"]["line"]
            held["meta"]["miso"] = ("pair", first, line, 0)
            item["meta"]["miso"] = ("pair", first, line, 1)
            held = None
        else:
            item["meta"]["miso"] = ("single", line, None)
    return items


# =============================================================================
# Model run
# =============================================================================
def model_run(cfg, cells, first_line):
    """Model beats and symbol reports for the cells after the last reset."""
    change = cfg.noise_change
    noise_var = change[1] if change and change[0] < first_line else cfg.noise_var
    segments = {}
    for bank in (0, 1):
        table = []
        for entry in cfg.seg[bank]:
            if entry is None:
                break
            table.append(entry)
        segments[bank] = table
    model = eq_demap.EqDemap(hold_noise=bool(cfg.hold_noise), noise_var=noise_var,
                             cell_form=bool(cfg.cell_form), l1pre_cells=cfg.l1pre_cells,
                             segments=segments, n_seg={0: cfg.n_seg[0], 1: cfg.n_seg[1]})
    items = []
    for line, c in enumerate(cells[first_line:], start=first_line):
        if change and line == change[0]:
            items.append(dict(noise_var=change[1]))
        if c["mark"] != MARK_NONE:
            items.append(dict(mark=c["mark"]))
            continue
        items.append(dict(re=c["re"], im=c["im"], h_re=c["h_re"], h_im=c["h_im"],
                          phase=c["phase"], car=c["car"], sos=c["sos"], eos=c["eos"],
                          slot=SLOT_NAME.get(c["slot"], "DATA"), sym_idx=c["sym"],
                          frame_idx=c["frame"], bank=c["bank"], bank_valid=c["bank_valid"],
                          cell_base=c["cell_base"], h2_re=c["h2_re"], h2_im=c["h2_im"],
                          miso=c["miso"], last=c["last"], meta=dict(line=line)))
    return model.run(tag_miso_pairs(items)), model.reports


# =============================================================================
# Checker
# =============================================================================
BEAT_KEYS = ["llr_i", "llr_q", "csi", "car", "sym", "frame", "slot", "pair", "form", "erased",
             "aborted", "last"]
BEAT_KEYS_DEFAULT = BEAT_KEYS[:-1] + ["csi_default", "last"]
REPORT_KEYS = ["err", "sig", "cells", "sym", "frame"]


def read_out(path):
    beats, reports, resets = [], [], 0
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "R":
            beats, reports = [], []
            resets += 1
        elif words[0] == "B":
            keys = BEAT_KEYS_DEFAULT if len(words) == len(BEAT_KEYS_DEFAULT) + 1 else BEAT_KEYS
            beats.append(dict(zip(keys, map(int, words[1:]))))
        elif words[0] == "E":
            reports.append(dict(zip(REPORT_KEYS, map(int, words[1:]))))
    return beats, reports, resets


def beat_fields(beat):
    llr_i, llr_q, user, last, _ = beat
    return dict(llr_i=llr_i, llr_q=llr_q, csi=user["csi"], car=user["car"], sym=user["sym_idx"],
                frame=user["frame_idx"], slot=user["slot"], pair=user["pair"],
                form=user["cell_form"], erased=user["erased"], aborted=0,
                csi_default=user["csi_default"], last=last)


def report_fields(report):
    return dict(err=report["err"], sig=report["sig"], cells=report["cells"],
                sym=report["sym_idx"], frame=report["frame_idx"])


class Reference:
    """Exhaustive float max-log LLRs of the unit's cells (section 9)."""

    def __init__(self, cells):
        self.cells = cells
        self.cache = {}

    def miso_point(self, miso, s2):
        """Float z, CSI and gain of a MISO cell (section 10.2)."""
        if miso[0] == "erased":
            return 0j, 0.0, 0.0
        cells = [self.cells[line] for line in miso[1:3] if line is not None]
        r = [complex(c["re"], c["im"]) * np.exp(-2j * np.pi * c["phase"] / 65536.0) for c in cells]
        h1 = [complex(c["h_re"], c["h_im"]) for c in cells]
        h2 = [complex(c["h2_re"], c["h2_im"]) for c in cells]
        if miso[0] == "single":
            h = h1[0] + h2[0]
            p, a = np.conj(h) * r[0], abs(h) ** 2
        elif miso[3] == 0:
            p = np.conj(h1[0]) * r[0] + h2[1] * np.conj(r[1])
            a = abs(h1[0]) ** 2 + abs(h2[1]) ** 2
        else:
            p = np.conj(h1[1]) * r[1] - h2[0] * np.conj(r[0])
            a = abs(h1[1]) ** 2 + abs(h2[0]) ** 2
        s2 = max(s2, 1)
        return (p / a if a > 0 else 0j), a / s2, math.sqrt(a)

    def point(self, line, s2, miso=None):
        if miso is not None:
            return self.miso_point(miso, s2)
        c = self.cells[line]
        r = complex(c["re"], c["im"]) * np.exp(-2j * np.pi * c["phase"] / 65536.0)
        h = complex(c["h_re"], c["h_im"])
        _, z, csi = float_rx.mmse(np.array([r]), np.array([h]), max(s2, 1))
        return complex(z[0]) if abs(h) > 0 else 0j, float(csi[0]), abs(h)

    def llrs(self, meta):
        partner = meta.get("partner")
        key = (meta["line"], meta["kind"], partner["line"] if partner else None)
        if key not in self.cache:
            z, csi, h = self.point(meta["line"], meta["s2"], meta.get("miso"))
            csi_q = csi
            rotated = meta["kind"] == "rotated"
            if rotated:
                partner = meta["partner"]
                z_q, csi_q = (self.point(partner["line"], partner["s2"], partner.get("miso"))[:2]
                              if partner else (0j, 0.0))
                z = complex(z.real, z_q.imag)
            args = (np.array([z]), np.array([csi]), np.array([csi_q]), meta["cons"], rotated)
            ref = float_rx.maxlog_llr(*args)[0]
            winners = float_rx.maxlog_winners(*args)[0] if rotated else None
            self.cache[key] = (ref, z, csi, csi_q, h, winners)
        return self.cache[key]


def sign_statistics(got, want, cells, fail):
    """Sign agreement and LLR magnitude bounds against the float max-log demapper."""
    reference = Reference(cells)
    stats = dict(cells=0, agree=0, bits=0, bit_agree=0, bound_bits=0, worst=0.0,
                 faded=0, faded_disagree=0, rot_bits=0, rot_bound_bits=0, rot_worst=0.0)
    cell_ok = {}
    faded = set()
    for g, w in zip(got, want):
        meta = w[4]
        if meta["kind"] not in ("llr", "rotated"):
            continue
        ref, z, csi, csi_q, h, winners = reference.llrs(meta)
        ref = np.clip(ref, -eq_demap.LLR_MAX * LLR_LSB, eq_demap.LLR_MAX * LLR_LSB)
        bits = [(g["llr_i"], 2 * g["pair"])]
        if meta["cons"] != "BPSK":
            bits.append((g["llr_q"], 2 * g["pair"] + 1))
        key = meta["line"]
        ok = cell_ok.get(key, True)
        for value, bit in bits:
            value *= LLR_LSB
            if meta["kind"] == "rotated":
                stats["rot_bits"] += 1
                if abs(ref[bit]) <= LLR_FLOOR:
                    continue
                agree = value * ref[bit] > 0
                chosen = eq_demap.candidate_labels(meta["cons"], *meta["search"])
                if agree and set(winners[bit]) <= chosen:
                    bound = abs(ref[bit]) / 64 + (csi + csi_q) / 64 + 0.125
                    excess = abs(value - ref[bit]) / bound
                    stats["rot_bound_bits"] += 1
                    stats["rot_worst"] = max(stats["rot_worst"], excess)
                    if excess > 1.0:
                        fail(f"line {key}: rotated llr {value:.3f} beyond the bound of "
                             f"{ref[bit]:.3f}")
            else:
                agree = value * ref[bit] > 0 or (value == 0 and abs(ref[bit]) < LLR_LSB / 2)
                scale = eq_demap.SQRT_E[meta["cons"]] / 4096.0
                if max(abs(z.real), abs(z.imag)) * scale < 127.0 and h >= 256.0:
                    excess = abs(value - ref[bit]) / (abs(ref[bit]) / 64 + csi / 64 + 0.125)
                    stats["bound_bits"] += 1
                    stats["worst"] = max(stats["worst"], excess)
                    if excess > 1.0:
                        fail(f"line {key}: llr {value:.3f} beyond the bound of {ref[bit]:.3f}")
            stats["bits"] += 1
            stats["bit_agree"] += int(agree)
            ok = ok and agree
        cell_ok[key] = ok
        if meta["kind"] == "rotated" and min(csi, csi_q) < FADE_RATIO * max(csi, csi_q):
            faded.add(key)
    stats["cells"] = len(cell_ok)
    stats["agree"] = sum(cell_ok.values())
    stats["faded"] = len(faded)
    stats["faded_disagree"] = sum(not cell_ok[key] for key in faded)
    return stats


def check_default_points(got, want, cells, fail):
    """Equalized cells marked csi_default against r'/H from the stimulus.

    The mark comes from the model beat, which the bit-true comparison ties to
    the design beat of the same position.
    """
    by_key = {(c["frame"], c["sym"], c["car"]): c for c in cells if c["mark"] == MARK_NONE}
    error = 0.0
    power = 0.0
    for beat, model_beat in zip(got, want):
        marked = beat_fields(model_beat)["csi_default"]
        if not (marked and beat["form"]) or beat["erased"] or beat["aborted"]:
            continue
        cell = by_key.get((beat["frame"], beat["sym"], beat["car"]))
        if cell is None or (cell["h_re"] == 0 and cell["h_im"] == 0):
            continue
        rot = np.exp(-2j * np.pi * cell["phase"] / 65536.0)
        point = complex(cell["re"], cell["im"]) * rot / complex(cell["h_re"], cell["h_im"])
        error += abs(complex(beat["llr_i"], beat["llr_q"]) / 4096.0 - point) ** 2
        power += abs(point) ** 2
    if power:
        ratio = 10 * math.log10(max(error, 1e-30) / power)
        print(f"default-noise cells: {ratio:.1f} dB from the zero-forcing point")
        if ratio > -40.0:
            fail(f"default-noise cells {ratio:.1f} dB from the zero-forcing point, limit -40 dB")


def check_channel(noise, got, want, reports, cells, fail):
    """Error power and CSI against the channel of the stimulus.

    Each report's MER is compared with mean |H|^2 / noise over its symbol,
    and the mean CSI of the beats taken on a measured s2 with |H|^2 / noise.
    """
    by_key = {(c["frame"], c["sym"], c["car"]): c for c in cells if c["mark"] == MARK_NONE}
    gains = {}
    for c in by_key.values():
        gains.setdefault((c["frame"], c["sym"]), []).append(c["h_re"] ** 2 + c["h_im"] ** 2)
    for n, report in enumerate(reports):
        gain = gains.get((report["frame"], report["sym"]))
        if not report["cells"] or not gain:
            continue
        want_db = 10 * math.log10(np.mean(gain) / noise)
        got_db = 10 * math.log10(max(report["sig"], 1) / max(report["err"], 1))
        print(f"report {n}: MER {got_db:.1f} dB over {report['cells']} cells, channel "
              f"{want_db:.1f} dB")
        if abs(got_db - want_db) > CHANNEL_TOLERANCE_DB:
            fail(f"report {n}: MER {got_db:.1f} dB, channel {want_db:.1f} dB")
    ratios = {}
    for beat, model_beat in zip(got, want):
        if beat_fields(model_beat)["csi_default"] or beat["erased"]:
            continue
        cell = by_key.get((beat["frame"], beat["sym"], beat["car"]))
        power = cell["h_re"] ** 2 + cell["h_im"] ** 2 if cell else 0
        if power:
            ratios.setdefault((beat["frame"], beat["sym"]), []).append(
                beat["csi"] / 16.0 / (power / noise))
    for key, values in sorted(ratios.items()):
        ratio_db = 10 * math.log10(max(np.mean(values), 1e-30))
        print(f"frame {key[0]} symbol {key[1]}: CSI {ratio_db:+.1f} dB from the channel")
        if abs(ratio_db) > CHANNEL_TOLERANCE_DB:
            fail(f"frame {key[0]} symbol {key[1]}: CSI {ratio_db:+.1f} dB from the channel")


def check(outdir):
    out = pathlib.Path(outdir)
    cfg = Cfg.read(out / "cfg.txt")
    cells = read_cells(out / "cells.txt")
    starts = [i for i, c in enumerate(cells) if c["reset"] == 1]
    first_line = starts[-1] if starts else 0
    want, want_reports = model_run(cfg, cells, first_line)
    got, got_reports, resets = read_out(out / "out.txt")
    errors = []

    def fail(msg):
        if len(errors) < 20:
            print("FAIL", msg)
        errors.append(msg)

    # bit-true comparison with the model
    if starts and resets == 0:
        fail("reset case saw no reset")
    if len(got) != len(want):
        fail(f"beat count {len(got)}, expected {len(want)}")
    # csi_default is compared when the testbench prints it
    for n, (g, w) in enumerate(zip(got, want)):
        expect = {k: v for k, v in beat_fields(w).items() if k in g}
        if g != expect:
            diff = " ".join(f"{k} {g[k]}/{expect[k]}" for k in g if g[k] != expect[k])
            fail(f"beat {n} line {w[4].get('line')} ({w[4]['kind']}): {diff}")
    if len(got_reports) != len(want_reports):
        fail(f"report count {len(got_reports)}, expected {len(want_reports)}")
    for n, (g, w) in enumerate(zip(got_reports, want_reports)):
        expect = report_fields(w)
        if g != expect:
            diff = " ".join(f"{k} {g[k]}/{expect[k]}" for k in REPORT_KEYS if g[k] != expect[k])
            fail(f"report {n}: {diff}")

    # a symbol with H = 0 on every cell has no decided cell
    zero = {}
    for c in cells[first_line:]:
        if c["mark"] == MARK_NONE:
            key = (c["frame"], c["sym"])
            zero[key] = zero.get(key, True) and c["h_re"] == 0 and c["h_im"] == 0
    for n, g in enumerate(got_reports):
        if zero.get((g["frame"], g["sym"])) and g["cells"] != 0:
            fail(f"report {n}: {g['cells']} cells counted with H = 0")

    if (out / "join.txt").exists():
        check_join(out / "join.txt", got, want, fail)

    if cfg.channel_noise:
        check_channel(cfg.channel_noise, got, want, got_reports, cells[first_line:], fail)

    # zero-forcing points while s2 is the register default
    check_default_points(got, want, cells[first_line:], fail)

    # after reset and after every marker the first symbol runs on NOISE_VAR
    for frame, sym in cfg.default_syms:
        beats = [g for g in got if (g["frame"], g["sym"]) == (frame, sym) and not g["erased"]]
        clear = sum(1 for g in beats if not g.get("csi_default", 1))
        if not beats or clear:
            fail(f"frame {frame} symbol {sym}: {clear} of {len(beats)} beats without csi_default")
        else:
            print(f"frame {frame} symbol {sym}: csi_default on all {len(beats)} beats")

    # accuracy against the float max-log demapper
    stats = sign_statistics(got, want, cells, fail)
    agreement = stats["agree"] / stats["cells"] if stats["cells"] else 1.0
    print(f"{out.name}: {len(got)} beats and {len(got_reports)} reports against the model, "
          f"sign agreement {100.0 * agreement:.3f}% of {stats['cells']} cells and "
          f"{100.0 * stats['bit_agree'] / max(1, stats['bits']):.3f}% of {stats['bits']} bits, "
          f"worst llr error {stats['worst']:.3f} of bound over {stats['bound_bits']} bits")
    if stats["rot_bits"]:
        print(f"{out.name}: {stats['rot_bits']} rotated bits, {stats['rot_bound_bits']} with "
              f"both winners among the candidates (worst {stats['rot_worst']:.3f} of bound), "
              f"{stats['faded']} cells with one component faded, of which "
              f"{stats['faded_disagree']} disagree")
    if stats["cells"] and agreement < cfg.min_agree:
        fail(f"sign agreement {agreement:.5f} below {cfg.min_agree}")
    if stats["faded"] and stats["faded_disagree"] > 0.001 * stats["faded"]:
        fail(f"faded cells disagree {stats['faded_disagree']} of {stats['faded']}")
    if cfg.min_faded and stats["faded"] < cfg.min_faded:
        fail(f"only {stats['faded']} faded cells, expected {cfg.min_faded}")

    # latency and rate
    rate = None
    latency = None
    for line in (out / "out.txt").read_text().splitlines():
        if line.startswith("S "):
            latency = int(line.split()[3])
        elif line.startswith("T "):
            # cells per clock within the slowest symbol, leaving out the noise
            # update between symbols as the cell-stream figure does
            _, clocks, intervals = line.split()
            rate = int(intervals) / max(1, int(clocks))
    rotated_first = bool(want) and want[0][4]["kind"] == "rotated"
    limit = LATENCY_ROT_MAX if rotated_first else LATENCY_MAX
    miso_first = want[0][4].get("miso") if want else None
    if miso_first and miso_first[0] == "pair":
        # the first cell of a pair waits for the second, which is taken at the
        # next window boundary after its gap
        limit += 4 * (1 + (cells[miso_first[2]]["gap"] + 3) // 4)
    if latency is None:
        fail("no statistics line")
    elif not starts and want and latency > limit:
        fail(f"first beat {latency} clocks after the first cell, above the limit")
    if cfg.min_rate > 0:
        if rate is None or rate < cfg.min_rate:
            fail(f"input rate {rate} cells per clock below {cfg.min_rate}")
        else:
            print(f"{out.name}: input rate {rate:.3f} cells per clock")
    if errors:
        print(f"{out.name}: FAIL, {len(errors)} mismatches")
        return 1
    print(f"{out.name}: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("case_dir")
    parser.add_argument("--case")
    args = parser.parse_args()
    if args.command == "gen":
        gen_case(args.case, args.case_dir)
        return 0
    return check(args.case_dir)


if __name__ == "__main__":
    sys.exit(main())
