# =============================================================================
# eq_ref.py : equalizer and demapper reference, case writer and checker
# =============================================================================
import argparse
import math
import pathlib
import sys

import numpy as np

# =============================================================================
# Constellations
# =============================================================================
BPSK, QPSK, QAM16, QAM64, QAM256, CELL = range(6)
DIM_BITS = {BPSK: 1, QPSK: 1, QAM16: 2, QAM64: 3, QAM256: 4}
ENERGY = {BPSK: 1.0, QPSK: 2.0, QAM16: 10.0, QAM64: 42.0, QAM256: 170.0}

SLOT_P2, SLOT_DATA, SLOT_FC = 1, 2, 3
MARK_NONE, MARK_EOF, MARK_DROP = 0, 1, 2

LLR_LSB = 1.0 / 16.0
LLR_MAX = 32767
Y_SCALE = 4096.0
CSI_SCALE = 16.0
POWER_SCALE = 65536.0
LATENCY_MAX = 31
LATENCY_ROT_MAX = 45
CSI_MAX = (2 ** 26 - 1) / 1024.0
Y_MAX = 32767 / Y_SCALE
POWER_MAX = 2 ** 32 - 1


def level_of(bits):
    """Level of one dimension from its bits c0..c(k-1), by the backward folds."""
    k = len(bits)
    m = 1
    for j in range(k - 1, 0, -1):
        m = (1 - 2 * bits[j]) * m + 2 ** (k - j)
    return (1 - 2 * bits[0]) * m


def points(cons):
    """All points of a constellation as (complex point, list of cell bits)."""
    k = DIM_BITS[cons]
    scale = 1.0 / math.sqrt(ENERGY[cons])
    result = []
    if cons == BPSK:
        for b0 in (0, 1):
            result.append((complex(1 - 2 * b0, 0) * scale, [b0]))
        return result
    for word in range(2 ** (2 * k)):
        bits = [(word >> (2 * k - 1 - n)) & 1 for n in range(2 * k)]
        a_i = level_of(bits[0::2])
        a_q = level_of(bits[1::2])
        result.append((complex(a_i, a_q) * scale, bits))
    return result


# rotation angles in degrees, and the 16-bit constants the datapath holds
ANGLE = {QPSK: 29.0, QAM16: 16.8, QAM64: 8.6, QAM256: 3.6}
LLR_FLOOR = 1.0
FADE_RATIO = 0.01


def rotated_points(cons):
    rot = np.exp(1j * np.radians(ANGLE[cons]))
    return [(p * rot, bits) for p, bits in points(cons)]


POINTS = {c: points(c) for c in DIM_BITS}
ROT_ARRAYS = {
    c: (np.array([p for p, _ in rotated_points(c)]), np.array([b for _, b in rotated_points(c)]))
    for c in ANGLE
}
POINT_ARRAYS = {
    c: (np.array([p for p, _ in POINTS[c]]), np.array([b for _, b in POINTS[c]]))
    for c in DIM_BITS
}


def maxlog(z, csi, cons):
    """Exhaustive max-log LLRs in nats, positive when the bit is more likely 0."""
    values, labels = POINT_ARRAYS[cons]
    dist = np.abs(z - values) ** 2
    llrs = []
    for n in range(labels.shape[1]):
        d0 = dist[labels[:, n] == 0].min()
        d1 = dist[labels[:, n] == 1].min()
        llrs.append(csi * (d1 - d0))
    return llrs


def maxlog_rotated(z_i, z_q, csi_i, csi_q, cons):
    """Exhaustive max-log over the rotated points, one CSI per component."""
    values, labels = ROT_ARRAYS[cons]
    dist = csi_i * (z_i - values.real) ** 2 + csi_q * (z_q - values.imag) ** 2
    llrs = []
    winners = []
    for n in range(labels.shape[1]):
        zero = np.where(labels[:, n] == 0)[0]
        one = np.where(labels[:, n] == 1)[0]
        i0 = zero[np.argmin(dist[zero])]
        i1 = one[np.argmin(dist[one])]
        llrs.append(dist[i1] - dist[i0])
        winners.append((i0, i1))
    return llrs, winners


def candidate_set(z_i, z_q, csi_i, csi_q, cons):
    """Candidates certain under the rounding of the datapath: the intersection of
    the sets for a level estimate moved by 2^-8 either way and, where the two
    CSI values are within 2^-8 of each other, for either dominant component."""
    sets = []
    close = abs(csi_i - csi_q) <= 2.0 ** -8 * max(csi_i, csi_q)
    for dominant_i in ((True, False) if close else (csi_i >= csi_q,)):
        for nudge in (-2.0 ** -8, 0.0, 2.0 ** -8):
            sets.append(candidate_set_one(z_i, z_q, dominant_i, nudge, cons))
    return set.intersection(*sets)


def candidate_set_one(z_i, z_q, dominant_i, nudge, cons):
    """Indices into ROT_ARRAYS of the 16 candidates, in floating point."""
    k = DIM_BITS[cons]
    top = 2 ** k - 1
    scale = math.sqrt(ENERGY[cons])
    u_i, u_q = z_i * scale, z_q * scale
    theta = math.radians(ANGLE[cons])
    levels = list(range(-top, top + 1, 2))
    chosen = set()
    if cons in (QPSK, QAM16):
        pairs = [(a, b) for a in levels for b in levels]
    else:
        pairs = []
        for other in levels:
            if dominant_i:
                t = u_i / math.cos(theta) + other * math.tan(theta) + nudge
            else:
                t = u_q / math.cos(theta) - other * math.tan(theta) + nudge
            if cons == QAM64:
                low = 2 * math.floor((t - 1) / 2) + 1
                low = max(-top, min(top - 2, low))
                owns = [low, low + 2]
            else:
                owns = [max(-top, min(top, 2 * math.floor(t / 2) + 1))]
            for own in owns:
                pairs.append((own, other) if dominant_i else (other, own))
    index = {(int(round((p / np.exp(1j * theta)).real * scale)),
              int(round((p / np.exp(1j * theta)).imag * scale))): n
             for n, p in enumerate(ROT_ARRAYS[cons][0])}
    for a, b in pairs:
        chosen.add(index[(a, b)])
    return chosen


def hard_point(z, cons):
    values, _ = POINT_ARRAYS[cons]
    return values[np.argmin(np.abs(z - values))]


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
        self.min_agree = 0.999
        self.min_faded = 0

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
        if self.noise_change:
            lines.append(f"noise_change {self.noise_change[0]} {self.noise_change[1]}")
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
            elif key == "min_agree":
                cfg.min_agree = float(words[1])
            elif key == "noise_change":
                cfg.noise_change = (int(words[1]), int(words[2]))
            elif key != "end":
                setattr(cfg, key, int(words[1]))
        return cfg


CELL_FIELDS = [
    "re", "im", "h_re", "h_im", "phase", "car", "sos", "eos", "mark", "slot",
    "sym", "frame", "bank", "bank_valid", "cell_base", "gap", "reset",
]


def write_cells(path, cells):
    with open(path, "w") as f:
        for c in cells:
            f.write(" ".join(str(int(c[k])) for k in CELL_FIELDS) + "\n")


def read_cells(path):
    cells = []
    for line in pathlib.Path(path).read_text().splitlines():
        cells.append(dict(zip(CELL_FIELDS, map(int, line.split()))))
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
            elif cons in DIM_BITS:
                vals, _ = POINT_ARRAYS[cons]
                x = vals[rng.integers(0, len(vals))]
            else:
                vals, _ = POINT_ARRAYS[QAM64]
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

    def marker(self, kind, sym, frame):
        self.cells.append(dict(
            re=0, im=0, h_re=0, h_im=0, phase=0, car=0, sos=1, eos=1, mark=kind,
            slot=SLOT_DATA, sym=sym, frame=frame, bank=0, bank_valid=0, cell_base=0,
            gap=0, reset=0))


def rotated_cells(rng, cons, start, count, fec):
    """Transmitted cells of a rotated segment, with the cyclic Q-delay per block."""
    values, _ = ROT_ARRAYS[cons]
    z = values[rng.integers(0, len(values), size=count)]
    x = {}
    for first in range(0, count, fec):
        size = min(fec, count - first)
        for n in range(size):
            previous = first + (n - 1) % size
            x[start + first + n] = complex(z[first + n].real, z[previous].imag)
    return x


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


def segment_entry(cfg, bank, index):
    """Entry of the walk for a cell index, and whether the cell ends it."""
    table = cfg.seg[bank][:min(cfg.n_seg[bank], 16)]
    chosen = None
    for n, entry in enumerate(table):
        if entry[0] <= index:
            chosen = n
    if chosen is None:
        return None, False
    last = chosen + 1 < len(table) and index + 1 >= table[chosen + 1][0]
    return chosen, last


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
    seeds.update({"rot_qpsk": 41, "rot_16qam": 42, "rot_64qam": 43, "rot_256qam": 44,
                  "rot_fade": 45, "rot_marker": 46, "rot_rate": 47, "rot_random": 48,
                  "rot_reset": 49})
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
                                x_of=lambda i: x.get(i, POINT_ARRAYS[QAM16][0][i % 16]))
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
                values = POINT_ARRAYS[cons][0]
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
    elif name.startswith("random"):
        random_case(cfg, src)
    else:
        raise SystemExit(f"unknown case {name}")

    cfg.write(out / "cfg.txt")
    write_cells(out / "cells.txt", src.cells)


# =============================================================================
# Expected stream
# =============================================================================
def expected(cfg, cells, first_line=0):
    """Expected beats and symbol reports for the cells after the last reset."""
    beats = []
    reports = []
    s2 = float(cfg.noise_var)
    measured = False
    open_symbol = False
    last_tags = None
    acc = None
    next_index = 0

    def new_acc():
        return {"err": 0.0, "sig": 0.0, "noise": 0.0, "cells": 0}

    acc = new_acc()
    block = []
    block_open = False
    block_pos = 0
    previous = None

    def emit_block(complete, hold_last=False):
        for n, cell in enumerate(block):
            if hold_last and n + 1 == len(block):
                break
            if n + 1 < len(block):
                partner = block[n + 1]
            elif complete:
                partner = block[0]
            else:
                partner = None
            z_i = cell["z"].real
            csi_i = cell["csi"]
            z_q = partner["z"].imag if partner else 0.0
            csi_q = partner["csi"] if partner else 0.0
            cons = cell["cons"]
            llrs, winners = maxlog_rotated(z_i, z_q, csi_i, csi_q, cons)
            info = dict(cons=cons, y=cell["y"], z=complex(z_i, z_q), csi=min(csi_i, csi_q),
                        csi_i=csi_i, csi_q=csi_q, h=min(cell["h"], partner["h"] if partner
                                                         else 0.0),
                        tags=cell["tags"], rot=1, erased=int(partner is None),
                        winners=winners,
                        cands=candidate_set(z_i, z_q, csi_i, csi_q, cons))
            k = DIM_BITS[cons]
            for p in range(k):
                beats.append(dict(kind="llr", pair=p, last=int(cell["eos"] and p == k - 1),
                                  llr_i=llrs[2 * p], llr_q=llrs[2 * p + 1],
                                  bits=(2 * p, 2 * p + 1), **info))
        block.clear()

    def close(tags):
        nonlocal s2, measured, acc
        reports.append(dict(err=acc["err"], sig=acc["sig"], cells=acc["cells"],
                            sym=tags["sym"], frame=tags["frame"],
                            noise=acc["noise"] / max(1, acc["cells"])))
        if cfg.hold_noise:
            s2 = float(cfg.noise_var)
        elif acc["cells"] > 0:
            s2 = acc["noise"] / acc["cells"]
            measured = True
        elif not measured:
            s2 = float(cfg.noise_var)
        acc = new_acc()

    for line, c in enumerate(cells, start=first_line):
        if cfg.noise_change and line == cfg.noise_change[0]:
            cfg.noise_var = cfg.noise_change[1]
            if cfg.hold_noise or not measured:
                s2 = float(cfg.noise_var)
        if c["mark"] != MARK_NONE:
            if block:
                emit_block(False)
            block_open = False
            previous = None
            if open_symbol:
                beats.append(dict(kind="close", tags=last_tags, pair=0, last=1))
                close(last_tags)
            open_symbol = False
            continue
        index = c["cell_base"] if c["sos"] else next_index
        next_index = index + 1
        if not c["bank_valid"]:
            cons = BPSK if (c["slot"] == SLOT_P2 and index < cfg.l1pre_cells) else CELL
        else:
            cons = segment_lookup(cfg, c["bank"])(index)
        form = cfg.cell_form or cons == CELL
        entry, seg_last = (segment_entry(cfg, c["bank"], index) if c["bank_valid"]
                           else (None, False))
        rot_flag, fec = 0, 0
        if entry is not None:
            _, _, rot_flag, fec = cfg.seg[c["bank"]][entry]
        rotated = bool(rot_flag and not form and cons in ANGLE and fec != 0)
        key = (c["frame"], c["bank"], c["bank_valid"], entry)
        follows = previous is not None and previous == (key, index - 1)
        previous = (key, index)
        block_first = not (block_open and follows)
        if block and (not rotated or block_first):
            emit_block(False)
        tags = dict(car=c["car"], sym=c["sym"], frame=c["frame"], slot=c["slot"])
        last_tags = tags
        open_symbol = not c["eos"]

        r = complex(c["re"], c["im"]) * np.exp(-2j * np.pi * c["phase"] / 65536.0)
        h = complex(c["h_re"], c["h_im"])
        a = abs(h) ** 2
        s2_eff = s2 if s2 > 0 else 1.0
        y = np.conj(h) * r / (a + s2_eff) if a + s2_eff > 0 else 0j
        z = r / h if a > 0 else 0j
        csi = min(a / s2_eff, CSI_MAX)
        info = dict(cons=cons, y=y, z=z, csi=csi, h=a, tags=tags)
        if rotated:
            block_pos = 0 if block_first else block_pos + 1
            block_last = block_pos == fec - 1 or seg_last
            block.append(dict(info, eos=c["eos"]))
            block_open = not block_last
            if block_last:
                emit_block(True)
            if c["eos"]:
                close(tags)
            continue
        block_open = False
        if cons in DIM_BITS:
            xh = hard_point(z, cons)
            y_sat = complex(max(-8.0, min(Y_MAX, y.real)), max(-8.0, min(Y_MAX, y.imag)))
            acc["err"] += abs(y_sat - xh) ** 2
            acc["sig"] += abs(xh) ** 2
            acc["noise"] += abs(r - h * xh) ** 2
            acc["cells"] += 1
        if form:
            beats.append(dict(kind="cell", pair=0, last=c["eos"], **info))
        else:
            llrs = maxlog(z, csi, cons)
            k = DIM_BITS[cons]
            for p in range(k):
                li = llrs[2 * p] if cons != BPSK else llrs[0]
                lq = llrs[2 * p + 1] if cons != BPSK else None
                beats.append(dict(kind="llr", pair=p, last=int(c["eos"] and p == k - 1),
                                  llr_i=li, llr_q=lq, **info))
        if c["eos"]:
            close(tags)
    # the pending cell of a block still open at the end waits for its partner
    if block:
        emit_block(False, hold_last=True)
    return beats, reports


# =============================================================================
# Checker
# =============================================================================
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
            keys = ["llr_i", "llr_q", "csi", "car", "sym", "frame", "slot", "pair",
                    "form", "erased", "aborted", "last"]
            beats.append(dict(zip(keys, map(int, words[1:]))))
        elif words[0] == "E":
            keys = ["err", "sig", "cells", "sym", "frame"]
            reports.append(dict(zip(keys, map(int, words[1:]))))
        elif words[0] in ("S", "T"):
            pass
    return beats, reports, resets


def llr_bound(ref, csi):
    return abs(ref) / 64.0 + csi / 64.0 + 0.125


def check_rotated(g, w, where, fail, stats):
    """Rotated bit pair against the exhaustive search, returns sign agreement."""
    agree_all = True
    faded = min(w["csi_i"], w["csi_q"]) < FADE_RATIO * max(w["csi_i"], w["csi_q"])
    stats["erased"] += w["erased"]
    for got_v, ref, bit in ((g["llr_i"], w["llr_i"], w["bits"][0]),
                            (g["llr_q"], w["llr_q"], w["bits"][1])):
        ref_clip = max(-LLR_MAX * LLR_LSB, min(LLR_MAX * LLR_LSB, ref))
        value = got_v * LLR_LSB
        bound = abs(ref_clip) / 64.0 + (w["csi_i"] + w["csi_q"]) / 64.0 + 0.125
        stats["bits"] += 1
        if abs(ref_clip) <= LLR_FLOOR:
            continue
        agree = value * ref_clip > 0
        agree_all = agree_all and agree
        if not agree:
            continue
        i0, i1 = w["winners"][bit]
        if i0 in w["cands"] and i1 in w["cands"]:
            stats["two_sided"] += 1
            excess = abs(value - ref_clip) / bound
            stats["worst"] = max(stats["worst"], excess)
            if excess > 1.0:
                fail(f"{where}: rotated llr {value:.3f} expected {ref_clip:.3f} "
                     f"(bound {bound:.3f})")
        else:
            stats["outside"] += 1
    if faded:
        stats["faded_cells"] += int(w["pair"] == 0)
        stats["faded_disagree"] += int(not agree_all)
    return agree_all


def check(outdir):
    out = pathlib.Path(outdir)
    cfg = Cfg.read(out / "cfg.txt")
    cells = read_cells(out / "cells.txt")
    starts = [i for i, c in enumerate(cells) if c["reset"] == 1]
    first_line = starts[-1] if starts else 0
    want, want_reports = expected(cfg, cells[first_line:], first_line)
    got, got_reports, resets = read_out(out / "out.txt")
    errors = []

    def fail(msg):
        if len(errors) < 20:
            print("FAIL", msg)
        errors.append(msg)

    if starts and resets == 0:
        fail("reset case saw no reset")
    if len(got) != len(want):
        fail(f"beat count {len(got)}, expected {len(want)}")

    rot_stats = dict(bits=0, two_sided=0, worst=0.0, faded_cells=0, faded_disagree=0,
                     erased=0, outside=0)
    bits = 0
    bit_agree = 0
    cells_total = 0
    cells_agree = 0
    cell_ok = True
    worst = 0.0
    bound_checked = 0
    for n, (g, w) in enumerate(zip(got, want)):
        where = f"beat {n} car {w['tags']['car']} sym {w['tags']['sym']}"
        for key in ("car", "sym", "frame", "slot"):
            if g[key] != w["tags"][key]:
                fail(f"{where}: {key} {g[key]} expected {w['tags'][key]}")
        if g["pair"] != w["pair"] or g["last"] != w["last"] or g["aborted"] != 0:
            fail(f"{where}: pair/last/aborted {g['pair']}/{g['last']}/{g['aborted']}"
                 f" expected {w['pair']}/{w['last']}/0")
        erased = int(w["kind"] == "close" or w.get("erased", 0))
        if g["form"] != int(w["kind"] == "cell") or g["erased"] != erased:
            fail(f"{where}: form/erased {g['form']}/{g['erased']} for {w['kind']}")
            continue
        if w["kind"] == "close":
            if g["llr_i"] or g["llr_q"] or g["csi"]:
                fail(f"{where}: closing beat not zero")
            continue

        csi_ref = w["csi"] * CSI_SCALE
        csi_tol = 1.0 + csi_ref * (2.0 ** -12 if cfg.hold_noise else 2.0 ** -9)
        if csi_ref >= 65535:
            if g["csi"] != 65535:
                fail(f"{where}: csi {g['csi']} expected saturation")
        elif abs(g["csi"] - csi_ref) > csi_tol:
            fail(f"{where}: csi {g['csi']} expected {csi_ref:.2f}")

        if w["kind"] == "cell":
            h = math.sqrt(w["h"])
            for got_v, ref in ((g["llr_i"], w["y"].real), (g["llr_q"], w["y"].imag)):
                if abs(ref) >= 7.99:
                    continue
                tol = 2.0 ** -12 + 2.0 ** -16 * abs(ref) + 0.25 / h
                if abs(got_v / Y_SCALE - ref) > tol:
                    fail(f"{where}: equalized {got_v / Y_SCALE:.5f} expected {ref:.5f}")
            continue

        # soft bits
        if w["pair"] == 0:
            if n > 0:
                cells_total += 1
                cells_agree += int(cell_ok)
            cell_ok = True
        if w.get("rot"):
            agree = check_rotated(g, w, where, fail, rot_stats)
            cell_ok = agree and cell_ok
            bits += 2
            bit_agree += 2 * int(agree)
            continue
        scale = math.sqrt(ENERGY[w["cons"]])
        in_range = max(abs(w["z"].real), abs(w["z"].imag)) * scale < 127.0
        checked_bound = in_range and math.sqrt(w["h"]) >= 256.0
        pairs = [(g["llr_i"], w["llr_i"])]
        if w["llr_q"] is None:
            if g["llr_q"] != 0:
                fail(f"{where}: BPSK llr_q {g['llr_q']}")
        else:
            pairs.append((g["llr_q"], w["llr_q"]))
        for got_v, ref in pairs:
            ref_clip = max(-LLR_MAX * LLR_LSB, min(LLR_MAX * LLR_LSB, ref))
            value = got_v * LLR_LSB
            bound = llr_bound(ref_clip, w["csi"])
            bits += 1
            agree = (value * ref_clip > 0) or (value == 0 and abs(ref_clip) < LLR_LSB / 2)
            bit_agree += int(agree)
            cell_ok = cell_ok and agree
            if checked_bound:
                bound_checked += 1
                excess = abs(value - ref_clip) / bound
                worst = max(worst, excess)
                if excess > 1.0:
                    fail(f"{where}: llr {value:.3f} expected {ref_clip:.3f} "
                         f"(bound {bound:.3f}, {w['cons']})")
    if bits:
        cells_total += 1
        cells_agree += int(cell_ok)

    # symbol reports
    if len(got_reports) != len(want_reports):
        fail(f"report count {len(got_reports)}, expected {len(want_reports)}")
    for n, (g, w) in enumerate(zip(got_reports, want_reports)):
        where = f"report {n} sym {w['sym']} frame {w['frame']}"
        if g["cells"] != w["cells"] or g["sym"] != w["sym"] or g["frame"] != w["frame"]:
            fail(f"{where}: cells/sym/frame {g['cells']}/{g['sym']}/{g['frame']}")
        err_ref = min(w["err"] * POWER_SCALE, POWER_MAX)
        sig_ref = min(w["sig"] * POWER_SCALE, POWER_MAX)
        if abs(g["err"] - err_ref) > 0.02 * err_ref + w["cells"]:
            fail(f"{where}: err {g['err']} expected {err_ref:.0f}")
        if abs(g["sig"] - sig_ref) > 2.0 ** -9 * sig_ref + w["cells"]:
            fail(f"{where}: sig {g['sig']} expected {sig_ref:.0f}")

    if rot_stats["bits"]:
        print(f"{out.name}: rotated {rot_stats['bits']} bits, "
              f"{rot_stats['two_sided']} within the two-sided bound "
              f"(worst {rot_stats['worst']:.3f}), {rot_stats['outside']} with a winner "
              f"outside the candidates, {rot_stats['faded_cells']} cells with one "
              f"component faded, of which {rot_stats['faded_disagree']} disagree, "
              f"{rot_stats['erased']} erased beats")
    if rot_stats["faded_cells"] and rot_stats["faded_disagree"] > 0.001 * rot_stats["faded_cells"]:
        fail(f"faded cells disagree {rot_stats['faded_disagree']} of {rot_stats['faded_cells']}")
    if cfg.min_faded and rot_stats["faded_cells"] < cfg.min_faded:
        fail(f"only {rot_stats['faded_cells']} faded cells, expected {cfg.min_faded}")
    agreement = cells_agree / cells_total if cells_total else 1.0
    print(f"{out.name}: {len(got)} beats, {len(got_reports)} reports, "
          f"{bits} soft bits, sign agreement {100.0 * agreement:.3f}% of "
          f"{cells_total} cells and {100.0 * bit_agree / max(1, bits):.3f}% of bits, "
          f"worst llr error {worst:.3f} of bound over {bound_checked} bits")
    if cells_total and agreement < cfg.min_agree:
        fail(f"sign agreement {agreement:.5f} below {cfg.min_agree}")

    rate = None
    latency = None
    for line in (out / "out.txt").read_text().splitlines():
        if line.startswith("S "):
            _, cells_in, clocks, first = line.split()
            latency = int(first)
        elif line.startswith("T "):
            # cells per clock within the slowest symbol, leaving out the noise
            # update between symbols as the cell-stream figure does
            _, clocks, intervals = line.split()
            rate = int(intervals) / max(1, int(clocks))
    if latency is None:
        fail("no statistics line")
    elif not starts and want and latency > (LATENCY_ROT_MAX if want[0].get("rot")
                                             else LATENCY_MAX):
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
