# ============================================================================
# fixed.py : rounding, saturation and block exponents
# ============================================================================
"""Integer helpers shared by every unit model.

All functions take Python ints or NumPy integer arrays and return int64
arrays (or ints for scalar input). Values must fit in 62 bits.
"""
import numpy as np


def _as_int(value):
    return np.asarray(value, dtype=np.int64)


def round_conv(value, shift):
    """Right shift by `shift` bits, rounding half to even.

    round(v, s) = floor((v + 2^(s-1) - 1 + bit_s(v)) / 2^s), and v for s = 0.
    `shift` may be a scalar or an array broadcast against `value`.
    """
    v = _as_int(value)
    if np.ndim(shift) == 0:
        s = int(shift)
        if s == 0:
            return v.copy() if v.ndim else int(v)
        out = v >> s
        out &= 1
        out += v
        out += (1 << (s - 1)) - 1
        out >>= s
        return out if out.ndim else int(out)
    s = _as_int(shift)
    zero = s == 0
    s_safe = np.maximum(s, 1) if zero.any() else s
    out = v >> s_safe
    out &= 1
    out += v
    out += (np.int64(1) << (s_safe - 1)) - 1
    out >>= s_safe
    if zero.any():
        out = np.where(zero, v, out)
    return out if out.ndim else int(out)


def saturate(value, width):
    """Clamp a signed value to `width` bits two's complement."""
    v = _as_int(value)
    top = (1 << (width - 1)) - 1
    out = np.clip(v, -top - 1, top)
    return out if out.ndim else int(out)


def saturate_unsigned(value, width):
    """Clamp a value to [0, 2^width - 1]."""
    v = _as_int(value)
    out = np.clip(v, 0, (1 << width) - 1)
    return out if out.ndim else int(out)


def round_sat(value, shift, width):
    """Convergent rounding by `shift` followed by signed saturation."""
    return saturate(round_conv(value, shift), width)


def bit_length(magnitude):
    """Bit length of non-negative integers, element-wise."""
    m = _as_int(magnitude)
    if m.size and int(m.max()) >= (1 << 52):
        out = np.zeros(m.shape, dtype=np.int64)
        rest = m.copy()
        while np.any(rest):
            out += rest != 0
            rest = rest >> 1
        return out
    # Exact for magnitudes below 2^52
    return np.frexp(m.astype(np.float64))[1].astype(np.int64)


def bits_needed(value):
    """Smallest b with -2^(b-1) <= v < 2^(b-1), element-wise (at least 1)."""
    v = _as_int(value)
    out = bit_length(np.where(v < 0, ~v, v)) + 1
    return out if out.ndim else int(out)


def block_exponent(values, width=16):
    """Exponent e = max(0, b - width) of a block, b taken over all values."""
    b = int(np.max(bits_needed(values)))
    return max(0, b - width)


def block_pack(values, width=16, axis=None):
    """Pack a block to `width` bits with one exponent.

    Returns (mantissas, exponent). With `axis` given, one exponent is found
    per slice along the remaining axes and exponents are returned as an
    array of the reduced shape.
    """
    v = _as_int(values)
    if axis is None:
        e = block_exponent(v, width)
        return round_sat(v, e, width), e
    b = np.max(bits_needed(v), axis=axis, keepdims=True)
    e = np.maximum(0, b - width)
    return round_sat(v, e, width), np.squeeze(e, axis=axis)


# Mantissa width M of each CUBE_MANT code; code 3 fails the descriptor checks
CUBE_MANT_BITS = {0: 16, 1: 12, 2: 8}


def mant_bits(code):
    """Mantissa width M of a CUBE_MANT code."""
    return CUBE_MANT_BITS[int(code)]


def expand(mantissa, exponent, width):
    """16-bit mantissa and exponent of the value m x 2^e stored at M = width.

    e16 = max(0, e - (16 - M)) and v16 = m x 2^(e - e16), which fits 16 bits.
    Returns (v16, e16), arrays broadcast from the inputs.
    """
    m = _as_int(mantissa)
    e = _as_int(exponent)
    shift = np.minimum(e, 16 - width)
    v16 = m << shift
    e16 = e - shift
    if v16.ndim == 0:
        return int(v16), int(e16)
    return v16, e16


def to_unsigned(value, width):
    """Two's complement bit pattern of a signed value."""
    v = _as_int(value)
    out = v & ((1 << width) - 1)
    return out if out.ndim else int(out)


def to_signed(value, width):
    """Signed value of a `width`-bit pattern."""
    v = _as_int(value) & ((1 << width) - 1)
    out = np.where(v >= (1 << (width - 1)), v - (1 << width), v)
    return out if out.ndim else int(out)
