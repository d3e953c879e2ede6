# ============================================================================
# snap.py : snapshot gather, Doppler phase, calibration and grid
# ============================================================================
"""Bit-exact model of kr_snap.

Inputs are the Doppler cube ``cube[t, n, r, x]`` (complex, integer I and Q
mantissas), the Doppler exponents ``dexp[r, h, t, x]``, the 384 words of the
CAL bank and the descriptor dict.
"""
import numpy as np

from .fixed import bits_needed, round_conv, to_signed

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


def snap_detection(cube, dexp, cal, desc, rbin, dbin):
    """Grid items of one detection at (rbin, dbin).

    Returns (items, info). Each item is a dict with re, im, az, el,
    zero_row, eor, eod and exp. `info` holds the intermediate values
    (xmax, shift, grid) for debugging.
    """
    num_tx = desc["num_tx"]
    log2_nd = desc["log2_nd"]
    nd = 1 << log2_nd
    naz = 1 << desc["log2_naz"]
    nel = 1 << desc["log2_nel"]
    if desc["dop_avg_en"]:
        bins = [(dbin - 1) % nd, dbin, (dbin + 1) % nd]
    else:
        bins = [dbin]
    nbins = len(bins)

    # Common exponent
    exps = np.array([dexp[rbin, b // 8, :num_tx, :] for b in bins])  # [i, t, x]
    exps = exps & 0x1F
    xmax = int(exps.max())

    # Channels in order bin, t, x
    t_idx = np.tile(np.repeat(np.arange(num_tx), 16), nbins)
    x_idx = np.tile(np.arange(16), nbins * num_tx)
    i_idx = np.repeat(np.arange(nbins), num_tx * 16)
    b_idx = np.array(bins)[i_idx]
    samples = cube[t_idx, b_idx, rbin, x_idx]
    m_re = np.real(samples).astype(np.int64)
    m_im = np.imag(samples).astype(np.int64)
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

    if nbins == 3:
        side = i_idx != 1
        q_re = np.where(side, -round_conv(q_re, 1), q_re)
        q_im = np.where(side, -round_conv(q_im, 1), q_im)

    mapword = cal[2 * v + 1]
    az = mapword & 0x7F
    el = (mapword >> 8) & 0xF
    placed = (((mapword >> 15) & 1) == 1) & (az < naz) & (el < nel)

    # Accumulate in channel order, tracking every partial sum
    cell = el * naz + az
    grid_re = np.zeros(nel * naz, dtype=np.int64)
    grid_im = np.zeros(nel * naz, dtype=np.int64)
    order = np.flatnonzero(placed)
    width = 0
    if order.size:
        cells = cell[order]
        sort = np.argsort(cells, kind="stable")
        sorted_cells = cells[sort]
        weight_re = q_re[order][sort]
        weight_im = q_im[order][sort]
        cum_re = np.cumsum(weight_re)
        cum_im = np.cumsum(weight_im)
        starts = np.flatnonzero(np.r_[True, sorted_cells[1:] != sorted_cells[:-1]])
        group = np.cumsum(np.r_[True, sorted_cells[1:] != sorted_cells[:-1]]) - 1
        base_re = np.r_[0, cum_re][starts][group]
        base_im = np.r_[0, cum_im][starts][group]
        part_re = cum_re - base_re
        part_im = cum_im - base_im
        width = int(max(bits_needed(part_re).max(), bits_needed(part_im).max()))
        ends = np.r_[starts[1:] - 1, len(sorted_cells) - 1]
        grid_re[sorted_cells[ends]] = part_re[ends]
        grid_im[sorted_cells[ends]] = part_im[ends]
    out_shift = max(0, width - (OUT_W - 1))
    out_re = round_conv(grid_re, out_shift)
    out_im = round_conv(grid_im, out_shift)
    exponent = xmax + out_shift

    used = np.zeros(nel, dtype=bool)
    used[np.unique(el[placed])] = True
    items = []
    for row in range(nel):
        if used[row]:
            for col in range(naz):
                items.append(dict(re=int(out_re[row * naz + col]),
                                  im=int(out_im[row * naz + col]), az=col, el=row,
                                  zero_row=0, eor=int(col == naz - 1), eod=0,
                                  exp=exponent))
        else:
            items.append(dict(re=0, im=0, az=0, el=row, zero_row=1, eor=1, eod=0,
                              exp=exponent))
    items[-1]["eod"] = 1
    info = dict(xmax=xmax, shift=out_shift, width=width,
                grid=(grid_re + 1j * grid_im).reshape(nel, naz))
    return items, info


def eof_item():
    """The item that passes the list's eof element on."""
    return dict(re=0, im=0, az=0, el=0, zero_row=1, eor=1, eod=1, exp=0)
