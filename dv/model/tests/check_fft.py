# ============================================================================
# check_fft.py : FFT cores against numpy.fft and a per-sample loop
# ============================================================================
import sys

import numpy as np

from kr_model import afft, fft
from kr_model.fixed import round_conv, saturate

failures = []
rng = np.random.default_rng(11)


def loop_sdf(x, log2_n, unscaled):
    """Section 3 of the SDF core written out sample by sample."""
    n = 1 << log2_n
    x = [complex(v) for v in x]
    re = [int(v.real) for v in x]
    im = [int(v.imag) for v in x]
    for p in range(log2_n - 1, -1, -1):
        scaled = log2_n - p > unscaled
        span = 1 << p
        for u in range(0, n, 2 * span):
            for j in range(span):
                ar, ai = re[u + j], im[u + j]
                br, bi = re[u + j + span], im[u + j + span]
                if p % 2 == 0 and p + 1 <= log2_n - 1 and u % (4 * span) == 2 * span:
                    br, bi = bi, -br
                vals = [ar + br, ai + bi, ar - br, ai - bi]
                vals = [int(saturate(round_conv(v, 1) if scaled else v, 24)) for v in vals]
                re[u + j], im[u + j], re[u + j + span], im[u + j + span] = vals
        if p % 2 == 0 and p >= 2:
            q_size = 1 << p
            for i in range(n):
                q = i % q_size
                if p + 1 <= log2_n - 1:
                    e = q * (0, 2, 1, 3)[(i // q_size) % 4]
                else:
                    e = 2 * q * ((i // q_size) % 2)
                t = e * 2 ** (9 - p) if p <= 9 else e // 2
                c = round(2 ** 17 * np.cos(2 * np.pi * t / 2048))
                d = round(-2 ** 17 * np.sin(2 * np.pi * t / 2048))
                c = max(-131071, min(131071, c))
                d = max(-131071, min(131071, d))
                a, b = re[i], im[i]
                re[i] = int(saturate(round_conv(a * c - b * d, 17), 24))
                im[i] = int(saturate(round_conv(a * d + b * c, 17), 24))
    return np.array(re), np.array(im)


# Vectorised core against the loop, bit for bit
for log2_n in range(2, 9):
    for unscaled in (1, 3):
        x = rng.integers(-2 ** 20, 2 ** 20, 1 << log2_n) \
            + 1j * rng.integers(-2 ** 20, 2 ** 20, 1 << log2_n)
        ref_re, ref_im = loop_sdf(x, log2_n, unscaled)
        re, im = fft.sdf_fft(x.real.astype(np.int64), x.imag.astype(np.int64),
                             log2_n, unscaled)
        if not (np.array_equal(re, ref_re) and np.array_equal(im, ref_im)):
            failures.append("SDF core differs from the loop at n=%d unscaled=%d"
                            % (log2_n, unscaled))

# Twiddle table: quarter wave and rotations by -j reproduce it
w_re, w_im = fft.W_RE, fft.W_IM
for t in range(512, 2048):
    base = t % 512
    turns = t // 512
    c, d = int(w_re[base]), int(w_im[base])
    for _ in range(turns):
        c, d = d, -c
    if (c, d) != (int(w_re[t]), int(w_im[t])):
        failures.append("twiddle %d is not a rotation of the quarter wave" % t)
        break

# Against numpy.fft
print("%-6s %-9s %-14s %-14s" % ("core", "points", "max error LSB", "bound LSB"))
for unscaled, name in ((fft.RFFT_UNSCALED, "range"), (fft.DFFT_UNSCALED, "doppler")):
    for log2_n in range(2, 12):
        n = 1 << log2_n
        amp = 2 ** 19 // (1 << min(unscaled, log2_n))
        x = rng.integers(-amp, amp, (8, n)) + 1j * rng.integers(-amp, amp, (8, n))
        re, im = fft.fft_natural(x.real.astype(np.int64), x.imag.astype(np.int64),
                                 log2_n, unscaled)
        gain = 2.0 ** -max(0, log2_n - unscaled)
        ref = np.fft.fft(x, axis=1) * gain
        err = np.abs(re + 1j * im - ref).max()
        bound = 1.0 * log2_n + 2.0 ** -15 * np.abs(ref).max()
        print("%-6s %-9d %-14.2f %-14.2f" % (name[:6], n, err, bound))
        if err > bound:
            failures.append("%s core n=%d error %.2f above %.2f" % (name, n, err, bound))

for log2_n in range(1, 8):
    n = 1 << log2_n
    # Magnitude at most 2^17, the unit's input range
    x = np.round(rng.uniform(0, 2 ** 17 - 1, (8, n))
                 * np.exp(2j * np.pi * rng.uniform(0, 1, (8, n))))
    re, im = afft.radix2_fft(x.real.astype(np.int64), x.imag.astype(np.int64), log2_n)
    ref = np.fft.fft(x, axis=1) / n
    err = np.abs(re + 1j * im - ref).max()
    bound = 1.0 * log2_n
    print("%-6s %-9d %-14.2f %-14.2f" % ("angle", n, err, bound))
    if err > bound:
        failures.append("angle FFT n=%d error %.2f above %.2f" % (n, err, bound))

for text in failures:
    print("FAIL", text)
if failures:
    print("FAIL check_fft")
    sys.exit(1)
print("PASS check_fft")
