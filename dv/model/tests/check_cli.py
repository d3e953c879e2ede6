# ============================================================================
# check_cli.py : vector writers and scene command scripts
# ============================================================================
import os
import subprocess
import sys

import numpy as np

import kr_scene
from kr_model import frame, layout

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
OUT = os.path.join(ROOT, "build", "model", "check_cli")
ENV = dict(os.environ, PYTHONPATH="dv/model:dv/scene")
failures = []


def run(*args):
    proc = subprocess.run([sys.executable, "-m"] + list(args), cwd=ROOT, env=ENV,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode:
        failures.append("%s: %s" % (" ".join(args), proc.stdout.strip()[-300:]))


def lines(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


# Unit vectors
for unit in ("sdf", "ingress", "rfft", "cube", "dfft", "cfar", "snap", "afft"):
    run("kr_model.cli", unit, "--seed", "3", "--out", os.path.join(OUT, unit))
rbin = lines(os.path.join(OUT, "rfft", "rbin.hex"))
if len(rbin) != 2 * 32 * 128:
    failures.append("rbin.hex has %d words" % len(rbin))
lane = lines(os.path.join(OUT, "ingress", "lane0.hex"))
if len(lane) != 2 * 32 * 128 * 8:
    failures.append("lane0.hex has %d words" % len(lane))

# Two paced frames with their command script
out = os.path.join(OUT, "frames")
run("kr_scene.cli", "targets", "--frames", "2", "--pace", "paced", "--pmap", "--expect",
    "--out", out)
commands = [c[0] for c in lines(os.path.join(out, "commands.txt"))]
for op in ("LOAD", "STREAM", "FRAMES", "DRAIN", "R", "IRQ", "COMPARE", "END"):
    if op not in commands:
        failures.append("commands.txt lacks %s" % op)
ring = lines(os.path.join(out, "descriptor.txt"))
words = [int(w, 16) for _, w in ring]
for index in range(2):
    desc = layout.unpack_descriptor(words[16 * index:16 * index + 16])
    if desc["frame_id"] != index or layout.check_descriptor(words[16 * index:16 * index + 16]):
        failures.append("descriptor %d" % index)
beats = lines(os.path.join(out, "stream0.txt"))
starts = [i for i, b in enumerate(beats) if int(b[1], 16) & 1]
if len(beats) != 2 * 2 * 32 * 128 * 2 or len(starts) != 2 * 64:
    failures.append("stream0.txt has %d beats and %d chirp starts" % (len(beats), len(starts)))
if int(beats[starts[64]][0]) < 8 * 128 + 64:
    failures.append("frame gap %s" % beats[starts[64]][0])

# The expect files hold the model's regions
scene = kr_scene.preset("targets", seed=1, pace="paced", desc={"pmap_en": 1})
result = frame.run_scene(scene)
expect = lines(os.path.join(out, "f0_expect_pmap.txt"))
power = np.array([int(w, 16) for _, w, _ in expect]).reshape(scene.nr, scene.nd)
if not np.array_equal(power, result.doppler.power):
    failures.append("f0_expect_pmap.txt differs from the model")

for text in failures:
    print("FAIL", text)
if failures:
    print("FAIL check_cli")
    sys.exit(1)
print("PASS check_cli")
