# ============================================================================
# check_blanking.py : interference blanking against a per-sample loop
# ============================================================================
import dataclasses
import math
import sys

import numpy as np

import kr_scene
from kr_model import frame, ingress

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)


def convergent(value, shift):
    return (value + (1 << (shift - 1)) - 1 + ((value >> shift) & 1)) >> shift


def blank_loop(y_re, y_im, threshold, taper):
    """The blanking rule one sample at a time, with Python integers."""
    nchirp, nch, nr = y_re.shape
    z_re = np.zeros_like(y_re)
    z_im = np.zeros_like(y_im)
    count = 0
    for k in range(nchirp):
        flags = [threshold != 0 and any(abs(int(y_re[k, x, m])) + abs(int(y_im[k, x, m]))
                                        > threshold for x in range(nch))
                 for m in range(nr)]
        for m in range(nr):
            dist = None
            for j in range(nr):
                if flags[j] and (dist is None or abs(j - m) < dist):
                    dist = abs(j - m)
            if dist is not None and dist <= taper:
                count += nch
            for x in range(nch):
                for src, dst in ((y_re, z_re), (y_im, z_im)):
                    y = int(src[k, x, m])
                    if dist is None or dist > taper:
                        dst[k, x, m] = y
                    elif dist == 0:
                        dst[k, x, m] = 0
                    else:
                        step = int(math.floor(2 ** 17 / (taper + 1) + 0.5))
                        phase = (dist * step) >> 9
                        gain = int(math.floor(65536 * (1 - math.cos(math.pi * phase / 256))
                                              + 0.5))
                        dst[k, x, m] = convergent(y * gain, 17)
    return z_re, z_im, count


# ----------------------------------------------------------------------------
# Random data against the loop
# ----------------------------------------------------------------------------

rng = np.random.default_rng(5)
cases = [(0, 8), (3000, 0), (3000, 1), (3000, 8), (2000, 37), (5000, 255), (1, 3)]
for threshold, taper in cases:
    nchirp, nr = 3, 64
    y_re = rng.integers(-900, 900, (nchirp, 16, nr))
    y_im = rng.integers(-900, 900, (nchirp, 16, nr))
    for _ in range(4):
        k, x, m = rng.integers(nchirp), rng.integers(16), rng.integers(nr)
        y_re[k, x, m:m + rng.integers(1, 6)] = rng.choice([-65536, 65535])
    y_re[1, :, :] = 0            # a zero-filled chirp takes part like any other
    y_re[1, 5, 40] = 60000
    y_im[1, :, :] = 0
    got = ingress.blank(y_re, y_im, threshold, taper)
    want = blank_loop(y_re, y_im, threshold, taper)
    expect(np.array_equal(got[0], want[0]) and np.array_equal(got[1], want[1]),
           "blank differs from the loop at h %d, L %d" % (threshold, taper))
    expect(got[3] == want[2], "blanked count %d, loop %d at h %d, L %d"
           % (got[3], want[2], threshold, taper))

# Tables
expect(ingress.taper_gain()[128] == 65536 and ingress.taper_gain().max() < 2 ** 17,
       "C[128] is 2^16 and C stays below 2^17")
expect(ingress.taper_step(1) == 65536 and ingress.taper_step(2) == 43691,
       "S[1] and S[2]")

# ----------------------------------------------------------------------------
# Bursts in a scene: one inside a chirp, one across a chirp boundary
# ----------------------------------------------------------------------------

nr, taper = 128, 8
inside = kr_scene.Burst(start=5 * nr + 40, length=20, level=-6.0)
across = kr_scene.Burst(start=9 * nr - 12, length=30, level=-6.0)
scene = kr_scene.make_scene(log2_nr=7, log2_nd=5, num_tx=2, noise_rms=4.0,
                            bursts=[inside, across], seed=3,
                            tuning={"INTF_THRESH": 8000, "INTF_TAPER": taper,
                                    "DC_SHIFT": 0})
result = frame.run_scene(scene)
taken = result.frame_input
y = [np.where(taken.filled, 0, part).astype(np.int64)
     for part in (np.real(taken.samples), np.imag(taken.samples))]
_, _, distance, count = ingress.blank(y[0], y[1], 8000, taper)


def runs(k):
    return list(np.flatnonzero(distance[k] == 0))


expect(runs(5) == list(range(40, 60)), "burst inside chirp 5 flagged at %s" % runs(5))
expect(runs(8) == list(range(nr - 12, nr)), "tail of chirp 8 flagged at %s" % runs(8))
expect(runs(9) == list(range(0, 18)), "head of chirp 9 flagged at %s" % runs(9))
flagged_chirps = [k for k in range(distance.shape[0]) if (distance[k] >= 0).any()]
expect(flagged_chirps == [5, 8, 9], "flagged chirps %s" % flagged_chirps)

# Each side of the boundary is tapered in its own chirp only
expect(list(distance[8, nr - 12 - taper:nr - 12]) == list(range(taper, 0, -1)),
       "taper ahead of the straddling burst")
expect(list(distance[9, 18:18 + taper]) == list(range(1, taper + 1)),
       "taper after the straddling burst")
expected_count = 16 * ((20 + 2 * taper) + (12 + taper) + (18 + taper))
expect(count == expected_count and result.status["blanked"] == expected_count,
       "BLANKED %d, expected %d" % (result.status["blanked"], expected_count))

# The lane output is zero over every flagged sample time and unchanged far away
lane = result.lane
for k, times in ((5, range(40, 60)), (8, range(nr - 12, nr)), (9, range(0, 18))):
    expect(not np.any(lane[k][:, list(times)]), "chirp %d not blanked" % k)
plain = dataclasses.replace(scene, tuning=dict(scene.tuning, INTF_THRESH=0))
reference = frame.run_scene(plain)
far = np.ones(distance.shape, dtype=bool)
far &= (distance < 0) | (distance > taper)
expect(np.array_equal(lane.transpose(0, 2, 1)[far], reference.lane.transpose(0, 2, 1)[far]),
       "samples away from the bursts changed")
expect(reference.status["blanked"] == 0, "BLANKED with INTF_THRESH 0")

# The interference preset reports its blanked samples
preset = kr_scene.preset("interference")
res = frame.run_scene(preset)
print("interference preset: BLANKED %d, %d records" % (res.status["blanked"],
                                                         res.status["records"]))
expect(res.status["blanked"] > 0, "interference preset blanks nothing")

for text in failures[:20]:
    print("FAIL", text)
if failures:
    print("FAIL check_blanking: %d failures" % len(failures))
    sys.exit(1)
print("PASS check_blanking")
