# =============================================================================
# fixedpoint.py : bit-exact CORDIC and saturation
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0)
CORDIC_GAIN = 26981
CORDIC_INVG = 39797
HALF_TURN = 32768
ANGLE_MASK = 0xFFFF


def saturate(value, bits=16):
    top = (1 << (bits - 1)) - 1
    return np.clip(value, -top - 1, top)


def signed16(value):
    value = np.asarray(value, dtype=np.int64) & ANGLE_MASK
    return value - ((value >> 15) << 16)


def as_int(value):
    return np.asarray(value, dtype=np.int64)


# -----------------------------------------------------------------------------
# Vectoring CORDIC
# -----------------------------------------------------------------------------
def cordic_vector(i, q):
    # Values stay below 2^20, so int32 is exact and halves the memory traffic.
    x = 4 * np.asarray(i, dtype=np.int32)
    y = 4 * np.asarray(q, dtype=np.int32)
    flip = x < 0
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    z = np.where(flip, HALF_TURN, 0).astype(np.int32)
    for step, angle in enumerate(ANGLES):
        sign = (y >> 31) | 1
        x_shift = x >> step
        y_shift = y >> step
        x += sign * y_shift
        y -= sign * x_shift
        z += sign * angle
    return x, z & ANGLE_MASK


def cordic_vector_update(i, q, old_i, old_q, old_magnitude, old_phase):
    """Vectoring CORDIC that recomputes only the samples that changed."""
    if old_magnitude is None or len(old_i) != len(i):
        return cordic_vector(i, q)
    changed = np.flatnonzero((i != old_i) | (q != old_q))
    magnitude = old_magnitude.copy()
    phase = old_phase.copy()
    if changed.size:
        magnitude[changed], phase[changed] = cordic_vector(i[changed], q[changed])
    return magnitude, phase


# -----------------------------------------------------------------------------
# Rotation CORDIC
# -----------------------------------------------------------------------------
def cordic_rotate(x0, angle):
    x0 = as_int(x0)
    angle = as_int(angle) & ANGLE_MASK
    flip = ((angle >> 15) & 1) != ((angle >> 14) & 1)
    x = np.where(flip, -x0, x0)
    y = np.zeros_like(x)
    z = signed16(np.where(flip, angle - HALF_TURN, angle))
    for step, table in enumerate(ANGLES):
        pos = z >= 0
        x_shift = x >> step
        y_shift = y >> step
        x, y = np.where(pos, x - y_shift, x + y_shift), np.where(pos, y + x_shift, y - x_shift)
        z = signed16(np.where(pos, z - table, z + table))
    return x, y


# -----------------------------------------------------------------------------
# Threshold scaling
# -----------------------------------------------------------------------------
def compare_level(level):
    return (as_int(level) * CORDIC_GAIN) >> 12


def rotate_level(level):
    return (as_int(level) * CORDIC_INVG) >> 14


def polar_point(level, phase):
    cx, cy = cordic_rotate(rotate_level(level), phase)
    return (cx + 2) >> 2, (cy + 2) >> 2
