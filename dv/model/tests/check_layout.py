# ============================================================================
# check_layout.py : descriptor, record and region layout self-check
# ============================================================================
import sys

import numpy as np

from kr_model import layout

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)


# Descriptor round trip
rng = np.random.default_rng(5)
for _ in range(200):
    desc = {name: int(rng.integers(0, 1 << width))
            for name, _, _, width in layout.DESCRIPTOR_FIELDS}
    words = layout.pack_descriptor(desc)
    expect(layout.unpack_descriptor(words) == desc, "descriptor round trip")
    expect(all(w & m == 0 for w, m in zip(words, layout.RESERVED_MASK)),
           "descriptor field lands on a reserved bit")

# Descriptor checks, one failing field at a time
base = layout.default_descriptor()
expect(layout.check_descriptor(layout.pack_descriptor(base)) == [], "default fails")
bad_values = dict(log2_nr=(6, 12), log2_nd=(4, 10), num_tx=(0, 13),
                  train_d=(0, 17), guard_d=(9,), train_r=(0, 9), guard_r=(5,),
                  det_limit=(0, 1025), record_limit=(0, 1025), log2_naz=(2,),
                  log2_nel=(5,), rank_d=(16,), rank_r=(8,), cube_mant=(3,))
for name, values in bad_values.items():
    for value in values:
        desc = dict(base, **{name: value})
        expect(layout.check_descriptor(layout.pack_descriptor(desc)) != [],
               "%s = %d passes" % (name, value))
desc = dict(base, refine_limit=base["det_limit"] + 1, det_limit=base["det_limit"])
desc["det_limit"] = 10
desc["refine_limit"] = 11
expect(layout.check_descriptor(layout.pack_descriptor(desc)) != [], "refine limit")
desc = dict(base, log2_nd=5, train_d=12, guard_d=4, rank_d=0)
expect(layout.check_descriptor(layout.pack_descriptor(desc)) != [], "window 33 > 32")
desc = dict(base, log2_nd=5, train_d=11, guard_d=4, rank_d=0)
expect(layout.check_descriptor(layout.pack_descriptor(desc)) == [], "window 31 <= 32")
for word, mask in enumerate(layout.RESERVED_MASK):
    bit = mask & -mask
    words = layout.pack_descriptor(base)
    words[word] |= bit
    expect(layout.check_descriptor(words) != [], "reserved bit of word %d" % word)

# Sizes above a reduced build
for fields, build, passes in ((dict(log2_nr=9, log2_nd=6), (512, 64), True),
                              (dict(log2_nr=10, log2_nd=6), (512, 64), False),
                              (dict(log2_nr=9, log2_nd=7), (512, 64), False),
                              (dict(log2_nr=11, log2_nd=9), (2048, 512), True),
                              (dict(log2_nr=11, log2_nd=9), (2048, 256), False)):
    fails = layout.check_descriptor(layout.pack_descriptor(dict(base, **fields)), *build)
    expect((fails == []) == passes, "%s on NR_MAX %d, ND_MAX %d: %s" % (fields, *build, fails))

for code in (1, 2):
    desc = dict(base, cube_mant=code)
    expect(layout.check_descriptor(layout.pack_descriptor(desc)) == [],
           "cube_mant = %d fails" % code)
words = layout.pack_descriptor(dict(base, cube_mant=2))
expect(words[3] >> 22 & 3 == 2, "cube_mant not at word 3 bits 23:22")
for bit in range(24, 32):
    words = layout.pack_descriptor(base)
    words[3] |= 1 << bit
    expect(layout.check_descriptor(words) != [], "word 3 bit %d not reserved" % bit)

# Cube address against the interface formula
for nd in (32, 64, 128, 256, 512):
    r_tile = min(8, 2048 // nd)
    c_tile = 8 // r_tile
    for _ in range(200):
        r, n, t, x = (int(rng.integers(0, 256)), int(rng.integers(0, nd)),
                      int(rng.integers(0, 12)), int(rng.integers(0, 16)))
        ref = (((r // r_tile) * 12 + t) * (nd // c_tile) + n // c_tile) * 512 \
            + ((n % c_tile) * r_tile + r % r_tile) * 64 + x * 4
        expect(int(layout.cube_offset(r, n, t, x, nd, 12)) == ref, "cube offset")
        for mant in (16, 12, 8):
            element = (((r // r_tile) * 12 + t) * (nd // c_tile) + n // c_tile) \
                * 32 * mant + ((n % c_tile) * r_tile + r % r_tile) * 4 * mant
            expect(int(layout.element_offset(r, n, t, nd, 12, mant)) == element,
                   "element offset at M %d" % mant)
            expect(int(layout.cube_offset(r, n, t, x, nd, 12, mant))
                   == element + 2 * mant * x // 8, "cube offset at M %d" % mant)

# Compressed cube images: sizes, bit positions, round trip, exactly-once bytes
for mant in (16, 12, 8):
    for nr, nd, num_tx in ((128, 32, 2), (128, 512, 1)):
        top = 1 << (mant - 1)
        iq = rng.integers(-top, top, (num_tx, nd, nr, 16)) \
            + 1j * rng.integers(-top, top, (num_tx, nd, nr, 16))
        image = layout.cube_image(iq, mant)
        desc = dict(base, log2_nr=nr.bit_length() - 1, log2_nd=nd.bit_length() - 1,
                    num_tx=num_tx, cube_mant={16: 0, 12: 1, 8: 2}[mant])
        expect(len(image) == layout.region_sizes(desc)["cube"]
               == nr * nd * num_tx * 4 * mant, "cube size at M %d" % mant)
        expect(np.array_equal(layout.cube_from_image(image, nr, nd, num_tx, mant), iq),
               "cube round trip at M %d, Nd %d" % (mant, nd))
        t, n, r = num_tx - 1, nd - 3, nr - 5
        start = int(layout.element_offset(r, n, t, nd, num_tx, mant))
        bits = int.from_bytes(image[start:start + 4 * mant], "little")
        for x in range(16):
            sample = bits >> (2 * mant * x)
            value_i = int(np.real(iq[t, n, r, x])) & ((1 << mant) - 1)
            value_q = int(np.imag(iq[t, n, r, x])) & ((1 << mant) - 1)
            expect(sample & ((1 << mant) - 1) == value_i
                   and (sample >> mant) & ((1 << mant) - 1) == value_q,
                   "sample bits of RX %d at M %d" % (x, mant))
        t, n, r, x = np.meshgrid(np.arange(num_tx), np.arange(nd), np.arange(nr),
                                 np.arange(16), indexing="ij")
        offsets = layout.cube_offset(r, n, t, x, nd, num_tx, mant).ravel()
        expect(np.array_equal(np.sort(offsets),
                              np.arange(0, nr * nd * num_tx * 4 * mant, mant // 4)),
               "cube samples not exactly once at M %d" % mant)

# Region images: round trip and exactly-once coverage
for nr, nd, num_tx in ((128, 32, 1), (128, 32, 3), (256, 512, 2), (2048, 32, 1)):
    iq = rng.integers(-32768, 32768, (num_tx, nd, nr, 16)) \
        + 1j * rng.integers(-32768, 32768, (num_tx, nd, nr, 16))
    image = layout.cube_image(iq)
    expect(len(image) == nr * nd * num_tx * 64, "cube size")
    expect(np.array_equal(layout.cube_from_image(image, nr, nd, num_tx), iq),
           "cube round trip %d %d %d" % (nr, nd, num_tx))
    t, n, r, x = np.meshgrid(np.arange(num_tx), np.arange(nd), np.arange(nr),
                             np.arange(16), indexing="ij")
    offsets = layout.cube_offset(r, n, t, x, nd, num_tx).ravel()
    expect(np.array_equal(np.sort(offsets), np.arange(0, nr * nd * num_tx * 64, 4)),
           "cube addresses not exactly once")

    rexp = rng.integers(0, 32, (num_tx, nd, nr // 2, 16))
    image = layout.rexp_image(rexp)
    expect(np.array_equal(layout.rexp_from_image(image, nr, nd, num_tx), rexp),
           "rexp round trip")
    t, n, g, q, x = 1 % num_tx, 3, 2, 1, 5
    offset = layout.rexp_offset(t, n, g, nd, nr) + 16 * q + x
    expect(image[offset] == rexp[t, n, 4 * g + q, x], "rexp byte position")

    dexp = rng.integers(0, 32, (nr, nd // 8, num_tx, 16))
    image = layout.dexp_image(dexp)
    expect(len(image) == nr * (nd // 8) * 256, "dexp size")
    expect(np.array_equal(layout.dexp_from_image(image, nr, nd, num_tx), dexp),
           "dexp round trip")
    raw = np.frombuffer(image, dtype=np.uint8).reshape(nr, nd // 8, 256)
    expect(not raw[:, :, num_tx * 16:].any(), "dexp padding not zero")

    power = rng.integers(0, 1 << 32, (nr, nd))
    expect(np.array_equal(layout.pmap_from_image(layout.pmap_image(power), nr, nd),
                          power), "power map round trip")

# Records
for _ in range(200):
    rec = dict(range=int(rng.integers(0, 2048)), doppler=int(rng.integers(-256, 256)),
               azimuth=int(rng.integers(-32768, 32768)),
               elevation=int(rng.integers(-32768, 32768)),
               snr=int(rng.integers(-32768, 32768)), flags=int(rng.integers(0, 8)),
               det_index=int(rng.integers(0, 1024)), src_index=int(rng.integers(0, 3)),
               num_src=int(rng.integers(1, 4)))
    expect(layout.unpack_record(layout.pack_record(rec)) == rec, "record round trip")
words = layout.pack_record(dict(range=0x123, doppler=-2, azimuth=1, elevation=-1,
                                snr=0x80, flags=5, det_index=0x3FF, src_index=2,
                                num_src=3))
expect(words == [0xFFFE0123, 0xFFFF0001, 0x00050080, 0x00003BFF], "record bits")
status = layout.pack_status(dict(frame_id=0xBEEF, status=0x14, record_overflow=1,
                                 err_chirp=0x1FFF, err_addr_hi=0xAB))
expect(status[0] == 0x0214BEEF and status[12] == 0x1FFF and status[11] == 0xAB,
       "status bits")

for text in failures[:20]:
    print("FAIL", text)
if failures:
    print("FAIL check_layout: %d failures" % len(failures))
    sys.exit(1)
print("PASS check_layout")
