# ============================================================================
# cfar.py : two-dimensional CFAR, local maxima and detection list
# ============================================================================
"""Bit-exact model of kr_cfar on a whole power map ``power[r, d]``."""
import dataclasses

import numpy as np

from .layout import CFAR_CA, CFAR_GO, CFAR_SO

MANT_W = 26
ALIGN_EXTRA = 3
RECIP_FRAC = 17
SCALE_FRAC = 12
SATURATED = 0xFFFFFFFF


def recip(n):
    """Q(n) = ceil(2^17 / n)."""
    n = np.asarray(n, dtype=np.int64)
    safe = np.maximum(n, 1)
    return ((1 << RECIP_FRAC) + safe - 1) // safe


def average(total, count):
    """avg(S, n) = floor(S Q(n) / 2^17)."""
    return (np.asarray(total, dtype=np.int64) * recip(count)) >> RECIP_FRAC


def aligned(word, common):
    """a(w) = floor(m(w) / 2^(E - e(w) + 3)), zero from a shift of 26."""
    word = np.asarray(word, dtype=np.int64)
    shift = np.asarray(common, dtype=np.int64) - (word >> MANT_W) + ALIGN_EXTRA
    m = word & ((1 << MANT_W) - 1)
    return np.where(shift >= MANT_W, 0, m >> np.clip(shift, 0, 63))


def noise_word(noise, common):
    """Power word standing for N x 2^(E + 3) (section 4.5)."""
    n = np.asarray(noise, dtype=np.int64)
    e = np.broadcast_to(np.asarray(common, dtype=np.int64), n.shape)
    b = np.zeros(n.shape, dtype=np.int64)
    m = n.copy()
    while np.any(m):
        b += m > 0
        m >>= 1
    small = e + b < 23
    exponent = e + b - 23
    low = n << np.clip(e + ALIGN_EXTRA, 0, 62)
    high = ((n << np.clip(26 - b, 0, 62)) & ((1 << MANT_W) - 1)) \
        | (np.clip(exponent, 0, 63) << MANT_W)
    word = np.where(small, low, high)
    word = np.where(exponent > 63, SATURATED, word)
    return np.where(n == 0, 0, word)


def _estimate(kind, lag, lead, lag_ok, lead_ok, rank):
    """Noise estimate from training values ``lag[..., k]``, ``lead[..., k]``
    with presence masks."""
    lag = np.where(lag_ok, lag, 0)
    lead = np.where(lead_ok, lead, 0)
    n_lag = lag_ok.sum(axis=-1)
    n_lead = lead_ok.sum(axis=-1)
    s_lag = lag.sum(axis=-1)
    s_lead = lead.sum(axis=-1)
    if kind == CFAR_CA:
        return average(s_lag + s_lead, n_lag + n_lead)
    if kind in (CFAR_GO, CFAR_SO):
        avg_lag = average(s_lag, n_lag)
        avg_lead = average(s_lead, n_lead)
        pick = np.maximum if kind == CFAR_GO else np.minimum
        both = pick(avg_lag, avg_lead)
        return np.where(n_lag == 0, avg_lead, np.where(n_lead == 0, avg_lag, both))
    # OS: absent cells sort last
    big = np.int64(1) << 40
    values = np.concatenate([np.where(lag_ok, lag, big), np.where(lead_ok, lead, big)],
                            axis=-1)
    values.sort(axis=-1)
    index = np.minimum(rank, n_lag + n_lead - 1)
    return np.take_along_axis(values, index[..., None], axis=-1)[..., 0]


@dataclasses.dataclass
class CfarResult:
    """Per-cell results and the list."""
    detected: np.ndarray      # [r, d] passed both tests and local maximum
    pass_d: np.ndarray
    pass_r: np.ndarray
    local_max: np.ndarray
    noise: np.ndarray         # [r, d] reported noise word
    entries: list             # listed entries, dicts
    total: int
    overflow: int


def doppler_test(power, desc, tuning):
    """(pass, N, E) of the Doppler test for every cell."""
    power = np.asarray(power, dtype=np.int64)
    nr, nd = power.shape
    td, gd = desc["train_d"], desc["guard_d"]
    common = (power >> MANT_W).max(axis=1, keepdims=True)
    a = aligned(power, common)
    d = np.arange(nd)
    k = np.arange(1, td + 1)
    lag = a[:, (d[:, None] - gd - k[None, :]) % nd]
    lead = a[:, (d[:, None] + gd + k[None, :]) % nd]
    ok = np.ones(lag.shape, dtype=bool)
    noise = _estimate(desc["cfar_type_d"], lag, lead, ok, ok, desc["rank_d"])
    threshold = (tuning["CFAR_SCALE_D"] * noise) >> SCALE_FRAC
    return a > threshold, noise, np.broadcast_to(common, power.shape)


def range_test(power, desc, tuning):
    """(pass, N, E) of the range test for every cell."""
    power = np.asarray(power, dtype=np.int64)
    nr, nd = power.shape
    tr, gr = desc["train_r"], desc["guard_r"]
    r = np.arange(nr)
    k = np.arange(1, tr + 1)
    lag_rows = r[:, None] - gr - k[None, :]
    lead_rows = r[:, None] + gr + k[None, :]
    lag_ok = (lag_rows >= 0)[:, None, :].repeat(nd, axis=1)
    lead_ok = (lead_rows < nr)[:, None, :].repeat(nd, axis=1)
    lag_w = power[np.clip(lag_rows, 0, nr - 1), :].transpose(0, 2, 1)
    lead_w = power[np.clip(lead_rows, 0, nr - 1), :].transpose(0, 2, 1)
    exps = np.concatenate([np.where(lag_ok, lag_w >> MANT_W, 0),
                           np.where(lead_ok, lead_w >> MANT_W, 0)], axis=-1)
    common = np.maximum(exps.max(axis=-1), power >> MANT_W)
    lag = aligned(lag_w, common[..., None])
    lead = aligned(lead_w, common[..., None])
    noise = _estimate(desc["cfar_type_r"], lag, lead, lag_ok, lead_ok, desc["rank_r"])
    threshold = (tuning["CFAR_SCALE_R"] * noise) >> SCALE_FRAC
    return aligned(power, common) > threshold, noise, common


def local_maximum(power):
    """Local maximum rule of section 5 for every cell."""
    power = np.asarray(power, dtype=np.int64)
    nr, nd = power.shape
    keep = np.ones(power.shape, dtype=bool)
    for i in (-1, 0, 1):
        for j in (-1, 0, 1):
            if i == 0 and j == 0:
                continue
            neighbour = np.roll(power, -j, axis=1)  # (r, d + j)
            shifted = np.zeros_like(power)
            present = np.zeros(power.shape, dtype=bool)
            if i == -1:
                shifted[1:] = neighbour[:-1]
                present[1:] = True
            elif i == 1:
                shifted[:-1] = neighbour[1:]
                present[:-1] = True
            else:
                shifted = neighbour
                present[:] = True
            strict = i == -1 or (i == 0 and j == -1)
            ok = power > shifted if strict else power >= shifted
            keep &= ~present | ok
    return keep


def cfar(power, desc, tuning, ctx=0):
    """Detections of a power map.

    power  : ``power[r, d]`` power words
    desc   : descriptor dict (CFAR fields, det_limit)
    tuning : tuning dict (CFAR_SCALE_D, CFAR_SCALE_R)
    """
    power = np.asarray(power, dtype=np.int64)
    pass_d, noise_d, e_d = doppler_test(power, desc, tuning)
    pass_r, noise_r, e_r = range_test(power, desc, tuning)
    local = local_maximum(power)
    detected = pass_d & pass_r & local
    noise = np.maximum(noise_word(noise_d, e_d), noise_word(noise_r, e_r))
    cells = np.argwhere(detected)
    total = len(cells)
    limit = desc["det_limit"]
    entries = []
    for index, (r, d) in enumerate(cells[:limit]):
        entries.append(dict(power=int(power[r, d]), noise=int(noise[r, d]),
                            rbin=int(r), dbin=int(d), index=index, eof=0, ctx=ctx))
    return CfarResult(detected=detected, pass_d=pass_d, pass_r=pass_r,
                      local_max=local, noise=noise, entries=entries, total=total,
                      overflow=int(total > limit))


def eof_entry(listed, ctx=0):
    """The entry that closes the list."""
    return dict(power=0, noise=0, rbin=0, dbin=0, index=listed, eof=1, ctx=ctx)
