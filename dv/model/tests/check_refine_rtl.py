# ============================================================================
# check_refine_rtl.py : kr_refine on frame-model requests
# ============================================================================
"""Runs the requests and FFT records of refine scenes through the kr_refine
testbench and checks its output with the frame model's point-cloud check."""
import os
import subprocess
import sys

import kr_scene
from kr_model import frame, refine

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
BUILD = os.path.join(ROOT, "build", "model", "refine_rtl")
SCENES = [(4, 1), (4, 2), (4, 3), (8, 1), (8, 2), (8, 3)]
LOG2_ND = 6                      # fixed by the kr_refine testbench


def signed16(value):
    return ((int(value) & 0xFFFF) ^ 0x8000) - 0x8000


def write_frames(path, results):
    with open(path, "w") as handle:
        for scene, result in results:
            tuning = scene.tuning
            handle.write("F %d %d %d %d %d %d\n" % (
                scene.desc["log2_naz"], 0, tuning["ORDER_THRESH"], tuning["MUSIC_STEP"],
                len(result.requests), len(result.records)))
            for beats in result.requests:
                det = beats[0]["det"]
                handle.write("Q %d %d %d %d %d %d %d\n" % (
                    beats[0]["az_fft"], beats[0]["el_fft"], beats[0]["snr"], det["rbin"],
                    det["dbin"], det["index"], len(beats)))
                for beat in beats:
                    handle.write("%d %d\n" % (beat["re"], beat["im"]))
            for rec in result.records:
                handle.write("P %d %d %d %d %d %d %d %d %d\n" % (
                    rec["range"], rec["doppler"], rec["azimuth"], rec["elevation"], rec["snr"],
                    rec["flags"], rec["det_index"], rec["src_index"], rec["num_src"]))


def read_output(path):
    """Records of the last attempt of each frame, and whether eof came last."""
    frames = {}
    current = None
    for line in open(path):
        parts = line.split()
        if not parts:
            continue
        if parts[0] in ("S", "A"):
            current = int(parts[1])
            frames[current] = []
        elif parts[0] == "O":
            frames[current].append([int(v) for v in parts[1:]])
    out = {}
    for index, items in frames.items():
        records = [dict(range=v[2] & 0xFFFF, doppler=signed16(v[3]), azimuth=signed16(v[4]),
                        elevation=signed16(v[5]), snr=signed16(v[6]), flags=v[7] & 0xFF,
                        det_index=v[8] & 0x3FF, src_index=v[9] & 3, num_src=v[10] & 0xF)
                   for v in items if v[1] == 0]
        eof_last = bool(items) and items[-1][1] == 1 and sum(v[1] for v in items) == 1
        out[index] = (records, eof_last)
    return out


def main():
    os.makedirs(BUILD, exist_ok=True)
    results = []
    for tx, seed in SCENES:
        scene = kr_scene.preset("refine", num_tx=tx, seed=seed, log2_nd=LOG2_ND,
                                desc=dict(refine_limit=4))
        results.append((scene, frame.run_scene(scene)))
    write_frames(os.path.join(BUILD, "frames.txt"), results)
    for length in (16, 8):
        with open(os.path.join(BUILD, "steer%d.hex" % length), "w") as handle:
            for word in refine.steer_words(length):
                handle.write("%05x\n" % word)
    with open(os.path.join(BUILD, "jacobi.hex"), "w") as handle:
        for word in kr_scene.scene.solver_program():
            handle.write("%08x\n" % word)

    requests = sum(len(r.requests) for _, r in results)
    proc = subprocess.run([os.path.join(ROOT, "dv", "sim.sh"), BUILD, "tb_kr_refine",
                           "dv/refine/tb_kr_refine.f", "+ucode=" + os.path.join(BUILD,
                                                                                  "jacobi.hex"),
                           "+stall_pct=30", "+max_cycles=%d" % (200000 + 120000 * requests)],
                          cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sys.stdout.write(proc.stdout[-1500:])
    if proc.returncode != 0 or "DONE" not in proc.stdout or "%Error" in proc.stdout:
        print("FAIL simulation")
        return 1

    failures = []
    got = read_output(os.path.join(BUILD, "got.txt"))
    for index, (scene, result) in enumerate(results):
        records, eof_last = got.get(index, ([], False))
        if not eof_last:
            failures.append("frame %d: eof missing or not last" % index)
        errors, _ = refine.check_point_cloud(records, result.records, result.refined, 1024)
        failures += ["frame %d: %s" % (index, text) for text in errors]
        for exp in result.refined:
            hw = sorted(r["azimuth"] for r in records if r["det_index"] == exp.index)
            print("frame %d detection %d: sources %s, double precision %s, allowed %s"
                  % (index, exp.index, hw, sorted(round(a) for a in exp.azimuths),
                     sorted(exp.allowed)))
    for text in failures[:20]:
        print("FAIL", text)
    print("FAIL check_refine_rtl" if failures else "PASS check_refine_rtl")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
