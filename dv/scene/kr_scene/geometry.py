# ============================================================================
# geometry.py : virtual array layout and calibration map
# ============================================================================
"""Uniform layout of the 12 TX x 16 RX virtual array on a half-wavelength
grid. Virtual channel v belongs to TX slot v // 16 and RX v % 16."""
import numpy as np

NTX = 12
NRX = 16
NVCH = NTX * NRX
AZ_ROW_TX = 8
EL_COLUMN_OFFSET = 56


def virtual_position(v):
    """(azimuth, elevation) grid cell of virtual channel v.

    TX 0 to 7 fill one row of 128 elements at elevation 0. TX 8 to 11 add
    rows 1 to 4 of 16 elements starting at azimuth 56."""
    t, x = divmod(int(v), NRX)
    if t < AZ_ROW_TX:
        return NRX * t + x, 0
    return EL_COLUMN_OFFSET + x, t - AZ_ROW_TX + 1


def grid_size(num_tx):
    """Smallest (log2_naz, log2_nel) that hold the channels of T slots."""
    cells = [virtual_position(v) for v in range(num_tx * NRX)]
    az_max = max(a for a, _ in cells)
    el_max = max(e for _, e in cells)
    log2_naz = max(3, int(np.ceil(np.log2(az_max + 1))))
    log2_nel = int(np.ceil(np.log2(el_max + 1))) if el_max else 0
    return log2_naz, log2_nel


def q114(value):
    """Signed Q1.14 of a real value, rounded and saturated."""
    return int(np.clip(np.round(value * 16384.0), -32768, 32767))


def cal_words(gains, num_tx, log2_naz=7, log2_nel=4):
    """384 CAL RAM words for channel gains ``gains[v]`` (complex).

    The calibration coefficient of a channel is the inverse of its gain.
    Channels of TX slots past T, and channels outside the frame's grid, are
    disabled.
    """
    words = []
    for v in range(NVCH):
        coef = 1.0 / gains[v]
        re = q114(coef.real) & 0xFFFF
        im = q114(coef.imag) & 0xFFFF
        az, el = virtual_position(v)
        enable = int(v < num_tx * NRX and az < (1 << log2_naz)
                     and el < (1 << log2_nel))
        words.append(re | (im << 16))
        words.append((az & 0x7F) | ((el & 0xF) << 8) | (enable << 15))
    return words
