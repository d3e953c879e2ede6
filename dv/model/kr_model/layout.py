# ============================================================================
# layout.py : descriptor, record and memory region packing
# ============================================================================
"""Descriptor, point record and status record packing, and the byte layout
of the cube, exponent tables and power map in memory.

Field names are the lower-case names of the interface specification. Arrays
use these axis orders:

* range cube ``iq[t, n, r, x]``, complex int (I, Q as real, imag)
* range exponents ``rexp[t, n, p, x]`` with p the range-bin pair r // 2
* Doppler exponents ``dexp[r, h, t, x]`` with h the Doppler group n // 8
* power map ``power[r, n]``, Doppler bin in natural order
"""
import numpy as np

from .fixed import mant_bits

# ============================================================================
# Descriptor
# ============================================================================

# name, word, lsb, width
DESCRIPTOR_FIELDS = (
    ("frame_id", 0, 0, 16),
    ("log2_nr", 0, 16, 4),
    ("log2_nd", 0, 20, 4),
    ("num_tx", 0, 24, 4),
    ("pmap_en", 0, 28, 1),
    ("refine_en", 0, 29, 1),
    ("dop_avg_en", 0, 30, 1),
    ("cfar_type_d", 1, 0, 2),
    ("cfar_type_r", 1, 2, 2),
    ("train_d", 1, 4, 5),
    ("guard_d", 1, 9, 4),
    ("train_r", 1, 13, 4),
    ("guard_r", 1, 17, 3),
    ("rank_d", 1, 20, 6),
    ("rank_r", 1, 26, 5),
    ("det_limit", 2, 0, 11),
    ("refine_limit", 2, 11, 11),
    ("record_limit", 3, 0, 11),
    ("log2_naz", 3, 11, 3),
    ("log2_nel", 3, 14, 3),
    ("rwin_bank", 3, 17, 1),
    ("dwin_bank", 3, 18, 1),
    ("cal_bank", 3, 19, 1),
    ("steer_bank", 3, 20, 1),
    ("ucode_bank", 3, 21, 1),
    ("cube_mant", 3, 22, 2),
    ("cube_page", 4, 0, 28),
    ("rexp_page", 5, 0, 28),
    ("dexp_page", 6, 0, 28),
    ("pmap_page", 7, 0, 28),
    ("pc_page", 8, 0, 28),
    ("status_page", 9, 0, 28),
)

DESCRIPTOR_WORDS = 16

# Full-size build. A reduced build fails descriptors above its own sizes.
NR_MAX = 2048
ND_MAX = 512

# Bits that must be zero, per word
RESERVED_MASK = (
    0x80000000, 0x80000000, 0xFFC00000, 0xFF000000,
    0xF0000000, 0xF0000000, 0xF0000000, 0xF0000000,
    0xF0000000, 0xF0000000,
    0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF,
)

CFAR_CA, CFAR_GO, CFAR_SO, CFAR_OS = 0, 1, 2, 3


def default_descriptor(**fields):
    """Descriptor dict with the default frame (Nr 512, Nd 64, T 12).

    The region bases leave room for the largest frame (Nr 2048, Nd 512,
    T 12) above 4 GB."""
    desc = {name: 0 for name, _, _, _ in DESCRIPTOR_FIELDS}
    desc.update(
        log2_nr=9, log2_nd=6, num_tx=12, train_d=8, guard_d=2, train_r=4,
        guard_r=2, rank_d=12, rank_r=6, det_limit=1024, refine_limit=64,
        record_limit=1024, log2_naz=7, log2_nel=3,
        cube_page=0x100000, rexp_page=0x140000, dexp_page=0x150000,
        pmap_page=0x154000, pc_page=0x155000, status_page=0x155010)
    desc.update(fields)
    return desc


def pack_descriptor(desc):
    """16 descriptor words from a field dict (missing fields are zero)."""
    words = [0] * DESCRIPTOR_WORDS
    for name, word, lsb, width in DESCRIPTOR_FIELDS:
        value = int(desc.get(name, 0))
        if value < 0 or value >= (1 << width):
            raise ValueError("descriptor field %s = %d does not fit" % (name, value))
        words[word] |= value << lsb
    return words


def unpack_descriptor(words):
    """Field dict from 16 descriptor words."""
    desc = {}
    for name, word, lsb, width in DESCRIPTOR_FIELDS:
        desc[name] = (int(words[word]) >> lsb) & ((1 << width) - 1)
    return desc


def check_descriptor(words, nr_max=NR_MAX, nd_max=ND_MAX):
    """Failing checks of a fetched descriptor, as a list of strings, on a
    build of kr_rsp with the given NR_MAX and ND_MAX.

    An empty list means the frame is armed. A non-empty list means status
    CFG_ERROR.
    """
    d = unpack_descriptor(words)
    fails = []
    for index, mask in enumerate(RESERVED_MASK):
        if int(words[index]) & mask:
            fails.append("reserved bits set in word %d" % index)
    ranges = (
        ("log2_nr", 7, 11), ("log2_nd", 5, 9), ("num_tx", 1, 12),
        ("train_d", 1, 16), ("guard_d", 0, 8), ("train_r", 1, 8),
        ("guard_r", 0, 4), ("det_limit", 1, 1024),
        ("refine_limit", 0, d["det_limit"]), ("record_limit", 1, 1024),
        ("log2_naz", 3, 7), ("log2_nel", 0, 4),
        ("rank_d", 0, 2 * d["train_d"] - 1), ("rank_r", 0, 2 * d["train_r"] - 1),
        ("cube_mant", 0, 2),
    )
    for name, low, high in ranges:
        if not low <= d[name] <= high:
            fails.append("%s = %d outside %d to %d" % (name, d[name], low, high))
    nd = 1 << d["log2_nd"]
    if 2 * (d["train_d"] + d["guard_d"]) + 1 > nd:
        fails.append("Doppler CFAR window wider than Nd")
    if 1 << d["log2_nr"] > nr_max:
        fails.append("log2_nr = %d above the build's NR_MAX of %d" % (d["log2_nr"], nr_max))
    if 1 << d["log2_nd"] > nd_max:
        fails.append("log2_nd = %d above the build's ND_MAX of %d" % (d["log2_nd"], nd_max))
    return fails


def frame_sizes(desc):
    """(Nr, Nd, T, R, C) of a descriptor dict."""
    nr = 1 << desc["log2_nr"]
    nd = 1 << desc["log2_nd"]
    r_tile = min(8, 2048 // nd)
    return nr, nd, desc["num_tx"], r_tile, 8 // r_tile


def frame_mant(desc):
    """Mantissa width M of a descriptor dict (16 when the field is absent)."""
    return mant_bits(desc.get("cube_mant", 0))


def region_bases(desc):
    """Byte base address of each region."""
    return {
        "cube": desc["cube_page"] << 12,
        "rexp": desc["rexp_page"] << 12,
        "dexp": desc["dexp_page"] << 12,
        "pmap": desc["pmap_page"] << 12,
        "pc": desc["pc_page"] << 12,
        "status": desc["status_page"] << 12,
    }


def region_sizes(desc):
    """Byte size of each region."""
    nr, nd, t, _, _ = frame_sizes(desc)
    return {
        "cube": nr * nd * t * 4 * frame_mant(desc),
        "rexp": (nr // 8) * nd * t * 64,
        "dexp": nr * (nd // 8) * 256,
        "pmap": nr * nd * 4,
        "pc": desc["record_limit"] * 16,
        "status": 64,
    }


# ============================================================================
# Addresses
# ============================================================================

def element_offset(r, n, t, nd, num_tx, mant=16):
    """Byte offset in the cube of the 16-RX element of range bin r, chirp (or
    Doppler bin) n and TX slot t, with M = mant. Works element-wise on
    arrays."""
    r_tile = min(8, 2048 // nd)
    c_tile = 8 // r_tile
    r = np.asarray(r)
    n = np.asarray(n)
    tile = ((r // r_tile) * num_tx + t) * (nd // c_tile) + n // c_tile
    return tile * (32 * mant) + ((n % c_tile) * r_tile + r % r_tile) * (4 * mant)


def cube_offset(r, n, t, x, nd, num_tx, mant=16):
    """Byte offset in the cube of the sample of RX x (2M bits, so x x M / 4
    bytes into its element). Works element-wise on arrays."""
    return (element_offset(r, n, t, nd, num_tx, mant)
            + np.asarray(x) * (mant // 4))


def rexp_offset(t, n, g, nd, nr):
    """Byte offset of the 64-byte range exponent entry of TX slot t, chirp n
    and range group g."""
    return ((t * (nr // 8) + g) * nd + n) * 64


def dexp_offset(r, h, nd):
    """Byte offset of the 256-byte Doppler exponent entry of range bin r and
    Doppler group h."""
    return (r * (nd // 8) + h) * 256


def pmap_offset(r, n, nd):
    """Byte offset of the power word of range bin r, Doppler bin n."""
    return (r * nd + n) * 4


# ============================================================================
# Region images
# ============================================================================

def cube_image(iq, mant=16):
    """Cube region bytes from ``iq[t, n, r, x]`` (M-bit I and Q)."""
    return cube_image_iq(np.real(iq), np.imag(iq), mant).tobytes()


def cube_image_iq(re, im, mant=16):
    """Cube region as a uint8 array from I and Q ``[t, n, r, x]``.

    Only the low M bits of each value are kept. A sample is I in bits M-1:0
    and Q in bits 2M-1:M, an element is 16 samples RX 0 first, tiles run
    range block, TX slot, chirp block, and inside a tile chirp, range bin,
    RX, as cube_offset gives."""
    num_tx, nd, nr, nrx = np.shape(re)
    assert nrx == 16
    r_tile = min(8, 2048 // nd)
    c_tile = 8 // r_tile
    mask = (1 << mant) - 1
    words = np.empty((num_tx, nd, nr, nrx), dtype=np.uint32)
    for t in range(num_tx):
        words[t] = ((np.asarray(re[t]).astype(np.int64) & mask)
                    | ((np.asarray(im[t]).astype(np.int64) & mask) << mant))
    tiles = words.reshape(num_tx, nd // c_tile, c_tile, nr // r_tile, r_tile, nrx)
    del words
    ordered = np.ascontiguousarray(tiles.transpose(3, 0, 1, 2, 4, 5)).reshape(-1)
    if mant == 16:
        return ordered.view(np.uint8)
    # Keep the 2M / 8 low bytes of each little-endian sample word
    samples = ordered.view(np.uint8).reshape(-1, 4)[:, :mant // 4]
    return np.ascontiguousarray(samples).reshape(-1)


def cube_from_image(data, nr, nd, num_tx, mant=16):
    """``iq[t, n, r, x]`` (complex, integer valued) from cube region bytes
    at M = mant, mantissas sign-extended from M bits."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    t, n, r, x = np.meshgrid(np.arange(num_tx), np.arange(nd), np.arange(nr),
                             np.arange(16), indexing="ij")
    offsets = cube_offset(r, n, t, x, nd, num_tx, mant)
    sample = np.zeros(offsets.shape, dtype=np.int64)
    for byte in range(mant // 4):
        sample |= raw[offsets + byte].astype(np.int64) << (8 * byte)
    mask = (1 << mant) - 1
    sign = 1 << (mant - 1)
    re = ((sample & mask) ^ sign) - sign
    im = (((sample >> mant) & mask) ^ sign) - sign
    return re + 1j * im


def rexp_image(rexp):
    """Range exponent region bytes from ``rexp[t, n, p, x]``."""
    num_tx, nd, pairs, _ = rexp.shape
    nr = 2 * pairs
    out = np.zeros((num_tx, nr // 8, nd, 4, 16), dtype=np.uint8)
    # [t, n, g, q, x] -> [t, g, n, q, x]
    out[:] = np.asarray(rexp, dtype=np.uint8).reshape(
        num_tx, nd, nr // 8, 4, 16).transpose(0, 2, 1, 3, 4) & 0x1F
    return out.tobytes()


def rexp_from_image(data, nr, nd, num_tx):
    """``rexp[t, n, p, x]`` from range exponent region bytes."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8).reshape(
        num_tx, nr // 8, nd, 4, 16)
    return raw.transpose(0, 2, 1, 3, 4).reshape(num_tx, nd, nr // 2, 16).astype(np.int64)


def dexp_image(dexp):
    """Doppler exponent region bytes from ``dexp[r, h, t, x]``.

    TX slots past T and bytes 192 to 255 of each entry are zero.
    """
    nr, groups, num_tx, _ = dexp.shape
    out = np.zeros((nr, groups, 256), dtype=np.uint8)
    out[:, :, :num_tx * 16] = (np.asarray(dexp, dtype=np.uint8) & 0x1F).reshape(
        nr, groups, num_tx * 16)
    return out.tobytes()


def dexp_from_image(data, nr, nd, num_tx):
    """``dexp[r, h, t, x]`` from Doppler exponent region bytes."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8).reshape(nr, nd // 8, 256)
    return raw[:, :, :num_tx * 16].reshape(nr, nd // 8, num_tx, 16).astype(np.int64)


def pmap_image(power):
    """Power map region bytes from ``power[r, n]`` (32-bit power words)."""
    return np.asarray(power, dtype=np.uint32).tobytes()


def pmap_from_image(data, nr, nd):
    """``power[r, n]`` from power map region bytes."""
    return np.frombuffer(bytes(data), dtype=np.uint32).reshape(nr, nd).astype(np.int64)


# ============================================================================
# Point and status records
# ============================================================================

FLAG_REFINED = 1 << 0
FLAG_REFINE_SKIPPED = 1 << 1
FLAG_REFINE_REQUESTED = 1 << 2

# name, word, lsb, width, signed
RECORD_FIELDS = (
    ("range", 0, 0, 16, False),
    ("doppler", 0, 16, 16, True),
    ("azimuth", 1, 0, 16, True),
    ("elevation", 1, 16, 16, True),
    ("snr", 2, 0, 16, True),
    ("flags", 2, 16, 8, False),
    ("det_index", 3, 0, 10, False),
    ("src_index", 3, 10, 2, False),
    ("num_src", 3, 12, 4, False),
)


def _pack_fields(fields, table, nwords):
    words = [0] * nwords
    for name, word, lsb, width, _ in table:
        value = int(fields.get(name, 0))
        words[word] |= (value & ((1 << width) - 1)) << lsb
    return words


def _unpack_fields(words, table):
    out = {}
    for name, word, lsb, width, signed in table:
        value = (int(words[word]) >> lsb) & ((1 << width) - 1)
        if signed and value >= 1 << (width - 1):
            value -= 1 << width
        out[name] = value
    return out


def pack_record(rec):
    """Four words of a point record from a field dict."""
    return _pack_fields(rec, RECORD_FIELDS, 4)


def unpack_record(words):
    """Field dict of a point record from its four words."""
    return _unpack_fields(words, RECORD_FIELDS)


STATUS_CODES = {
    "OK": 0x00, "CFG_ERROR": 0x01, "MISSING": 0x10, "TX_SEQ": 0x11,
    "GROUP_SEQ": 0x12, "SHORT_CHIRP": 0x13, "LONG_CHIRP": 0x14,
    "TIMEOUT_LAST": 0x15, "RD_SLVERR": 0x20, "RD_DECERR": 0x21,
    "WR_SLVERR": 0x22, "WR_DECERR": 0x23, "ECC_UNCORR": 0x30,
}

STATUS_FIELDS = (
    ("frame_id", 0, 0, 16, False),
    ("status", 0, 16, 8, False),
    ("list_overflow", 0, 24, 1, False),
    ("record_overflow", 0, 25, 1, False),
    ("records", 1, 0, 32, False),
    ("detections", 2, 0, 32, False),
    ("listed", 3, 0, 32, False),
    ("refined", 4, 0, 32, False),
    ("dropped", 5, 0, 32, False),
    ("saturated", 6, 0, 32, False),
    ("blanked", 7, 0, 32, False),
    ("ecc_corrected", 8, 0, 32, False),
    ("ecc_uncorrected", 9, 0, 32, False),
    ("err_addr_lo", 10, 0, 32, False),
    ("err_addr_hi", 11, 0, 8, False),
    ("err_chirp", 12, 0, 13, False),
    ("proc_cycles", 13, 0, 32, False),
)

# Fields that depend on timing, compared only where a test controls them
STATUS_TIMING_FIELDS = ("proc_cycles",)


def pack_status(fields):
    """16 words of a status record from a field dict."""
    return _pack_fields(fields, STATUS_FIELDS, 16)


def unpack_status(words):
    """Field dict of a status record from its 16 words."""
    return _unpack_fields(words, STATUS_FIELDS)


def words_to_bytes(words):
    """Little-endian bytes of 32-bit words."""
    return np.asarray(words, dtype=np.uint32).tobytes()


def bytes_to_words(data):
    """32-bit words of little-endian bytes."""
    return [int(w) for w in np.frombuffer(bytes(data), dtype=np.uint32)]
