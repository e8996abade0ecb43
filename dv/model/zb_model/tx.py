# =============================================================================
# tx.py : frame transmitter at the elementary rate
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import N_P2, carrier_bin, carriers, fft_n, guard_len
from . import tables

Q14 = 1 << 14

# carrier classes, zb_car_class_e
CAR_DATA = 0
CAR_SCAT = 1
CAR_CONT = 2
CAR_EDGE = 3
CAR_P2 = 4
CAR_RES = 5

TBL_MISO_REF = 10

# S2 mode code (S2 bits 3:1) per FFT size and guard group
_S2_MODE_SPLIT = {"8K": (1, 6), "32K": (5, 7)}
_S2_MODE = {"1K": 3, "2K": 0, "4K": 2, "16K": 4}
_GUARD_GROUP_B = ("1/128", "19/256", "19/128")

BITS_PER_CELL = {"BPSK": 1, "QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}

# rotation angles in degrees
ROTATION = {"QPSK": 29.0, "16QAM": 16.8, "64QAM": 8.6, "256QAM": 3.6}

# =============================================================================
# Constellations
# =============================================================================


def fold_level(bits):
    """Odd PAM level from the bits c0 .. c(k-1) of one dimension."""
    k = len(bits)
    m = 1
    for j in range(k - 1, 0, -1):
        m = (1 - 2 * bits[j]) * m + (1 << (k - j))
    return (1 - 2 * bits[0]) * m


CONST_E = {"BPSK": 1, "QPSK": 2, "16QAM": 10, "64QAM": 42, "256QAM": 170}


def constellation(cons):
    """Unit-power points indexed by the cell label.

    Label bit m - 1 - b is cell bit b, so the first bit is the label MSB.
    Even cell bits select the I level and odd cell bits the Q level, each by
    the fold mapping of the demapper document.
    """
    bits = BITS_PER_CELL[cons]
    if cons == "BPSK":
        return np.array([1.0 + 0j, -1.0 + 0j])
    points = np.zeros(1 << bits, dtype=complex)
    for label in range(1 << bits):
        cell_bits = [(label >> (bits - 1 - b)) & 1 for b in range(bits)]
        level_i = fold_level(cell_bits[0::2])
        level_q = fold_level(cell_bits[1::2])
        points[label] = level_i + 1j * level_q
    return points / np.sqrt(CONST_E[cons])


def rotated_constellation(cons):
    return constellation(cons) * np.exp(1j * np.radians(ROTATION[cons]))


def labels_to_bits(labels, cons):
    bits = BITS_PER_CELL[cons]
    shifts = np.arange(bits - 1, -1, -1)
    return ((np.asarray(labels)[:, None] >> shifts) & 1).astype(np.uint8)


# =============================================================================
# Frame description
# =============================================================================


@dataclass
class Segment:
    start: int
    cons: str = "QPSK"
    rotated: bool = False
    fec_cells: int = 0
    cell_form: bool = False


@dataclass
class FrameConfig:
    size: str = "1K"
    guard: str = "1/4"
    ext: bool = False
    miso: bool = False
    dx: int = 3
    dy: int = 4
    l_data: int = 8
    fc_present: bool = False
    mixed: bool = False
    boost_sp: int = tables.BOOST_SP
    boost_cp: int = tables.BOOST_CP
    boost_p2: int = tables.BOOST_P2
    segments: list = field(default_factory=lambda: [Segment(0, "QPSK")])
    n_p2: int = -1
    fef: bool = False
    fef_len: int = 0
    fef_fill: str = "zero"

    def __post_init__(self):
        if self.n_p2 < 0:
            self.n_p2 = N_P2[self.size]
        self.segments = sorted(
            (s if isinstance(s, Segment) else Segment(**s) for s in self.segments),
            key=lambda s: s.start,
        )

    @property
    def n(self):
        return fft_n(self.size)

    @property
    def k_total(self):
        return carriers(self.size, self.ext)

    @property
    def g(self):
        return guard_len(self.size, self.guard)

    @property
    def s1(self):
        if self.fef:
            return 2
        return 1 if self.miso else 0

    @property
    def s2(self):
        if self.size in _S2_MODE_SPLIT:
            mode = _S2_MODE_SPLIT[self.size][self.guard in _GUARD_GROUP_B]
        else:
            mode = _S2_MODE[self.size]
        return (mode << 1) | int(self.mixed)

    def symbol_plan(self):
        plan = [("P2", l) for l in range(self.n_p2)]
        plan += [("DATA", self.n_p2 + l) for l in range(self.l_data)]
        if self.fc_present:
            plan.append(("FC", self.n_p2 + self.l_data))
        return plan


# =============================================================================
# Carrier map
# =============================================================================


def classify(cfg, slot, sym_idx):
    """Carrier class and pilot amplitude (Q2.14) over k = 0..K-1."""
    k_total = cfg.k_total
    k = np.arange(k_total)
    cls = np.full(k_total, CAR_DATA, dtype=np.int64)
    amp = np.zeros(k_total, dtype=np.int64)

    if slot == "P2":
        mask = (k % 3 == 0) | (k == k_total - 1)
        cls[mask] = CAR_P2
        amp[mask] = cfg.boost_p2
        return cls, amp

    if slot == "FC":
        mask = (k % cfg.dx == 0) | (k == k_total - 1)
        cls[mask] = CAR_SCAT
        amp[mask] = cfg.boost_sp
        return cls, amp

    res = tables.res_positions(cfg.size, cfg.ext)
    cls[res] = CAR_RES
    cp = tables.cp_positions(cfg.size, cfg.ext, cfg.dx, cfg.dy)
    cls[cp] = CAR_CONT
    amp[cp] = cfg.boost_cp
    scat = k % (cfg.dx * cfg.dy) == cfg.dx * (sym_idx % cfg.dy)
    cls[scat] = CAR_SCAT
    amp[scat] = cfg.boost_sp
    cls[[0, k_total - 1]] = CAR_EDGE
    amp[[0, k_total - 1]] = cfg.boost_sp
    return cls, amp


def pilot_sign(cfg, sym_idx):
    car = tables.car_ref(cfg.k_total).astype(np.int64)
    sym = int(tables.sym_ref()[sym_idx])
    return 1 - 2 * (car ^ sym)


def pilot_values(cfg, slot, sym_idx):
    cls, amp = classify(cfg, slot, sym_idx)
    values = amp / Q14 * pilot_sign(cfg, sym_idx)
    values[(cls == CAR_DATA) | (cls == CAR_RES)] = 0
    return cls, values


# =============================================================================
# Second transmitter group
# =============================================================================


def group2_sign(cfg, slot, sym_idx):
    """Sign of the second group's pilot against the first, per carrier.

    P2 pilots are inverted on odd positions of the 3-carrier grid and
    scattered pilots on odd positions of the Dx grid. Edge and continual
    pilots take the MISO_REF bit of their carrier.
    """
    k = np.arange(cfg.k_total)
    cls, _ = classify(cfg, slot, sym_idx)
    if slot == "P2":
        bit = (k // 3) % 2
    else:
        bit = np.where(cls == CAR_SCAT, (k // cfg.dx) % 2, miso_ref(cfg.size, cfg.ext, cfg.dx, cfg.dy))
    return 1 - 2 * bit.astype(np.int64)


def miso_ref(size, ext=False, dx=3, dy=4):
    """MISO_REF bit per carrier of a bank.

    Carrier 0 holds 0, carrier K-1 and every continual pilot on the Dx grid
    hold their scattered bit floor(k / Dx) mod 2, so each grid carrier keeps
    one sign in every data symbol. The other carriers take a PRBS-11
    (x^11 + x^9 + 1, all-ones start).
    """
    k_total = carriers(size, ext)
    bits = tables.prbs(k_total, (11, 9), 0x7FF).astype(np.int64)
    cp = tables.cp_positions(size, ext, dx, dy)
    fixed = np.concatenate([[0, k_total - 1], cp[cp % dx == 0]])
    bits[fixed] = (fixed // dx) % 2
    return bits


def alamouti_pairs(count):
    """First and second cell of every pair of a symbol; an odd last cell stays alone."""
    first = np.arange(0, count - 1, 2)
    return first, first + 1


def group2_cells(cells):
    """Cells sent by the second group for the cells of one symbol.

    A pair (a, b) leaves group 1 as (a, b) and group 2 as (-conj(b), conj(a)).
    Both groups send an unpaired last cell unchanged.
    """
    out = np.array(cells, dtype=complex)
    first, second = alamouti_pairs(len(cells))
    out[first] = -np.conj(cells[second])
    out[second] = np.conj(cells[first])
    return out


def data_cells_per_symbol(cfg):
    return [int(np.sum(classify(cfg, slot, l)[0] == CAR_DATA)) for slot, l in cfg.symbol_plan()]


def data_symbol_power(cfg):
    """Expected power per carrier of the first data symbol."""
    slot, l = ("DATA", cfg.n_p2) if cfg.l_data else ("P2", 0)
    cls, values = pilot_values(cfg, slot, l)
    return (np.sum(np.abs(values) ** 2) + np.sum(cls == CAR_DATA)) / cfg.k_total


# =============================================================================
# Cell mapping
# =============================================================================


def segment_of(cfg, cell):
    found = cfg.segments[0]
    for seg in cfg.segments:
        if seg.start <= cell:
            found = seg
    return found


def map_cells(cfg, total_cells, rng):
    """Cells for one frame with their labels and segment indices."""
    cells = np.zeros(total_cells, dtype=complex)
    labels = np.zeros(total_cells, dtype=np.int64)
    seg_index = np.zeros(total_cells, dtype=np.int64)
    starts = [s.start for s in cfg.segments] + [total_cells]

    for index, seg in enumerate(cfg.segments):
        low = min(seg.start, total_cells)
        high = min(starts[index + 1], total_cells)
        if high <= low:
            continue
        count = high - low
        seg_index[low:high] = index
        points = constellation(seg.cons)
        seg_labels = rng.integers(0, len(points), count)
        labels[low:high] = seg_labels
        if not (seg.rotated and seg.cons != "BPSK"):
            cells[low:high] = points[seg_labels]
            continue

        # cyclic Q delay of one cell inside every FEC block
        rotated = rotated_constellation(seg.cons)[seg_labels]
        block = seg.fec_cells if seg.fec_cells > 0 else count
        out = np.zeros(count, dtype=complex)
        for first in range(0, count, block):
            part = rotated[first:first + block]
            out[first:first + block] = part.real + 1j * np.roll(part.imag, 1)
        cells[low:high] = out
    return cells, labels, seg_index


# =============================================================================
# Transmitter
# =============================================================================


@dataclass
class SymbolRecord:
    frame_idx: int
    slot: str
    sym_idx: int
    start: int          # first guard sample, elementary rate
    useful: int         # first sample of the useful part
    n: int
    g: int
    size: str
    carriers: np.ndarray
    cls: np.ndarray
    cell_base: int      # frame cell index of the first data cell
    cells: int
    carriers2: np.ndarray = None    # second group, MISO only


@dataclass
class P1Record:
    frame_idx: int
    start: int
    s1: int
    s2: int


@dataclass
class FrameRecord:
    cfg: FrameConfig
    frame_idx: int
    p1: P1Record
    symbols: list
    cells: np.ndarray
    labels: np.ndarray
    seg_index: np.ndarray


@dataclass
class TxOutput:
    samples: np.ndarray
    frames: list
    power: float        # mean power per sample of a data symbol
    group2: np.ndarray = None       # second transmitter group, when a frame is MISO

    def symbols(self):
        return [s for f in self.frames for s in f.symbols]


def p1_waveform(s1, s2, power=1.0):
    values = tables.p1_carriers(s1, s2)
    spectrum = np.zeros(1024, dtype=complex)
    spectrum[(np.arange(tables.P1_CARRIERS) - 426) % 1024] = values
    part_a = np.fft.ifft(spectrum) * 1024 / np.sqrt(tables.P1_ACTIVE) * np.sqrt(power)
    shift = np.exp(2j * np.pi * np.arange(2048) / 1024)
    part_c = part_a[482:1024] * shift[0:542]
    part_b = part_a[0:482] * shift[1566:2048]
    return np.concatenate([part_c, part_a, part_b])


def ofdm_symbol(cfg, values):
    spectrum = np.zeros(cfg.n, dtype=complex)
    spectrum[carrier_bin(np.arange(cfg.k_total), cfg.size, cfg.ext)] = values
    useful = np.fft.ifft(spectrum) * cfg.n / np.sqrt(cfg.k_total)
    return np.concatenate([useful[cfg.n - cfg.g:], useful])


def transmit(frames, seed=1, lead=0, tail=0, fef_gap=None):
    """Build the sample stream for a list of FrameConfig, one per frame.

    When a frame is MISO, group2 holds the second group's stream. It sends
    P1, FEF intervals and SISO frames exactly as group 1 does.
    """
    rng = np.random.default_rng(seed)
    parts = [np.zeros(lead, dtype=complex)]
    parts2 = [np.zeros(lead, dtype=complex)]
    position = lead
    records = []
    power = None

    for frame_idx, cfg in enumerate(frames):
        frame_power = data_symbol_power(cfg)
        if power is None:
            power = frame_power

        p1 = p1_waveform(cfg.s1, cfg.s2, frame_power)
        p1_record = P1Record(frame_idx, position, cfg.s1, cfg.s2)
        parts.append(p1)
        parts2.append(p1)
        position += len(p1)

        if cfg.fef:
            gap = np.zeros(cfg.fef_len, dtype=complex)
            if cfg.fef_fill == "noise":
                gap = (rng.standard_normal(cfg.fef_len)
                       + 1j * rng.standard_normal(cfg.fef_len)) * np.sqrt(frame_power / 2)
            elif cfg.fef_fill != "zero":
                raise ValueError("fef_fill must be zero or noise")
            parts.append(gap)
            parts2.append(gap)
            position += len(gap)
            records.append(FrameRecord(cfg, frame_idx, p1_record, [], np.zeros(0, complex),
                                       np.zeros(0, np.int64), np.zeros(0, np.int64)))
            continue

        plan = cfg.symbol_plan()
        counts = data_cells_per_symbol(cfg)
        cells, labels, seg_index = map_cells(cfg, int(sum(counts)), rng)

        symbols = []
        cell_base = 0
        for (slot, l), count in zip(plan, counts):
            cls, values = pilot_values(cfg, slot, l)
            values = values.astype(complex)
            data = cls == CAR_DATA
            values[data] = cells[cell_base:cell_base + count]
            wave = ofdm_symbol(cfg, values)
            values2 = None
            wave2 = wave
            if cfg.miso:
                values2 = values * group2_sign(cfg, slot, l)
                values2[data] = group2_cells(values[data])
                wave2 = ofdm_symbol(cfg, values2)
            symbols.append(SymbolRecord(frame_idx, slot, l, position, position + cfg.g, cfg.n,
                                        cfg.g, cfg.size, values, cls, cell_base, count, values2))
            parts.append(wave)
            parts2.append(wave2)
            position += len(wave)
            cell_base += count
        records.append(FrameRecord(cfg, frame_idx, p1_record, symbols, cells, labels, seg_index))

    parts.append(np.zeros(tail, dtype=complex))
    parts2.append(np.zeros(tail, dtype=complex))
    group2 = np.concatenate(parts2) if any(cfg.miso for cfg in frames) else None
    return TxOutput(np.concatenate(parts), records, power if power else 1.0, group2)
