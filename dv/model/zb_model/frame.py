# =============================================================================
# frame.py : frame controller results
# =============================================================================
"""Frame controller quantities that the model predicts.

The per-symbol MER follows the Interface Specification, section 6.5
(Counters and Results). The symbol plan follows the architecture: after
acquisition the timer starts at first_sym of the guard search, and every
later frame is sequenced whole, with a P1 slot between frames.
"""

import numpy as np

LOG_TABLE = [int(np.floor(4096 * np.log2(1 + i / 128) + 0.5)) for i in range(128)]


def log_fixed(value):
    position = int(value).bit_length() - 1
    fraction = ((int(value) << (31 - position)) >> 24) & 0x7F
    return 4096 * position + LOG_TABLE[fraction]


def mer_word(sig, err):
    """MER in unsigned Q8.8 dB from the signal and error sums."""
    if sig == 0:
        return 0
    if err == 0:
        return 0xFFFF
    diff = log_fixed(sig) - log_fixed(err)
    if diff <= 0:
        return 0
    return min((197283 * diff + (1 << 19)) >> 20, 0xFFFF)


def mer_register(sig, err, sym_idx, frame_idx):
    return mer_word(sig, err) | ((sym_idx & 0xFFF) << 16) | ((frame_idx & 0xF) << 28)


def symbol_plan(frames, first_symbol=2):
    """(slot, frame, sym_idx) per timer slot from the acquisition frame on."""
    slots = []
    for index, cfg in enumerate(frames):
        plan = cfg.symbol_plan()
        if index == 0:
            plan = plan[first_symbol:]
        else:
            slots.append(("P1", index, None))
        slots += [(slot, index, l) for slot, l in plan]
    return slots
