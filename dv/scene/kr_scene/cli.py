# ============================================================================
# cli.py : write scenes for the top-level testbench
# ============================================================================
"""Write the stimulus of one or more frames (and, with --expect, the model's
expected memory image) into a directory that ``tb_kr_rsp`` runs with +DIR=.

Usage: python3 -m kr_scene.cli PRESET --seed N --out DIR [options]
"""
import argparse
import dataclasses
import json
import os

import numpy as np

from kr_model import layout, vectors

from .axis import Beats
from .scene import FAULTS, PRESETS, inject_fault, preset

RING_BASE = 0x00001000
REG_CTRL = 0x008
REG_RING_BASE_LO = 0x010
REG_RING_BASE_HI = 0x014
REG_RING_SIZE = 0x018
REG_RING_TAIL = 0x01C
REG_RING_HEAD = 0x020
REG_IRQ_STATUS = 0x030
REG_DISCARD_COUNT = 0x094
REG_FRAME_COUNT = 0x098
IRQ_DONE, IRQ_OVERFLOW, IRQ_ERROR = 1, 2, 4
PAGE_STRIDE = 0x100000
REGION_PAGES = ("cube_page", "rexp_page", "dexp_page", "pmap_page", "pc_page",
                "status_page")


def frame_gap(scene):
    """Idle cycles placed between two frames: the larger of FRAME_GAP and
    the range FFT flush time, with a margin of 16."""
    return max(scene.tuning["FRAME_GAP"], 8 * scene.nr + 64) + 16


def sequence(scenes):
    """Frames in ring order: frame i gets frame ID i, its regions 4 GB x i
    above the default bases, and the beats of all frames are joined with a
    frame gap between them. Returns (scenes, [Beats, Beats])."""
    placed = []
    for index, scene in enumerate(scenes):
        desc = dict(scene.desc, frame_id=index)
        for name in REGION_PAGES:
            desc[name] = scene.desc[name] + PAGE_STRIDE * index
        placed.append(dataclasses.replace(scene, desc=desc))
    ports = []
    for port in range(2):
        gaps, users, words = [], [], []
        for index, scene in enumerate(placed):
            beats = scene.beats[port]
            gap = beats.gap.copy()
            if index:
                gap[0] = frame_gap(scene)
            gaps.append(gap)
            users.append(beats.user)
            words.append(beats.words)
        ports.append(Beats(np.concatenate(gaps), np.concatenate(users),
                           np.concatenate(words)))
    return placed, ports


def write_scenes(scenes, out, expect=False, frame_limit=4_000_000):
    """Write stream, descriptor, APB and command files of frames that share
    their tuning bank and RAM contents (those of the first scene)."""
    os.makedirs(out, exist_ok=True)
    placed, ports = sequence(scenes)
    first = placed[0]
    for port in range(2):
        vectors.write_beats(os.path.join(out, "stream%d.txt" % port), ports[port])
    ring = b"".join(layout.words_to_bytes(layout.pack_descriptor(s.desc)) for s in placed)
    vectors.write_mem(os.path.join(out, "descriptor.txt"), RING_BASE, ring)
    with open(os.path.join(out, "apb.txt"), "w") as handle:
        for offset, data in first.apb_writes():
            handle.write("W %03x %08x\n" % (offset, data))
    meta = [dict(seed=s.seed, desc=s.desc, tuning=s.tuning, noise_rms=s.noise_rms,
                 saturated=s.saturated,
                 targets=[dataclasses.asdict(t) for t in s.targets],
                 bursts=[dataclasses.asdict(b) for b in s.bursts]) for s in placed]
    with open(os.path.join(out, "scene.json"), "w") as handle:
        json.dump(meta, handle, indent=1)

    compares = []
    reads = []
    dumps = []
    if expect:
        from kr_model import frame
        irq = IRQ_DONE
        leftovers = []
        for index, scene in enumerate(placed):
            prefix = "f%d_" % index if len(placed) > 1 else ""
            result = frame.run_scene(scene)
            compares += frame.write_expected(scene, out, result, prefix=prefix)
            if result.refined:
                # Refined records land in completion order, so the point cloud
                # is dumped and checked by python3 -m kr_model.refine
                bases = layout.region_bases(scene.desc)
                dumps.append((bases["pc"], 4 * scene.desc["record_limit"],
                              prefix + "pc_dump.txt"))
                dumps.append((bases["status"], 16, prefix + "status_dump.txt"))
            status = result.status
            if status["status"] != 0:
                irq |= IRQ_ERROR
            if status["list_overflow"] or status["record_overflow"]:
                irq |= IRQ_OVERFLOW
            leftovers.append(result.frame_input.leftover if result.frame_input else 0)
        reads.append((REG_FRAME_COUNT, len(placed), 0xFFFFFFFF))
        reads.append((REG_RING_HEAD, len(placed), 0x1FFF))
        reads.append((REG_IRQ_STATUS, irq, 0x7))
        # Leftover chirps of an earlier failed frame may meet the next frame
        # armed or not, so the count is only checked when none precede the last
        mask = 0 if any(leftovers[:-1]) else 0xFFFFFFFF
        reads.append((REG_DISCARD_COUNT, leftovers[-1], mask))

    log2_entries = max(1, int(np.ceil(np.log2(len(placed) + 1))))
    with open(os.path.join(out, "commands.txt"), "w") as handle:
        handle.write("LOAD descriptor.txt\n")
        handle.write("W %03x %08x\n" % (REG_RING_BASE_LO, RING_BASE))
        handle.write("W %03x %08x\n" % (REG_RING_BASE_HI, 0))
        handle.write("W %03x %08x\n" % (REG_RING_SIZE, log2_entries))
        for offset, data in first.apb_writes():
            handle.write("W %03x %08x\n" % (offset, data))
        handle.write("W %03x %08x\n" % (REG_CTRL, 1))
        handle.write("W %03x %08x\n" % (REG_RING_TAIL, len(placed)))
        handle.write("STREAM 0 stream0.txt\n")
        handle.write("STREAM 1 stream1.txt\n")
        handle.write("FRAMES %d %d\n" % (len(placed), frame_limit * len(placed)))
        if reads:
            handle.write("DRAIN %d\n" % frame_limit)
            handle.write("WAIT 200\n")
        for offset, value, mask in reads:
            handle.write("R %03x %08x %08x\n" % (offset, value, mask))
        if reads:
            handle.write("IRQ %x\n" % reads[2][1])
        for name in compares:
            handle.write("COMPARE %s\n" % name)
        for address, count, name in dumps:
            handle.write("DUMP %010x %d %s\n" % (address, count, name))
        handle.write("END\n")


def write_scene(scene, out, expect=False, frame_limit=4_000_000):
    """write_scenes for a single frame."""
    write_scenes([scene], out, expect, frame_limit)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("preset", choices=PRESETS)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=1,
                        help="frames in sequence, seeds N to N + frames - 1")
    parser.add_argument("--log2-nr", type=int, default=7)
    parser.add_argument("--log2-nd", type=int, default=5)
    parser.add_argument("--tx", type=int, default=2)
    parser.add_argument("--pace", choices=("burst", "paced"), default="burst")
    parser.add_argument("--pmap", action="store_true", help="set PMAP_EN")
    parser.add_argument("--cube-mant", type=int, choices=(0, 1, 2), default=0,
                        help="CUBE_MANT code (M = 16, 12, 8)")
    parser.add_argument("--fault", choices=FAULTS, default=None,
                        help="input fault in the first frame")
    parser.add_argument("--fault-chirp", type=int, default=3)
    parser.add_argument("--expect", action="store_true",
                        help="also write the model's expected memory image")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.fault == "missing" and args.frames > 1:
        # The late chirp follows an idle time longer than FRAME_GAP, so it
        # starts the next armed frame, which the model of one frame does not follow
        parser.error("--fault missing needs --frames 1")
    scenes = []
    for index in range(args.frames):
        scene = preset(args.preset, seed=args.seed + index, log2_nr=args.log2_nr,
                       log2_nd=args.log2_nd, num_tx=args.tx, pace=args.pace,
                       desc={"pmap_en": int(args.pmap), "cube_mant": args.cube_mant})
        if args.fault and index == 0:
            scene = dataclasses.replace(scene, beats=inject_fault(scene, args.fault,
                                                                  args.fault_chirp))
        scenes.append(scene)
    write_scenes(scenes, args.out, expect=args.expect)
    print("scene %s, %d frames from seed %d, written to %s" % (args.preset, args.frames,
                                                              args.seed, args.out))


if __name__ == "__main__":
    main()
