# ============================================================================
# cli.py : unit vector files from a scene
# ============================================================================
"""Write the input and expected output files of one unit for a scene.

Usage: python3 -m kr_model.cli UNIT --seed N --out DIR [options]

UNIT is sdf, ingress, rfft, cube, dfft, cfar, snap, afft or frame. Every
unit except sdf runs a kr_scene preset through the frame model and writes
the files of its own boundary. The formats are given in the verification
document (Karratha-RSP Verification Model, section 3).
"""
import argparse
import os
import sys

import numpy as np

from . import fft, frame, layout, vectors


def _hex_words(columns, widths):
    return vectors.pack_fields(columns, widths)


def _write_config(out, scene):
    words = layout.pack_descriptor(scene.desc)
    vectors.write_words(os.path.join(out, "descriptor.hex"), words, 32)
    with open(os.path.join(out, "tuning.txt"), "w") as handle:
        for name, value in scene.tuning.items():
            handle.write("%s %x\n" % (name, value))
    for name, words in scene.rams.items():
        vectors.write_words(os.path.join(out, "%s.hex" % name), words, 32)


def _lane_words(result, lane):
    """Lane sample words {sop, eop, eof, ch[2:0], I[19:0], Q[19:0]}."""
    data = result.lane[:, 8 * lane:8 * lane + 8, :]  # [k, ch, s]
    chirps, _, nr = data.shape
    k, s, ch = np.meshgrid(np.arange(chirps), np.arange(nr), np.arange(8), indexing="ij")
    values = data.transpose(0, 2, 1)
    sop = (s == 0) & (ch == 0)
    eop = (s == nr - 1) & (ch == 7)
    eof = eop & (k == chirps - 1)
    return _hex_words([sop.ravel(), eop.ravel(), eof.ravel(), ch.ravel(),
                       np.real(values).ravel().astype(np.int64),
                       np.imag(values).ravel().astype(np.int64)],
                      [1, 1, 1, 3, 20, 20])


def _rbin_words(result):
    """Range-bin words {eop, eof, bin[10:0], rexp[15..0], iq[15..0]}, chirp
    order, iq[x] = {Q, I}."""
    mant = result.range_result.mantissa  # [k, x, r]
    expo = np.repeat(result.range_result.exponent, 2, axis=2)  # [k, x, r]
    chirps, _, nr = mant.shape
    lines = []
    for k in range(chirps):
        for r in range(nr):
            word = int(r == nr - 1)
            word = (word << 1) | int(r == nr - 1 and k == chirps - 1)
            word = (word << 11) | r
            for x in range(15, -1, -1):
                word = (word << 5) | int(expo[k, x, r])
            for x in range(15, -1, -1):
                value = mant[k, x, r]
                word = (word << 32) | ((int(value.imag) & 0xFFFF) << 16) \
                    | (int(value.real) & 0xFFFF)
            lines.append(word)
    return lines


def _grid_words(items):
    """Grid item words {lo_re[17:0], lo_im[17:0], hi_re[17:0], hi_im[17:0],
    exp[5:0], eod, eor, zero_row, el[3:0], az[6:0], re[17:0], im[17:0]}."""
    names = ["lo_re", "lo_im", "hi_re", "hi_im", "exp", "eod", "eor", "zero_row", "el", "az",
             "re", "im"]
    return _hex_words([[i[name] for i in items] for name in names],
                      [18, 18, 18, 18, 6, 1, 1, 1, 4, 7, 18, 18])


def _det_words(entries):
    """Detection words {index[10:0], rbin[10:0], dbin[8:0], power, noise}."""
    return _hex_words([[e["index"] for e in entries], [e["rbin"] for e in entries],
                       [e["dbin"] for e in entries], [e["power"] for e in entries],
                       [e["noise"] for e in entries]], [11, 11, 9, 32, 32])


def _record_words(records):
    """Point records as one 128-bit word each, word 3 in the top bits."""
    out = []
    for rec in records:
        words = layout.pack_record(rec)
        out.append(sum(w << (32 * i) for i, w in enumerate(words)))
    return out


def _mem_file(out, name, regions):
    """Memory file of (base, bytes) regions."""
    path = os.path.join(out, name)
    with open(path, "w"):
        pass
    for base, data in regions:
        words = np.frombuffer(bytes(data), dtype=np.uint32)
        with open(path, "a") as handle:
            for i, word in enumerate(words):
                handle.write("%010x %08x\n" % (base + 4 * i, int(word)))


def write_sdf(args):
    """Random blocks through the SDF core."""
    rng = np.random.default_rng(args.seed)
    n, c = 1 << args.log2_n, 1 << args.log2_ch
    amp = 2 ** 23 >> min(args.unscaled, args.log2_n)
    x_re = rng.integers(-amp, amp, (args.blocks, n, c))
    x_im = rng.integers(-amp, amp, (args.blocks, n, c))
    o_re, o_im, bins, chans = fft.core_stream(x_re, x_im, args.log2_n, args.log2_ch,
                                              args.unscaled)
    vectors.write_words(os.path.join(args.out, "sdf_in.hex"),
                        _hex_words([x_re.ravel(), x_im.ravel()], [24, 24]), 48)
    vectors.write_words(os.path.join(args.out, "sdf_out.hex"),
                        _hex_words([bins.ravel(), chans.ravel(), o_re.ravel(),
                                    o_im.ravel()], [11, 6, 24, 24]), 65)


def write_unit(args):
    import kr_scene
    scene = kr_scene.preset(args.preset, seed=args.seed, log2_nr=args.log2_nr,
                            log2_nd=args.log2_nd, num_tx=args.tx,
                            desc={"cube_mant": args.cube_mant})
    if args.fault:
        import dataclasses
        scene = dataclasses.replace(scene, beats=kr_scene.inject_fault(
            scene, args.fault, args.fault_chirp))
    result = frame.run_scene(scene)
    out = args.out
    os.makedirs(out, exist_ok=True)
    _write_config(out, scene)
    unit = args.unit
    processed = result.doppler is not None
    bases = layout.region_bases(scene.desc)

    if unit in ("ingress", "frame"):
        for port in range(2):
            vectors.write_beats(os.path.join(out, "stream%d.txt" % port), scene.beats[port])
    if unit == "ingress":
        frame_input = result.frame_input
        with open(os.path.join(out, "acq_end.txt"), "w") as handle:
            handle.write("%d %d %d %d\n" % (frame_input.err, frame_input.chirp, frame_input.sat,
                                             frame_input.blanked))
    if unit in ("ingress", "rfft"):
        for lane in range(2):
            vectors.write_words(os.path.join(out, "lane%d.hex" % lane),
                                _lane_words(result, lane), 46)
    if unit in ("rfft", "cube"):
        vectors.write_words(os.path.join(out, "rbin.hex"), _rbin_words(result), 605)
    if unit == "cube":
        frame.write_expected(scene, out, _only(result, ("cube_range", "rexp")))
    if unit == "dfft" and processed:
        _mem_file(out, "mem_init.txt", [
            (bases["cube"], layout.cube_image(result.range_cube,
                                              layout.frame_mant(scene.desc))),
            (bases["rexp"], layout.rexp_image(result.rexp))])
        frame.write_expected(scene, out, _only(result, ("cube", "dexp", "pmap")))
        vectors.write_words(os.path.join(out, "power.hex"), result.doppler.power, 32)
    if unit == "cfar" and processed:
        vectors.write_words(os.path.join(out, "power.hex"), result.doppler.power, 32)
        vectors.write_words(os.path.join(out, "det.hex"), _det_words(result.cfar.entries), 95)
        with open(os.path.join(out, "det_end.txt"), "w") as handle:
            handle.write("%d %d %d\n" % (len(result.cfar.entries), result.cfar.total,
                                         result.cfar.overflow))
    if unit in ("snap", "afft") and processed:
        vectors.write_words(os.path.join(out, "det.hex"), _det_words(result.cfar.entries), 95)
        items = [item for grid in result.grids for item in grid]
        vectors.write_words(os.path.join(out, "grid.hex"), _grid_words(items), 127)
    if unit == "snap" and processed:
        _mem_file(out, "mem_init.txt", [
            (bases["cube"], layout.cube_image(result.doppler.cube,
                                              layout.frame_mant(scene.desc))),
            (bases["dexp"], layout.dexp_image(result.doppler.dexp))])
    if unit == "afft" and processed:
        vectors.write_words(os.path.join(out, "records.hex"),
                            _record_words(result.records), 128)
    if unit == "frame":
        from kr_scene.cli import write_scene
        write_scene(scene, out, expect=True)
    return result


def _only(result, names):
    """A copy of a FrameResult holding only some regions. ``cube_range``
    stands for the cube as the front end writes it."""
    import copy
    part = copy.copy(result)
    regions = {}
    for name in names:
        if name == "cube_range":
            base = result.regions["cube"][0]
            image = layout.cube_image(result.range_cube, layout.frame_mant(result.desc))
            regions["cube"] = (base, image, 0xFFFFFFFF)
        elif name in result.regions:
            regions[name] = result.regions[name]
    part.regions = regions
    return part


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("unit", choices=("sdf", "ingress", "rfft", "cube", "dfft", "cfar",
                                         "snap", "afft", "frame"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--preset", default="targets")
    parser.add_argument("--log2-nr", type=int, default=7)
    parser.add_argument("--log2-nd", type=int, default=5)
    parser.add_argument("--tx", type=int, default=2)
    parser.add_argument("--fault", default=None)
    parser.add_argument("--fault-chirp", type=int, default=3)
    parser.add_argument("--cube-mant", type=int, choices=(0, 1, 2), default=0,
                        help="CUBE_MANT code (M = 16, 12, 8)")
    parser.add_argument("--log2-n", type=int, default=7, help="sdf: points")
    parser.add_argument("--log2-ch", type=int, default=3, help="sdf: channels")
    parser.add_argument("--unscaled", type=int, default=3, help="sdf: unscaled stages")
    parser.add_argument("--blocks", type=int, default=4, help="sdf: blocks")
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    if args.unit == "sdf":
        write_sdf(args)
    else:
        result = write_unit(args)
        print("status %#x, %s records" % (result.status["status"], result.status["records"]))
    print("%s vectors written to %s" % (args.unit, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
