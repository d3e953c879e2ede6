# ============================================================================
# check_precision.py : power-map noise floor against double precision
# ============================================================================
"""Usage: check_precision.py LOG2_NR LOG2_ND"""
import sys

import kr_scene
from kr_model import double, frame

RISE_LIMIT_DB = 0.1
STRONGEST_LIMIT_DB = 1.0
LEVELS = (None, -60.0, -40.0, -20.0, -1.0)

log2_nr, log2_nd = int(sys.argv[1]), int(sys.argv[2])
nr, nd = 1 << log2_nr, 1 << log2_nd
failures = []
print("Nr %d, Nd %d, 12 TX slots, 4 LSB rms noise, DC removal off" % (nr, nd))
print("%-10s %-10s %-14s %-14s %-12s" % ("tone dBFS", "floor dB", "strongest dB",
                                          "floor peak dB", "noise cells"))
for index, level in enumerate(LEVELS):
    targets = [] if level is None else [kr_scene.Target(
        range=nr / 4 + 0.3, doppler=nd / 8 + 0.2, azimuth=0.1, level=level)]
    scene = kr_scene.make_scene(log2_nr=log2_nr, log2_nd=log2_nd, num_tx=12,
                                targets=targets, noise_rms=4.0, seed=100 + index,
                                tuning={"DC_SHIFT": 0})
    result = frame.run_scene(scene)
    rise, strongest, peak, cells = double.precision_figures(scene, result.doppler.power)
    name = "none" if level is None else "%.0f" % level
    print("%-10s %-10.4f %-14.4f %-14.4f %-12d" % (name, rise, strongest, peak, cells))
    # A fall counts as well, because it shows noise rounded away
    if abs(rise) > RISE_LIMIT_DB:
        failures.append("tone %s: floor moved %.4f dB, limit %.1f dB" % (name, rise,
                                                                        RISE_LIMIT_DB))
    if abs(strongest) > STRONGEST_LIMIT_DB:
        failures.append("tone %s: strongest non-target bin off by %.4f dB" % (name, strongest))
    if abs(peak) > STRONGEST_LIMIT_DB:
        failures.append("tone %s: strongest floor bin off by %.4f dB" % (name, peak))

for text in failures:
    print("FAIL", text)
if failures:
    print("FAIL check_precision %d %d" % (nr, nd))
    sys.exit(1)
print("PASS check_precision Nr %d Nd %d" % (nr, nd))
