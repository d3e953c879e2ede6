# ============================================================================
# refine.py : refinement requests and expected refined records
# ============================================================================
"""Request beats and the expected outcome of the refinement path for the
detections that a frame sends for refinement.

The requests are bit-exact. The refined records are not: their expected
number of sources and azimuths come from the double-precision algorithm of
dv/refine/refine_double.py on the exact covariance of each request, with the
tolerances below, and ``check_point_cloud`` compares a point cloud read back
from memory against them.
"""
import dataclasses
import os
import sys

import numpy as np

from .layout import FLAG_REFINE_REQUESTED, FLAG_REFINE_SKIPPED, FLAG_REFINED

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))), "refine"))
import refine_double as rd  # noqa: E402

MAX_ELEMENTS = 32
STEER_POINTS = 512
STEER_ELEMENTS = 16
STEER_WORDS = STEER_POINTS * STEER_ELEMENTS

# Tolerances of a refined record against double precision
AZIMUTH_TOL = 64                 # LSB of 2^-16 cycle per element
EIGEN_ERROR = 2.0 ** -16         # solver eigenvalue error, fraction of the largest
SUBSPACE_ANGLE = 1e-3            # solver noise-subspace principal angle, rad
SPECTRUM_FLOOR = 2.0 ** -16      # fixed-point projection error of one point


@dataclasses.dataclass
class RefineExpect:
    """Expected outcome of one request.

    fields     : record fields that must match exactly (range, doppler,
                 elevation, snr, det_index)
    az_fft     : AZIMUTH of the FFT point, used by a fallback record
    kmax       : model order of the double-precision algorithm
    num_src    : sources of the double-precision algorithm (0 gives a fallback)
    azimuths   : its record azimuths in 2^-16 cycle per element, SRC_INDEX order
    candidates : azimuths of every local minimum that may be kept
    allowed    : source counts the path may report (0 stands for a fallback)
    """
    index: int
    fields: dict
    az_fft: int
    kmax: int
    num_src: int
    azimuths: list
    candidates: list
    allowed: set
    covariance: np.ndarray = None
    spectrum: np.ndarray = None


def elements(log2_naz):
    """Uniform element count M of a request."""
    return min(MAX_ELEMENTS, 1 << log2_naz)


def request_beats(items, info, record, entry, desc):
    """Beats of the request of one detection, as kr_afft sends them.

    items : grid items of the detection, info : afft_detection info,
    record : the detection's FFT record fields, entry : its list entry.
    The centre row goes first with dop 0 and, when the frame has DOP_AVG_EN
    set, bin n-1 follows with dop 1 and bin n+1 with dop 2, each as elements
    0 to M-1 of grid row e0.
    """
    count = elements(desc["log2_naz"])
    e0 = info["e0"]
    fields = [("re", "im"), ("lo_re", "lo_im"), ("hi_re", "hi_im")]
    if not desc.get("dop_avg_en"):
        fields = fields[:1]
    rows = np.zeros((len(fields), count), dtype=complex)
    for item in items:
        if item["el"] == e0 and not item["zero_row"] and item["az"] < count:
            for dop, (re, im) in enumerate(fields):
                rows[dop][item["az"]] = complex(item.get(re, 0), item.get(im, 0))
    beats = []
    total = len(fields) * count
    for dop, row in enumerate(rows):
        for elem in range(count):
            beats.append(dict(re=int(row[elem].real), im=int(row[elem].imag), elem=elem,
                              dop=dop, exp=items[0]["exp"],
                              last=int(dop * count + elem == total - 1),
                              az_fft=record["azimuth"], el_fft=record["elevation"],
                              snr=record["snr"], det=dict(entry)))
    return beats


def request_rows(beats):
    """Samples of a request as a D x M complex array, row dop d in row d."""
    rows = 1 + max(b["dop"] for b in beats)
    count = 1 + max(b["elem"] for b in beats)
    samples = np.zeros((rows, count), dtype=complex)
    for b in beats:
        samples[b["dop"], b["elem"]] = complex(b["re"], b["im"])
    return samples


def steer_table(words):
    """512 x 16 signed table of a STEER bank (8,192 words, bits 17:0)."""
    raw = np.asarray(words[:STEER_WORDS], dtype=np.int64) & 0x3FFFF
    raw = np.where(raw >= 1 << 17, raw - (1 << 18), raw)
    return raw.reshape(STEER_POINTS, STEER_ELEMENTS)


def steer_words(length):
    """Words of the ideal STEER bank of subarray length L."""
    return [int(v) & 0x3FFFF for v in rd.steer_table(length).reshape(-1)]


def _key_bounds(values, largest):
    """Lowest and highest key of every eigenvalue within the solver error."""
    error = EIGEN_ERROR * largest
    low = [rd.key(rd.to_jfloat(v - error)) if v > error else 0 for v in values]
    high = [rd.key(rd.to_jfloat(v + error)) for v in values]
    return low, high


def _order_range(values, length, thresh):
    """Model orders that the solver error allows, as a range."""
    low, high = _key_bounds(values, float(np.max(np.abs(values))))
    low = sorted(low, reverse=True)
    high = sorted(high, reverse=True)
    sure = possible = 0
    for r in range(3):
        if low[r] - high[length - 1] > thresh:
            sure += 1
        if high[r] - low[length - 1] > thresh:
            possible += 1
    return range(max(1, sure), max(1, possible) + 1)


def _azimuth(points, spectrum, g, step):
    lo, mid, hi = spectrum[g - 1], spectrum[g], spectrum[g + 1]
    den = 2 * (lo + hi - 2 * mid)
    delta = (lo - hi) / den if den > 0 else 0.0
    n = points[g] if points[g] < STEER_POINTS // 2 else points[g] - STEER_POINTS
    return (n + delta * step) * 128.0


def spectrum_error(spectrum, length):
    """Largest change of each spectrum point when the noise subspace turns
    by SUBSPACE_ANGLE. The root of a projection moves by at most the angle
    times the steering vector norm, whose square is L/2."""
    shift = SUBSPACE_ANGLE * np.sqrt(length / 2.0)
    return 2.0 * np.sqrt(np.maximum(spectrum, 0.0)) * shift + shift ** 2 + SPECTRUM_FLOOR


def _minima(spectrum, length):
    """Local minima of the spectrum: exact, sure (both steps larger than the
    error of their two points) and unsure (neither step below minus it)."""
    error = spectrum_error(spectrum, length)
    exact, sure, maybe = [], [], []
    for g in range(1, rd.GRID - 1):
        left = spectrum[g - 1] - spectrum[g]
        right = spectrum[g + 1] - spectrum[g]
        left_tol = error[g - 1] + error[g]
        right_tol = error[g + 1] + error[g]
        if left > 0 and right >= 0:
            exact.append(g)
        if left > left_tol and right > right_tol:
            sure.append(g)
        elif left > -left_tol and right > -right_tol:
            maybe.append(g)
    return exact, sure, maybe


def expect_request(beats, desc, tuning, table):
    """RefineExpect of one request.

    table : 512 x 16 STEER table of the frame's bank (steer_table).
    """
    first = beats[0]
    det = first["det"]
    nd = 1 << desc["log2_nd"]
    dbin = det["dbin"]
    fields = dict(range=det["rbin"], doppler=dbin if dbin < nd // 2 else dbin - nd,
                  elevation=first["el_fft"], snr=first["snr"],
                  det_index=det["index"] & 0x3FF)
    az_fft = first["az_fft"] & 0xFFFF
    c = rd.covariance(request_rows(beats), desc["log2_naz"])
    length = c.shape[0]
    thresh = tuning["ORDER_THRESH"]
    values, vectors = np.linalg.eigh(rd.matrix16(c.astype(float)))
    keys = [rd.key(rd.to_jfloat(v)) for v in values]
    order, kmax = rd.model_order(keys, length, thresh)
    points, step = rd.grid_points(az_fft, tuning["MUSIC_STEP"])
    basis = table[points] / 65536.0

    # Every model order in range, the double-precision one first
    orders = [kmax] + [k for k in _order_range(values, length, thresh) if k != kmax]
    allowed = set()
    candidates = set()
    for k in orders:
        spectrum_k = ((basis @ vectors[:, order[k:]]) ** 2).sum(axis=1)
        exact, sure, maybe = _minima(spectrum_k, length)
        if k == kmax:
            spectrum = spectrum_k
            kept = sorted(exact, key=lambda g: (spectrum[g], g))[:min(kmax, 3)]
            azimuths = [_azimuth(points, spectrum, g, step) for g in kept]
        allowed |= {min(k, f) for f in range(len(sure), len(sure) + len(maybe) + 1)}
        candidates |= {_azimuth(points, spectrum_k, g, step) for g in sure + maybe}
    return RefineExpect(index=det["index"], fields=fields, az_fft=az_fft, kmax=kmax,
                        num_src=len(kept), azimuths=azimuths, candidates=sorted(candidates),
                        allowed=allowed, covariance=c, spectrum=spectrum)


# ============================================================================
# Point cloud check
# ============================================================================

def _az_distance(a, b):
    return abs(((int(round(a)) - int(round(b))) + 32768) % 65536 - 32768)


def check_point_cloud(records, fft_records, expects, record_limit, dropped=None,
                      solver_bound=True):
    """Compare records read back from the point cloud with the expectation.

    records     : record field dicts in memory order (RECORDS of them)
    fft_records : FFT records in detection order, bit-exact
    expects     : RefineExpect of every detection sent for refinement
    dropped     : DROPPED of the status record, when it was read back. Every
                  record must be present below the limit or when it is zero.
    solver_bound: the solver runs within the accuracy of the tolerances. When
                  clear (JAC_CTRL outside its defaults), any source count of
                  1 to 3 or a fallback is taken and no azimuth is compared.
    Returns (errors, counts) where counts holds the record and drop counts
    that the status record must then carry.
    """
    errors = []
    by_index = {e.index & 0x3FF: e for e in expects}
    fft_keys = [tuple(sorted(r.items())) for r in fft_records]
    fft_seen = []
    refined = {}
    for position, rec in enumerate(records):
        flags = rec["flags"]
        is_fft = (flags & FLAG_REFINE_SKIPPED) or not (flags & FLAG_REFINE_REQUESTED)
        if is_fft:
            key = tuple(sorted(rec.items()))
            if key not in fft_keys:
                errors.append("record %d matches no FFT point: %s" % (position, rec))
            else:
                fft_seen.append(fft_keys.index(key))
            continue
        refined.setdefault(rec["det_index"], []).append((position, rec))

    if fft_seen != sorted(set(fft_seen)):
        errors.append("FFT points out of detection order or repeated")

    # Refined detections
    sources = {}
    for index, recs in refined.items():
        exp = by_index.get(index)
        if exp is None:
            errors.append("refined records for detection %d, which was not sent" % index)
            continue
        num = recs[0][1]["num_src"]
        sources[index] = num
        got_src = sorted(r["src_index"] for _, r in recs)
        if len(set(got_src)) != len(got_src) or any(s >= num for s in got_src):
            errors.append("detection %d: SRC_INDEX %s of NUM_SRC %d" % (index, got_src, num))
        fallback = all(not (r["flags"] & FLAG_REFINED) for _, r in recs)
        for position, rec in recs:
            for name, value in exp.fields.items():
                if rec[name] != value:
                    errors.append("record %d: %s %d, expected %d" % (position, name,
                                                                      rec[name], value))
            if rec["num_src"] != num:
                errors.append("record %d: NUM_SRC differs within detection %d"
                              % (position, index))
            want_flags = (FLAG_REFINE_REQUESTED if fallback
                          else FLAG_REFINE_REQUESTED | FLAG_REFINED)
            if rec["flags"] != want_flags:
                errors.append("record %d: flags %#x" % (position, rec["flags"]))
        if fallback:
            if 0 not in exp.allowed or num != 1:
                errors.append("detection %d: fallback record, expected %d sources"
                              % (index, exp.num_src))
            elif recs[0][1]["azimuth"] & 0xFFFF != exp.az_fft:
                errors.append("detection %d: fallback azimuth" % index)
            continue
        if not solver_bound:
            if not 1 <= num <= 3:
                errors.append("detection %d: %d sources" % (index, num))
            continue
        if num not in exp.allowed:
            errors.append("detection %d: %d sources, allowed %s (double precision %d)"
                          % (index, num, sorted(exp.allowed), exp.num_src))
        got_az = sorted(r["azimuth"] for _, r in recs)
        if num == exp.num_src and len(got_az) == num:
            want = sorted(((int(round(a)) + 32768) % 65536) - 32768 for a in exp.azimuths)
            pairs = zip(got_az, want)
        else:
            pairs = [(a, min(exp.candidates or [exp.az_fft],
                             key=lambda c, a=a: _az_distance(a, c))) for a in got_az]
        for got, want in pairs:
            if _az_distance(got, want) > AZIMUTH_TOL:
                errors.append("detection %d: azimuth %d, expected %d within %d"
                              % (index, got, int(round(want)), AZIMUTH_TOL))

    # Totals and drops
    written = len(records)
    if written > record_limit:
        errors.append("%d records written over the limit of %d" % (written, record_limit))
    produced = len(fft_records) + sum(sources.get(e.index & 0x3FF, 0) for e in expects)
    missing = [e.index for e in expects if (e.index & 0x3FF) not in sources]
    if written < record_limit or dropped == 0:
        if len(set(fft_seen)) != len(fft_records):
            errors.append("FFT points missing below the record limit")
        if missing:
            errors.append("no records for sent detections %s" % missing)
        for index, num in sources.items():
            if len(refined[index]) != num:
                errors.append("detection %d: %d of %d records" % (index, len(refined[index]),
                                                                 num))
    counts = dict(records=written, dropped=max(0, produced - written) if not missing else None)
    return errors, counts


# ============================================================================
# Files of the top-level testbench
# ============================================================================

def write_expectation(path, fft_records, expects, record_limit):
    """JSON file of the point-cloud expectation of one frame."""
    import json
    data = dict(record_limit=record_limit, fft=[dict(r) for r in fft_records],
                refined=[dict(index=e.index, fields=e.fields, az_fft=e.az_fft, kmax=e.kmax,
                              num_src=e.num_src, azimuths=[float(a) for a in e.azimuths],
                              candidates=[float(a) for a in e.candidates],
                              allowed=sorted(e.allowed)) for e in expects])
    with open(path, "w") as handle:
        json.dump(data, handle, indent=1, default=int)


def read_expectation(path):
    """(fft_records, expects, record_limit) of write_expectation."""
    import json
    with open(path) as handle:
        data = json.load(handle)
    expects = [RefineExpect(index=e["index"], fields=e["fields"], az_fft=e["az_fft"],
                            kmax=e["kmax"], num_src=e["num_src"], azimuths=e["azimuths"],
                            candidates=e["candidates"], allowed=set(e["allowed"]))
               for e in data["refined"]]
    return data["fft"], expects, data["record_limit"]


def read_dump(path):
    """Bytes of a DUMP file of the top-level testbench (address, word)."""
    words = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) == 2:
                words.append(int(parts[1], 16))
    return np.asarray(words, dtype=np.uint32).tobytes()


def check_dump(folder, prefix="", solver_bound=True):
    """Errors of the point cloud that a top-level run dumped into `folder`:
    <prefix>pc_dump.txt and <prefix>status_dump.txt against
    <prefix>expect_refine.json."""
    from . import layout
    for name in ("expect_refine.json", "status_dump.txt", "pc_dump.txt"):
        if not os.path.exists(os.path.join(folder, prefix + name)):
            return ["%s%s is missing" % (prefix, name)]
    fft, expects, limit = read_expectation(os.path.join(folder, prefix + "expect_refine.json"))
    status = layout.unpack_status(layout.bytes_to_words(
        read_dump(os.path.join(folder, prefix + "status_dump.txt"))))
    data = read_dump(os.path.join(folder, prefix + "pc_dump.txt"))
    words = layout.bytes_to_words(data[:16 * status["records"]])
    records = [layout.unpack_record(words[4 * j:4 * j + 4]) for j in range(len(words) // 4)]
    errors, counts = check_point_cloud(records, fft, expects, limit, status["dropped"],
                                       solver_bound)
    if counts["dropped"] is not None and status["dropped"] != counts["dropped"]:
        errors.append("DROPPED %d, records give %d" % (status["dropped"], counts["dropped"]))
    if status["refined"] != len(expects):
        errors.append("REFINED %d, expected %d" % (status["refined"], len(expects)))
    return errors


def main(argv=None):
    """python3 -m kr_model.refine FOLDER [PREFIX...]: check dumped point clouds."""
    argv = sys.argv[1:] if argv is None else argv
    if not argv:
        print(main.__doc__)
        return 2
    folder, prefixes = argv[0], argv[1:] or [""]
    errors = []
    for prefix in prefixes:
        errors += ["%s%s" % (prefix, text) for text in check_dump(folder, prefix)]
    for text in errors[:20]:
        print("FAIL", text)
    print("FAIL point cloud" if errors else "PASS point cloud")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
