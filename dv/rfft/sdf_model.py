# ============================================================================
# sdf_model.py : bit-exact NumPy model of the SDF FFT core
# ============================================================================
import numpy as np

FFT_W = 24
TW_W = 18
TW_FRAC = 17
TW_LOG2 = 11


def round_conv(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    bias = (1 << (shift - 1)) - 1 + ((value >> shift) & 1)
    return (value + bias) >> shift


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def bit_reverse(index, bits):
    index = np.asarray(index, dtype=np.int64)
    out = np.zeros_like(index)
    for b in range(bits):
        out |= ((index >> b) & 1) << (bits - 1 - b)
    return out


def twiddle_table():
    top = (1 << TW_FRAC) - 1
    size = 1 << TW_LOG2
    index = np.arange(size)
    re = [round((1 << TW_FRAC) * np.cos(2 * np.pi * t / size)) for t in index]
    im = [round(-(1 << TW_FRAC) * np.sin(2 * np.pi * t / size)) for t in index]
    return (np.clip(np.array(re, dtype=np.int64), -top, top),
            np.clip(np.array(im, dtype=np.int64), -top, top))


TW_RE, TW_IM = twiddle_table()


def sdf_fft(re, im, log2_n, unscaled):
    """Transform the last axis (N samples, natural order) of integer arrays.

    Returns (re, im) in position order: position i holds bin bitrev(i)."""
    n = 1 << log2_n
    re = np.array(re, dtype=np.int64).reshape(-1, n)
    im = np.array(im, dtype=np.int64).reshape(-1, n)
    pos = np.arange(n)
    for p in range(log2_n - 1, -1, -1):
        span = 1 << p
        stage = log2_n - p
        shift = 0 if stage <= unscaled else 1
        top = (pos // span) % 2 == 0
        upper = pos[top]
        lower = upper + span
        a_re, a_im = re[:, upper], im[:, upper]
        b_re, b_im = re[:, lower], im[:, lower]
        if p % 2 == 0 and p + 1 <= log2_n - 1:
            rot = (lower % (4 * span)) >= 3 * span
            b_re, b_im = (np.where(rot, b_im, b_re), np.where(rot, -b_re, b_im))
        re[:, upper] = saturate(round_conv(a_re + b_re, shift), FFT_W)
        im[:, upper] = saturate(round_conv(a_im + b_im, shift), FFT_W)
        re[:, lower] = saturate(round_conv(a_re - b_re, shift), FFT_W)
        im[:, lower] = saturate(round_conv(a_im - b_im, shift), FFT_W)
        if p % 2 == 0 and p >= 2:
            q = pos % span
            if p + 1 <= log2_n - 1:
                quarter = (pos // span) % 4
                e = q * np.array([0, 2, 1, 3])[quarter]
            else:
                e = 2 * q * ((pos // span) % 2)
            t = e << (9 - p) if p <= 9 else e >> 1
            c, d = TW_RE[t], TW_IM[t]
            new_re = round_conv(re * c - im * d, TW_FRAC)
            new_im = round_conv(re * d + im * c, TW_FRAC)
            re = saturate(new_re, FFT_W)
            im = saturate(new_im, FFT_W)
    return re, im


def scale_of(log2_n, unscaled):
    """Gain of the core relative to an unscaled DFT."""
    return 2.0 ** -max(0, log2_n - unscaled)
