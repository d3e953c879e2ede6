#!/usr/bin/env python3
# ============================================================================
# test_dfft.py : kr_dfft frames against the reference model
# ============================================================================
import argparse
import fcntl
import hashlib
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from kr_model import dfft, layout, rfft  # noqa: E402

CTX = 1
CTX_NEXT = 2
MANT_CODE = {16: 0, 12: 1, 8: 2}
TOP = "tb_kr_dfft"
FILELIST = "dv/dfft/tb_kr_dfft.f"
HIGH_PAGE = 0x5A << 20
FILL = 0xA5
MEM_BYTES = 16 << 20


def source_files(filelist):
    files = []
    with open(os.path.join(ROOT, filelist)) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                files += source_files(line[3:].strip())
            elif line:
                files.append(line)
    return files


def build_once(build, always=False):
    """One testbench build shared by every test, rebuilt when a source changes."""
    os.makedirs(build, exist_ok=True)
    digest = hashlib.sha256()
    for name in source_files(FILELIST) + [FILELIST, "dv/sim.sh"]:
        with open(os.path.join(ROOT, name), "rb") as handle:
            digest.update(handle.read())
    stamp = os.path.join(build, "stamp")
    with open(os.path.join(build, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not always and os.path.exists(stamp) and open(stamp).read() == digest.hexdigest():
            return True
        proc = subprocess.run(["bash", os.path.join(ROOT, "dv", "sim.sh"), build, TOP, FILELIST,
                               "+build_only"], cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        if proc.returncode != 0:
            print(proc.stdout[-3000:])
            return False
        with open(stamp, "w") as handle:
            handle.write(digest.hexdigest())
    return True


def parse_case(text):
    """log2_nr,log2_nd,num_tx,pmap_en[,mant=M][,next=M][,abort=N][,reset=N]

    mant is the frame's mantissa width (16, 12 or 8), and next runs a second
    frame of the same size at that width right after the first."""
    fields = text.split(",")
    case = dict(log2_nr=int(fields[0]), log2_nd=int(fields[1]), num_tx=int(fields[2]),
                pmap_en=int(fields[3]), mant=16, next=0, abort_at=0, reset_at=0)
    for extra in fields[4:]:
        key, value = extra.split("=")
        if key in ("mant", "next"):
            case[key] = int(value)
        else:
            case[key + "_at"] = int(value)
    for key in ("mant", "next"):
        assert case[key] in MANT_CODE or (key == "next" and case[key] == 0), text
    return case


def make_cube(rng, log2_nr, log2_nd, num_tx, mant=16):
    """Range cube at M = mant from random lane samples through the range
    model."""
    nr, nd = 1 << log2_nr, 1 << log2_nd
    chirps = nd * num_tx
    scale = 2.0 ** rng.uniform(2, 17, size=(chirps, 16, 1))
    noise = rng.normal(size=(chirps, 16, nr)) + 1j * rng.normal(size=(chirps, 16, nr))
    bins = rng.integers(0, nr, size=(1, 16, 1))
    tone = np.exp(2j * np.pi * bins * np.arange(nr) / nr) * rng.uniform(0, 4, size=(chirps, 16, 1))
    lane = np.clip(np.round((noise + tone) * scale), -(1 << 19), (1 << 19) - 1)
    result = rfft.range_fft(np.real(lane).astype(np.int64) + 1j * np.imag(lane).astype(np.int64),
                            log2_nr, mant)
    return rfft.to_cube(result, num_tx, nd)


def place(regions):
    """Byte offsets of the regions, each 4 KB aligned and packed in order."""
    offsets = []
    top = 0
    for size in regions:
        offsets.append(top)
        top += (size + 4095) & ~4095
    assert top <= MEM_BYTES
    return offsets, top


def write_image(path, chunks):
    with open(path, "w") as handle:
        for offset, data in chunks:
            handle.write("@%x\n" % (offset // 32))
            for i in range(0, len(data), 32):
                handle.write("%064x\n" % int.from_bytes(data[i:i + 32], "little"))


def read_image(path, size):
    data = bytearray()
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line or line.startswith("@"):
                continue
            data += int(line, 16).to_bytes(32, "little")
    return bytes(data[:size])


def compare(name, got, want):
    if got == want:
        return 0
    g = np.frombuffer(got, dtype=np.uint8)
    w = np.frombuffer(want, dtype=np.uint8)
    bad = np.nonzero(g != w)[0]
    print("MISMATCH %s: %d bytes differ, first at byte %d (got %02x, want %02x)"
          % (name, len(bad), bad[0], g[bad[0]], w[bad[0]]))
    return 1


def frame_data(rng, case, mant):
    """Stored cube and expected results of one frame at M = mant."""
    log2_nr, log2_nd, num_tx = case["log2_nr"], case["log2_nd"], case["num_tx"]
    cube, rexp = make_cube(rng, log2_nr, log2_nd, num_tx, mant)
    return dict(mant=mant, cube=cube, rexp=rexp,
                cube_bytes=layout.cube_image(cube, mant=mant),
                rexp_bytes=layout.rexp_image(rexp))


def check_frame(name, image, offsets, frame, case, dwin, work, ctx, power_file):
    """Compare one frame's regions and power stream with the model."""
    nr, nd = 1 << case["log2_nr"], 1 << case["log2_nd"]
    desc = dict(log2_nr=case["log2_nr"], log2_nd=case["log2_nd"], num_tx=case["num_tx"],
                pmap_en=case["pmap_en"], cube_mant=MANT_CODE[frame["mant"]])
    expect = dfft.doppler(frame["cube"], frame["rexp"], dwin, desc)
    out_cube, dexp, power = expect.cube, expect.dexp, expect.power
    dexp_size = nr * (nd // 8) * 256
    pmap_size = nr * nd * 4
    cube_size = len(frame["cube_bytes"])
    rexp_size = len(frame["rexp_bytes"])
    failures = 0
    failures += compare(name + "cube", image[offsets[0]:offsets[0] + cube_size],
                        layout.cube_image(out_cube, mant=frame["mant"]))
    failures += compare(name + "range exponents", image[offsets[1]:offsets[1] + rexp_size],
                        frame["rexp_bytes"])
    failures += compare(name + "Doppler exponents", image[offsets[2]:offsets[2] + dexp_size],
                        layout.dexp_image(dexp))
    want_pmap = layout.pmap_image(power) if case["pmap_en"] else bytes([FILL]) * pmap_size
    failures += compare(name + "power map", image[offsets[3]:offsets[3] + pmap_size], want_pmap)

    got_stream = []
    with open(os.path.join(work, power_file)) as handle:
        for line in handle:
            word, rbin, dbin, eor, eof, ctx_got = line.split()
            got_stream.append((int(word, 16), int(rbin), int(dbin), int(eor), int(eof),
                               int(ctx_got)))
    want_stream = [(i["power"], i["rbin"], i["dbin"], i["eor"], i["eof"], i["ctx"])
                   for i in dfft.power_stream(power, ctx=ctx)]
    if got_stream != want_stream:
        first = next((k for k, (g, w) in enumerate(zip(got_stream, want_stream)) if g != w),
                     min(len(got_stream), len(want_stream)))
        print("MISMATCH %spower stream: %d words, want %d, first difference at %d"
              % (name, len(got_stream), len(want_stream), first))
        failures += 1
    return failures


def run_case(index, case, args, build, binary):
    rng = np.random.default_rng(args.seed * 1000 + index)
    log2_nr, log2_nd, num_tx = case["log2_nr"], case["log2_nd"], case["num_tx"]
    nr, nd = 1 << log2_nr, 1 << log2_nd
    frames = [frame_data(rng, case, case["mant"])]
    dwin = rng.integers(0, 1 << 18, size=512)
    if case["next"]:
        frames.append(frame_data(rng, case, case["next"]))

    # Regions of a second frame sit one page step above those of the first
    dexp_size = nr * (nd // 8) * 256
    pmap_size = nr * nd * 4
    cube_size = max(len(f["cube_bytes"]) for f in frames)
    rexp_size = len(frames[0]["rexp_bytes"])
    offsets, top = place([cube_size, rexp_size, dexp_size, pmap_size])
    assert top * len(frames) <= MEM_BYTES
    fill_dexp = bytes([FILL]) * dexp_size
    fill_pmap = bytes([FILL]) * pmap_size
    chunks = []
    for k, frame in enumerate(frames):
        base = [off + k * top for off in offsets]
        chunks += [(base[0], frame["cube_bytes"]), (base[1], frame["rexp_bytes"]),
                   (base[2], fill_dexp), (base[3], fill_pmap)]

    work = os.path.join(build, "case%d" % index)
    os.makedirs(work, exist_ok=True)
    mem_path = os.path.join(work, "mem_in.hex")
    write_image(mem_path, chunks)
    dwin_path = os.path.join(work, "dwin.hex")
    with open(dwin_path, "w") as handle:
        for word in dwin:
            handle.write("%05x\n" % word)

    pages = [HIGH_PAGE + off // 4096 for off in offsets]
    plus = ["+log2_nr=%d" % log2_nr, "+log2_nd=%d" % log2_nd, "+num_tx=%d" % num_tx,
            "+pmap_en=%d" % case["pmap_en"], "+dwin_bank=%d" % (index % 2),
            "+cube_mant=%d" % MANT_CODE[case["mant"]], "+frames=%d" % len(frames),
            "+next_mant=%d" % MANT_CODE.get(case["next"], 0),
            "+next_page_offset=%x" % (top // 4096),
            "+seed=%d" % (args.seed + index), "+read_latency=%d" % args.latency,
            "+rreq_stall=%d" % args.stall, "+rdata_gap=%d" % args.stall,
            "+wreq_stall=%d" % args.stall, "+wdata_stall=%d" % args.stall,
            "+bresp_delay=%d" % args.bresp_delay, "+pw_stall=%d" % args.pw_stall,
            "+abort_at=%d" % case["abort_at"], "+reset_at=%d" % case["reset_at"],
            "+cube_page=%x" % pages[0], "+rexp_page=%x" % pages[1],
            "+dexp_page=%x" % pages[2], "+pmap_page=%x" % pages[3],
            "+dump_beats=%d" % (top * len(frames) // 32), "+mem=%s" % mem_path,
            "+dwin=%s" % dwin_path, "+out=%s" % work] + args.plusarg
    command = [os.path.join(binary, "obj", "V" + TOP), "+verilator+rand+reset+2",
               "+verilator+seed+%d" % (args.seed + index)] + plus
    proc = subprocess.run(command, cwd=build, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    log = proc.stdout
    with open(os.path.join(work, "sim.log"), "w") as handle:
        handle.write(log)
    label = "case %d (Nr %d, Nd %d, T %d, pmap %d, M %d%s%s%s)" % (
        index, nr, nd, num_tx, case["pmap_en"], case["mant"],
        ", then M %d" % case["next"] if case["next"] else "",
        ", abort" if case["abort_at"] else "", ", reset" if case["reset_at"] else "")
    if proc.returncode != 0 or "TB errors 0" not in log:
        print("FAIL %s: simulation failed" % label)
        print("\n".join(log.splitlines()[-25:]))
        return 1, None

    failures = 0
    image = read_image(os.path.join(work, "mem_out.hex"), top * len(frames))
    for k, frame in enumerate(frames):
        name = "frame %d " % k if len(frames) > 1 else ""
        failures += check_frame(name, image, [off + k * top for off in offsets], frame, case,
                                dwin, work, CTX if k == 0 else CTX_NEXT,
                                "power.txt" if k == 0 else "power_next.txt")

    figures = {}
    for line in log.splitlines():
        if line.startswith("frame cycles"):
            parts = line.split()
            figures["cycles"] = int(parts[2])
            figures["samples"] = int(parts[4])
        if line.startswith("steady"):
            figures["steady"] = float(line.split()[1])
        if line.startswith("abort drained"):
            figures["abort"] = line
    rate = figures["samples"] / figures["cycles"]
    print("%s %s: %d cycles, %.3f samples/cycle%s" % (
        "ok" if failures == 0 else "FAIL", label, figures["cycles"], rate,
        ", steady %.3f" % figures["steady"] if "steady" in figures else ""))
    return failures, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--case", action="append", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--latency", type=int, default=64)
    parser.add_argument("--stall", type=int, default=20)
    parser.add_argument("--bresp-delay", type=int, default=200)
    parser.add_argument("--pw-stall", type=int, default=20)
    parser.add_argument("--min-steady", type=float, default=0.0)
    parser.add_argument("--plusarg", action="append", default=[])
    args = parser.parse_args()

    # A gate-level run builds in a folder of its own and always calls the
    # build, because the stamp covers only the RTL sources
    gate_level = bool(os.environ.get("KR_GLS_SOURCES"))
    binary = os.path.join(ROOT, "build", "dfft", "tb_gls" if gate_level else "tb")
    if not build_once(binary, gate_level):
        print("FAIL %s: testbench build failed" % args.name)
        return 1
    build = os.path.join(ROOT, "build", "dfft", args.name)
    os.makedirs(build, exist_ok=True)
    failures = 0
    for index, text in enumerate(args.case):
        bad, figures = run_case(index, parse_case(text), args, build, binary)
        failures += bad
        if figures and args.min_steady > 0.0:
            steady = figures.get("steady", 0.0)
            if steady < args.min_steady:
                print("FAIL steady rate %.3f below %.3f samples/cycle" % (steady, args.min_steady))
                failures += 1
        # A mutant run needs one failing case, and a hung mutant takes each
        # case to its timeout, so it stops at the first
        if failures and os.environ.get("KR_STOP_AT_FAIL") == "1":
            break
    if failures:
        print("FAIL %s: %d failures" % (args.name, failures))
        return 1
    print("PASS %s" % args.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
