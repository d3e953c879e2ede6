# ============================================================================
# ingress.py : input sequence, DC removal and range window
# ============================================================================
"""Bit-exact model of kr_ingress for one frame.

``take_frame`` applies the frame-start and sequence rules to the beats of
both ports and returns the frame's chirps, with zero-filled samples marked.
``lane_datapath`` applies DC removal, interference blanking and the range
window to them.
"""
import dataclasses

import numpy as np

from .fixed import round_conv, saturate

IERR_NONE, IERR_MISSING, IERR_TX_SEQ, IERR_GROUP, IERR_SHORT, IERR_LONG, \
    IERR_TIMEOUT = range(7)
IERR_STATUS = {IERR_NONE: "OK", IERR_MISSING: "MISSING", IERR_TX_SEQ: "TX_SEQ",
               IERR_GROUP: "GROUP_SEQ", IERR_SHORT: "SHORT_CHIRP",
               IERR_LONG: "LONG_CHIRP", IERR_TIMEOUT: "TIMEOUT_LAST"}
IDLE_MAX = 65535
DC_FRAC = 11
WIN_SHIFT = 13
OUT_W = 20
RX = 16
TAPER_FRAC = 17
TAPER_PHASE_SHIFT = 9
TAPER_PHASES = 256
TAPER_MAX = 255


def taper_step(length):
    """S[L] = 2^17 / (L + 1) rounded to the nearest integer, L = 1 to 255."""
    return (2 * (1 << TAPER_FRAC) + length + 1) // (2 * (length + 1))


def taper_gain():
    """C[p] = 2^16 (1 - cos(pi p / 256)) rounded, p = 0 to 255."""
    p = np.arange(TAPER_PHASES)
    return np.floor(65536.0 * (1.0 - np.cos(np.pi * p / TAPER_PHASES)) + 0.5).astype(np.int64)


@dataclasses.dataclass
class FrameInput:
    """One frame as taken by the controller.

    samples  : ``samples[k, x, s]`` complex, 16-bit I and Q, zero where filled
    filled   : ``filled[k, x, s]`` True for zero-filled channel samples
    err      : input error code (IERR_*)
    chirp    : chirp number of acq_end (T x Nd after a normal end)
    sat      : saturated channel samples counted
    chirps   : number of chirps delivered, closed by eof
    discards : chirp starts discarded before the frame started
    leftover : chirp starts on port 0 after the frame's input ended, which
               are discarded and counted when no further frame is armed
    blanked  : blanked channel samples, set by ``lane_datapath``
    """
    samples: np.ndarray
    filled: np.ndarray
    err: int
    chirp: int
    sat: int
    chirps: int
    discards: int
    leftover: int = 0
    blanked: int = 0


def _decode(beat):
    gap, user, data = beat
    values = []
    for k in range(4):
        word = (data >> (32 * k)) & 0xFFFFFFFF
        re = ((word & 0xFFFF) ^ 0x8000) - 0x8000
        im = (((word >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
        values.append(complex(re, im))
    return dict(gap=gap, idle=min(gap, IDLE_MAX), start=user & 1, tx=(user >> 1) & 0xF,
                group=(user >> 5) & 1, values=values)


def _saturated(values):
    return sum(1 for v in values
               if v.real in (-32768, 32767) or v.imag in (-32768, 32767))


def take_frame(port_beats, desc, tuning, armed=True, first_gap_saturated=True):
    """Frame-start and sequence rules of the frame controller.

    port_beats : ``[beats0, beats1]`` as (gap, tuser, tdata) tuples
    desc       : descriptor dict of the armed frame
    tuning     : tuning register dict (FRAME_GAP, CHIRP_TIMEOUT)
    A timeout is seen before a beat whose gap is at least CHIRP_TIMEOUT, and
    after the last beat of a port. The gap of a port's first beat is taken
    as saturated when `first_gap_saturated` is set, because the input has
    been idle since reset.
    Returns a FrameInput, or None when no frame starts.
    """
    nr = 1 << desc["log2_nr"]
    nd = 1 << desc["log2_nd"]
    num_tx = desc["num_tx"]
    frame_gap = tuning["FRAME_GAP"]
    timeout = tuning["CHIRP_TIMEOUT"]
    lanes = [[_decode(b) for b in beats] for beats in port_beats]
    if first_gap_saturated:
        for lane in lanes:
            if lane:
                lane[0]["idle"] = IDLE_MAX
    heads = [0, 0]
    discards = 0

    def candidate(beat):
        return (armed and beat["start"] and beat["tx"] == 0 and beat["group"] == 0
                and beat["idle"] >= frame_gap)

    # Frame start
    while True:
        if heads[0] >= len(lanes[0]) or heads[1] >= len(lanes[1]):
            return None
        a, b = lanes[0][heads[0]], lanes[1][heads[1]]
        head0_ok, head1_ok = candidate(a), candidate(b)
        if head0_ok and head1_ok:
            break
        if head0_ok and b["start"] and not head1_ok:
            drop = [0, 1]
        elif head0_ok:
            drop = [1]
        elif head1_ok and a["start"] and not head0_ok:
            drop = [0, 1]
        elif head1_ok:
            drop = [0]
        else:
            drop = [0, 1]
        for lane in drop:
            if lane == 0 and lanes[0][heads[0]]["start"] and not armed:
                discards += 1
            heads[lane] += 1

    nchirp = num_tx * nd
    samples = np.zeros((nchirp, 16, nr), dtype=complex)
    filled = np.ones((nchirp, 16, nr), dtype=bool)
    sat = 0
    err = IERR_NONE
    k = 0
    s = 0
    group = 0
    while True:
        boundary = s == 0 and group == 0
        codes = []
        for lane in range(2):
            if heads[lane] >= len(lanes[lane]):
                codes.append(IERR_MISSING if boundary else IERR_TIMEOUT)
                continue
            beat = lanes[lane][heads[lane]]
            first = k == 0 and boundary
            timed_out = not first and beat["gap"] >= timeout
            code = IERR_NONE
            if boundary and not first:
                if timed_out:
                    code = IERR_MISSING
                elif not beat["start"]:
                    code = IERR_LONG
                elif beat["tx"] != k % num_tx:
                    code = IERR_TX_SEQ
                elif beat["group"] != 0:
                    code = IERR_GROUP
            elif not boundary:
                if timed_out:
                    code = IERR_TIMEOUT
                elif beat["start"]:
                    code = IERR_SHORT
                elif beat["group"] != group:
                    code = IERR_GROUP
            codes.append(code)
        if codes[0] != IERR_NONE or codes[1] != IERR_NONE:
            err = codes[0] if codes[0] != IERR_NONE else codes[1]
            break
        for lane in range(2):
            beat = lanes[lane][heads[lane]]
            heads[lane] += 1
            sat += _saturated(beat["values"])
            ch = 8 * lane + 4 * group
            samples[k, ch:ch + 4, s] = beat["values"]
            filled[k, ch:ch + 4, s] = False
        group ^= 1
        if group == 0:
            s += 1
            if s == nr:
                s = 0
                k += 1
                if k == nchirp:
                    break
    if err != IERR_NONE:
        chirps = k + 1
        chirp = k
    else:
        chirps = nchirp
        chirp = nchirp
    samples[filled] = 0
    return FrameInput(samples=samples[:chirps], filled=filled[:chirps], err=err,
                      chirp=chirp, sat=sat, chirps=chirps, discards=discards,
                      leftover=sum(b["start"] for b in lanes[0][heads[0]:]))


def _beat_arrays(beats):
    """(gap, user, words[i, 4]) arrays of one port's beats."""
    if hasattr(beats, "words"):
        return beats.gap, beats.user, np.asarray(beats.words, dtype=np.int64)
    gap = np.array([b[0] for b in beats], dtype=np.int64)
    user = np.array([b[1] for b in beats], dtype=np.int64)
    words = np.array([[(b[2] >> (32 * j)) & 0xFFFFFFFF for j in range(4)]
                      for b in beats], dtype=np.int64).reshape(-1, 4)
    return gap, user, words


def plain_frame(port_beats, desc, tuning):
    """True when both ports carry exactly T x Nd whole chirps in order with
    no timeout."""
    nr = 1 << desc["log2_nr"]
    nd = 1 << desc["log2_nd"]
    num_tx = desc["num_tx"]
    count = num_tx * nd * nr * 2
    index = np.arange(count)
    start = (index % (2 * nr)) == 0
    for beats in port_beats:
        gap, user = (beats.gap, beats.user) if hasattr(beats, "words") else \
            _beat_arrays(beats)[:2]
        if len(gap) != count:
            return False
        if not np.array_equal(user & 1, start.astype(np.int64)):
            return False
        if not np.array_equal((user >> 5) & 1, index % 2):
            return False
        if not np.array_equal(((user >> 1) & 0xF)[start], (index[start] // (2 * nr)) % num_tx):
            return False
        if (gap[1:] >= tuning["CHIRP_TIMEOUT"]).any():
            return False
    return True


def plain_block(port_beats, nr, first, last):
    """I and Q (int64 ``[k, x, s]``) of chirps `first` to `last` - 1 of a
    plain frame, and their saturated channel samples."""
    parts = []
    sat = 0
    for beats in port_beats:
        words = np.asarray(beats.words[2 * nr * first:2 * nr * last], dtype=np.int64)
        re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
        im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
        sat += int(np.count_nonzero((re == -32768) | (re == 32767)
                                    | (im == -32768) | (im == 32767)))
        parts.append((re.reshape(last - first, nr, 8).transpose(0, 2, 1),
                      im.reshape(last - first, nr, 8).transpose(0, 2, 1)))
    x_re = np.concatenate([parts[0][0], parts[1][0]], axis=1)
    x_im = np.concatenate([parts[0][1], parts[1][1]], axis=1)
    return x_re, x_im, sat


def take_plain_frame(port_beats, desc, tuning):
    """FrameInput of a plain frame, exactly T x Nd whole chirps in order on
    both ports with no timeout, or None when the beats need take_frame."""
    nr = 1 << desc["log2_nr"]
    nd = 1 << desc["log2_nd"]
    num_tx = desc["num_tx"]
    if not plain_frame(port_beats, desc, tuning):
        return None
    samples = np.zeros((num_tx * nd, 16, nr), dtype=complex)
    sat = 0
    for port, beats in enumerate(port_beats):
        _, _, words = _beat_arrays(beats)
        re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
        im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
        sat += int(np.count_nonzero((re == -32768) | (re == 32767)
                                    | (im == -32768) | (im == 32767)))
        values = (re + 1j * im).reshape(num_tx * nd, nr, 8)
        samples[:, 8 * port:8 * port + 8, :] = values.transpose(0, 2, 1)
    filled = np.zeros(samples.shape, dtype=bool)
    return FrameInput(samples=samples, filled=filled, err=IERR_NONE, chirp=num_tx * nd,
                      sat=sat, chirps=num_tx * nd, discards=0)


def dc_remove(x, filled, shift, state=None):
    """DC removal of one frame, I or Q, ``x[k, c, s]`` integer.

    Returns y of the same shape. The state starts at zero for the frame and
    runs over sample times in order, chirp by chirp. A frame taken in blocks
    of chirps passes `state`, one value per channel, which is carried from
    block to block.
    """
    x = np.asarray(x, dtype=np.int64)
    if shift == 0:
        return np.where(filled, 0, x)
    nchirp, nch, nr = x.shape
    flat = x.transpose(0, 2, 1).reshape(-1, nch)
    fill = filled.transpose(0, 2, 1).reshape(-1, nch)
    y = np.zeros_like(flat)
    d = np.zeros(nch, dtype=np.int64) if state is None else state.copy()
    one = np.int64(1) << DC_FRAC
    if not fill.any():
        y = flat - saturate(round_conv(_dc_states(flat * one, d, shift), DC_FRAC), 16)
        if state is not None:
            state[:] = d
        return y.reshape(nchirp, nr, nch).transpose(0, 2, 1)
    for i in range(flat.shape[0]):
        keep = ~fill[i]
        e = saturate(round_conv(d, DC_FRAC), 16)
        y[i] = np.where(keep, flat[i] - e, 0)
        d = np.where(keep, d + round_conv(flat[i] * one - d, shift), d)
    if state is not None:
        state[:] = d
    return y.reshape(nchirp, nr, nch).transpose(0, 2, 1)


def _dc_states(scaled, d, shift):
    """DC state before every sample time when no sample is filled, d updated
    in place to the state after the last. Only the state recursion runs per
    sample time, on preallocated arrays, which is what makes full-size
    frames practical. The arithmetic is round_conv written out."""
    states = np.empty_like(scaled)
    step = np.empty_like(d)
    bit = np.empty_like(d)
    half = (1 << (shift - 1)) - 1
    for i in range(scaled.shape[0]):
        states[i] = d
        np.subtract(scaled[i], d, out=step)
        np.right_shift(step, shift, out=bit)
        np.bitwise_and(bit, 1, out=bit)
        step += bit
        step += half
        step >>= shift
        d += step
    return states


def blank(y_re, y_im, threshold, taper):
    """Interference blanking of one frame, kr_ingress data path section 5.3.

    y_re, y_im : DC removal outputs ``y[k, x, s]`` (17-bit, zero where filled)
    threshold  : INTF_THRESH h, 0 turns detection off
    taper      : INTF_TAPER L, taper length in sample times
    Sample time s of chirp k is flagged when env = |y_I| + |y_Q| > h on any of
    its 16 channels. d is the distance in sample times to the nearest flagged
    sample time of the same chirp, so a burst across a chirp boundary is
    handled in each chirp on its own. The gain is 0 at d = 0, C[p] / 2^17 with
    p = floor(d S[L] / 2^9) for 1 <= d <= L, and 1 otherwise, and a tapered
    output is round(y C[p], 17) with convergent rounding.
    Returns (z_re, z_im, distance, blanked): the outputs, ``distance[k, s]``
    (-1 in a chirp with no flag) and the blanked channel samples, 16 per
    sample time with 0 <= d <= L, zero-filled chirps included.
    """
    y_re = np.asarray(y_re, dtype=np.int64)
    y_im = np.asarray(y_im, dtype=np.int64)
    nchirp, _, nr = y_re.shape
    distance = np.full((nchirp, nr), -1, dtype=np.int64)
    if threshold == 0:
        return y_re.copy(), y_im.copy(), distance, 0

    envelope = np.abs(y_re) + np.abs(y_im)
    flagged = (envelope > threshold).any(axis=1)  # [k, s]
    times = np.arange(nr)
    for k in np.flatnonzero(flagged.any(axis=1)):
        marks = np.flatnonzero(flagged[k])
        distance[k] = np.abs(times[:, None] - marks[None, :]).min(axis=1)

    tapered = (distance >= 1) & (distance <= taper)
    if taper >= 1:
        phase = (distance * taper_step(taper)) >> TAPER_PHASE_SHIFT
        gain = taper_gain()[np.clip(phase, 0, TAPER_PHASES - 1)]
    else:
        gain = np.zeros_like(distance)
    z = []
    for part in (y_re, y_im):
        scaled = round_conv(part * gain[:, None, :], TAPER_FRAC)
        out = np.where(tapered[:, None, :], scaled, part)
        z.append(np.where((distance == 0)[:, None, :], 0, out))
    blanked = RX * int(np.count_nonzero((distance >= 0) & (distance <= taper)))
    return z[0], z[1], distance, blanked


def lane_datapath(frame, desc, tuning, rwin):
    """Lane outputs ``out[k, x, s]`` (complex, 20-bit I and Q, 4 fraction
    bits) of a FrameInput, RX x = 8 lane + channel.

    rwin   : RWIN words of the frame's bank (at least Nr of them).
    tuning : DC_SHIFT, and INTF_THRESH and INTF_TAPER (0 when missing).
    The blanked count of the frame is stored in ``frame.blanked``.
    """
    out_re, out_im, frame.blanked = lane_block(
        np.real(frame.samples).astype(np.int64), np.imag(frame.samples).astype(np.int64),
        frame.filled, desc, tuning, rwin)
    return out_re + 1j * out_im


def lane_block(x_re, x_im, filled, desc, tuning, rwin, state=None):
    """Lane outputs (I, Q) and the blanked count of consecutive chirps
    ``x[k, x, s]`` (integer I and Q). A frame taken in blocks of chirps
    passes `state`, the DC removal state of I and Q (``[2, 16]``)."""
    nr = 1 << desc["log2_nr"]
    shift = tuning["DC_SHIFT"]
    w = np.asarray(rwin[:nr], dtype=np.int64) & 0x3FFFF
    y = [dc_remove(part, filled, shift, None if state is None else state[index])
         for index, part in enumerate((x_re, x_im))]
    taper = min(TAPER_MAX, tuning.get("INTF_TAPER", 0) & 0xFF)
    z_re, z_im, _, blanked = blank(y[0], y[1], tuning.get("INTF_THRESH", 0) & 0xFFFF, taper)
    out = []
    for z in (z_re, z_im):
        v = saturate(round_conv(z * w[None, None, :], WIN_SHIFT), OUT_W)
        v = np.where(filled, 0, v)
        out.append(v)
    return out[0], out[1], blanked


def ingress(port_beats, desc, tuning, rwin):
    """Frame input and lane outputs of one frame: (FrameInput, out)."""
    frame = take_plain_frame(port_beats, desc, tuning)
    if frame is None:
        frame = take_frame(port_beats, desc, tuning)
    if frame is None:
        return None, None
    return frame, lane_datapath(frame, desc, tuning, rwin)
