# =============================================================================
# recip.py : bit-true shared reciprocal
# =============================================================================
"""zb_recip arithmetic, Equalizer and Demapper datapath document, 4.2."""

RECIP_SEED = [(2 ** 22 // (513 + 2 * i) + 1) >> 1 for i in range(256)]
RECIP_MAX = (1 << 18) - 1


def recip(value):
    """Mantissa and exponent with 1/v = rm 2^-18 2^-re; zero counts as one."""
    value = max(int(value), 1)
    exponent = value.bit_length() - 1
    normal = value << (31 - exponent)
    seed = RECIP_SEED[(normal >> 23) & 0xFF]
    quotient = seed * ((1 << 32) - (normal >> 12) * seed)
    return min((quotient + (1 << 24)) >> 25, RECIP_MAX), exponent
