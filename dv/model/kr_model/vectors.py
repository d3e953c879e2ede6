# ============================================================================
# vectors.py : vector and memory files for the testbenches
# ============================================================================
"""Writers of the plain-text files that the SystemVerilog testbenches read.

* word files: one hex word per line, for $readmemh
* beat files: "gap tuser tdata" per line, gap in decimal
* memory files: "address word" per line, 32-bit words, hex
* expect files: "address word mask" per line, hex
"""
import os

import numpy as np

BEAT_CHUNK = 1 << 20


def _open(path):
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    return open(path, "w")


def write_words(path, words, width):
    """One hex word of `width` bits per line. Negative values are written in
    two's complement."""
    digits = (width + 3) // 4
    mask = (1 << width) - 1
    with _open(path) as handle:
        for word in np.asarray(words).ravel():
            handle.write("%0*x\n" % (digits, int(word) & mask))


def pack_fields(columns, widths):
    """Pack parallel integer columns into one word per row, first column in
    the most significant bits."""
    rows = len(columns[0])
    out = [0] * rows
    for column, width in zip(columns, widths):
        mask = (1 << width) - 1
        values = np.asarray(column).ravel()
        for i in range(rows):
            out[i] = (out[i] << width) | (int(values[i]) & mask)
    return out


def write_beats(path, beats):
    """Beat file of one AXI4-Stream port."""
    with _open(path) as handle:
        if hasattr(beats, "words"):
            for first in range(0, len(beats), BEAT_CHUNK):
                part = slice(first, first + BEAT_CHUNK)
                handle.writelines(
                    "%d %02x %08x%08x%08x%08x\n" % (g, u, a, b, c, d) for g, u, (d, c, b, a)
                    in zip(beats.gap[part].tolist(), beats.user[part].tolist(),
                           beats.words[part].tolist()))
            return
        for gap, user, data in beats:
            handle.write("%d %02x %032x\n" % (gap, user, data))


def write_mem(path, base, data):
    """Memory file of a byte string placed at `base` (4-byte aligned)."""
    words = np.frombuffer(bytes(data), dtype=np.uint32)
    with _open(path) as handle:
        for i, word in enumerate(words):
            handle.write("%010x %08x\n" % (base + 4 * i, int(word)))


def write_expect(path, regions):
    """Expect file from (base, bytes, mask) regions. `mask` is one 32-bit
    mask for every word, or an array of masks, one per word."""
    with _open(path) as handle:
        for base, data, mask in regions:
            words = np.frombuffer(bytes(data), dtype=np.uint32)
            masks = np.broadcast_to(np.asarray(mask, dtype=np.uint64), words.shape)
            for i, word in enumerate(words):
                handle.write("%010x %08x %08x\n" % (base + 4 * i, int(word), int(masks[i])))


HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def _hex_columns(values, digits):
    """Lower-case hex digits ``[i, digits]`` (ASCII) of unsigned values."""
    shifts = np.arange(4 * (digits - 1), -1, -4, dtype=np.uint64)
    return HEX_DIGITS[(np.asarray(values, dtype=np.uint64)[:, None] >> shifts) & np.uint64(15)]


def expect_lines(addresses, words, masks):
    """Expect-file lines "address word mask" as bytes, the same text as
    "%010x %08x %08x" per line, built without a Python loop."""
    lines = np.full((len(words), 29), ord(" "), dtype=np.uint8)
    lines[:, 0:10] = _hex_columns(addresses, 10)
    lines[:, 11:19] = _hex_columns(words, 8)
    lines[:, 20:28] = _hex_columns(masks, 8)
    lines[:, 28] = ord("\n")
    return lines.tobytes()


def read_words(path):
    """Integers of a word file."""
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]
