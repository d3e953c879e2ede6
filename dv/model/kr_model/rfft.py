# ============================================================================
# rfft.py : range FFT and block-exponent packing
# ============================================================================
"""Bit-exact model of kr_rfft.

Input is the lane output ``lane[k, x, s]`` of kr_ingress (20-bit I and Q)
for the frame's chirps k. Output is the range cube mantissas
``cube[t, n, r, x]`` and exponents ``rexp[t, n, p, x]``, p the range-bin
pair r // 2. Each pair is packed to M-bit mantissas (M = 16, 12 or 8, the
frame's CUBE_MANT) with the exponent e = max(0, b - M).
"""
import dataclasses

import numpy as np

from .fft import RFFT_UNSCALED, fft_natural
from .fixed import block_pack



@dataclasses.dataclass
class RangeResult:
    """Range FFT outputs in chirp order k (TX slot k mod T)."""
    mantissa: np.ndarray   # [k, x, r] complex, M-bit
    exponent: np.ndarray   # [k, x, p]
    y: np.ndarray          # [k, x, r] complex, 24-bit transform output


def range_fft(lane, log2_nr, mant=16):
    """Range transform and packing of every chirp and RX at M = mant."""
    lane = np.asarray(lane)
    y_re, y_im = fft_natural(np.real(lane).astype(np.int64),
                             np.imag(lane).astype(np.int64), log2_nr, RFFT_UNSCALED)
    m_re, m_im, exponent = _pack(y_re, y_im, mant)
    return RangeResult(mantissa=m_re + 1j * m_im, exponent=exponent, y=y_re + 1j * y_im)


def range_block(lane_re, lane_im, log2_nr, mant=16):
    """Packed I and Q mantissas ``[k, x, r]`` and exponents ``[k, x, p]`` of
    chirps given as integer lane outputs."""
    y_re, y_im = fft_natural(lane_re, lane_im, log2_nr, RFFT_UNSCALED)
    return _pack(y_re, y_im, mant)


def _pack(y_re, y_im, mant):
    nchirp, nrx, nr = y_re.shape
    block = np.stack([y_re, y_im], axis=-1).reshape(nchirp, nrx, nr // 2, 4)
    packed, exponent = block_pack(block, mant, axis=-1)
    packed = packed.reshape(nchirp, nrx, nr, 2)
    return packed[..., 0], packed[..., 1], exponent


def to_cube(result, num_tx, nd):
    """Cube arrays ``cube[t, n, r, x]`` and ``rexp[t, n, p, x]`` of a whole
    frame. Missing chirps (after an input error) are left zero."""
    nchirp, nrx, nr = result.mantissa.shape
    cube = np.zeros((num_tx, nd, nr, nrx), dtype=complex)
    rexp = np.zeros((num_tx, nd, nr // 2, nrx), dtype=np.int64)
    for k in range(nchirp):
        t, n = k % num_tx, k // num_tx
        cube[t, n] = result.mantissa[k].T
        rexp[t, n] = result.exponent[k].T
    return cube, rexp
