# ============================================================================
# fft.py : radix-2^2 single-delay-feedback FFT core
# ============================================================================
"""Bit-exact model of kr_fft_sdf.

Stages run from p = n-1 at the input to p = 0 at the output. Odd p are
BF-I stages, even p are BF-II stages with the trivial -j factor, and a
twiddle multiplier follows every BF-II stage with p >= 2. For odd n the
first stage (p = n-1) is a plain radix-2 stage. Output is in bit-reversed
bin order. All channels and blocks are computed at once along the last
axis.
"""
import numpy as np

from .fixed import round_conv, saturate

FFT_W = 24
TW_FRAC = 17
TW_MAX = (1 << TW_FRAC) - 1
TABLE_N = 2048
RFFT_UNSCALED = 3
DFFT_UNSCALED = 1


def bit_reverse(index, bits):
    """Bit-reversed value of `index` over `bits` bits, element-wise."""
    index = np.asarray(index, dtype=np.int64)
    out = np.zeros_like(index)
    for b in range(bits):
        out |= ((index >> b) & 1) << (bits - 1 - b)
    return out


def twiddle_table():
    """(W_re, W_im) for t = 0 to 2047 on a circle of 2048 points."""
    t = np.arange(TABLE_N)
    angle = 2.0 * np.pi * t / TABLE_N
    w_re = np.clip(np.round((1 << TW_FRAC) * np.cos(angle)), -TW_MAX, TW_MAX)
    w_im = np.clip(np.round(-(1 << TW_FRAC) * np.sin(angle)), -TW_MAX, TW_MAX)
    return w_re.astype(np.int64), w_im.astype(np.int64)


W_RE, W_IM = twiddle_table()


def _round_stage(v, scaled):
    return saturate(round_conv(v, 1) if scaled else v, FFT_W)


def twiddle_index(p, log2_n):
    """Table index t of every block position after the BF-II stage p."""
    n = 1 << log2_n
    i = np.arange(n)
    q = i % (1 << p)
    if p + 1 <= log2_n - 1:
        rev = np.array([0, 2, 1, 3])
        e = q * rev[(i >> p) % 4]
    else:
        e = 2 * q * ((i >> p) % 2)
    return e * (1 << (9 - p)) if p <= 9 else e // 2


def sdf_fft(re, im, log2_n, unscaled):
    """Transform the last axis of integer arrays `re`, `im` (natural order,
    24-bit values) with `unscaled` leading stages without the 1/2 scale.

    Returns (re, im) in bit-reversed bin order: position i holds bin
    bit_reverse(i, log2_n).
    """
    n = 1 << log2_n
    shape = np.shape(re)
    x_re = np.asarray(re, dtype=np.int64).reshape(-1, n).copy()
    x_im = np.asarray(im, dtype=np.int64).reshape(-1, n).copy()
    rows = x_re.shape[0]
    for p in range(log2_n - 1, -1, -1):
        stage = log2_n - p
        scaled = stage > unscaled
        span = 1 << p
        a_re = x_re.reshape(rows, n // (2 * span), 2, span)
        a_im = x_im.reshape(rows, n // (2 * span), 2, span)
        top_re, top_im = a_re[:, :, 0, :], a_im[:, :, 0, :]
        bot_re, bot_im = a_re[:, :, 1, :].copy(), a_im[:, :, 1, :].copy()

        # Trivial -j on the last quarter of every block of 4L
        if p % 2 == 0 and p + 1 <= log2_n - 1:
            odd = np.arange(n // (2 * span)) % 2 == 1
            rot_re = bot_im[:, odd, :].copy()
            rot_im = -bot_re[:, odd, :]
            bot_re[:, odd, :] = rot_re
            bot_im[:, odd, :] = rot_im

        s_re = _round_stage(top_re + bot_re, scaled)
        s_im = _round_stage(top_im + bot_im, scaled)
        d_re = _round_stage(top_re - bot_re, scaled)
        d_im = _round_stage(top_im - bot_im, scaled)
        x_re = np.stack([s_re, d_re], axis=2).reshape(rows, n)
        x_im = np.stack([s_im, d_im], axis=2).reshape(rows, n)

        # Twiddle after a BF-II stage
        if p % 2 == 0 and p >= 2:
            t = twiddle_index(p, log2_n)
            c = W_RE[t]
            d = W_IM[t]
            p_re = x_re * c - x_im * d
            p_im = x_re * d + x_im * c
            x_re = saturate(round_conv(p_re, TW_FRAC), FFT_W)
            x_im = saturate(round_conv(p_im, TW_FRAC), FFT_W)
    return x_re.reshape(shape), x_im.reshape(shape)


def natural_order(re, im, log2_n):
    """Reorder bit-reversed output to natural bin order (last axis)."""
    index = bit_reverse(np.arange(1 << log2_n), log2_n)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[..., index] = re
    out_im[..., index] = im
    return out_re, out_im


def fft_natural(re, im, log2_n, unscaled):
    """sdf_fft followed by natural_order."""
    o_re, o_im = sdf_fft(re, im, log2_n, unscaled)
    return natural_order(o_re, o_im, log2_n)


def core_stream(re, im, log2_n, log2_ch, unscaled):
    """Output stream of the core for blocks of interleaved channels.

    re, im : ``[block, N, C]`` input samples of each block, natural order,
             channel fastest within a sample
    Returns (re, im, bin, ch), each ``[block, N * C]``, in output order:
    position i of the block with the channel fastest.
    """
    n = 1 << log2_n
    c = 1 << log2_ch
    blocks = np.shape(re)[0]
    b_re = np.asarray(re).transpose(0, 2, 1)
    b_im = np.asarray(im).transpose(0, 2, 1)
    o_re, o_im = sdf_fft(b_re, b_im, log2_n, unscaled)
    out_re = o_re.transpose(0, 2, 1).reshape(blocks, n * c)
    out_im = o_im.transpose(0, 2, 1).reshape(blocks, n * c)
    pos = np.arange(n * c)
    bins = np.broadcast_to(bit_reverse(pos // c, log2_n), (blocks, n * c))
    chans = np.broadcast_to(pos % c, (blocks, n * c))
    return out_re, out_im, bins, chans
