# ============================================================================
# jfloat.py : solver float conversion for the testbench
# ============================================================================
"""Converts between Python floats and the 31-bit solver float."""
import math

EXP_BITS = 8
MANT_BITS = 22
BIAS = 127


def encode(value):
    """Nearest solver float, ties away from zero, flushed and saturated."""
    if value == 0.0 or not math.isfinite(value):
        return 0
    sign = 1 if value < 0 else 0
    mant, exponent = math.frexp(abs(value))
    scaled = math.floor(mant * 2 ** (MANT_BITS + 1) + 0.5)
    if scaled == 2 ** (MANT_BITS + 1):
        scaled //= 2
        exponent += 1
    biased = exponent - 1 + BIAS
    if biased <= 0:
        return 0
    if biased >= 2 ** EXP_BITS:
        return (sign << 30) | ((2 ** EXP_BITS - 1) << MANT_BITS) | (2 ** MANT_BITS - 1)
    return (sign << 30) | (biased << MANT_BITS) | (scaled - 2 ** MANT_BITS)


def decode(word):
    biased = (word >> MANT_BITS) & (2 ** EXP_BITS - 1)
    if biased == 0:
        return 0.0
    mant = word & (2 ** MANT_BITS - 1)
    value = (1.0 + mant / 2.0 ** MANT_BITS) * 2.0 ** (biased - BIAS)
    return -value if (word >> 30) & 1 else value
