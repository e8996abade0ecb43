# =============================================================================
# chan_est.py : bit-true channel estimator
# =============================================================================
"""Bit-true model of the channel estimator.

Follows the Channel Estimator datapath document: classification (3.1),
quantization and pilot sign removal (4.1), slot ring (4.3), differential sum
(4.4), reader order (5.1), LS from the shared reciprocal and derotation
(5.2, 5.3), runs and pilot store (5.4), time interpolation (5.5), frequency
interpolation (5.6), the cell stream (5.7), delay centring (5.8) and MISO
(10): second-group sign bits, separation into H1 and H2, the P2 seed and the
pilot rule of the differential sum.

A symbol is a dict with the keys slot ("P2", "DATA", "FC"), sym_idx,
frame_idx, bank, size, ext, dx, dy, seq, last, optionally miso and move (the
window move of the carrier stream), and the carrier-stream values re and im
(K each). A marker is a dict with the key mark. Bank tables are a
dict per bank index: car_ref, sym_ref, cp, res (carrier arrays), taps_re,
taps_im (27 x 8), boost_sp, boost_p2, ti_weight and, for MISO, miso_ref
(one bit per carrier).
"""

import numpy as np

from . import carriers
from . import cordic
from .recip import recip
from .tx import CAR_CONT, CAR_DATA, CAR_EDGE, CAR_P2, CAR_RES, CAR_SCAT

STORE_MARK = -2048
AMPLITUDE_MIN = 8192
W_TABLE = {(2, 1): 8192, (3, 1): 5461, (3, 2): 10923, (4, 1): 4096, (4, 2): 8192, (4, 3): 12288}

# =============================================================================
# Classification and writer
# =============================================================================


def classify(symbol, bank):
    k_total = carriers(symbol["size"], symbol["ext"])
    k = np.arange(k_total)
    cls = np.full(k_total, CAR_DATA, dtype=np.int64)
    if symbol["slot"] == "P2":
        cls[(k % 3 == 0) | (k == k_total - 1)] = CAR_P2
        return cls
    if symbol["slot"] == "FC":
        cls[k == k_total - 1] = CAR_EDGE
        cls[k % symbol["dx"] == 0] = CAR_SCAT
        return cls
    dx = symbol["dx"]
    dy = symbol["dy"]
    res = np.asarray(bank["res"], dtype=np.int64)
    cls[res[res < k_total]] = CAR_RES
    cp = np.asarray(bank["cp"], dtype=np.int64)
    cls[cp[cp < k_total]] = CAR_CONT
    cls[[0, k_total - 1]] = CAR_EDGE
    cls[k % (dx * dy) == dx * (symbol["sym_idx"] % dy)] = CAR_SCAT
    return cls


def estimation_pilot(cls):
    return (cls == CAR_SCAT) | (cls == CAR_EDGE) | (cls == CAR_P2)


def pilot_ref(symbol, bank):
    """Pilot reference bit of every carrier of a symbol."""
    k_total = carriers(symbol["size"], symbol["ext"])
    return np.asarray(bank["car_ref"][:k_total], np.int64) ^ int(bank["sym_ref"][symbol["sym_idx"]])


def write_symbol(symbol, bank):
    """Stored 12-bit values and classes of one symbol."""
    cls = classify(symbol, bank)
    q_re = np.clip((np.asarray(symbol["re"], np.int64) + 8) >> 4, -2047, 2047)
    q_im = np.clip((np.asarray(symbol["im"], np.int64) + 8) >> 4, -2047, 2047)
    ref = pilot_ref(symbol, bank)
    pilot = estimation_pilot(cls)
    flip = pilot & (ref == 1)
    q_re = np.where(flip, -q_re, q_re)
    q_im = np.where(flip, -q_im, q_im)
    blank = (cls == CAR_CONT) | (cls == CAR_RES)
    q_re = np.where(blank, STORE_MARK, q_re)
    q_im = np.where(blank, 0, q_im)
    return dict(symbol, q_re=q_re, q_im=q_im, cls=cls)


def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def sign_bits(entry, bank):
    """Second-group sign bit b of every carrier of a symbol (10.1)."""
    cls = entry["cls"]
    k = np.arange(len(cls))
    table = np.zeros(len(cls), np.int64)
    if "miso_ref" in bank:
        ref = np.asarray(bank["miso_ref"], np.int64)[:len(cls)]
        table[:len(ref)] = ref
    bits = np.where(cls == CAR_P2, (k // 3) % 2, table)
    return np.where(cls == CAR_SCAT, (k // entry["dx"]) % 2, bits)


def recombine(entry, carriers_k):
    """Mean of the two neighbouring P2 pilots of each carrier (10.4)."""
    q_re = entry["q_re"].astype(object)
    q_im = entry["q_im"].astype(object)
    k_total = len(q_re)
    for k in carriers_k:
        above = k + 3 if k + 3 < k_total else k - 3
        q_re[k] = (entry["q_re"][k - 3] + entry["q_re"][above] + 1) >> 1
        q_im[k] = (entry["q_im"][k - 3] + entry["q_im"][above] + 1) >> 1
    return q_re, q_im


def diff_terms(current, previous, banks=None):
    """Carriers and exact product terms of the sum of 4.4, with the MISO pilot
    rule of 10.4."""
    both = estimation_pilot(current["cls"]) & estimation_pilot(previous["cls"])
    c_re = current["q_re"].astype(object)
    c_im = current["q_im"].astype(object)
    v_re = previous["q_re"].astype(object)
    v_im = previous["q_im"].astype(object)
    if current.get("miso") and banks is not None:
        differ = (sign_bits(current, banks[current["bank"]])
                  != sign_bits(previous, banks[previous["bank"]]))
        recombined = np.flatnonzero(both & differ)
        if previous["slot"] == "P2":
            v_re, v_im = recombine(previous, recombined)
        elif current["slot"] == "P2":
            c_re, c_im = recombine(current, recombined)
        else:
            both &= ~differ
    c_re = c_re[both]
    c_im = c_im[both]
    v_re = v_re[both]
    v_im = v_im[both]
    return np.flatnonzero(both), c_re * v_re + c_im * v_im, c_im * v_re - c_re * v_im


def diff_sum(current, previous, banks=None):
    """Differential sum of 4.4."""
    _, t_re, t_im = diff_terms(current, previous, banks)
    re = sat32((int(np.sum(t_re)) + 8) >> 4)
    im = sat32((int(np.sum(t_im)) + 8) >> 4)
    return re, im


# smallest amplitude a shared carrier adds to the norm
NORM_FLOOR = 32


def term_amplitude(re, im):
    re = abs(int(re))
    im = abs(int(im))
    return max(re, im) + (min(re, im) >> 1)


def diff_norm(current, previous, banks=None):
    """Norm and band total of the sum of 4.4."""
    cars, t_re, t_im = diff_terms(current, previous, banks)
    norm = sum(max(term_amplitude(re, im), NORM_FLOOR) for re, im in zip(t_re, t_im))
    bands = {}
    for car, re, im in zip(cars, t_re, t_im):
        band = bands.setdefault(int(car) >> 9, [0, 0])
        band[0] += int(re)
        band[1] += int(im)
    total = sum(term_amplitude(re, im) for re, im in bands.values())
    return min((norm + 8) >> 4, 0xFFFFFFFF), min((total + 8) >> 4, 0xFFFFFFFF)


def usable_pair(current, previous, distance):
    return (distance < 4 and previous["size"] == current["size"]
            and previous["ext"] == current["ext"])


def diff_norms(entries, banks=None):
    """Norm and band total per seq, for the sums of diff_sums."""
    norms = {}
    previous = None
    previous_index = None
    for index, entry in enumerate(entries):
        if "mark" in entry:
            continue
        chained = previous is not None and previous["seq"] == (entry["seq"] - 1) % 256
        cp_pair = (chained and entry["slot"] == "DATA" and previous["slot"] == "DATA"
                   and previous["bank"] == entry["bank"])
        if chained and not cp_pair:
            if usable_pair(entry, previous, index - previous_index):
                norms[entry["seq"]] = diff_norm(entry, previous, banks)
            else:
                norms[entry["seq"]] = (0, 0)
        previous = entry
        previous_index = index
    return norms


def diff_sums(entries, banks=None):
    """Sums per seq for every chained symbol that needs one (4.4 and 10.4)."""
    sums = {}
    previous = None
    previous_index = None
    for index, entry in enumerate(entries):
        if "mark" in entry:
            continue
        chained = previous is not None and previous["seq"] == (entry["seq"] - 1) % 256
        cp_pair = (chained and entry["slot"] == "DATA" and previous["slot"] == "DATA"
                   and previous["bank"] == entry["bank"])
        if chained and not cp_pair:
            if usable_pair(entry, previous, index - previous_index):
                sums[entry["seq"]] = diff_sum(entry, previous, banks)
            else:
                sums[entry["seq"]] = (0, 0)
        previous = entry
        previous_index = index
    return sums


# =============================================================================
# Reader arithmetic
# =============================================================================


def sat16(value):
    return np.clip(value, -32768, 32767)


def ls_value(q_re, q_im, amplitude):
    mantissa, exponent = recip(max(int(amplitude), AMPLITUDE_MIN))
    q_re = np.asarray(q_re, np.int64)
    q_im = np.asarray(q_im, np.int64)
    add = 1 << (exponent - 1)
    return sat16((q_re * mantissa + add) >> exponent), sat16((q_im * mantissa + add) >> exponent)


def derotate(re, im, phase):
    return cordic.rotate(re, im, (65536 - int(phase)) % 65536)


def amplitude_of(entry, bank):
    return bank["boost_p2"] if entry["slot"] == "P2" else bank["boost_sp"]


def pilot_values(entry, bank, phase, carriers_k):
    """Derotated LS values of stored pilots at the given carriers."""
    re, im = ls_value(entry["q_re"][carriers_k], entry["q_im"][carriers_k], amplitude_of(entry, bank))
    return derotate(re, im, phase)


# =============================================================================
# Reader
# =============================================================================


class ChanEst:
    def __init__(self, banks):
        self.banks = banks
        self.run_key = None
        self.run_first = 0
        self.seeded = False
        self.store_re = None
        self.store_im = None
        self.store_tag = None
        self.open_p2 = None

    def run_of(self, entry):
        return (entry["frame_idx"], entry["bank"], entry["size"], entry["ext"], entry["dx"], entry["dy"])

    def start_run(self, entry):
        k_total = carriers(entry["size"], entry["ext"])
        grid = (k_total - 1) // 3 + 1
        self.run_key = self.run_of(entry)
        self.run_first = entry["sym_idx"]
        self.seeded = False
        self.store_re = np.zeros(grid, np.int64)
        self.store_im = np.zeros(grid, np.int64)
        self.store_tag = np.zeros(grid, np.int64)

    def read(self, entries, phases):
        """Cell beats for a written ring sequence; phases maps seq to phase."""
        out = []
        for index, entry in enumerate(entries):
            if "mark" in entry:
                self.run_key = None
                self.open_p2 = None
                out.append(dict(mark=entry["mark"], desc=entry))
                continue
            if self.continues(entry):
                self.run_key = self.run_of(entry)
            elif self.run_key != self.run_of(entry):
                self.start_run(entry)
            out.append(self.read_symbol(entries, index, phases))
            open_p2 = entry["slot"] == "P2" and not entry.get("bank_valid", True)
            self.open_p2 = entry if open_p2 else None
        return out

    def continues(self, entry):
        """First symbol of a commit in the parameters-needed state (5.4)."""
        p2 = self.open_p2
        return (p2 is not None and entry["slot"] == "DATA" and entry.get("bank_valid", True)
                and not entry.get("miso")
                and all(p2[key] == entry[key] for key in ("frame_idx", "bank", "size", "ext")))

    def walk(self, entries, index):
        """Usable later entries of 5.1 as (offset, entry)."""
        entry = entries[index]
        found = []
        if entry["last"]:
            return found
        for j in range(1, entry["dy"]):
            if index + j >= len(entries):
                break
            later = entries[index + j]
            if "mark" in later or self.run_of(later) != self.run_key:
                break
            if later["slot"] == "DATA" and later["sym_idx"] == entry["sym_idx"] + j:
                found.append((j, later))
                if later["last"]:
                    break
                continue
            if later["slot"] == "FC":
                found.append((j, later))
            break
        return found

    def read_symbol(self, entries, index, phases):
        entry = entries[index]
        bank = self.banks[entry["bank"]]
        k_total = len(entry["cls"])
        l = entry["sym_idx"]
        phase = phases[entry["seq"]]
        dx = entry["dx"]
        dy = entry["dy"]
        step = 3 if entry["slot"] == "P2" else dx
        grid = (k_total - 1) // step + 1
        grid_k = np.arange(grid) * step
        t_re = np.zeros(grid, np.int64)
        t_im = np.zeros(grid, np.int64)
        orphan = False

        if entry["slot"] in ("P2", "FC"):
            t_re, t_im = pilot_values(entry, bank, phase, grid_k)
            if entry["slot"] == "P2":
                on_dx = grid_k % dx == 0
                s_re, s_im = (p2_seed(t_re, t_im, dx) if entry.get("miso") else (t_re, t_im))
                self.store_re[grid_k[on_dx] // 3] = s_re[on_dx]
                self.store_im[grid_k[on_dx] // 3] = s_im[on_dx]
                self.store_tag[grid_k[on_dx] // 3] = l
                self.seeded = True
        else:
            g = np.arange(grid)
            own = ((g - l) % dy == 0) | (g == 0) | (grid_k == k_total - 1)
            o_re, o_im = pilot_values(entry, bank, phase, grid_k)
            usable = self.seeded | (self.run_first + ((g - self.run_first) % dy) < l)
            entry_k = grid_k // 3
            p_re = self.store_re[entry_k]
            p_im = self.store_im[entry_k]
            if dy == 16:
                weight = bank["ti_weight"]
                blend_re = sat16(p_re + (((o_re - p_re) * weight + 32768) >> 16))
                blend_im = sat16(p_im + (((o_im - p_im) * weight + 32768) >> 16))
                t_re = np.where(own, np.where(usable, blend_re, o_re), np.where(usable, p_re, 0))
                t_im = np.where(own, np.where(usable, blend_im, o_im), np.where(usable, p_im, 0))
                w_re, w_im = t_re, t_im
            else:
                later = self.walk(entries, index)
                fc = [(j, e) for j, e in later if e["slot"] == "FC"]
                data = {j: e for j, e in later if e["slot"] == "DATA"}
                offset = (g - l) % dy
                f_re = np.zeros(grid, np.int64)
                f_im = np.zeros(grid, np.int64)
                f_idx = np.zeros(grid, np.int64)
                future = np.zeros(grid, dtype=bool)
                for j in range(1, dy):
                    source = data.get(j)
                    if source is None and fc and fc[0][0] <= j:
                        source = fc[0][1]
                    sel = np.flatnonzero((offset == j) & ~own)
                    if source is None or len(sel) == 0:
                        continue
                    values = pilot_values(source, bank, phases[source["seq"]], grid_k[sel])
                    f_re[sel], f_im[sel] = values
                    f_idx[sel] = source["sym_idx"]
                    future[sel] = True
                span = f_idx - self.store_tag[entry_k]
                d = l - self.store_tag[entry_k]
                weights = np.zeros(grid, np.int64)
                for (s, dd), w in W_TABLE.items():
                    weights[(span == s) & (d == dd)] = w
                inside = (d >= 1) & (d < span) & (span <= 4)
                lerp_re = sat16(p_re + (((f_re - p_re) * weights + 8192) >> 14))
                lerp_im = sat16(p_im + (((f_im - p_im) * weights + 8192) >> 14))
                both = usable & future
                t_re = np.where(both, np.where(inside, lerp_re, p_re),
                                np.where(usable, p_re, np.where(future, f_re, 0)))
                t_im = np.where(both, np.where(inside, lerp_im, p_im),
                                np.where(usable, p_im, np.where(future, f_im, 0)))
                t_re = np.where(own, o_re, t_re)
                t_im = np.where(own, o_im, t_im)
                w_re, w_im = o_re, o_im
            missing = ~own & ~usable
            if dy != 16:
                missing &= ~future
            orphan = bool(np.any(missing))
            self.store_re[entry_k[own]] = w_re[own]
            self.store_im[entry_k[own]] = w_im[own]
            self.store_tag[entry_k[own]] = l

        data = np.flatnonzero(entry["cls"] == CAR_DATA)
        if entry.get("miso"):
            h_re, h_im, h2_re, h2_im = self.separate(entry, bank, t_re, t_im, step, grid)
        else:
            h_re, h_im = self.freq_interp(entry, bank, t_re, t_im, step, grid)
            h2_re = h2_im = np.zeros(len(entry["cls"]), np.int64)
        if orphan:
            h_re = h_im = h2_re = h2_im = np.zeros(len(entry["cls"]), np.int64)
        return dict(desc=entry, car=data, re=entry["q_re"][data] << 4, im=entry["q_im"][data] << 4,
                    h_re=h_re[data], h_im=h_im[data], h2_re=h2_re[data], h2_im=h2_im[data],
                    phase=phase, t_re=t_re, t_im=t_im)

    def separate(self, entry, bank, t_re, t_im, step, grid):
        """H1 and H2 of 10.2 from sums and signed differences of grid values."""
        k_total = len(entry["cls"])
        k = np.arange(k_total)
        base = k // step
        phase = k % step + (24 if entry["slot"] == "P2" else 0)
        h = np.arange(grid - 1)
        sign = np.where(h % 2 == 1, -1, 1)
        x_re = t_re[:-1] + t_re[1:]
        x_im = t_im[:-1] + t_im[1:]
        y_re = sign * (t_re[:-1] - t_re[1:])
        y_im = sign * (t_im[:-1] - t_im[1:])
        taps_re = np.asarray(bank["taps_re"], np.int64)
        taps_im = np.asarray(bank["taps_im"], np.int64)
        acc = [np.zeros(k_total, dtype=np.int64) for _ in range(4)]
        for i in range(8):
            index = np.clip(base - 4 + i, 0, grid - 2)
            a_re = taps_re[phase, i]
            a_im = taps_im[phase, i]
            acc[0] += a_re * x_re[index] - a_im * x_im[index]
            acc[1] += a_re * x_im[index] + a_im * x_re[index]
            acc[2] += a_re * y_re[index] - a_im * y_im[index]
            acc[3] += a_re * y_im[index] + a_im * y_re[index]
        return tuple(sat16((value + 16384) >> 15) for value in acc)

    def freq_interp(self, entry, bank, t_re, t_im, step, grid):
        k_total = len(entry["cls"])
        k = np.arange(k_total)
        base = k // step
        phase = k % step + (24 if entry["slot"] == "P2" else 0)
        acc_re = np.zeros(k_total, dtype=np.int64)
        acc_im = np.zeros(k_total, dtype=np.int64)
        taps_re, taps_im = centred_taps(bank, entry)
        for i in range(8):
            index = np.clip(base - 3 + i, 0, grid - 1)
            a_re = taps_re[phase, i]
            a_im = taps_im[phase, i]
            v_re = t_re[index]
            v_im = t_im[index]
            acc_re += a_re * v_re - a_im * v_im
            acc_im += a_re * v_im + a_im * v_re
        return sat16((acc_re + 8192) >> 14), sat16((acc_im + 8192) >> 14)


def ramp_step(entry):
    """Centring phase per carrier of 5.8, 2 pi D / N in units of 2 pi / 65536."""
    if entry.get("miso"):
        return 0
    log2n = {"1K": 10, "2K": 11, "4K": 12, "8K": 13, "16K": 14, "32K": 15}[entry["size"]]
    return (int(entry.get("move", 0)) << (16 - log2n)) & 0xFFFF


def centred_taps(bank, entry):
    """Taps of 5.8: each tap of phase p and window position i turned by
    (p - (i - 3) S) u, with S = 3 for the P2 phases and Dx otherwise."""
    taps_re = np.asarray(bank["taps_re"], np.int64)
    taps_im = np.asarray(bank["taps_im"], np.int64)
    step = ramp_step(entry)
    if step == 0:
        return taps_re, taps_im
    phases = np.arange(taps_re.shape[0])[:, None]
    spacing = np.where(phases >= 24, 3, entry["dx"])
    offset = np.where(phases >= 24, phases - 24, phases) - (np.arange(8)[None, :] - 3) * spacing
    return cordic.rotate(taps_re, taps_im, (offset * step) & 0xFFFF)


def p2_seed(t_re, t_im, dx):
    """P2 grid values recombined with the data-symbol sign of each Dx-grid carrier (10.3)."""
    count = len(t_re)
    m = np.arange(count)
    j = m * 3 // dx
    low = np.clip(m - 1, 0, count - 1)
    high = np.where(m + 1 < count, m + 1, count - 2)
    agree = (m % 2) == (j % 2)
    s_re = np.where(agree, t_re, (t_re[low] + t_re[high] + 1) >> 1)
    s_im = np.where(agree, t_im, (t_im[low] + t_im[high] + 1) >> 1)
    return s_re, s_im


def bank_from_tables(size, guard, dx, dy, ext=False, boost_sp=None, boost_p2=None, ti_weight=0x4000,
                     miso=False):
    """Bank tables in the form used here, from the team tables."""
    from . import tables
    from .tx import miso_ref
    re, im = tables.fi_table(dx, size, guard, -3.5 if miso else -3)
    bank = dict(car_ref=tables.car_ref(carriers(size, ext)), sym_ref=tables.sym_ref(),
                cp=tables.cp_positions(size, ext, dx, dy), res=tables.res_positions(size, ext),
                taps_re=re, taps_im=im,
                boost_sp=tables.BOOST_SP if boost_sp is None else boost_sp,
                boost_p2=tables.BOOST_P2 if boost_p2 is None else boost_p2,
                ti_weight=ti_weight)
    if miso:
        bank["miso_ref"] = miso_ref(size, ext, dx, dy)
    return bank


# =============================================================================
# Floating-point MISO reference
# =============================================================================


def half_step_interpolate(values, step, taps, first_tap, k_total):
    """H1 and H2 of every carrier from grid values T(g) = H1 + (-1)^g H2.

    Sums and signed differences of neighbouring values give H1 and H2 on the
    half-step grid (h + 1/2) S, which is filtered with taps designed for that
    window (first_tap of -3.5 grid steps).
    """
    count = len(values)
    h = np.arange(count - 1)
    x = (values[:-1] + values[1:]) / 2
    y = np.where(h % 2 == 1, -1, 1) * (values[:-1] - values[1:]) / 2
    k = np.arange(k_total)
    base = k // step
    phase = k % step
    first = int(np.floor(first_tap))
    h1 = np.zeros(k_total, dtype=complex)
    h2 = np.zeros(k_total, dtype=complex)
    for tap in range(taps.shape[1]):
        index = np.clip(base + first + tap, 0, count - 2)
        h1 += taps[phase, tap] * x[index]
        h2 += taps[phase, tap] * y[index]
    return h1, h2


def p2_seed_float(values, dx):
    """Data-symbol grid values of every Dx-grid carrier from a MISO P2 grid."""
    count = len(values)
    m = np.arange(0, count, dx // 3)
    j = m * 3 // dx
    low = values[np.clip(m - 1, 0, count - 1)]
    high = values[np.where(m + 1 < count, m + 1, count - 2)]
    mean = np.where(m == count - 1, values[count - 2], (low + high) / 2)
    return np.where(m % 2 == j % 2, values[m], mean)


class MisoFrameEstimator:
    """LS pilots, time interpolation of T(g), separation on the half-step grid."""

    def __init__(self, cfg, taps_by_step, first_tap=-3.5):
        from . import tx
        self.tx = tx
        self.cfg = cfg
        self.taps = taps_by_step
        self.first_tap = first_tap

    def ls(self, slot, sym_idx, y):
        cls, values = self.tx.pilot_values(self.cfg, slot, sym_idx)
        mask = (cls == CAR_SCAT) | (cls == CAR_EDGE) | (cls == CAR_P2)
        ls = np.zeros(self.cfg.k_total, dtype=complex)
        ls[mask] = y[mask] / values[mask]
        return ls, mask

    def interpolate(self, values, step):
        return half_step_interpolate(values, step, self.taps[step], self.first_tap, self.cfg.k_total)

    def estimate(self, symbols_rx):
        """(H1, H2) per symbol for a list of (slot, sym_idx, carriers) of one frame."""
        cfg = self.cfg
        dx = cfg.dx
        grid = np.arange(0, cfg.k_total, dx)
        p2_grid = np.arange(0, cfg.k_total, 3)
        count = len(symbols_rx)
        slots = [slot for slot, _, _ in symbols_rx]
        ls_list = [self.ls(slot, l, y) for slot, l, y in symbols_rx]

        values = np.zeros((count, len(grid)), dtype=complex)
        present = np.zeros((count, len(grid)), dtype=bool)
        estimates = [None] * count
        for index, slot in enumerate(slots):
            ls, mask = ls_list[index]
            if slot == "P2":
                estimates[index] = self.interpolate(ls[p2_grid], 3)
                values[index] = p2_seed_float(ls[p2_grid], dx)
                present[index] = True
            else:
                values[index] = ls[grid]
                present[index] = mask[grid]

        rows = np.arange(count)[:, None]
        is_data = np.array([s == "DATA" for s in slots])
        past_ok = present & is_data[:, None]
        future_ok = past_ok.copy()
        p2_rows = [i for i, s in enumerate(slots) if s == "P2"]
        fc_rows = [i for i, s in enumerate(slots) if s == "FC"]
        if p2_rows:
            past_ok[p2_rows[-1]] = True
        if fc_rows:
            future_ok[fc_rows[0]] = True
        past = np.maximum.accumulate(np.where(past_ok, rows, -1), axis=0)
        future = np.minimum.accumulate(np.where(future_ok, rows, count)[::-1], axis=0)[::-1]

        column = np.arange(len(grid))
        for index, slot in enumerate(slots):
            if slot == "P2":
                continue
            if slot == "FC":
                estimates[index] = self.interpolate(values[index], dx)
                continue
            p = past[index].copy()
            f = future[index].copy()
            f = np.where(f >= count, p, f)
            p = np.where(p < 0, f, p)
            span = np.where(f == p, 1, f - p)
            weight = np.where(f == p, 0.0, (index - p) / span)
            grid_values = values[p, column] + (values[f, column] - values[p, column]) * weight
            estimates[index] = self.interpolate(grid_values, dx)
        return estimates
