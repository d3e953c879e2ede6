# ============================================================================
# dfft.py : Doppler pass, Doppler exponents and power
# ============================================================================
"""Bit-exact model of kr_dfft.

Input is the range cube ``cube[t, c, r, x]`` (complex, M-bit I and Q
mantissas, chirp c) with its range exponents ``rexp[t, c, p, x]``. Output
is the Doppler cube ``cube[t, n, r, x]`` in place, the Doppler exponents
``dexp[r, h, t, x]`` and the power words ``power[r, n]``.

M is the frame's CUBE_MANT width. Each stored range pair is expanded to a
16-bit mantissa and exponent of the same value before alignment, and each
Doppler group is packed to M bits against the same transform output as at
M = 16. Power comes from the transform output and does not depend on M.
"""
import dataclasses

import numpy as np

from . import power as pw
from .fft import DFFT_UNSCALED, FFT_W, fft_natural
from .fixed import block_pack, expand, round_conv, saturate
from .layout import frame_mant

ALIGN_FRAC = 6
WIN_FRAC = 17
DEXP_MAX = 31


@dataclasses.dataclass
class DopplerResult:
    """Outputs of the Doppler pass and its intermediate values."""
    cube: np.ndarray      # [t, n, r, x] complex, M-bit mantissas
    dexp: np.ndarray      # [r, h, t, x]
    power: np.ndarray     # [r, n] power words
    y: np.ndarray         # [t, n, r, x] complex, 24-bit transform output
    range_max: np.ndarray  # [t, r, x] E of each job, range bin and RX


def expand_range(cube, rexp, mant):
    """16-bit I and Q ``[t, c, r, x]`` and exponents ``[t, c, p, x]`` of a
    range cube stored at M = mant (the identity at M = 16)."""
    m_re = np.asarray(np.real(cube)).astype(np.int64)
    m_im = np.asarray(np.imag(cube)).astype(np.int64)
    e = np.asarray(rexp, dtype=np.int64) & 0x1F
    if mant == 16:
        return m_re, m_im, e
    e_bin = np.repeat(e, 2, axis=2)
    v_re, _ = expand(m_re, e_bin, mant)
    v_im, _ = expand(m_im, e_bin, mant)
    _, e16 = expand(0, e, mant)
    return v_re, v_im, e16


def align(cube, rexp):
    """Aligned 22-bit values a[t, c, r, x] and E[t, r, x] (section 5.1)."""
    e = np.repeat(np.asarray(rexp, dtype=np.int64) & 0x1F, 2, axis=2)  # [t, c, r, x]
    big_e = e.max(axis=1)
    d = big_e[:, None, :, :] - e
    out = []
    for part in (np.real(cube), np.imag(cube)):
        m = np.asarray(part).astype(np.int64)
        up = m << np.clip(ALIGN_FRAC - d, 0, ALIGN_FRAC)
        down = round_conv(m, np.maximum(d - ALIGN_FRAC, 0))
        out.append(np.where(d <= ALIGN_FRAC, up, down))
    return out[0], out[1], big_e


def doppler(cube, rexp, dwin, desc):
    """Doppler pass of a frame.

    cube : ``cube[t, c, r, x]`` range cube mantissas (complex)
    rexp : ``rexp[t, c, p, x]`` range exponents
    dwin : DWIN words of the frame's bank (at least Nd)
    desc : descriptor dict
    """
    num_tx, nd, nr, _ = np.shape(cube)
    log2_nd = desc["log2_nd"]
    mant = frame_mant(desc)
    v_re, v_im, e16 = expand_range(cube, rexp, mant)
    a_re, a_im, big_e = align(v_re + 1j * v_im, e16)
    w = (np.asarray(dwin[:nd], dtype=np.int64) & 0x3FFFF)[None, :, None, None]
    v_re = saturate(round_conv(a_re * w, WIN_FRAC), FFT_W)
    v_im = saturate(round_conv(a_im * w, WIN_FRAC), FFT_W)

    # Transform along the chirp axis
    y_re, y_im = fft_natural(np.moveaxis(v_re, 1, -1), np.moveaxis(v_im, 1, -1),
                             log2_nd, DFFT_UNSCALED)
    y_re = np.moveaxis(y_re, -1, 1)
    y_im = np.moveaxis(y_im, -1, 1)

    # Doppler exponents per group of 8 bins, I and Q together
    groups = nd // 8
    block = np.stack([y_re, y_im], axis=-1).reshape(num_tx, groups, 8, nr, 16, 2)
    block = block.transpose(0, 1, 3, 4, 2, 5).reshape(num_tx, groups, nr, 16, 16)
    packed, e_d = block_pack(block, mant, axis=-1)  # e_d [t, h, r, x]
    packed = packed.reshape(num_tx, groups, nr, 16, 8, 2).transpose(0, 1, 4, 2, 3, 5)
    packed = packed.reshape(num_tx, nd, nr, 16, 2)
    out_cube = packed[..., 0] + 1j * packed[..., 1]
    dexp = np.minimum(DEXP_MAX, big_e[:, None, :, :] + e_d)  # [t, h, r, x]
    dexp = dexp.transpose(2, 1, 0, 3)

    # Channel power and accumulation, TX slot then RX
    square = y_re * y_re + y_im * y_im  # [t, n, r, x]
    words = pw.word_from_scaled(square, 2 * big_e[:, None, :, :])
    acc = np.zeros((nd, nr), dtype=np.int64)
    for t in range(num_tx):
        for x in range(16):
            acc = pw.add(acc, words[t, :, :, x])
    return DopplerResult(cube=out_cube, dexp=dexp, power=acc.T.copy(),
                         y=y_re + 1j * y_im, range_max=big_e)


def power_stream(power, ctx=0):
    """kr_cfar input items (power, rbin, dbin, eor, eof) in stream order."""
    nr, nd = power.shape
    items = []
    for r in range(nr):
        for n in range(nd):
            items.append(dict(power=int(power[r, n]), rbin=r, dbin=n,
                              eor=int(n == nd - 1),
                              eof=int(r == nr - 1 and n == nd - 1), ctx=ctx))
    return items
