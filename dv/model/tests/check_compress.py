# ============================================================================
# check_compress.py : cube compression and expansion self-check
# ============================================================================
import hashlib
import json
import sys

import numpy as np

import kr_scene
from kr_model import dfft, fixed, frame, layout, snap

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)


def frame_digest(result):
    """Digest of every expected region, its masks and the kr_snap items."""
    digest = hashlib.sha256()
    for name in sorted(result.regions):
        base, data, mask = result.regions[name]
        digest.update(name.encode())
        digest.update(int(base).to_bytes(8, "little"))
        digest.update(bytes(data))
        digest.update(np.asarray(mask, dtype=np.uint64).tobytes())
    digest.update(json.dumps(result.grids, sort_keys=True).encode())
    return digest.hexdigest()[:32]


# ============================================================================
# M = 16 against the uncompressed model
# ============================================================================

# Digests recorded from the model before CUBE_MANT existed
UNCOMPRESSED = (
    ("targets", dict(seed=4, desc={"pmap_en": 1, "dop_avg_en": 1}),
     "3d6e1bd3985e6c12a401ec81017aadc2"),
    ("tone_noise", dict(desc={"pmap_en": 1}), "9264b09841c8356698b3cc5dbbda25ac"),
    ("dc_edge", dict(log2_nd=9, num_tx=1, desc={"pmap_en": 1}),
     "221571c31cac6e1c0bd8cc73e8c36a52"),
    ("coherent_pair", dict(num_tx=4, desc={"dop_avg_en": 1}),
     "74e98e70fadd357c4383466967cfb3ae"),
)
for name, args, digest in UNCOMPRESSED:
    result = frame.run_scene(kr_scene.preset(name, **args))
    expect(frame_digest(result) == digest, "%s at M 16 differs from the uncompressed model"
           % name)

# ============================================================================
# Packing and expansion rules
# ============================================================================

rng = np.random.default_rng(11)
for mant in (16, 12, 8):
    for bits in range(1, 25):
        top = 1 << (bits - 1)
        block = rng.integers(-top, top, 4)
        block[0] = -top if bits > 1 else -1
        m, e = fixed.block_pack(block, mant)
        expect(e == max(0, bits - mant), "M %d, %d-bit block: exponent %d" % (mant, bits, e))
        if bits <= mant:
            expect(np.array_equal(m, block), "M %d, %d-bit block not exact" % (mant, bits))
        expect(int(np.max(fixed.bits_needed(m))) <= mant, "M %d mantissa too wide" % mant)
        saturated = m == (1 << (mant - 1)) - 1
        expect(np.all((np.abs(m * 2 ** e - block) <= 2 ** e // 2) | saturated),
               "M %d, %d-bit block rounding" % (mant, bits))
        v16, e16 = fixed.expand(m, e, mant)
        expect(np.array_equal(v16 * 2 ** e16, m * 2 ** e), "M %d expansion value" % mant)
        expect(e16 == max(0, bits - 16) and int(np.max(fixed.bits_needed(v16))) <= 16,
               "M %d, %d-bit block: expanded to %d" % (mant, bits, e16))

# Full scale saturates at every M
for mant in (16, 12, 8):
    top = (1 << 23) - 1
    m, e = fixed.block_pack(np.array([top, -top - 1, 0, 1]), mant)
    expect(e == 24 - mant and m[0] == (1 << (mant - 1)) - 1 and m[1] == -(1 << (mant - 1)),
           "M %d full scale gives %s, %d" % (mant, m, e))

# ============================================================================
# Frames at M = 12 and 8
# ============================================================================

for code, mant in ((1, 12), (2, 8)):
    for name, args in (("noise", dict(log2_nd=6)), ("targets", dict(seed=3, num_tx=3))):
        desc = dict(cube_mant=code, pmap_en=1)
        scene = kr_scene.preset(name, desc=desc, **args)
        result = frame.run_scene(scene)
        label = "%s at M %d" % (name, mant)

        # Range pairs: exact when small, rounded to M bits when large
        y = result.range_result.y  # [k, x, r]
        pairs = np.stack([np.real(y), np.imag(y)], axis=-1).astype(np.int64)
        pairs = pairs.reshape(y.shape[0], 16, -1, 4)
        bits = np.max(fixed.bits_needed(pairs), axis=-1)
        e = result.range_result.exponent
        m = result.range_result.mantissa
        m_pairs = np.stack([np.real(m), np.imag(m)], axis=-1).astype(np.int64)
        m_pairs = m_pairs.reshape(pairs.shape)
        expect(np.array_equal(e, np.maximum(0, bits - mant)), label + ": range exponents")
        small = bits <= mant
        expect(np.array_equal(m_pairs[small], pairs[small]), label + ": small pairs not exact")
        saturated = m_pairs == (1 << (mant - 1)) - 1
        expect(np.all((np.abs(m_pairs * (1 << e[..., None]) - pairs)
                       <= (1 << e[..., None]) // 2) | saturated), label + ": range rounding")
        expect(int(np.max(fixed.bits_needed(m_pairs))) <= mant, label + ": range mantissa")
        print("%-16s range pairs stored exactly: %5.1f %%" % (label, 100 * small.mean()))

        # Expanded range exponents are those of the uncompressed frame
        plain = frame.run_scene(kr_scene.preset(name, desc=dict(desc, cube_mant=0), **args))
        _, _, e16 = dfft.expand_range(result.range_cube, result.rexp, mant)
        expect(np.array_equal(e16, plain.rexp), label + ": expanded range exponents")

        # Doppler groups packed from the transform output
        dop = result.doppler
        num_tx, nd, nr, _ = dop.cube.shape
        groups = nd // 8
        y_d = np.stack([np.real(dop.y), np.imag(dop.y)], axis=-1).astype(np.int64)
        y_d = y_d.reshape(num_tx, groups, 8, nr, 16, 2).transpose(0, 1, 3, 4, 2, 5)
        y_d = y_d.reshape(num_tx, groups, nr, 16, 16)
        bits_d = np.max(fixed.bits_needed(y_d), axis=-1)
        e_d = np.maximum(0, bits_d - mant)
        dexp = dop.dexp.transpose(2, 1, 0, 3)  # [t, h, r, x]
        expect(np.array_equal(dexp, np.minimum(31, dop.range_max[:, None] + e_d)),
               label + ": Doppler exponents")
        c = dop.cube
        c_d = np.stack([np.real(c), np.imag(c)], axis=-1).astype(np.int64)
        c_d = c_d.reshape(num_tx, groups, 8, nr, 16, 2).transpose(0, 1, 3, 4, 2, 5)
        c_d = c_d.reshape(num_tx, groups, nr, 16, 16)
        small = bits_d <= mant
        expect(np.array_equal(c_d[small], y_d[small]), label + ": small groups not exact")
        expect(int(np.max(fixed.bits_needed(c_d))) <= mant, label + ": Doppler mantissa")
        print("%-16s Doppler groups stored exactly: %5.1f %%" % (label, 100 * small.mean()))

        # Cube region at M
        base, image, _ = result.regions["cube"]
        expect(len(image) == nr * nd * num_tx * 4 * mant, label + ": cube size")
        expect(np.array_equal(layout.cube_from_image(image, nr, nd, num_tx, mant), c),
               label + ": cube image")

        # kr_snap on the stored cube equals kr_snap on the cube expanded by hand
        if result.cfar.entries:
            stored = dop.dexp
            shift = np.minimum(stored, 16 - mant)
            per_bin = np.repeat(shift.transpose(2, 1, 0, 3), 8, axis=1)  # [t, n, r, x]
            wide = (np.real(c).astype(np.int64) << per_bin) \
                + 1j * (np.imag(c).astype(np.int64) << per_bin)
            plain_desc = dict(scene.desc, cube_mant=0)
            for entry in result.cfar.entries[:4]:
                got, _ = snap.snap_detection(c, stored, scene.rams["cal"], scene.desc,
                                             entry["rbin"], entry["dbin"])
                ref, _ = snap.snap_detection(wide, stored - shift, scene.rams["cal"],
                                             plain_desc, entry["rbin"], entry["dbin"])
                expect(got == ref, label + ": kr_snap expansion at %d, %d"
                       % (entry["rbin"], entry["dbin"]))

for text in failures[:20]:
    print("FAIL", text)
if failures:
    print("FAIL check_compress: %d failures" % len(failures))
    sys.exit(1)
print("PASS check_compress")
