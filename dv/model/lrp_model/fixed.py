import math
from fractions import Fraction

import numpy as np

LN2_Q16 = 45426
VALUE_MAX = (1 << 26) - 1  # UQ18.8
AMBIENT_MAX = (1 << 34) - 1  # UQ18.16
FILTERED_MIN = -(1 << 39)  # SQ31.8
FILTERED_MAX = (1 << 39) - 1
LOG_ONE = 1 << 20  # UQ5.20
LOG_INPUT_BITS = 24
LOG_STEPS = 512


def round_half_away(value):
    value = Fraction(value)
    magnitude = abs(value)
    whole = magnitude.numerator // magnitude.denominator
    if magnitude - whole >= Fraction(1, 2):
        whole += 1
    return whole if value >= 0 else -whole


def log_table():
    table = []
    for k in range(LOG_STEPS + 1):
        exact = LOG_ONE * math.log2(1 + k / LOG_STEPS)
        table.append(int(math.floor(exact + 0.5)))
    return np.array(table, dtype=np.int64)


LOG_TABLE = log_table()


def log2_fixed(x):
    # vectorized, x from 1 to 2^24 - 1
    x = np.asarray(x, dtype=np.int64)
    if np.any(x < 1) or np.any(x >= 1 << LOG_INPUT_BITS):
        raise ValueError("log2_fixed argument out of range")
    e = np.zeros_like(x)
    for bit in range(LOG_INPUT_BITS):
        e = np.where(x >> bit != 0, bit, e)
    f = np.where(e <= 15, x << np.maximum(15 - e, 0), x >> np.maximum(e - 15, 0)) & 0x7FFF
    k = f >> 6
    r = f & 0x3F
    low = LOG_TABLE[k]
    high = LOG_TABLE[k + 1]
    return e * LOG_ONE + low + (((high - low) * r) >> 6)


def isqrt(value):
    return math.isqrt(int(value))


def saturate_filtered(y):
    return np.clip(y, FILTERED_MIN, FILTERED_MAX)


def saturate_background(value):
    return max(min(value, FILTERED_MAX), FILTERED_MIN)
