# ============================================================================
# check_top.py : model scenes on the shared top-level testbench
# ============================================================================
"""Usage: check_top.py PRESET SEED TX

Writes one scene with its expected image, runs it on tb_kr_rsp and, for a
frame with refined detections, checks the dumped point cloud."""
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
sys.path[:0] = [os.path.join(ROOT, "dv", "top")]

import bench  # noqa: E402
from kr_model import frame, refine  # noqa: E402
import kr_scene  # noqa: E402
from kr_scene.cli import write_scene  # noqa: E402


def main():
    name, seed, tx = sys.argv[1], int(sys.argv[2]), int(sys.argv[3])
    folder = os.path.join(ROOT, "build", "model", "top_%s_%d" % (name, seed))
    os.makedirs(folder, exist_ok=True)
    for old in ("pc_dump.txt", "status_dump.txt"):
        if os.path.exists(os.path.join(folder, old)):
            os.remove(os.path.join(folder, old))
    scene = kr_scene.preset(name, seed=seed, num_tx=tx)
    result = frame.run_scene(scene)
    write_scene(scene, folder, expect=True)
    print("model: BLANKED %d, REFINED %d, %d FFT points" % (
        result.status["blanked"], result.status["refined"], len(result.records)))
    with bench.Bench() as testbench:
        code, output = testbench.run(folder)
    lines = [line for line in output.splitlines() if line.startswith(("compare", "PASS",
                                                                       "FAIL", "%Error"))]
    print("\n".join(lines[-20:]))
    ok = code == 0 and any(line.startswith("PASS") for line in lines)
    if result.refined:
        errors = refine.check_dump(folder)
        for text in errors[:20]:
            print("FAIL", text)
        ok = ok and not errors
    print("PASS check_top" if ok else "FAIL check_top")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
