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

from . import afft, cfar, dfft, ingress, layout, refine, rfft, snap
from .layout import STATUS_CODES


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


def run_frame(port_beats, desc, tuning, rams, ctx=0, ecc=(0, 0)):
    """Model one frame. Returns a FrameResult.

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
    """
    words = layout.pack_descriptor(desc)
    bases = layout.region_bases(desc)
    status = {name: 0 for name, *_ in layout.STATUS_FIELDS}
    status["frame_id"] = desc["frame_id"]
    result = FrameResult(desc=desc, status=status, regions={})
    if layout.check_descriptor(words):
        status["status"] = STATUS_CODES["CFG_ERROR"]
        result.regions["status"] = (bases["status"], layout.words_to_bytes(
            layout.pack_status(status)), _status_mask())
        return result

    nr, nd, num_tx, _, _ = layout.frame_sizes(desc)

    # Front end
    frame_input = ingress.take_plain_frame(port_beats, desc, tuning)
    if frame_input is None:
        frame_input = ingress.take_frame(port_beats, desc, tuning)
    if frame_input is None:
        raise ValueError("no frame starts in the given beats")
    lane = ingress.lane_datapath(frame_input, desc, tuning, rams["rwin"])
    range_result = rfft.range_fft(lane, desc["log2_nr"])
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

    result.regions["cube"] = (bases["cube"], layout.cube_image(dop.cube), 0xFFFFFFFF)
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
    written. Unwritten words get a zero mask."""
    nr, nd, num_tx, _, _ = layout.frame_sizes(desc)
    image = layout.cube_image(cube)
    t, n, r, x = np.meshgrid(np.arange(num_tx), np.arange(nd), np.arange(nr),
                             np.arange(16), indexing="ij")
    offsets = layout.cube_offset(r, n, t, x, nd, num_tx) // 4
    mask = np.zeros(nr * nd * num_tx * 16, dtype=np.uint64)
    mask[offsets.ravel()] = np.where(written[t, n].ravel(), 0xFFFFFFFF, 0)
    return base, image, mask


def _partial_rexp(rexp, written, base, desc):
    nr, nd, num_tx, _, _ = layout.frame_sizes(desc)
    image = layout.rexp_image(rexp)
    entries = np.zeros((num_tx, nr // 8, nd), dtype=bool)
    entries[:] = written[:, None, :]
    mask = np.repeat(np.where(entries.ravel(), 0xFFFFFFFF, 0), 16).astype(np.uint64)
    return base, image, mask


def run_scene(scene, ctx=0, ecc=(0, 0)):
    """run_frame on a kr_scene.Scene."""
    return run_frame(scene.beats, scene.desc, scene.tuning, scene.rams, ctx, ecc)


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
        keep = masks != 0
        if not keep.any():
            continue
        file_name = "%sexpect_%s.txt" % (prefix, name)
        words = np.frombuffer(bytes(data), dtype=np.uint32)
        with open(os.path.join(out, file_name), "w") as handle:
            for i in np.flatnonzero(keep):
                handle.write("%010x %08x %08x\n" % (base + 4 * i, int(words[i]),
                                                    int(masks[i])))
        names.append(file_name)
    return names
