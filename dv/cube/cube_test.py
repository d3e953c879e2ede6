#!/usr/bin/env python3
# ============================================================================
# cube_test.py : kr_cube stimulus, simulation and layout check
# ============================================================================
"""Feeds range-bin words of several frames to kr_cube and compares the
written memory with the layout of the reference model."""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "common"))

from kr_model import layout  # noqa: E402
import simulate  # noqa: E402


MANT_CODES = {16: 0, 12: 1, 8: 2}


def make_frame(rng, log2_nr, log2_nd, num_tx, chirps, mant=16):
    """Random range spectra and pair exponents of one frame, truncated to
    `chirps` chirps when the frame ends early. Mantissas are M-bit values
    sign-extended to 16 bits, as kr_rfft delivers them."""
    nr, nd = 1 << log2_nr, 1 << log2_nd
    half = 1 << (mant - 1)
    iq = rng.integers(-half, half, size=(num_tx, nd, nr, 16)) + \
        1j * rng.integers(-half, half, size=(num_tx, nd, nr, 16))
    rexp = rng.integers(0, 32, size=(num_tx, nd, nr // 2, 16))
    return {"log2_nr": log2_nr, "log2_nd": log2_nd, "num_tx": num_tx,
            "iq": iq, "rexp": rexp, "chirps": chirps, "mant": mant}


def word_lines(frame, ctx):
    nr, nd, num_tx = 1 << frame["log2_nr"], 1 << frame["log2_nd"], frame["num_tx"]
    iq, rexp = frame["iq"], frame["rexp"]
    re = np.real(iq).astype(np.int64) & 0xFFFF
    im = np.imag(iq).astype(np.int64) & 0xFFFF
    words32 = re | (im << 16)
    lines = []
    for k in range(frame["chirps"]):
        n, t = divmod(k, num_tx)
        for r in range(nr):
            iq_word = 0
            for x in range(16):
                iq_word |= int(words32[t, n, r, x]) << (32 * x)
            exp_word = 0
            for x in range(16):
                exp_word |= int(rexp[t, n, r // 2, x]) << (5 * x)
            eop = int(r == nr - 1)
            eof = int(eop and k == frame["chirps"] - 1)
            lines.append("%d %d %d %d %d %d %020x %0128x" % (ctx, eof, eop, r, t, n, exp_word, iq_word))
    return lines


def expected_memory(frame, cube_page, rexp_page):
    """Map of 32-byte beat address to 256-bit value, for the chirps sent.
    Every element of 4M bytes covers the beats that hold any of its bytes."""
    nr, nd, num_tx = 1 << frame["log2_nr"], 1 << frame["log2_nd"], frame["num_tx"]
    mant = frame.get("mant", 16)
    cube = np.frombuffer(layout.cube_image(frame["iq"], mant=mant), dtype=np.uint8)
    rexp = np.frombuffer(layout.rexp_image(frame["rexp"]), dtype=np.uint8)
    beats = {}
    bins = np.arange(nr)
    for k in range(frame["chirps"]):
        n, t = divmod(k, num_tx)
        offsets = layout.element_offset(bins, n, t, nd, num_tx, mant=mant)
        first = offsets // 32
        last = (offsets + 4 * mant - 1) // 32
        for beat in np.unique(np.concatenate([first, last])):
            start = 32 * int(beat)
            beats[(cube_page << 12) + start] = cube[start:start + 32]
        for g in range(nr // 8):
            offset = layout.rexp_offset(t, n, g, nd, nr)
            for half in range(2):
                start = offset + 32 * half
                beats[(rexp_page << 12) + start] = rexp[start:start + 32]
    return {addr: int.from_bytes(bytes(data), "little") for addr, data in beats.items()}


def cut_rows(frame):
    """Rows of the chirps sent that run past a 4 KB boundary."""
    nr, nd, num_tx = 1 << frame["log2_nr"], 1 << frame["log2_nd"], frame["num_tx"]
    mant = frame.get("mant", 16)
    r_tile = min(8, 2048 // nd)
    starts = np.arange(0, nr, r_tile)
    count = 0
    for k in range(frame["chirps"]):
        n, t = divmod(k, num_tx)
        offsets = layout.element_offset(starts, n, t, nd, num_tx, mant=mant)
        count += int(np.count_nonzero(offsets % 4096 + r_tile * 4 * mant > 4096))
    return count


def compare_memory(expected, written, failures, spare=lambda addr: False, wrong_allowed=False):
    """Adds a failure for beats missing, written outside the expected image or
    a spare region, and, unless allowed, written wrong. Returns the wrong beats."""
    missing = [a for a in expected if a not in written]
    extra = [a for a in written if a not in expected and not spare(a)]
    wrong = [a for a in expected if a in written and written[a] != expected[a]]
    found = [("missing", missing), ("unexpected", extra)]
    if not wrong_allowed:
        found.append(("wrong", wrong))
    for label, items in found:
        if items:
            failures.append("%d %s beats, first at %010x" % (len(items), label, min(items)))
    print("%d beats expected, %d written" % (len(expected), len(written)))
    return wrong


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--frames", default="7:5:2,7:6:3,7:9:1",
                        help="comma list of log2_nr:log2_nd:T[:chirps][:mM], "
                             "for example 7:5:2:m12")
    parser.add_argument("--mant", type=int, default=16, choices=(16, 12, 8),
                        help="mantissa bits M of frames that give none")
    parser.add_argument("--cube-page", type=lambda v: int(v, 0), default=0x100000,
                        help="4 KB page of the first frame's cube")
    parser.add_argument("--word-period", type=int, default=0,
                        help="cycles between scheduled words instead of --word-pct")
    parser.add_argument("--max-wait", type=int, default=-1,
                        help="longest wait of a word behind its slot")
    parser.add_argument("--stall-cycles", type=int, default=0,
                        help="cycles of every stall period with both write channels stalled")
    parser.add_argument("--stall-period", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--word-pct", type=int, default=70)
    parser.add_argument("--aw-pct", type=int, default=60)
    parser.add_argument("--w-pct", type=int, default=70)
    parser.add_argument("--bdelay", type=int, default=200)
    parser.add_argument("--reset-after", type=int, default=-1,
                        help="reset after this many accepted words")
    parser.add_argument("--inject-single", type=int, default=0,
                        help="single-bit errors flipped into the staging RAM")
    parser.add_argument("--inject-double", type=int, default=0,
                        help="double-bit errors flipped into the staging RAM")
    parser.add_argument("--inject-pct", type=int, default=2,
                        help="chance per cycle of an injection into the newest entry")
    parser.add_argument("--filelist", default="dv/cube/tb_kr_cube.f",
                        help="testbench file list, for example one with a gate-level netlist")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    build = os.path.join(ROOT, "build", "ecc", "cube_" + args.name)
    os.makedirs(build, exist_ok=True)

    cfg_lines, lines, expected, done_order, spare_pages = [], [], {}, [], []
    words_before = 0
    cuts_expected = 0
    for index, spec in enumerate(args.frames.split(",")):
        mant = args.mant
        fields = []
        for value in spec.split(":"):
            if value.startswith("m"):
                mant = int(value[1:])
            else:
                fields.append(int(value))
        log2_nr, log2_nd, num_tx = fields[:3]
        full = num_tx << log2_nd
        chirps = fields[3] if len(fields) > 3 else full
        ctx = index % 4
        cube_page = args.cube_page + 0x10000 * index
        rexp_page = 0x800000 + 0x1000 * index
        frame = make_frame(rng, log2_nr, log2_nd, num_tx, chirps, mant)
        if index < 4:
            cfg_lines.append("%d %d %d %d %x %x %d" % (ctx, log2_nr, log2_nd, num_tx, cube_page,
                                                       rexp_page, MANT_CODES[mant]))
        elif index >= 4:
            raise SystemExit("at most four frames, one per context")
        frame_lines = word_lines(frame, ctx)
        lines += frame_lines
        if 0 <= args.reset_after and words_before < args.reset_after:
            # Interrupted by the reset or before it: its writes are not checked
            spare_pages += [cube_page, rexp_page]
        else:
            expected.update(expected_memory(frame, cube_page, rexp_page))
            cuts_expected += cut_rows(frame)
            done_order.append(ctx)
        words_before += len(frame_lines)

    with open(os.path.join(build, "cfg.txt"), "w") as handle:
        handle.write("\n".join(cfg_lines) + "\n")
    with open(os.path.join(build, "words.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    output, failure = simulate.run(
        build, "tb_kr_cube", args.filelist,
        ["+dir=" + build, "+seed=%d" % args.seed, "+word_pct=%d" % args.word_pct,
         "+aw_pct=%d" % args.aw_pct, "+w_pct=%d" % args.w_pct, "+bdelay=%d" % args.bdelay,
         "+reset_after=%d" % args.reset_after, "+inject_single=%d" % args.inject_single,
         "+inject_double=%d" % args.inject_double, "+inject_pct=%d" % args.inject_pct,
         "+word_period=%d" % args.word_period, "+max_wait=%d" % args.max_wait,
         "+stall_cycles=%d" % args.stall_cycles, "+stall_period=%d" % args.stall_period],
        done="SIM-OK")
    print(output)
    failures = [failure] if failure else []

    def spare(addr):
        return any(page << 12 <= addr < (page + 0x10000) << 12 for page in spare_pages)
    written = simulate.read_memory(os.path.join(build, "memory.txt"))
    wrong = compare_memory(expected, written, failures, spare, args.inject_double > 0)
    if args.inject_double > 0:
        # Uncorrected data is written as read: every wrong beat must differ in
        # one or two bits, adding up to the data bits that were flipped
        inject_file = os.path.join(build, "inject.txt")
        data_flips = -1
        if os.path.exists(inject_file):
            with open(inject_file) as handle:
                data_flips = int(handle.read().split()[2])
        flipped = [bin(written[a] ^ expected[a]).count("1") for a in wrong]
        if any(count > 2 for count in flipped) or sum(flipped) != data_flips:
            failures.append("wrong beats differ in %d bits, %d data bits were flipped" %
                            (sum(flipped), data_flips))
        print("%d beats carry uncorrected data bits" % len(wrong))

    cuts_file = os.path.join(build, "cuts.txt")
    if args.reset_after < 0 and os.path.exists(cuts_file):
        with open(cuts_file) as handle:
            cuts = int(handle.read().split()[0])
        print("%d rows cut at a 4 KB boundary, %d expected" % (cuts, cuts_expected))
        if cuts != cuts_expected:
            failures.append("%d rows cut, expected %d" % (cuts, cuts_expected))

    done = []
    done_file = os.path.join(build, "done.txt")
    if os.path.exists(done_file):
        with open(done_file) as handle:
            done = handle.read().split()
        if "R" in done:
            done = done[len(done) - 1 - done[::-1].index("R") + 1:]
        done = [int(v) for v in done]
    if done != done_order:
        failures.append("acq_done order %s, expected %s" % (done, done_order))

    return simulate.verdict(failures, "cube_%s" % args.name)


if __name__ == "__main__":
    sys.exit(main())
