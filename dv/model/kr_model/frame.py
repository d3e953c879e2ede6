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

from . import afft, cfar, dfft, ingress, layout, rfft, snap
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
    records: list = None         # point records in write order


def run_frame(port_beats, desc, tuning, rams, ctx=0):
    """Model one frame. Returns a FrameResult.

    A frame whose descriptor fails its checks, or whose input ends with an
    input error, is not processed, as the control unit specifies. A frame
    with REFINE_EN set that marks a detection for refinement raises
    NotImplementedError, because the refinement path is not modelled.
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

    # Back end
    dop = dfft.doppler(cube, rexp, rams["dwin"], desc)
    det = cfar.cfar(dop.power, desc, tuning, ctx)
    grids = []
    records = []
    for entry in det.entries:
        items, _ = snap.snap_detection(dop.cube, dop.dexp, rams["cal"], desc,
                                       entry["rbin"], entry["dbin"])
        grids.append(items)
        record, info = afft.afft_detection(items, entry, desc, tuning)
        if info["marked"] and desc["refine_en"]:
            raise NotImplementedError("refinement path not modelled: detection %d is "
                                      "marked with REFINE_EN set" % entry["index"])
        records.append(record)
    result.doppler = dop
    result.cfar = det
    result.grids = grids

    limit = desc["record_limit"]
    written_records = records[:limit]
    result.records = written_records
    status.update(records=len(written_records), detections=det.total,
                  listed=len(det.entries), dropped=len(records) - len(written_records),
                  list_overflow=det.overflow,
                  record_overflow=int(len(records) > limit))

    result.regions["cube"] = (bases["cube"], layout.cube_image(dop.cube), 0xFFFFFFFF)
    result.regions["rexp"] = (bases["rexp"], layout.rexp_image(rexp), 0xFFFFFFFF)
    result.regions["dexp"] = (bases["dexp"], layout.dexp_image(dop.dexp), 0xFFFFFFFF)
    if desc["pmap_en"]:
        result.regions["pmap"] = (bases["pmap"], layout.pmap_image(dop.power), 0xFFFFFFFF)
    pc = b"".join(layout.words_to_bytes(layout.pack_record(r)) for r in written_records)
    if pc:
        result.regions["pc"] = (bases["pc"], pc, 0xFFFFFFFF)
    result.regions["status"] = (bases["status"], layout.words_to_bytes(
        layout.pack_status(status)), _status_mask())
    return result


def _status_mask():
    """Word masks of the status record: PROC_CYCLES depends on timing."""
    mask = np.full(16, 0xFFFFFFFF, dtype=np.uint64)
    mask[13] = 0
    return mask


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


def run_scene(scene, ctx=0):
    """run_frame on a kr_scene.Scene."""
    return run_frame(scene.beats, scene.desc, scene.tuning, scene.rams, ctx)


def write_expected(scene, out, result=None, prefix=""):
    """Write one expect file per region (<prefix>expect_<region>.txt) for
    the top-level testbench, and return their names."""
    result = result or run_scene(scene)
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
