# ============================================================================
# refine_double.py : double-precision refinement algorithm
# ============================================================================
"""Covariance, model order and MUSIC of the refinement path in double
precision, written from the kr_cov and kr_music data path sections."""
import numpy as np

JF_BIAS = 127
JF_MANT = 22
GRID = 64
POINTS = 512


# ============================================================================
# Sizes and solver float
# ============================================================================

def sizes(log2_naz):
    m = min(32, 1 << log2_naz)
    length = 16 if m == 32 else 8
    return m, length, max(1, m - length + 1)


def to_jfloat(value):
    """Solver float of a double, round to nearest with ties away from zero."""
    if value == 0.0:
        return 0
    sign = 1 if value < 0 else 0
    mag = abs(value)
    exp = int(np.floor(np.log2(mag)))
    frac = mag / 2.0 ** exp
    if frac >= 2.0:
        frac /= 2.0
        exp += 1
    mant = int(np.floor((frac - 1.0) * (1 << JF_MANT) + 0.5))
    if mant == 1 << JF_MANT:
        mant = 0
        exp += 1
    return (sign << 30) | ((exp + JF_BIAS) << JF_MANT) | mant


def from_jfloat(word):
    exp = (word >> JF_MANT) & 0xFF
    if exp == 0:
        return 0.0
    mant = word & ((1 << JF_MANT) - 1)
    value = (1.0 + mant / 2.0 ** JF_MANT) * 2.0 ** (exp - JF_BIAS)
    return -value if (word >> 30) & 1 else value


# ============================================================================
# Covariance
# ============================================================================

def round_half(value):
    """Convergent rounding by one bit, saturated to 18 bits."""
    out = (value + ((value >> 1) & 1)) >> 1
    return np.clip(out, -(1 << 17), (1 << 17) - 1)


def real_vector(sub):
    """Real-basis vector z of one subarray of integer samples (complex)."""
    length = len(sub)
    half = length // 2
    sr = sub.real.astype(np.int64)
    si = sub.imag.astype(np.int64)
    zr = np.zeros(length, dtype=np.int64)
    zi = np.zeros(length, dtype=np.int64)
    for i in range(half):
        k = length - 1 - i
        zr[i] = round_half(sr[i] + sr[k])
        zi[i] = round_half(si[i] + si[k])
        zr[half + i] = round_half(si[k] - si[i])
        zi[half + i] = round_half(sr[i] - sr[k])
    return zr, zi


def covariance(samples, log2_naz):
    """C of the kr_cov data path; samples is D x M complex integers."""
    m, length, count = sizes(log2_naz)
    rows = np.zeros((samples.shape[0], max(m, length)), dtype=complex)
    rows[:, :m] = samples[:, :m]
    c = np.zeros((length, length), dtype=np.int64)
    for row in rows:
        for p in range(count):
            zr, zi = real_vector(row[p:p + length])
            c += np.outer(zr, zr) + np.outer(zi, zi)
    return c


def fb_covariance(samples, log2_naz):
    """Forward-backward smoothed complex covariance, straight from its definition."""
    m, length, count = sizes(log2_naz)
    rows = np.zeros((samples.shape[0], max(m, length)), dtype=complex)
    rows[:, :m] = samples[:, :m]
    r = np.zeros((length, length), dtype=complex)
    for row in rows:
        for p in range(count):
            s = row[p:p + length]
            r += np.outer(s, s.conj())
    flip = np.eye(length)[::-1]
    return (r + flip @ r.conj() @ flip) / 2


def matrix16(c):
    """The matrix as presented to the 16x16 solver."""
    out = np.zeros((16, 16))
    out[:c.shape[0], :c.shape[0]] = c
    return out


# ============================================================================
# Steering table
# ============================================================================

def steer_table(length):
    """Ideal table, 512 points x 16 elements, 2^16 is 1.0."""
    half = length // 2
    table = np.zeros((POINTS, 16), dtype=np.int64)
    centre = (length - 1) / 2.0 - np.arange(half)
    for n in range(POINTS):
        f = (n if n < POINTS // 2 else n - POINTS) / POINTS
        table[n, :half] = np.round(65536 * np.cos(2 * np.pi * f * centre))
        table[n, half:length] = np.round(65536 * np.sin(2 * np.pi * f * centre))
    return table


def steer_vector(f, length):
    half = length // 2
    centre = (length - 1) / 2.0 - np.arange(half)
    return np.concatenate([np.cos(2 * np.pi * f * centre), np.sin(2 * np.pi * f * centre)])


# ============================================================================
# Model order and MUSIC
# ============================================================================

def key(value):
    """Piecewise-linear log2 key of an eigenvalue, in Q8.8 plus a constant."""
    word = to_jfloat(value) if not isinstance(value, (int, np.integer)) else int(value)
    if (word >> 30) & 1 or ((word >> JF_MANT) & 0xFF) == 0:
        return 0
    return (((word >> JF_MANT) & 0xFF) << 8) | ((word >> 14) & 0xFF)


def model_order(keys, length, thresh):
    """Ranks and model order from 16 eigenvalue keys."""
    order = sorted(range(16), key=lambda j: (-keys[j], j))
    ref = keys[order[length - 1]]
    kmax = sum(1 for r in range(3) if keys[order[r]] - ref > thresh)
    return order, max(1, kmax)


def grid_points(az_fft, step):
    step = step & 0xF or 1
    n0 = az_fft >> 7
    frac = az_fft & 0x7F
    if frac > 64 or (frac == 64 and (n0 & 1)):
        n0 += 1
    return [(n0 + (g - 32) * step) % POINTS for g in range(GRID)], step


def music(values, vectors, table, az_fft, step, thresh, length):
    """Records of one result in double precision.

    values: 16 eigenvalues as solver floats (ints); vectors: 16 x 16 doubles
    (column k is eigenvector k); table: 512 x 16 ints.
    Returns (kmax, [azimuth in 2^-16 cycles, ...], spectrum).
    """
    keys = [key(int(v)) for v in values]
    order, kmax = model_order(keys, length, thresh)
    noise = order[kmax:]
    points, step = grid_points(az_fft, step)
    spectrum = np.zeros(GRID)
    for g, n in enumerate(points):
        b = table[n] / 65536.0
        spectrum[g] = sum((vectors[:, k] @ b) ** 2 for k in noise)
    minima = [g for g in range(1, GRID - 1)
              if spectrum[g] < spectrum[g - 1] and spectrum[g] <= spectrum[g + 1]]
    minima = sorted(minima, key=lambda g: (spectrum[g], g))[:min(kmax, 3)]
    azimuths = []
    for g in minima:
        lo, mid, hi = spectrum[g - 1], spectrum[g], spectrum[g + 1]
        den = 2 * (lo + hi - 2 * mid)
        delta = (lo - hi) / den if den > 0 else 0.0
        n = points[g] if points[g] < POINTS // 2 else points[g] - POINTS
        azimuths.append((n + delta * step) * 128.0)
    return kmax, azimuths, spectrum


def music_float(c, table, az_fft, step, thresh, length):
    """Whole double-precision algorithm from a covariance matrix."""
    values, vectors = np.linalg.eigh(matrix16(c.astype(float)))
    words = [to_jfloat(v) for v in values]
    return music(words, vectors, table, az_fft, step, thresh, length)
