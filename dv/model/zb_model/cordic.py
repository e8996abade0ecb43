# =============================================================================
# cordic.py : bit-true rotation and vectoring CORDIC
# =============================================================================
"""zb_cordic_rot and zb_cordic_vec arithmetic.

Rotation follows the Input Conditioning datapath document, section 4.2, and
vectoring follows the Window Control datapath document, section 4.4.
Angles are unsigned, 2^16 per turn.
"""

import numpy as np

ATAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0]
GAIN_INV = 19898


def rotate(x, y, angle, width=16, iterations=14, guard=4):
    """Rotate (x, y) by +angle; gain removed, rounded, saturated to width."""
    x = np.asarray(x, dtype=np.int64) << guard
    y = np.asarray(y, dtype=np.int64) << guard
    angle = np.asarray(angle, dtype=np.int64) & 0xFFFF
    x, y, angle = np.broadcast_arrays(x, y, angle)
    x = x.copy()
    y = y.copy()
    angle = angle.copy()

    # fold into the right half plane
    fold = ((angle >> 15) & 1) != ((angle >> 14) & 1)
    x = np.where(fold, -x, x)
    y = np.where(fold, -y, y)
    angle = np.where(fold, (angle + 0x8000) & 0xFFFF, angle)

    for i in range(iterations):
        positive = (angle & 0x8000) == 0
        x_shift = x >> i
        y_shift = y >> i
        x, y = (np.where(positive, x - y_shift, x + y_shift),
                np.where(positive, y + x_shift, y - x_shift))
        angle = np.where(positive, angle - ATAN[i], angle + ATAN[i]) & 0xFFFF

    limit = 1 << (width - 1)
    x = np.clip((x * GAIN_INV + (1 << (14 + guard))) >> (15 + guard), -limit, limit - 1)
    y = np.clip((y * GAIN_INV + (1 << (14 + guard))) >> (15 + guard), -limit, limit - 1)
    return x, y


def vector(x_in, y_in, width, iterations):
    """Magnitude (with CORDIC gain) and phase of one vector."""
    x = int(x_in)
    y = int(y_in)
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i in range(iterations):
        if y > 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        z &= 0xFFFF
    return x & ((1 << (width + 1)) - 1), z


def vector_array(x_in, y_in, width, iterations):
    """vector() over arrays."""
    x = np.asarray(x_in, dtype=np.int64).copy()
    y = np.asarray(y_in, dtype=np.int64).copy()
    negative = x < 0
    x = np.where(negative, -x, x)
    y = np.where(negative, -y, y)
    z = np.where(negative, 32768, 0).astype(np.int64)
    for i in range(iterations):
        up = y > 0
        x_shift = x >> i
        y_shift = y >> i
        x, y = np.where(up, x + y_shift, x - y_shift), np.where(up, y - x_shift, y + x_shift)
        z = np.where(up, z + ATAN[i], z - ATAN[i]) & 0xFFFF
    return x & ((1 << (width + 1)) - 1), z
