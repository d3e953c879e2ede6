# ============================================================================
# snap.py : snapshot gather, Doppler phase, calibration and grid
# ============================================================================
"""Bit-exact model of kr_snap.

Inputs are the Doppler cube ``cube[t, n, r, x]`` (complex, integer I and Q
mantissas), the Doppler exponents ``dexp[r, h, t, x]``, the 384 words of the
CAL bank and the descriptor dict. Mantissas stored at M bits (the frame's
CUBE_MANT) are expanded against their table exponent to a 16-bit mantissa
and exponent of the same value before any arithmetic.
"""
import numpy as np

from .fixed import bits_needed, expand, round_conv, to_signed
from .layout import frame_mant

RECIP = {1: 65536, 2: 32768, 3: 21845, 4: 16384, 5: 13107, 6: 10923,
         7: 9362, 8: 8192, 9: 7282, 10: 6554, 11: 5958, 12: 5461}
CORDIC_ANGLES = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652,
                 326, 163, 81, 41, 20, 10, 5)
CORDIC_W = 22
ACC_W = 27
OUT_W = 18


def cordic_angles():
    """A_k recomputed from atan, for the self-check of the table."""
    return tuple(int(np.floor(2 ** 20 * np.arctan(2.0 ** -k) / (2 * np.pi) + 0.5))
                 for k in range(16))


def phase_word(t, n_signed, num_tx, log2_nd):
    """16-bit rotation angle phi of TX slot t and signed Doppler index."""
    f = (np.asarray(t, dtype=np.int64) * RECIP[num_tx]) & 0xFFFF
    return (-round_conv(f * np.asarray(n_signed, dtype=np.int64), log2_nd)) & 0xFFFF


def cordic_rotate(a_re, a_im, phi):
    """Rotate 18-bit (a_re, a_im) by +2 pi phi / 2^16 with the gain left in.

    Returns the 18-bit rounded result (c_re, c_im)."""
    a_re = np.asarray(a_re, dtype=np.int64)
    a_im = np.asarray(a_im, dtype=np.int64)
    phi = np.asarray(phi, dtype=np.int64)
    quadrant = (phi >> 14) & 3
    flip = (quadrant == 1) | (quadrant == 2)
    phi = np.where(flip, phi ^ 0x8000, phi)
    z = to_signed(phi, 16) * 16
    x = np.where(flip, -a_re, a_re) * 4
    y = np.where(flip, -a_im, a_im) * 4
    for k, angle in enumerate(CORDIC_ANGLES):
        up = z >= 0
        dx = y >> k
        dy = x >> k
        x, y = (np.where(up, x - dx, x + dx), np.where(up, y + dy, y - dy))
        x = to_signed(x, CORDIC_W)
        y = to_signed(y, CORDIC_W)
        z = np.where(up, z - angle, z + angle)
    return round_conv(x, 4), round_conv(y, 4)


def _accumulate(cells, w_re, w_im, size):
    """Sum the weights into `size` cells in channel order.

    Returns (acc_re, acc_im, width), width being the bit count of the widest
    partial sum, 0 when nothing is added."""
    acc_re = np.zeros(size, dtype=np.int64)
    acc_im = np.zeros(size, dtype=np.int64)
    if not cells.size:
        return acc_re, acc_im, 0
    sort = np.argsort(cells, kind="stable")
    sorted_cells = cells[sort]
    cum_re = np.cumsum(w_re[sort])
    cum_im = np.cumsum(w_im[sort])
    first = np.r_[True, sorted_cells[1:] != sorted_cells[:-1]]
    starts = np.flatnonzero(first)
    group = np.cumsum(first) - 1
    part_re = cum_re - np.r_[0, cum_re][starts][group]
    part_im = cum_im - np.r_[0, cum_im][starts][group]
    width = int(max(bits_needed(part_re).max(), bits_needed(part_im).max()))
    ends = np.r_[starts[1:] - 1, len(sorted_cells) - 1]
    acc_re[sorted_cells[ends]] = part_re[ends]
    acc_im[sorted_cells[ends]] = part_im[ends]
    return acc_re, acc_im, width


def side_elements(log2_naz):
    """Cells per elevation row of a neighbour accumulator, M = min(32, Naz)."""
    return min(32, 1 << log2_naz)


def snap_detection(cube, dexp, cal, desc, rbin, dbin):
    """Grid items of one detection at (rbin, dbin).

    Returns (items, info). Each item is a dict with re, im, lo_re, lo_im,
    hi_re, hi_im, az, el, zero_row, eor, eod and exp. re and im hold the
    centre bin alone, lo and hi the n-1 and n+1 rows for az < M (zero
    otherwise and without Doppler averaging). `info` holds xmax, shift,
    width, the unscaled centre grid and ``side``, the scaled neighbour rows
    as a complex array [2, Nel, M] (None without Doppler averaging).
    """
    num_tx = desc["num_tx"]
    log2_nd = desc["log2_nd"]
    nd = 1 << log2_nd
    naz = 1 << desc["log2_naz"]
    nel = 1 << desc["log2_nel"]
    count = side_elements(desc["log2_naz"])
    if desc["dop_avg_en"]:
        bins = [(dbin - 1) % nd, dbin, (dbin + 1) % nd]
        centre = 1
    else:
        bins = [dbin]
        centre = 0
    nbins = len(bins)

    # Common exponent
    exps = np.array([dexp[rbin, b // 8, :num_tx, :] for b in bins])  # [i, t, x]
    stored = exps & 0x1F
    _, exps = expand(0, stored, frame_mant(desc))
    xmax = int(exps.max())

    # Channels in order bin, t, x
    t_idx = np.tile(np.repeat(np.arange(num_tx), 16), nbins)
    x_idx = np.tile(np.arange(16), nbins * num_tx)
    i_idx = np.repeat(np.arange(nbins), num_tx * 16)
    b_idx = np.array(bins)[i_idx]
    samples = cube[t_idx, b_idx, rbin, x_idx]
    m_re, _ = expand(np.real(samples).astype(np.int64), stored[i_idx, t_idx, x_idx],
                     frame_mant(desc))
    m_im, _ = expand(np.imag(samples).astype(np.int64), stored[i_idx, t_idx, x_idx],
                     frame_mant(desc))
    shift = xmax - exps[i_idx, t_idx, x_idx]
    a_re = round_conv(4 * m_re, shift)
    a_im = round_conv(4 * m_im, shift)

    n_signed = np.where(b_idx < nd // 2, b_idx, b_idx - nd)
    phi = phase_word(t_idx, n_signed, num_tx, log2_nd)
    c_re, c_im = cordic_rotate(a_re, a_im, phi)

    v = 16 * t_idx + x_idx
    cal = np.asarray(cal, dtype=np.int64)
    g_re = to_signed(cal[2 * v] & 0xFFFF, 16)
    g_im = to_signed((cal[2 * v] >> 16) & 0xFFFF, 16)
    q_re = round_conv(c_re * g_re - c_im * g_im, 15)
    q_im = round_conv(c_re * g_im + c_im * g_re, 15)

    mapword = cal[2 * v + 1]
    az = mapword & 0x7F
    el = (mapword >> 8) & 0xF
    placed = (((mapword >> 15) & 1) == 1) & (az < naz) & (el < nel)

    # Centre grid from bin n alone
    own = np.flatnonzero(placed & (i_idx == centre))
    grid_re, grid_im, width = _accumulate(el[own] * naz + az[own], q_re[own], q_im[own],
                                          nel * naz)

    # Neighbour rows, elements 0 to M-1 of every elevation row
    sides = []
    for i in range(nbins):
        if i == centre:
            continue
        near = np.flatnonzero(placed & (i_idx == i) & (az < count))
        side_re, side_im, side_width = _accumulate(el[near] * count + az[near], q_re[near],
                                                   q_im[near], nel * count)
        sides.append((side_re, side_im))
        width = max(width, side_width)

    # One shift and exponent for all three rows
    out_shift = max(0, width - (OUT_W - 1))
    out_re = round_conv(grid_re, out_shift)
    out_im = round_conv(grid_im, out_shift)
    exponent = xmax + out_shift
    side = None
    if sides:
        side = np.array([(round_conv(s_re, out_shift) + 1j * round_conv(s_im, out_shift))
                         .reshape(nel, count) for s_re, s_im in sides])

    used = np.zeros(nel, dtype=bool)
    used[np.unique(el[placed])] = True
    items = []
    for row in range(nel):
        if used[row]:
            for col in range(naz):
                item = dict(re=int(out_re[row * naz + col]), im=int(out_im[row * naz + col]),
                            lo_re=0, lo_im=0, hi_re=0, hi_im=0, az=col, el=row, zero_row=0,
                            eor=int(col == naz - 1), eod=0, exp=exponent)
                if side is not None and col < count:
                    lo, hi = side[0][row][col], side[1][row][col]
                    item.update(lo_re=int(lo.real), lo_im=int(lo.imag), hi_re=int(hi.real),
                                hi_im=int(hi.imag))
                items.append(item)
        else:
            items.append(dict(re=0, im=0, lo_re=0, lo_im=0, hi_re=0, hi_im=0, az=0, el=row,
                              zero_row=1, eor=1, eod=0, exp=exponent))
    items[-1]["eod"] = 1
    info = dict(xmax=xmax, shift=out_shift, width=width, used=used, side=side,
                grid=(grid_re + 1j * grid_im).reshape(nel, naz))
    return items, info


def eof_item():
    """The item that passes the list's eof element on."""
    return dict(re=0, im=0, lo_re=0, lo_im=0, hi_re=0, hi_im=0, az=0, el=0, zero_row=1,
                eor=1, eod=1, exp=0)
