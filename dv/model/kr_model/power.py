# ============================================================================
# power.py : 32-bit unsigned floating-point power words
# ============================================================================
"""Power words: 6-bit exponent in bits 31:26, 26-bit mantissa in bits 25:0,
value mantissa x 2^exponent. 0xFFFFFFFF is the saturated word."""
import numpy as np

from .fixed import bit_length

MANT_W = 26
EXP_MAX = 63
SATURATED = 0xFFFFFFFF


def _msb(value):
    """Index of the most significant set bit, -1 for zero, element-wise."""
    return bit_length(value) - 1


def word_from_scaled(square_sum, shift):
    """Power word of P = square_sum x 2^shift by truncation.

    square_sum is a non-negative integer array below 2^62 and shift a
    non-negative integer array, so P itself is never formed."""
    s = np.asarray(square_sum, dtype=np.int64)
    sh = np.broadcast_to(np.asarray(shift, dtype=np.int64), s.shape)
    k = _msb(s) + sh
    exponent = np.maximum(0, k - (MANT_W - 1))
    right = np.clip(exponent - sh, 0, 63)
    left = np.clip(sh - exponent, 0, 63)
    mantissa = np.where(exponent >= sh, s >> right, s << left)
    word = (exponent << MANT_W) | mantissa
    word = np.where(s == 0, 0, word)
    return np.where(exponent > EXP_MAX, SATURATED, word).astype(np.int64)


def word_from_int(value):
    """Power word of a non-negative integer below 2^62."""
    return word_from_scaled(value, 0)


def add(a, b):
    """A (+) B, element-wise."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    ea, ma = a >> MANT_W, a & ((1 << MANT_W) - 1)
    eb, mb = b >> MANT_W, b & ((1 << MANT_W) - 1)
    a_large = ea >= eb
    el = np.where(a_large, ea, eb)
    ml = np.where(a_large, ma, mb)
    es = np.where(a_large, eb, ea)
    ms = np.where(a_large, mb, ma)
    s = ml + (ms >> np.minimum(el - es, 63))
    carry = s >= (1 << MANT_W)
    exponent = np.where(carry, el + 1, el)
    mantissa = np.where(carry, s >> 1, s)
    word = (exponent << MANT_W) | mantissa
    saturated = (exponent > EXP_MAX) | (a == SATURATED) | (b == SATURATED)
    return np.where(saturated, SATURATED, word)


def value(word):
    """Real value of power words (float)."""
    w = np.asarray(word, dtype=np.int64)
    return (w & ((1 << MANT_W) - 1)).astype(float) * np.exp2((w >> MANT_W).astype(float))
