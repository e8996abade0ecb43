# =============================================================================
# eq_demap.py : bit-true equalizer and demapper
# =============================================================================
"""Bit-true model of the equalizer and demapper.

Follows the Equalizer and Demapper datapath document: constellations (3),
arithmetic (4), noise variance and error power (5), cell segments (6) and the
output stream (7) and MISO (10). A cell is a dict with the keys re, im, h_re,
h_im, phase, car, sos, eos, slot, sym_idx, frame_idx, bank, bank_valid and
cell_base, and optionally h2_re, h2_im, miso and last (the descriptor's
last-symbol flag); a marker is a dict with the key mark. A segment is (start, cons, rotated,
fec_cells) with cons a name of CONSTS or a code above CONST_CELL.
"""

import numpy as np

from . import SLOT_CODE
from .recip import recip

CONSTS = ("BPSK", "QPSK", "16QAM", "64QAM", "256QAM", "CELL")
DIM_BITS = {"BPSK": 1, "QPSK": 1, "16QAM": 2, "64QAM": 3, "256QAM": 4}
SQRT_E = {"BPSK": 4096, "QPSK": 5793, "16QAM": 12953, "64QAM": 26545, "256QAM": 53405}
INV_E = {"BPSK": 1048576, "QPSK": 524288, "16QAM": 104858, "64QAM": 24966, "256QAM": 6168}
STEP = {"BPSK": 65536, "QPSK": 46341, "16QAM": 20724, "64QAM": 10112, "256QAM": 5026}

# angle in degrees, then C, S, Sec and T with 16 fractional bits
ROTATION = {
    "QPSK":   (29.0, 57319, 31772, 74931, 36327),
    "16QAM":  (16.8, 62739, 18942, 68458, 19786),
    "64QAM":  (8.6,  64799, 9800,  66281, 9911),
    "256QAM": (3.6,  65407, 4115,  65666, 4123),
}

TC = [int(np.floor(2 ** 19 * np.cos(2 * np.pi * i / 512) + 0.5)) for i in range(128)]
TS = [int(np.floor(2 ** 19 * np.sin(2 * np.pi * i / 512) + 0.5)) for i in range(128)]
FC = [int(np.floor(2 ** 19 * np.cos(2 * np.pi * i / 65536) + 0.5)) for i in range(128)]
FS = [int(np.floor(2 ** 19 * np.sin(2 * np.pi * i / 65536) + 0.5)) for i in range(128)]

SEG_MAX = 16
LLR_MAX = 32767
POWER_MAX = (1 << 32) - 1
LLR_FLOOR = 1 << 18     # w D of 1/64 nat, the smallest product that keeps its sign
PRODUCT_BITS = 38

# =============================================================================
# Arithmetic helpers
# =============================================================================


def rnd(value, shift):
    """Round half up, then arithmetic shift right."""
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def usat(value, bits):
    return max(0, min((1 << bits) - 1, value))


def const_name(code):
    """Constellation name of a segment code; codes above CELL count as CELL."""
    if isinstance(code, str):
        return code
    return CONSTS[min(int(code), 5)]


# =============================================================================
# Cell arithmetic
# =============================================================================


def derotate(re, im, phase):
    """Rotation by -phase (section 4.1), 4 fractional bits out."""
    phase = int(phase) & 0xFFFF
    re = int(re)
    im = int(im)
    for _ in range(phase >> 14):
        re, im = im, -re
    c1 = TC[(phase >> 7) & 0x7F]
    s1 = TS[(phase >> 7) & 0x7F]
    c2 = FC[phase & 0x7F]
    s2 = FS[phase & 0x7F]
    c = rnd(c1 * c2 - s1 * s2, 19)
    s = rnd(s1 * c2 + c1 * s2, 19)
    return rnd(re * c + im * s, 15), rnd(im * c - re * s, 15)


def folds(u, k):
    """Folds g(0) .. g(k-1) of a Q14 value."""
    out = [u]
    for j in range(1, k):
        out.append(abs(out[-1]) - ((1 << (k - j)) << 14))
    return out


def level_bits(level, k):
    """Gray bits c0 .. c(k-1) of an odd integer level."""
    return [int(g < 0) for g in folds(level << 14, k)]


def dim_llrs(u, k, w):
    """LLRs of the k bits of one dimension (section 4.5)."""
    g = folds(u, k)
    e = abs(abs(g[-1]) - (1 << 14))
    llrs = []
    for j in range(k):
        mag = abs(g[j]) + (1 << 14)
        d = usat(rnd(mag * mag - e * e, 18), 25)
        magnitude = min(rnd(w * d, 20), LLR_MAX)
        if magnitude == 0 and w * d >= LLR_FLOOR:
            magnitude = 1
        llrs.append(magnitude if g[j] >= 0 else -magnitude)
    return llrs


def hard_level(u, k):
    level = 2 * (u >> 15) + 1
    limit = (1 << k) - 1
    return max(-limit, min(limit, level))


def candidates(cons, u_i, w_i, u_q, w_q):
    """The 16 candidate levels (aI, aQ) of the reduced search (section 4.7)."""
    k = DIM_BITS[cons]
    top = (1 << k) - 1
    levels = range(-top, top + 1, 2)
    if cons in ("QPSK", "16QAM"):
        return [(a, b) for a in levels for b in levels]
    _, _, _, sec, tan = ROTATION[cons]
    i_dominant = w_i >= w_q
    b = rnd((u_i if i_dominant else u_q) * sec, 16)
    chosen = []
    for other in levels:
        shift = rnd(other * tan, 2)
        t = b + shift if i_dominant else b - shift
        if cons == "256QAM":
            own = [max(-top, min(top, 2 * (t >> 15) + 1))]
        else:
            low = max(-top, min(top - 2, 2 * ((t - (1 << 14)) >> 15) + 1))
            own = [low, low + 2]
        chosen += [(a, other) if i_dominant else (other, a) for a in own]
    return chosen


def pair_bits(a_i, a_q, k):
    """Cell bits b0 .. b(2k-1) of the levels (aI, aQ)."""
    bits = [0] * (2 * k)
    bits[0::2] = level_bits(a_i, k)
    bits[1::2] = level_bits(a_q, k)
    return bits


def candidate_labels(cons, u_i, w_i, u_q, w_q):
    """Labels (b0 as the MSB) of the candidates of one rotated pair."""
    k = DIM_BITS[cons]
    return {int("".join(map(str, pair_bits(a_i, a_q, k))), 2)
            for a_i, a_q in candidates(cons, u_i, w_i, u_q, w_q)}


def rotated_llrs(cons, u_i, w_i, u_q, w_q):
    """LLRs b0 .. b(2k-1) of one rotated pair."""
    k = DIM_BITS[cons]
    _, cos, sin, _, _ = ROTATION[cons]
    metrics = []
    labels = []
    for a_i, a_q in candidates(cons, u_i, w_i, u_q, w_q):
        x_i = rnd(cos * a_i - sin * a_q, 2)
        x_q = rnd(sin * a_i + cos * a_q, 2)
        d_i = rnd((u_i - x_i) ** 2, 18)
        d_q = rnd((u_q - x_q) ** 2, 18)
        metrics.append(w_i * d_i + w_q * d_q)
        labels.append(pair_bits(a_i, a_q, k))
    largest = max(metrics)
    llrs = []
    for n in range(2 * k):
        m0 = min((m for m, b in zip(metrics, labels) if b[n] == 0), default=largest)
        m1 = min((m for m, b in zip(metrics, labels) if b[n] == 1), default=largest)
        magnitude = min(rnd(abs(m1 - m0), 20), LLR_MAX)
        llrs.append(-magnitude if m0 > m1 else magnitude)
    return llrs


# =============================================================================
# Unit model
# =============================================================================


class EqDemap:
    """Cell-stream model; segments maps a bank to its list of entries."""

    def __init__(self, hold_noise=False, noise_var=0, cell_form=False, l1pre_cells=0x730,
                 segments=None, n_seg=None, miso=True):
        self.hold_noise = hold_noise
        self.noise_var = int(noise_var)
        self.cell_form = cell_form
        self.l1pre_cells = l1pre_cells
        self.segments = segments or {}
        self.n_seg = n_seg or {b: len(s) for b, s in self.segments.items()}
        self.reports = []
        self.miso = miso            # Large build
        self.reset()

    def reset(self):
        self.last_noise = None      # (noise sum, cells) of the latest closed symbol
        self.measured = False
        self.s2 = self.noise_source()
        self.open = False
        self.next_index = 0
        self.last_tags = None
        self.sums = [0, 0, 0, 0]    # err, sig, noise, cells
        self.walk_key = None
        self.pointer = 0
        self.previous = None        # (walk key, entry, index) of the previous cell
        self.block_open = False
        self.position = 0
        self.first = None
        self.pending = None
        self.pair_n = 0
        self.held = None            # first cell of an open MISO pair

    # noise variance
    def noise_source(self):
        if self.hold_noise or self.last_noise is None:
            return self.noise_var
        total, cells = self.last_noise
        mantissa, exponent = recip(cells)
        return min(rnd(total * mantissa, 18 + exponent), POWER_MAX)

    def set_noise_var(self, value):
        """A host write between symbols."""
        self.noise_var = int(value)
        if not self.open:
            self.s2 = self.noise_source()

    def close(self):
        err, sig, noise, cells = self.sums
        self.reports.append(dict(err=min(err, POWER_MAX), sig=min(sig, POWER_MAX), cells=cells,
                                 sym_idx=self.last_tags["sym_idx"],
                                 frame_idx=self.last_tags["frame_idx"]))
        if cells:
            self.last_noise = (noise, cells)
            self.measured = self.measured or not self.hold_noise
        self.s2 = self.noise_source()
        self.sums = [0, 0, 0, 0]
        self.open = False

    # segment walk
    def segment(self, cell, index):
        """Constellation, rotation flag, FEC length, entry and last-of-entry flag."""
        table = self.segments.get(cell["bank"], [])
        count = min(self.n_seg.get(cell["bank"], len(table)), SEG_MAX)
        key = (cell["frame_idx"], cell["bank"], bool(cell["bank_valid"]))
        if (key != self.walk_key or self.pointer >= count
                or (count and index < table[self.pointer][0])):
            self.pointer = 0
        self.walk_key = key
        if not cell["bank_valid"]:
            if cell["slot"] == "P2" and index < self.l1pre_cells:
                return "BPSK", False, 0, None, False
            return "CELL", False, 0, None, False
        while self.pointer + 1 < count and table[self.pointer + 1][0] <= index:
            self.pointer += 1
        if count == 0 or index < table[0][0]:
            return "CELL", False, 0, None, False
        start, cons, rotated, fec = (tuple(table[self.pointer]) + (False, 0))[:4]
        cons = const_name(cons)
        last = self.pointer + 1 < count and table[self.pointer + 1][0] == index + 1
        self.entry_start = int(start)
        return cons, bool(rotated), int(fec), self.pointer, last

    # equalizer
    def equalize(self, cell, cons, products=None, default=False):
        """A cell taken on the register default of s2 gets the zero-forcing point."""
        s2 = self.s2
        rr, ri = derotate(cell["re"], cell["im"], cell["phase"])
        hr = int(cell["h_re"])
        hi = int(cell["h_im"])
        if products is None:
            p_re = hr * rr + hi * ri
            p_im = hr * ri - hi * rr
            power = hr * hr + hi * hi
        else:
            p_re, p_im, power = products
        m_sum, e_sum = recip(min(power + (0 if default else s2), POWER_MAX))
        m_a, e_a = recip(power)
        noise_m, noise_e = recip(s2)
        y_re = sat(rnd(p_re * m_sum, e_sum + 10), 16)
        y_im = sat(rnd(p_im * m_sum, e_sum + 10), 16)
        csi = usat(rnd(power * noise_m, noise_e + 8), 26)
        out = dict(y=(y_re, y_im), csi=min(rnd(csi, 6), 65535), rr=rr, ri=ri, hr=hr, hi=hi)
        if cons in DIM_BITS:
            scale = rnd(m_a * SQRT_E[cons], 14)
            out["u"] = (sat(rnd(p_re * scale, e_a + 6), 22),
                        0 if cons == "BPSK" else sat(rnd(p_im * scale, e_a + 6), 22))
            out["w"] = min(rnd(csi * INV_E[cons], 16), (1 << 30) - 1)
        return out

    def error_terms(self, eq, cons):
        k = DIM_BITS[cons]
        a_re = hard_level(eq["u"][0], k)
        a_im = 0 if cons == "BPSK" else hard_level(eq["u"][1], k)
        xh_re = a_re * STEP[cons]
        xh_im = a_im * STEP[cons]
        y_re, y_im = eq["y"]
        hx_re = rnd(eq["hr"] * xh_re - eq["hi"] * xh_im, 12)
        hx_im = rnd(eq["hr"] * xh_im + eq["hi"] * xh_re, 12)
        self.sums[0] += rnd((16 * y_re - xh_re) ** 2 + (16 * y_im - xh_im) ** 2, 16)
        self.sums[1] += rnd(xh_re ** 2 + xh_im ** 2, 16)
        self.sums[2] += rnd((eq["rr"] - hx_re) ** 2 + (eq["ri"] - hx_im) ** 2, 8)
        self.sums[3] += 1

    # output
    def user(self, tags, csi, **fields):
        user = dict(csi=csi, car=tags["car"], sym_idx=tags["sym_idx"], frame_idx=tags["frame_idx"],
                    slot=tags["slot"], pair=0, cell_form=0, erased=0,
                    csi_default=tags.get("csi_default", 0))
        user.update(fields)
        return user

    def combine(self, first, second):
        """P and A of both cells of a MISO pair (section 10.2)."""
        r0 = derotate(first["re"], first["im"], first["phase"])
        r1 = derotate(second["re"], second["im"], second["phase"])
        a = (int(first["h_re"]), int(first["h_im"]))
        b = (int(first.get("h2_re", 0)), int(first.get("h2_im", 0)))
        c = (int(second["h_re"]), int(second["h_im"]))
        d = (int(second.get("h2_re", 0)), int(second.get("h2_im", 0)))
        p0 = (a[0] * r0[0] + a[1] * r0[1] + d[0] * r1[0] + d[1] * r1[1],
              a[0] * r0[1] - a[1] * r0[0] + d[1] * r1[0] - d[0] * r1[1])
        p1 = (c[0] * r1[0] + c[1] * r1[1] - b[0] * r0[0] - b[1] * r0[1],
              c[0] * r1[1] - c[1] * r1[0] - b[1] * r0[0] + b[0] * r0[1])
        a0 = a[0] ** 2 + a[1] ** 2 + d[0] ** 2 + d[1] ** 2
        a1 = c[0] ** 2 + c[1] ** 2 + b[0] ** 2 + b[1] ** 2
        return ((sat(p0[0], PRODUCT_BITS), sat(p0[1], PRODUCT_BITS), min(a0, POWER_MAX)),
                (sat(p1[0], PRODUCT_BITS), sat(p1[1], PRODUCT_BITS), min(a1, POWER_MAX)))

    def pair_beats(self, cell, partner):
        """Beats of a rotated cell and the Q part of its partner (None when cut)."""
        u_q, w_q, csi_q, partner_meta, mark_q = partner if partner else (0, 0, 0, None, 0)
        llrs = rotated_llrs(cell["cons"], cell["u"][0], cell["w"], u_q, w_q)
        k = DIM_BITS[cell["cons"]]
        csi = min(cell["csi"], csi_q)
        meta = dict(cell["meta"], partner=partner_meta, search=(cell["u"][0], cell["w"], u_q, w_q))
        return [(llrs[2 * p], llrs[2 * p + 1],
                 self.user(cell["tags"], csi, pair=p, erased=int(partner is None or cell["half"]),
                           csi_default=cell["tags"]["csi_default"] | mark_q),
                 int(cell["eos"] and p == k - 1), meta)
                for p in range(k)]

    def cut(self):
        beats = []
        if self.pending is not None:
            beats = self.pair_beats(self.pending, None)
        self.pending = None
        self.block_open = False
        return beats

    def marker(self):
        """Beats sent for a MARK_EOF or MARK_DROP beat."""
        beats = []
        if self.held is not None:
            cell, meta, index = self.held
            self.held = None
            beats += self.process(cell, index, meta, (0, 0, 0), half=True)
        beats += self.cut()
        self.previous = None
        self.walk_key = None
        if self.open:
            user = self.user(self.last_tags, 0, erased=1, csi_default=0)
            beats.append((0, 0, user, 1, dict(kind="close")))
            self.close()
        self.last_noise = None
        self.measured = False
        self.s2 = self.noise_source()
        return beats

    def cell(self, cell, meta=None):
        """Beats that one accepted cell releases, in order."""
        if cell["sos"]:
            index = int(cell["cell_base"])
            self.open = True
            self.pair_n = 0
        else:
            index = self.next_index
            self.pair_n += 1
        self.next_index = index + 1
        if self.miso and cell.get("miso"):
            if self.pair_n % 2 == 0 and not cell["eos"]:
                self.held = (cell, meta, index)
                return []
            if self.pair_n % 2 == 1:
                first, first_meta, first_index = self.held
                self.held = None
                p0, p1 = self.combine(first, cell)
                return (self.process(first, first_index, first_meta, p0)
                        + self.process(cell, index, meta, p1))

            # an unpaired last cell arrives through H1 + H2
            cell = dict(cell, h_re=sat(int(cell["h_re"]) + int(cell.get("h2_re", 0)), 16),
                        h_im=sat(int(cell["h_im"]) + int(cell.get("h2_im", 0)), 16))
            return self.process(cell, index, meta, decided=False)
        return self.process(cell, index, meta)

    def process(self, cell, index, meta, products=None, half=False, decided=True):
        """Beats of one cell from its segment on.

        products are P and A of a cell of a MISO pair. Cells of MISO symbols,
        cells of a rotated entry in either form and cells with H = 0 are never
        decided cells of the error power.
        """
        cons, rotated, fec, entry, entry_last = self.segment(cell, index)
        form = bool(self.cell_form) or cons == "CELL"
        rotated_entry = rotated and cons in ROTATION and fec != 0
        rotated = rotated_entry and not form
        tags = dict(car=int(cell["car"]), sym_idx=int(cell["sym_idx"]),
                    frame_idx=int(cell["frame_idx"]), slot=SLOT_CODE[cell["slot"]],
                    csi_default=int(not self.hold_noise and not self.measured))
        key = (cell["frame_idx"], cell["bank"], bool(cell["bank_valid"]))
        follows = self.previous == (key, entry, index - 1)
        self.previous = (key, entry, index)
        self.last_tags = tags
        eq = self.equalize(cell, cons, products, default=bool(tags["csi_default"]))
        meta = dict(meta or {}, cons=cons, s2=self.s2, index=index)
        last = int(bool(cell["eos"]))

        beats = []
        if rotated:
            # blocks lie at multiples of fec from the entry's start
            first = not (self.block_open and follows)
            joined = False
            if first:
                beats += self.cut()
                self.position = 0 if follows else (index - self.entry_start) % fec
                joined = self.position != 0
            else:
                self.position += 1
            own = dict(eq, cons=cons, tags=tags, eos=last, half=half, meta=dict(meta, kind="rotated"))
            q_part = (eq["u"][1], eq["w"], eq["csi"], meta, tags["csi_default"])
            if first:
                self.first = None if joined else q_part
            if self.pending is not None:
                beats += self.pair_beats(self.pending, q_part)
            if self.position == fec - 1 or entry_last or (last and cell.get("last")):
                beats += self.pair_beats(own, self.first)
                self.pending = None
                self.block_open = False
            else:
                self.pending = own
                self.block_open = True
        else:
            beats += self.cut()
            if (cons in DIM_BITS and products is None and decided and not rotated_entry
                    and (eq["hr"] or eq["hi"])):
                self.error_terms(eq, cons)
            if form:
                user = self.user(tags, eq["csi"], cell_form=1, erased=int(half))
                beats.append((eq["y"][0], eq["y"][1], user, last, dict(meta, kind="cell")))
            else:
                k = DIM_BITS[cons]
                llr_i = dim_llrs(eq["u"][0], k, eq["w"])
                llr_q = [0] if cons == "BPSK" else dim_llrs(eq["u"][1], k, eq["w"])
                meta = dict(meta, kind="llr")
                beats += [(llr_i[p], llr_q[p], self.user(tags, eq["csi"], pair=p, erased=int(half)),
                           int(last and p == k - 1), meta) for p in range(k)]
        if cell["eos"]:
            self.close()
        return beats

    def run(self, items):
        """Beats of a stream of cells, markers and noise writes ({"noise_var": v})."""
        beats = []
        for item in items:
            if "noise_var" in item:
                self.set_noise_var(item["noise_var"])
            elif "mark" in item:
                beats += self.marker()
            else:
                beats += self.cell(item, item.get("meta"))
        return beats

    def symbol(self, r_re, r_im, h_re, h_im, phase, cars, desc, segments):
        """One symbol of bank-0 cells with unrotated segments [(start, cons)].

        Returns the beats as (llr_i, llr_q, user, last) and the error report.
        """
        self.segments = {0: [(start, cons, False, 0) for start, cons in segments]}
        self.n_seg = {0: len(segments)}
        count = len(r_re)
        phase = np.broadcast_to(np.asarray(phase), (count,))
        beats = []
        for i in range(count):
            cell = dict(re=int(r_re[i]), im=int(r_im[i]), h_re=int(h_re[i]), h_im=int(h_im[i]),
                        phase=int(phase[i]), car=int(cars[i]), sos=i == 0, eos=i == count - 1,
                        slot=desc["slot"], sym_idx=desc["sym_idx"], frame_idx=desc["frame_idx"],
                        bank=0, bank_valid=desc["bank_valid"], cell_base=desc["cell_base"])
            beats += [beat[:4] for beat in self.cell(cell)]
        return beats, self.reports[-1]


# =============================================================================
# Beat encoding
# =============================================================================


def pack_user(user):
    value = user["csi"] & 0xFFFF
    value |= (user["car"] & 0x7FFF) << 16
    value |= (user["sym_idx"] & 0xFFF) << 31
    value |= (user["frame_idx"] & 0xFF) << 43
    value |= (user["slot"] & 0x7) << 51
    value |= (user["pair"] & 0x3) << 54
    value |= (user["cell_form"] & 1) << 56
    value |= (user["erased"] & 1) << 57
    value |= (user.get("aborted", 0) & 1) << 58
    value |= (user.get("csi_default", 0) & 1) << 59
    return value


def unpack_user(value):
    return dict(csi=value & 0xFFFF, car=(value >> 16) & 0x7FFF, sym_idx=(value >> 31) & 0xFFF,
                frame_idx=(value >> 43) & 0xFF, slot=(value >> 51) & 0x7, pair=(value >> 54) & 0x3,
                cell_form=(value >> 56) & 1, erased=(value >> 57) & 1, aborted=(value >> 58) & 1,
                csi_default=(value >> 59) & 1)


def beat_line(llr_i, llr_q, user, last):
    data = ((llr_q & 0xFFFF) << 16) | (llr_i & 0xFFFF)
    return "%08x %016x %d" % (data, pack_user(user), last)


# =============================================================================
# Floating-point MISO reference
# =============================================================================


def alamouti_float(y, h1, h2, noise_var):
    """MMSE point, unbiased point and CSI of the data cells of one symbol.

    A pair (a, b) on cells (0, 1) is combined as
    a = conj(H1_0) r0 + H2_1 conj(r1) and b = conj(H1_1) r1 - H2_0 conj(r0),
    each over |H1|^2 + |H2|^2 of the channel values it used. Both groups send
    an unpaired last cell unchanged, so it is equalized with H1 + H2.
    """
    from .tx import alamouti_pairs
    count = len(y)
    first, second = alamouti_pairs(count)
    combined = np.zeros(count, dtype=complex)
    power = np.zeros(count)
    combined[first] = np.conj(h1[first]) * y[first] + h2[second] * np.conj(y[second])
    power[first] = np.abs(h1[first]) ** 2 + np.abs(h2[second]) ** 2
    combined[second] = np.conj(h1[second]) * y[second] - h2[first] * np.conj(y[first])
    power[second] = np.abs(h1[second]) ** 2 + np.abs(h2[first]) ** 2
    if count % 2:
        h = h1[-1] + h2[-1]
        combined[-1] = np.conj(h) * y[-1]
        power[-1] = abs(h) ** 2
    point = combined / (power + noise_var)
    unbiased = combined / np.maximum(power, 1e-30)
    return point, unbiased, power / max(noise_var, 1e-30), power


def receive_miso(samples, tx_out, noise_var, window_offset=0, cfo=0.0, first_tap=-3, remove_slope=True,
                 reference=None):
    """Floating-point MISO receiver with ideal timing, in the form of float_rx.receive.

    reference, a function of the frame configuration and the LS values of
    the P2 grid of the first symbol of the frame, gives the start of the
    phase reference window of a MISO frame against the useful part, and
    every window of the frame is rotated to it. Otherwise the reference is
    the useful part itself with remove_slope, and the window without it.
    """
    from . import carrier_bin, tables
    from .chan_est import MisoFrameEstimator
    from .float_rx import FloatResult, fft_symbol, frame_llrs, mer_db
    from .tx import CAR_DATA

    if cfo:
        samples = samples * np.exp(-2j * np.pi * cfo * np.arange(len(samples)))
    result = FloatResult()
    result.loops = []
    for frame in tx_out.frames:
        cfg = frame.cfg
        if not frame.symbols:
            continue
        taps = {}
        for dx in sorted({3, cfg.dx}):
            re, im = tables.fi_taps(dx, cfg.size, cfg.guard, first_tap - 0.5 if cfg.miso else first_tap)
            taps[dx] = (re + 1j * im) / tables.Q14
        carrier_noise = noise_var * cfg.k_total / cfg.n
        bins = carrier_bin(np.arange(cfg.k_total), cfg.size, cfg.ext)
        signed = np.where(bins >= cfg.n // 2, bins - cfg.n, bins)

        received = []
        for sym in frame.symbols:
            received.append((sym.slot, sym.sym_idx, fft_symbol(samples, sym.useful + window_offset, cfg)))
        if reference is not None and cfg.miso:
            slot, sym_idx, y = received[0]
            ls, _ = MisoFrameEstimator(cfg, {}).ls(slot, sym_idx, y)
            move = window_offset - reference(cfg, ls[0::3])
        else:
            move = window_offset if remove_slope else 0
        if move:
            ramp = np.exp(-2j * np.pi * signed * move / cfg.n)
            received = [(slot, sym_idx, y * ramp) for slot, sym_idx, y in received]
        if cfg.miso:
            estimates = MisoFrameEstimator(cfg, taps, first_tap - 0.5).estimate(received)
        else:
            from .float_rx import FrameEstimator
            estimates = [(h, np.zeros_like(h))
                         for h in FrameEstimator(cfg, taps, first_tap).estimate(received)]

        cells, unbiased, csi = [], [], []
        for sym, (_, _, y), (h1, h2) in zip(frame.symbols, received, estimates):
            data = sym.cls == CAR_DATA
            if cfg.miso:
                point, plain, cell_csi, power = alamouti_float(y[data], h1[data], h2[data], carrier_noise)
            else:
                h = h1[data]
                power = np.abs(h) ** 2
                point = np.conj(h) * y[data] / (power + carrier_noise)
                plain = np.conj(h) * y[data] / np.maximum(power, 1e-30)
                cell_csi = power / max(carrier_noise, 1e-30)
            cells.append(point)
            unbiased.append(plain)
            csi.append(cell_csi)

            # one gain per data cell, so the CSI and fade figures of the
            # checker see the combined channel
            h_eff = np.zeros(cfg.k_total, dtype=complex)
            y_eff = np.zeros(cfg.k_total, dtype=complex)
            h_eff[data] = np.sqrt(power)
            y_eff[data] = h_eff[data] * plain
            result.symbols.append(dict(frame=frame.frame_idx, slot=sym.slot, sym_idx=sym.sym_idx,
                                       mer=mer_db(point, sym.carriers[data]), h=h_eff, y=y_eff,
                                       h1=h1, h2=h2))
        result.cells.append(np.concatenate(cells))
        result.unbiased.append(np.concatenate(unbiased))
        result.csi.append(np.concatenate(csi))
        result.llr.append(frame_llrs(cfg, result.unbiased[-1], result.csi[-1]))
    return result
