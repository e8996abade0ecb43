# =============================================================================
# tables.py : team P1, pilot and interpolation tables
# =============================================================================

from functools import lru_cache

import numpy as np

from . import carriers, fft_n, guard_len

SEED = 0x2B0F

TBL_P1_CDS = 1
TBL_P1_MSS = 2
TBL_P1_S1 = 3
TBL_P1_S2 = 4
TBL_CAR_REF = 5
TBL_SYM_REF = 6
TBL_CP_POS = 7
TBL_RES_POS = 8
TBL_FI_TAPS = 9

P1_CARRIERS = 853
P1_ACTIVE = 384
S1_BITS = 64
S2_BITS = 256
FI_TAPS = 8
FI_PHASES = 27
FI_P2_PHASE = 24
Q14 = 1 << 14

# pilot amplitudes, unsigned Q2.14
BOOST_SP = 21845  # 4/3
BOOST_CP = 24576  # 3/2
BOOST_P2 = 20480  # 5/4

# -----------------------------------------------------------------------------
# Sequences
# -----------------------------------------------------------------------------


def _frozen(function):
    """Cache a table and hand out a read-only array."""
    cached = lru_cache(maxsize=None)(function)

    def wrapper(*args):
        table = cached(*args)
        table.flags.writeable = False
        return table
    wrapper.__name__ = function.__name__
    wrapper.__doc__ = function.__doc__
    return wrapper



def prbs(length, taps, init):
    """Fibonacci LFSR output bits; taps are 1-based register positions."""
    width = max(taps)
    state = [(init >> i) & 1 for i in range(width)]
    out = np.zeros(length, dtype=np.uint8)
    for n in range(length):
        bit = 0
        for tap in taps:
            bit ^= state[tap - 1]
        out[n] = state[width - 1]
        state = [bit] + state[:-1]
    return out


def _walsh(order):
    had = np.array([[1]], dtype=np.int8)
    while had.shape[0] < order:
        had = np.block([[had, had], [had, -had]])
    return (had < 0).astype(np.uint8)


# -----------------------------------------------------------------------------
# P1 tables
# -----------------------------------------------------------------------------


# P1 carrier map of the run, 0 for the team table
P1_MAP = 0
P1_RUN = (1, 6)
P1_GAP = (1, 6)


def select_p1_map(draw):
    """Make every later P1 table of the process the one of this draw."""
    global P1_MAP
    P1_MAP = int(draw)


def p1_cds():
    """Active flag per P1 carrier k = 0..852, 384 set."""
    return _p1_cds(P1_MAP)


def p1_mss():
    return _p1_mss(P1_MAP)


@_frozen
def _p1_cds(draw):
    if draw:
        return _p1_runs(draw)
    rng = np.random.default_rng(SEED + 1)
    active = np.zeros(P1_CARRIERS, dtype=np.uint8)

    # Spread the carriers in strata so that every part of the band carries some.
    strata = np.array_split(np.arange(P1_CARRIERS), P1_ACTIVE // 2)
    for stratum in strata:
        active[rng.choice(stratum, 2, replace=False)] = 1
    return active


def _p1_runs(draw):
    """Active carriers in runs of P1_RUN adjacent carriers with gaps of P1_GAP,
    the whole pattern placed at random in the band."""
    rng = np.random.default_rng(draw)
    while True:
        runs = []
        while sum(runs) < P1_ACTIVE:
            runs.append(int(rng.integers(P1_RUN[0], P1_RUN[1] + 1)))
        runs[-1] -= sum(runs) - P1_ACTIVE
        if runs[-1] < P1_RUN[0]:
            continue
        gaps = rng.integers(P1_GAP[0], P1_GAP[1] + 1, len(runs) - 1)
        span = P1_ACTIVE + int(gaps.sum())
        if span <= P1_CARRIERS:
            break
    active = np.zeros(P1_CARRIERS, dtype=np.uint8)
    k = int(rng.integers(0, P1_CARRIERS - span + 1))
    for run, gap in zip(runs, list(gaps) + [0]):
        active[k:k + run] = 1
        k += run + int(gap)
    return active


@_frozen
def _p1_mss(draw):
    if draw:
        return np.random.default_rng(draw + 1000).integers(0, 2, P1_ACTIVE).astype(np.uint8)
    rng = np.random.default_rng(SEED + 2)
    return rng.integers(0, 2, P1_ACTIVE, dtype=np.uint8)


def _coded_patterns(count, bits, seed):
    # Distinct Walsh rows under one random mask keep every pair exactly bits/2 apart.
    rng = np.random.default_rng(seed)
    rows = rng.choice(np.arange(1, bits), count, replace=False)
    mask = rng.integers(0, 2, bits, dtype=np.uint8)
    return _walsh(bits)[rows] ^ mask


@_frozen
def p1_s1():
    return _coded_patterns(8, S1_BITS, SEED + 3)


@_frozen
def p1_s2():
    return _coded_patterns(16, S2_BITS, SEED + 4)


def p1_sequence(s1, s2):
    """Scrambled 384-bit P1 sequence for signalled S1 and S2 values."""
    s1_bits = p1_s1()[s1]
    bits = np.concatenate([s1_bits, p1_s2()[s2], s1_bits])
    return bits ^ p1_mss()


def p1_carriers(s1, s2):
    """Complex P1 carrier values over k = 0..852 (DBPSK over the active set)."""
    bits = p1_sequence(s1, s2)
    symbols = np.cumprod(1 - 2 * bits.astype(np.int64))
    values = np.zeros(P1_CARRIERS, dtype=complex)
    values[np.flatnonzero(p1_cds())] = symbols
    return values


# -----------------------------------------------------------------------------
# Pilot tables
# -----------------------------------------------------------------------------


@_frozen
def car_ref(k_total=27841):
    # PRBS-15, x^15 + x^14 + 1, all-ones start
    return prbs(k_total, (15, 14), 0x7FFF)


@_frozen
def sym_ref(length=4096):
    # PRBS-9, x^9 + x^5 + 1, start 0x1A5
    return prbs(length, (9, 5), 0x1A5)


# Continual pilot draw of the run, 0 for the team table
CP_DRAW = 0


def select_cp_draw(draw):
    """Make every later CP table of the process the one of this draw."""
    global CP_DRAW
    CP_DRAW = int(draw)


def cp_positions(size, ext=False, dx=None, dy=None):
    return _cp_positions(size, ext, dx, dy, CP_DRAW)


@_frozen
def _cp_positions(size, ext, dx, dy, draw):
    """Continual pilot carriers, ascending.

    The base set has one position per stratum, off multiples of 3, so it
    never meets a scattered, edge or P2 pilot. For a pilot geometry a few
    positions are added on scattered carriers so that every data symbol has
    the same number of data cells, whatever its phase in the Dy period. The
    bank cell counts hold one value per data symbol, which needs this. A
    draw other than 0 places the same number of pilots by the same rule from
    another seed.
    """
    k_total = carriers(size, ext)
    count = int(round(0.015 * k_total))
    seed = SEED + 16 + 2 * fft_n(size).bit_length() + int(ext)
    rng = np.random.default_rng([seed, draw] if draw else seed)
    bounds = np.linspace(1, k_total - 1, count + 1).astype(int)
    positions = set()
    for low, high in zip(bounds[:-1], bounds[1:]):
        choices = [k for k in range(low, high) if k % 3 != 0]
        positions.add(int(rng.choice(choices)))

    if dx is not None and dy is not None:
        period = dx * dy
        edges = {0, k_total - 1}
        pilots = [len(set(range(dx * j, k_total, period)) | edges) for j in range(dy)]
        fewest = min(pilots)
        for j in range(dy):
            candidates = [k for k in range(dx * j, k_total, period) if k not in edges]
            extra = rng.choice(candidates, pilots[j] - fewest, replace=False)
            positions.update(int(k) for k in extra)
    return np.array(sorted(positions), dtype=np.int64)


@_frozen
def res_positions(size, ext=False):
    return np.zeros(0, dtype=np.int64)


# -----------------------------------------------------------------------------
# Frequency interpolation taps
# -----------------------------------------------------------------------------


def fi_taps_float(dx, n_fft, delay_low, delay_high, first_tap=-3, ridge=1e-4):
    """Least-squares interpolators on a grid of dx carriers.

    Row p holds the taps for an output carrier p carriers above grid carrier
    g, applied to grid carriers g + (first_tap + t) * dx, t = 0..7. Each row
    fits a unit response to every pure delay from delay_low to delay_high
    (samples), with a small ridge term that bounds the noise gain.
    """
    delays = np.linspace(delay_low, delay_high, 256)
    taps = np.zeros((dx, FI_TAPS), dtype=complex)
    for phase in range(dx):
        offset = (first_tap + np.arange(FI_TAPS)) * dx - phase
        steering = np.exp(-2j * np.pi * np.outer(delays, offset) / n_fft)
        system = np.vstack([steering, np.sqrt(ridge * len(delays)) * np.eye(FI_TAPS)])
        target = np.concatenate([np.ones(len(delays)), np.zeros(FI_TAPS)])
        taps[phase] = np.linalg.lstsq(system, target, rcond=None)[0]
    return taps


def fi_delay_band(size, guard, dx):
    """Delays the taps pass, samples after the window start: the guard with
    a margin of G/16 + 2 on each side, centred on G/2 and never wider than
    seven eighths of the grid period N/dx."""
    guard_samples = guard_len(size, guard)
    half = min(guard_samples / 2 + guard_samples / 16 + 2, 7 * fft_n(size) / (16 * dx))
    return guard_samples / 2 - half, guard_samples / 2 + half


def fi_taps(dx, size, guard, first_tap=-3):
    """Q1.14 taps (re, im) for echoes anywhere inside the guard."""
    low, high = fi_delay_band(size, guard, dx)
    taps = fi_taps_float(dx, fft_n(size), low, high, first_tap)
    re = np.clip(np.round(taps.real * Q14), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(taps.imag * Q14), -32768, 32767).astype(np.int64)
    return re, im


# -----------------------------------------------------------------------------
# APB table images
# -----------------------------------------------------------------------------


def pack_bits(bits):
    bits = np.asarray(bits, dtype=np.uint64)
    words = np.zeros((len(bits) + 31) // 32, dtype=np.uint64)
    for index, bit in enumerate(bits):
        if bit:
            words[index // 32] |= np.uint64(1) << np.uint64(index % 32)
    return [int(w) for w in words]


def pack_list(positions, capacity):
    words = [(1 << 31) | int(p) for p in positions]
    if len(words) < capacity:
        words.append(0)
    return words


def pack_taps(re, im):
    words = []
    for phase in range(re.shape[0]):
        for tap in range(re.shape[1]):
            words.append(((int(im[phase, tap]) & 0xFFFF) << 16) | (int(re[phase, tap]) & 0xFFFF))
    return words


def p1_images():
    s1_words = []
    for pattern in p1_s1():
        s1_words += pack_bits(pattern)
    s2_words = []
    for pattern in p1_s2():
        s2_words += pack_bits(pattern)
    return {
        TBL_P1_CDS: pack_bits(p1_cds()),
        TBL_P1_MSS: pack_bits(p1_mss()),
        TBL_P1_S1: s1_words,
        TBL_P1_S2: s2_words,
    }


def bank_images(size, guard, dx, dy, ext=False, fi_first_tap=-3):
    return {
        TBL_CAR_REF: pack_bits(car_ref(carriers(size, ext))),
        TBL_SYM_REF: pack_bits(sym_ref()),
        TBL_CP_POS: pack_list(cp_positions(size, ext, dx, dy), 1024),
        TBL_RES_POS: pack_list(res_positions(size, ext), 512),
        TBL_FI_TAPS: pack_taps(*fi_table(dx, size, guard, fi_first_tap)),
    }


def fi_table(dx, size, guard, first_tap=-3):
    """27 tap phases: 0 to dx-1 for data and frame-closing symbols, 24 to 26 for P2."""
    re = np.zeros((FI_PHASES, FI_TAPS), dtype=np.int64)
    im = np.zeros((FI_PHASES, FI_TAPS), dtype=np.int64)
    re[:dx], im[:dx] = fi_taps(dx, size, guard, first_tap)
    re[FI_P2_PHASE:], im[FI_P2_PHASE:] = fi_taps(3, size, guard, first_tap)
    return re, im


def table_address(table, word, base=0):
    return base | (table << 16) | (word << 2)


def table_writes(images, base=0):
    """APB writes as (address, data) pairs."""
    writes = []
    for table in sorted(images):
        for word, data in enumerate(images[table]):
            writes.append((table_address(table, word, base), data))
    return writes
