import math
from fractions import Fraction

import numpy as np

LN2_Q16 = 45426
VALUE_MAX = (1 << 22) - 1
FILTERED_MIN = -(1 << 31)
FILTERED_MAX = (1 << 31) - 1


def round_half_away(value):
    value = Fraction(value)
    magnitude = abs(value)
    whole = magnitude.numerator // magnitude.denominator
    if magnitude - whole >= Fraction(1, 2):
        whole += 1
    return whole if value >= 0 else -whole


def log_table():
    table = []
    for k in range(257):
        exact = 65536 * math.log2(1 + k / 256)
        table.append(int(math.floor(exact + 0.5)))
    return np.array(table, dtype=np.int64)


LOG_TABLE = log_table()


def log2_fixed(x):
    # UQ4.16 log2 for x from 1 to 65535, vectorized
    x = np.asarray(x, dtype=np.int64)
    if np.any(x < 1) or np.any(x > 65535):
        raise ValueError("log2_fixed argument out of range")
    e = np.zeros_like(x)
    for bit in range(16):
        e = np.where(x >> bit != 0, bit, e)
    f = (x << (15 - e)) & 0x7FFF
    k = f >> 7
    r = f & 0x7F
    low = LOG_TABLE[k]
    high = LOG_TABLE[k + 1]
    return e * 65536 + low + (((high - low) * r) >> 7)


def isqrt(value):
    return math.isqrt(int(value))


def saturate_filtered(y):
    return np.clip(y, FILTERED_MIN, FILTERED_MAX)
