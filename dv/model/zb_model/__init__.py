# =============================================================================
# __init__.py : Zabrze-OFDM reference model package
# =============================================================================

FFT_LOG2 = {"1K": 10, "2K": 11, "4K": 12, "8K": 13, "16K": 14, "32K": 15}
FFT_CODE = {"1K": 0, "2K": 1, "4K": 2, "8K": 3, "16K": 4, "32K": 5}
GUARD_CODE = {"1/128": 0, "1/32": 1, "1/16": 2, "19/256": 3, "1/8": 4, "19/128": 5, "1/4": 6}
DX_CODE = {3: 0, 6: 1, 12: 2, 24: 3}
DY_CODE = {2: 0, 4: 1, 16: 2}
CONST_CODE = {"BPSK": 0, "QPSK": 1, "16QAM": 2, "64QAM": 3, "256QAM": 4, "CELL": 5}
SLOT_CODE = {"P1": 0, "P2": 1, "DATA": 2, "FC": 3, "FEF": 4}
N_P2 = {"1K": 16, "2K": 8, "4K": 4, "8K": 2, "16K": 1, "32K": 1}

_CARRIERS = {
    ("1K", False): 853, ("2K", False): 1705, ("4K", False): 3409,
    ("8K", False): 6817, ("16K", False): 13633, ("32K", False): 27265,
    ("8K", True): 6913, ("16K", True): 13921, ("32K", True): 27841,
}


def fft_n(size):
    return 1 << FFT_LOG2[size]


def carriers(size, ext=False):
    return _CARRIERS[(size, bool(ext) and size in ("8K", "16K", "32K"))]


def guard_len(size, guard):
    n = fft_n(size)
    num, den = (int(v) for v in guard.split("/"))
    return n * num // den


def carrier_bin(k, size, ext=False):
    """FFT bin of active carrier k (bin 0 is DC)."""
    return (k - (carriers(size, ext) - 1) // 2) % fft_n(size)
