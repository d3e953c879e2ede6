# ============================================================================
# rfft.py : range FFT and block-exponent packing
# ============================================================================
"""Bit-exact model of kr_rfft.

Input is the lane output ``lane[k, x, s]`` of kr_ingress (20-bit I and Q)
for the frame's chirps k. Output is the range cube mantissas
``cube[t, n, r, x]`` and exponents ``rexp[t, n, p, x]``, p the range-bin
pair r // 2.
"""
import dataclasses

import numpy as np

from .fft import RFFT_UNSCALED, fft_natural
from .fixed import block_pack

PACK_W = 16


@dataclasses.dataclass
class RangeResult:
    """Range FFT outputs in chirp order k (TX slot k mod T)."""
    mantissa: np.ndarray   # [k, x, r] complex, 16-bit
    exponent: np.ndarray   # [k, x, p]
    y: np.ndarray          # [k, x, r] complex, 24-bit transform output


def range_fft(lane, log2_nr):
    """Range transform and packing of every chirp and RX."""
    lane = np.asarray(lane)
    y_re, y_im = fft_natural(np.real(lane).astype(np.int64),
                             np.imag(lane).astype(np.int64), log2_nr, RFFT_UNSCALED)
    m_re, m_im, exponent = _pack(y_re, y_im)
    return RangeResult(mantissa=m_re + 1j * m_im, exponent=exponent, y=y_re + 1j * y_im)


def range_block(lane_re, lane_im, log2_nr):
    """Packed I and Q mantissas ``[k, x, r]`` and exponents ``[k, x, p]`` of
    chirps given as integer lane outputs."""
    y_re, y_im = fft_natural(lane_re, lane_im, log2_nr, RFFT_UNSCALED)
    return _pack(y_re, y_im)


def _pack(y_re, y_im):
    nchirp, nrx, nr = y_re.shape
    block = np.stack([y_re, y_im], axis=-1).reshape(nchirp, nrx, nr // 2, 4)
    packed, exponent = block_pack(block, PACK_W, axis=-1)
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
