# ============================================================================
# afft.py : angle FFT, peak interpolation, SNR and point record
# ============================================================================
"""Bit-exact model of kr_afft for one snapshot at a time."""
import numpy as np

from .fixed import round_conv, saturate
from .layout import FLAG_REFINE_REQUESTED, FLAG_REFINE_SKIPPED

DATA_W = 18
TW_FRAC = 16
DIV_FRAC = 15


def twiddle(p, span):
    """W = round(2^16 exp(-2 pi j p / (2 span))) per component."""
    angle = -2.0 * np.pi * np.asarray(p) / (2 * span)
    return (np.round(65536.0 * np.cos(angle)).astype(np.int64),
            np.round(65536.0 * np.sin(angle)).astype(np.int64))


def radix2_fft(re, im, log2_n):
    """Radix-2 DIF transform of the last axis, natural order in and out."""
    n = 1 << log2_n
    shape = np.shape(re)
    x_re = np.asarray(re, dtype=np.int64).reshape(-1, n).copy()
    x_im = np.asarray(im, dtype=np.int64).reshape(-1, n).copy()
    rows = x_re.shape[0]
    span = n // 2
    while span >= 1:
        a_re = x_re.reshape(rows, n // (2 * span), 2, span)
        a_im = x_im.reshape(rows, n // (2 * span), 2, span)
        top_re = saturate(round_conv(a_re[:, :, 0] + a_re[:, :, 1], 1), DATA_W)
        top_im = saturate(round_conv(a_im[:, :, 0] + a_im[:, :, 1], 1), DATA_W)
        d_re = round_conv(a_re[:, :, 0] - a_re[:, :, 1], 1)
        d_im = round_conv(a_im[:, :, 0] - a_im[:, :, 1], 1)
        w_re, w_im = twiddle(np.arange(span), span)
        bot_re = saturate(round_conv(d_re * w_re - d_im * w_im, TW_FRAC), DATA_W)
        bot_im = saturate(round_conv(d_re * w_im + d_im * w_re, TW_FRAC), DATA_W)
        x_re = np.stack([top_re, bot_re], axis=2).reshape(rows, n)
        x_im = np.stack([top_im, bot_im], axis=2).reshape(rows, n)
        span //= 2
    # Bit-reversed to natural order
    index = np.zeros(n, dtype=np.int64)
    for b in range(log2_n):
        index |= ((np.arange(n) >> b) & 1) << (log2_n - 1 - b)
    out_re = np.empty_like(x_re)
    out_im = np.empty_like(x_im)
    out_re[:, index] = x_re
    out_im[:, index] = x_im
    return out_re.reshape(shape), out_im.reshape(shape)


def lg(x):
    """Piecewise-linear log2 in Q7.8 of non-negative integers."""
    x = np.asarray(x, dtype=np.int64)
    m = np.full(x.shape, -1, dtype=np.int64)
    v = x.copy()
    while np.any(v):
        m += v > 0
        v >>= 1
    f = np.where(m >= 8, x >> np.clip(m - 8, 0, 62), x << np.clip(8 - m, 0, 8)) & 0xFF
    out = np.where(x > 0, 256 * m + f, 0)
    return out if out.ndim else int(out)


def lg_word(word):
    """lg of a power word: lg(M) + 256 E, 0 for a zero mantissa."""
    word = np.asarray(word, dtype=np.int64)
    mant = word & ((1 << 26) - 1)
    out = np.where(mant > 0, lg(mant) + 256 * (word >> 26), 0)
    return out if out.ndim else int(out)


def snr(power_word, noise_word):
    """SNR field of a record, Q7.8."""
    if (int(noise_word) & ((1 << 26) - 1)) == 0:
        return 32767
    return int(saturate(lg_word(power_word) - lg_word(noise_word), 16))


def interpolate(p_minus, p0, p_plus):
    """Peak offset delta in units of 2^-15 bin."""
    h = max(0, int(p0).bit_length() - 1 - 23)
    p_minus, p0, p_plus = int(p_minus) >> h, int(p0) >> h, int(p_plus) >> h
    den = 2 * (2 * p0 - p_minus - p_plus)
    num = p_plus - p_minus
    if den == 0:
        return 0
    q = (abs(num) << DIV_FRAC) // den
    return q if num >= 0 else -q


def grid_spectrum(items, desc):
    """2D spectrum A[k, e] of one detection's grid items."""
    la, le = desc["log2_naz"], desc["log2_nel"]
    naz, nel = 1 << la, 1 << le
    grid_re = np.zeros((nel, naz), dtype=np.int64)
    grid_im = np.zeros((nel, naz), dtype=np.int64)
    used = np.zeros(nel, dtype=bool)
    for item in items:
        if item["zero_row"]:
            continue
        grid_re[item["el"], item["az"]] = item["re"]
        grid_im[item["el"], item["az"]] = item["im"]
        used[item["el"]] = True
    rows_re, rows_im = radix2_fft(grid_re, grid_im, la)
    rows_re[~used] = 0
    rows_im[~used] = 0
    if le == 0:
        return rows_re.T, rows_im.T
    col_re, col_im = radix2_fft(rows_re.T, rows_im.T, le)
    return col_re, col_im  # [k, e]


def afft_detection(items, det, desc, tuning):
    """Point record (field dict) and intermediate values of one detection.

    items : grid items of the detection from kr_snap
    det   : detection entry (power, noise, rbin, dbin, index)
    """
    la, le = desc["log2_naz"], desc["log2_nel"]
    naz, nel = 1 << la, 1 << le
    nd = 1 << desc["log2_nd"]
    a_re, a_im = grid_spectrum(items, desc)
    p = a_re * a_re + a_im * a_im
    flat = int(np.argmax(p.reshape(-1)))
    k0, e0 = divmod(flat, nel)
    p0 = int(p[k0, e0])
    delta_az = interpolate(p[(k0 - 1) % naz, e0], p0, p[(k0 + 1) % naz, e0])
    delta_el = interpolate(p[k0, (e0 - 1) % nel], p0, p[k0, (e0 + 1) % nel])
    k_s = k0 if k0 < naz // 2 else k0 - naz
    e_s = e0 if e0 < nel // 2 else e0 - nel
    azimuth = (k_s * (1 << (16 - la)) + int(round_conv(delta_az, la - 1))) & 0xFFFF
    if le >= 1:
        elevation = (e_s * (1 << (16 - le)) + int(round_conv(delta_el, le - 1))) & 0xFFFF
    else:
        elevation = 0

    # Refinement rule on the peak row
    row = p[:, e0]
    left = np.roll(row, 1)
    right = np.roll(row, -1)
    peaks = (row > left) & (row >= right)
    peaks[k0] = False
    marked = False
    if peaks.any():
        p2 = int(row[peaks].max())
        marked = lg(p0) - lg(p2) <= tuning["REFINE_THRESH"]
    flags = FLAG_REFINE_REQUESTED | FLAG_REFINE_SKIPPED if marked else 0

    dbin = det["dbin"]
    record = dict(range=det["rbin"], doppler=dbin if dbin < nd // 2 else dbin - nd,
                  azimuth=azimuth - 65536 if azimuth >= 32768 else azimuth,
                  elevation=elevation - 65536 if elevation >= 32768 else elevation,
                  snr=snr(det["power"], det["noise"]), flags=flags,
                  det_index=det["index"] & 0x3FF, src_index=0, num_src=1)
    info = dict(k0=k0, e0=e0, p0=p0, delta_az=delta_az, delta_el=delta_el,
                marked=marked, power=p)
    return record, info
