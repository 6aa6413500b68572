# =============================================================================
# arith.py : level converter, reciprocals and integer helpers
# =============================================================================
import math

import numpy as np

POW_MAX = (1 << 36) - 1
LEVEL_MAX = 0xFFFF
RECIP_FRAC = 20
GAIN_FRAC = 12

# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
LOG_TABLE = [int(math.floor(16384 * math.log2(1 + i / 64) + 0.5)) for i in range(65)]
RECIP = [0] + [((1 << 21) // j + 1) // 2 for j in range(1, 49)]

_LOG_TABLE_NP = np.array(LOG_TABLE, dtype=np.int64)


def sat(value):
    return min(value, LEVEL_MAX)


def mean(total, count):
    return (total * RECIP[count] + (1 << 19)) >> 20


def isqrt(value):
    return math.isqrt(value)


# -----------------------------------------------------------------------------
# Level converter
# -----------------------------------------------------------------------------
def level(power):
    if power <= 0:
        return 0
    exponent = power.bit_length() - 1
    fraction = (power << (35 - exponent)) & ((1 << 35) - 1)
    segment = fraction >> 29
    interp = (fraction >> 19) & 1023
    base = LOG_TABLE[segment]
    rise = LOG_TABLE[segment + 1] - base
    chord = base + ((rise * interp + 512) >> 10)
    return 1024 * exponent + ((chord + 8) >> 4)


def levels(powers):
    power = np.asarray(powers, dtype=np.int64)
    out = np.zeros(power.shape, dtype=np.int64)
    mask = power > 0
    if not mask.any():
        return out
    value = power[mask]
    exponent = np.floor(np.log2(value.astype(np.float64))).astype(np.int64)
    # float log2 can land one off near powers of two
    exponent -= (np.left_shift(np.int64(1), exponent) > value).astype(np.int64)
    exponent += (np.left_shift(np.int64(1), exponent + 1) <= value).astype(np.int64)
    fraction = np.left_shift(value, 35 - exponent) & ((1 << 35) - 1)
    segment = fraction >> 29
    interp = (fraction >> 19) & 1023
    base = _LOG_TABLE_NP[segment]
    rise = _LOG_TABLE_NP[segment + 1] - base
    chord = base + ((rise * interp + 512) >> 10)
    out[mask] = 1024 * exponent + ((chord + 8) >> 4)
    return out
