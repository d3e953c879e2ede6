# ============================================================================
# frame.py : expected memory image of one frame
# ============================================================================
"""Frame-level model: the unit models chained from the AXI4-Stream beats to
the memory image and status record of one frame.

The frame is described by the beats of both ports, the descriptor dict, the
tuning bank (register name to value) and the words of the configuration RAM
banks that the descriptor names (``rwin``, ``dwin``, ``cal``).
"""
import dataclasses
import os

import numpy as np

from . import afft, cfar, dfft, ingress, layout, refine, rfft, snap, vectors
from .layout import STATUS_CODES

# Frames above LEAN_SAMPLES cube samples run by blocks: chirps of about
# LEAN_BLOCK samples through the front end, LEAN_RANGE range bins through the
# Doppler pass, and the cube held as 16-bit I and Q mantissas
LEAN_SAMPLES = 1 << 25
LEAN_BLOCK = 1 << 21
LEAN_RANGE = 32
EXPECT_CHUNK = 1 << 20


@dataclasses.dataclass
class FrameResult:
    """Everything the frame produces, plus the intermediate unit outputs."""
    desc: dict
    status: dict                 # status record fields
    regions: dict                # name -> (base, bytes, mask) expected in memory
    frame_input: object = None   # ingress.FrameInput
    lane: np.ndarray = None      # [k, x, s] lane outputs
    range_result: object = None  # rfft.RangeResult
    range_cube: np.ndarray = None
    rexp: np.ndarray = None
    doppler: object = None       # dfft.DopplerResult
    cfar: object = None          # cfar.CfarResult
    grids: list = None           # kr_snap items per listed detection
    records: list = None         # FFT point records in detection order
    requests: list = None        # refinement request beats per sent detection
    refined: list = None         # refine.RefineExpect per sent detection


class IQCube:
    """Cube ``[t, n, r, x]`` held as 16-bit I and Q. Indexing gives complex
    values, as the whole-frame model's complex cube does."""

    def __init__(self, re, im):
        self.re = re
        self.im = im

    @property
    def shape(self):
        return self.re.shape

    def __getitem__(self, index):
        return self.re[index].astype(np.float64) + 1j * self.im[index]


def lean_front_end(port_beats, desc, tuning, rwin):
    """Range cube of a plain frame, taken in blocks of whole chirp rows.
    Returns (IQCube, rexp int8 ``[t, n, p, x]``, saturated, blanked)."""
    nr, nd, num_tx, _, _ = layout.frame_sizes(desc)
    nchirp = num_tx * nd
    block = max(1, LEAN_BLOCK // (16 * nr) // num_tx) * num_tx
    cube = IQCube(np.zeros((num_tx, nd, nr, 16), dtype=np.int16),
                  np.zeros((num_tx, nd, nr, 16), dtype=np.int16))
    rexp = np.zeros((num_tx, nd, nr // 2, 16), dtype=np.int8)
    state = np.zeros((2, 16), dtype=np.int64)
    sat = blanked = 0
    for first in range(0, nchirp, block):
        last = min(nchirp, first + block)
        x_re, x_im, count = ingress.plain_block(port_beats, nr, first, last)
        sat += count
        filled = np.zeros(x_re.shape, dtype=bool)
        lane_re, lane_im, count = ingress.lane_block(x_re, x_im, filled, desc, tuning, rwin,
                                                     state)
        blanked += count
        m_re, m_im, exponent = rfft.range_block(lane_re, lane_im, desc["log2_nr"],
                                                layout.frame_mant(desc))
        rows = slice(first // num_tx, last // num_tx)
        shape = (last // num_tx - first // num_tx, num_tx, 16)
        cube.re[:, rows] = m_re.reshape(shape + (nr,)).transpose(1, 0, 3, 2)
        cube.im[:, rows] = m_im.reshape(shape + (nr,)).transpose(1, 0, 3, 2)
        rexp[:, rows] = exponent.reshape(shape + (nr // 2,)).transpose(1, 0, 3, 2)
    return cube, rexp, sat, blanked


def lean_doppler(cube, rexp, dwin, desc):
    """Doppler pass of an IQCube in place, LEAN_RANGE range bins at a time.
    Every range bin is independent in the Doppler pass, so each block runs
    through dfft.doppler as it is."""
    num_tx, nd, nr, _ = cube.shape
    dexp = np.zeros((nr, nd // 8, num_tx, 16), dtype=np.int8)
    power = np.zeros((nr, nd), dtype=np.int64)
    for first in range(0, nr, LEAN_RANGE):
        last = min(nr, first + LEAN_RANGE)
        part = dfft.doppler(cube[:, :, first:last], rexp[:, :, first // 2:last // 2], dwin,
                            desc)
        cube.re[:, :, first:last] = np.real(part.cube)
        cube.im[:, :, first:last] = np.imag(part.cube)
        dexp[first:last] = part.dexp
        power[first:last] = part.power
    return dfft.DopplerResult(cube=cube, dexp=dexp, power=power, y=None, range_max=None)


def run_frame(port_beats, desc, tuning, rams, ctx=0, ecc=(0, 0), lean=None,
              nr_max=layout.NR_MAX, nd_max=layout.ND_MAX):
    """Model one frame on a build with the given NR_MAX and ND_MAX. Returns
    a FrameResult.

    ecc holds the corrected and uncorrected staging RAM errors that a test
    injects, zero otherwise. An uncorrected error gives status ECC_UNCORR,
    and the frame is not processed. Its expected image then holds the status
    record only, because the word that the error spoils is the test's own.

    A frame whose descriptor fails its checks, or whose input ends with an
    input error, is not processed, as the control unit specifies.

    A detection sent for refinement leaves a request in ``requests`` and an
    expectation in ``refined`` instead of a record. When any detection is
    sent, record order in memory depends on timing, so the point cloud has
    no region and is compared with ``check_point_cloud``. The status words
    RECORDS and DROPPED and the RECORD_OVERFLOW bit are then masked unless
    every source count is sure. ``rams`` may hold ``steer``, the words of the
    frame's STEER bank, and the ideal table of the frame's subarray length
    is used otherwise.

    A lean run (the default above LEAN_SAMPLES cube samples) takes a plain
    frame by blocks and keeps only the outputs: ``lane``, ``range_result``,
    ``range_cube``, ``frame_input`` and the transform outputs are left None,
    and the cube region is a uint8 array.
    """
    words = layout.pack_descriptor(desc)
    bases = layout.region_bases(desc)
    status = {name: 0 for name, *_ in layout.STATUS_FIELDS}
    status["frame_id"] = desc["frame_id"]
    result = FrameResult(desc=desc, status=status, regions={})
    if layout.check_descriptor(words, nr_max, nd_max):
        status["status"] = STATUS_CODES["CFG_ERROR"]
        result.regions["status"] = (bases["status"], layout.words_to_bytes(
            layout.pack_status(status)), _status_mask())
        return result

    nr, nd, num_tx, _, _ = layout.frame_sizes(desc)
    if lean is None:
        lean = nr * nd * num_tx * 16 > LEAN_SAMPLES
    if lean:
        if ecc != (0, 0) or not ingress.plain_frame(port_beats, desc, tuning):
            raise ValueError("a lean frame must be a plain frame without ECC errors")
        cube, rexp, status["saturated"], status["blanked"] = lean_front_end(
            port_beats, desc, tuning, rams["rwin"])
        dop = lean_doppler(cube, rexp, rams["dwin"], desc)
        result.rexp = rexp
        return _back_end(result, dop, rams, desc, tuning, ctx, bases)

    # Front end
    frame_input = ingress.take_plain_frame(port_beats, desc, tuning)
    if frame_input is None:
        frame_input = ingress.take_frame(port_beats, desc, tuning)
    if frame_input is None:
        raise ValueError("no frame starts in the given beats")
    lane = ingress.lane_datapath(frame_input, desc, tuning, rams["rwin"])
    range_result = rfft.range_fft(lane, desc["log2_nr"], layout.frame_mant(desc))
    cube, rexp = rfft.to_cube(range_result, num_tx, nd)
    result.frame_input = frame_input
    result.lane = lane
    result.range_result = range_result
    result.range_cube = cube
    result.rexp = rexp
    status["saturated"] = frame_input.sat
    status["blanked"] = frame_input.blanked
    status["ecc_corrected"], status["ecc_uncorrected"] = ecc

    if frame_input.err != ingress.IERR_NONE:
        status["status"] = STATUS_CODES[ingress.IERR_STATUS[frame_input.err]]
        status["err_chirp"] = frame_input.chirp
        written = np.zeros((num_tx, nd), dtype=bool)
        for k in range(frame_input.chirps):
            written[k % num_tx, k // num_tx] = True
        result.regions["cube"] = _partial_cube(cube, written, bases["cube"], desc)
        result.regions["rexp"] = _partial_rexp(rexp, written, bases["rexp"], desc)
        result.regions["status"] = (bases["status"], layout.words_to_bytes(
            layout.pack_status(status)), _status_mask())
        return result
    if ecc[1]:
        status["status"] = STATUS_CODES["ECC_UNCORR"]
        result.regions["status"] = (bases["status"], layout.words_to_bytes(
            layout.pack_status(status)), _status_mask())
        return result

    # Back end
    dop = dfft.doppler(cube, rexp, rams["dwin"], desc)
    return _back_end(result, dop, rams, desc, tuning, ctx, bases)


def _back_end(result, dop, rams, desc, tuning, ctx, bases):
    """CFAR, angle and refinement of a Doppler pass, and the regions."""
    status = result.status
    rexp = result.rexp
    det = cfar.cfar(dop.power, desc, tuning, ctx)
    grids = []
    records = []
    requests = []
    refined = []
    table = None
    for entry in det.entries:
        items, _ = snap.snap_detection(dop.cube, dop.dexp, rams["cal"], desc,
                                       entry["rbin"], entry["dbin"])
        grids.append(items)
        record, info = afft.afft_detection(items, entry, desc, tuning)
        if info["marked"] and desc["refine_en"] and len(requests) < desc["refine_limit"]:
            if table is None:
                table = _steer_table(rams, desc)
            beats = refine.request_beats(items, info, record, entry, desc)
            requests.append(beats)
            refined.append(refine.expect_request(beats, desc, tuning, table))
            continue
        records.append(record)
    result.doppler = dop
    result.cfar = det
    result.grids = grids
    result.requests = requests
    result.refined = refined

    # Records of refined detections come from the double-precision path
    limit = desc["record_limit"]
    totals = {len(records)}
    for expect in refined:
        totals = {t + max(1, n) for t in totals for n in expect.allowed}
    total = len(records) + sum(max(1, e.num_src) for e in refined)
    sure = len(totals) == 1
    written_records = records[:limit] if not refined else records
    result.records = written_records
    status.update(records=min(total, limit), detections=det.total,
                  listed=len(det.entries), dropped=max(0, total - limit),
                  refined=len(refined), list_overflow=det.overflow,
                  record_overflow=int(total > limit))

    mant = layout.frame_mant(desc)
    if isinstance(dop.cube, IQCube):
        image = layout.cube_image_iq(dop.cube.re, dop.cube.im, mant)
    else:
        image = layout.cube_image(dop.cube, mant)
    result.regions["cube"] = (bases["cube"], image, 0xFFFFFFFF)
    result.regions["rexp"] = (bases["rexp"], layout.rexp_image(rexp), 0xFFFFFFFF)
    result.regions["dexp"] = (bases["dexp"], layout.dexp_image(dop.dexp), 0xFFFFFFFF)
    if desc["pmap_en"]:
        result.regions["pmap"] = (bases["pmap"], layout.pmap_image(dop.power), 0xFFFFFFFF)
    pc = b"".join(layout.words_to_bytes(layout.pack_record(r)) for r in written_records)
    if pc and not refined:
        result.regions["pc"] = (bases["pc"], pc, 0xFFFFFFFF)
    result.regions["status"] = (bases["status"], layout.words_to_bytes(
        layout.pack_status(status)), _status_mask(counts_sure=sure))
    return result


def _steer_table(rams, desc):
    """STEER table of the frame: the loaded bank, or the ideal one."""
    if "steer" in rams:
        return refine.steer_table(rams["steer"])
    length = 16 if refine.elements(desc["log2_naz"]) == 32 else 8
    return refine.steer_table(refine.steer_words(length))


def _status_mask(counts_sure=True):
    """Word masks of the status record. PROC_CYCLES depends on timing, and
    the record counts depend on the refinement path unless they are sure."""
    mask = np.full(16, 0xFFFFFFFF, dtype=np.uint64)
    mask[13] = 0
    if not counts_sure:
        mask[0] &= ~np.uint64(1 << 25)
        mask[1] = 0
        mask[5] = 0
    return mask


def check_point_cloud(result, data, status=None):
    """Errors of a point cloud read back from memory.

    data   : bytes of the point-cloud region, at least RECORDS x 16
    status : status record fields read back, whose RECORDS sets the count
             (the model's RECORDS otherwise)
    """
    count = status["records"] if status else result.status["records"]
    words = layout.bytes_to_words(bytes(data)[:16 * count])
    records = [layout.unpack_record(words[4 * j:4 * j + 4]) for j in range(count)]
    errors, counts = refine.check_point_cloud(records, result.records, result.refined or [],
                                              result.desc["record_limit"],
                                              status["dropped"] if status else None)
    if status:
        if counts["dropped"] is not None and status["dropped"] != counts["dropped"]:
            errors.append("DROPPED %d, records give %d" % (status["dropped"],
                                                           counts["dropped"]))
        overflow = int(status["dropped"] > 0)
        if status["record_overflow"] != overflow:
            errors.append("RECORD_OVERFLOW %d with DROPPED %d" % (status["record_overflow"],
                                                                  status["dropped"]))
    return errors


def _partial_cube(cube, written, base, desc):
    """(base, bytes, masks) of a cube where only `written[t, n]` chirps were
    written. Unwritten words get a zero mask. An element is M whole words at
    every M."""
    nr, nd, num_tx, _, _ = layout.frame_sizes(desc)
    mant = layout.frame_mant(desc)
    image = layout.cube_image(cube, mant)
    t, n, r, word = np.meshgrid(np.arange(num_tx), np.arange(nd), np.arange(nr),
                                np.arange(mant), indexing="ij")
    offsets = layout.element_offset(r, n, t, nd, num_tx, mant) // 4 + word
    mask = np.zeros(nr * nd * num_tx * mant, dtype=np.uint64)
    mask[offsets.ravel()] = np.where(written[t, n].ravel(), 0xFFFFFFFF, 0)
    return base, image, mask


def _partial_rexp(rexp, written, base, desc):
    nr, nd, num_tx, _, _ = layout.frame_sizes(desc)
    image = layout.rexp_image(rexp)
    entries = np.zeros((num_tx, nr // 8, nd), dtype=bool)
    entries[:] = written[:, None, :]
    mask = np.repeat(np.where(entries.ravel(), 0xFFFFFFFF, 0), 16).astype(np.uint64)
    return base, image, mask


def run_scene(scene, ctx=0, ecc=(0, 0), nr_max=layout.NR_MAX, nd_max=layout.ND_MAX):
    """run_frame on a kr_scene.Scene."""
    return run_frame(scene.beats, scene.desc, scene.tuning, scene.rams, ctx, ecc,
                     nr_max=nr_max, nd_max=nd_max)


def memory_error(responses):
    """Status code and error address that a frame keeps from its error
    responses, each given as (kind, resp, burst address, edge) with kind
    "read" or "write" and the edge at which the block took the read beat or
    the write response. The earliest edge wins, and in one edge a read error
    wins over a write error. Returns None when there is no error."""
    errors = [r for r in responses if r[1] in (2, 3)]
    if not errors:
        return None
    kind, resp, address, _ = min(errors, key=lambda r: (r[3], r[0] != "read"))
    name = ("RD_" if kind == "read" else "WR_") + ("SLVERR" if resp == 2 else "DECERR")
    return STATUS_CODES[name], address


def write_expected(scene, out, result=None, prefix=""):
    """Write one expect file per region (<prefix>expect_<region>.txt) for
    the top-level testbench, and return their names. A frame with refined
    detections also gets <prefix>expect_refine.json, for the point-cloud
    check of ``python3 -m kr_model.refine``."""
    result = result or run_scene(scene)
    if result.refined:
        refine.write_expectation(os.path.join(out, "%sexpect_refine.json" % prefix),
                                 result.records, result.refined, result.desc["record_limit"])
    names = []
    for name, (base, data, mask) in result.regions.items():
        masks = np.broadcast_to(np.asarray(mask, dtype=np.uint64), (len(data) // 4,))
        if not masks.any():
            continue
        file_name = "%sexpect_%s.txt" % (prefix, name)
        words = np.frombuffer(data, dtype=np.uint32)
        with open(os.path.join(out, file_name), "wb") as handle:
            for first in range(0, len(words), EXPECT_CHUNK):
                part = slice(first, first + EXPECT_CHUNK)
                index = np.flatnonzero(masks[part]) + first
                handle.write(vectors.expect_lines(base + 4 * index, words[index],
                                                  masks[index]))
        names.append(file_name)
    return names
