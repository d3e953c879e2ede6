# ============================================================================
# scene.py : frames of targets, noise, DC and interference
# ============================================================================
"""Scene description and generation. Levels are in dBFS per channel, 0 dBFS
being a complex tone whose I and Q peak at 32768 LSB."""
import dataclasses
import math
import os
import subprocess
import sys
import tempfile

import numpy as np

from . import geometry
from .axis import beats_from_samples, beats_from_words

FULL_SCALE = 32768.0

# Frames above LEAN_SAMPLES channel samples are generated in blocks of about
# LEAN_BLOCK samples, to keep full-size frames within a few GB
LEAN_SAMPLES = 1 << 25
LEAN_BLOCK = 1 << 21

# Register offsets and reset values of the tuning bank
TUNING_REGS = {
    "DC_SHIFT": (0x044, 8),
    "FRAME_GAP": (0x048, 256),
    "CHIRP_TIMEOUT": (0x04C, 65536),
    "INTF_THRESH": (0x050, 0),
    "INTF_TAPER": (0x054, 0),
    "CFAR_SCALE_D": (0x058, 0x3000),
    "CFAR_SCALE_R": (0x05C, 0x3000),
    "REFINE_THRESH": (0x060, 0),
    "ORDER_THRESH": (0x064, 0),
    "MUSIC_STEP": (0x068, 0),
    "JAC_CTRL": (0x06C, 22 | (6 << 8)),
}
REG_SHADOW_COMMIT = 0x040
REG_RAM_CTRL = 0x100
REG_RAM_DATA = 0x104
RAM_IDS = {"rwin": 0, "dwin": 1, "cal": 2, "steer": 3, "ucode": 4}
RAM_BANK_FIELD = {"rwin": "rwin_bank", "dwin": "dwin_bank", "cal": "cal_bank",
                  "steer": "steer_bank", "ucode": "ucode_bank"}
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__)))))
UCODE_SOURCE = os.path.join(ROOT, "rtl", "jac", "ucode", "jacobi.jas")
UCODE_ASSEMBLER = os.path.join(ROOT, "rtl", "jac", "ucode", "jasm.py")


@dataclasses.dataclass
class Target:
    """Point target. Range and Doppler in bins (Doppler signed), angles as
    spatial frequencies in cycles per element, level in dBFS per channel."""
    range: float
    doppler: float = 0.0
    azimuth: float = 0.0
    elevation: float = 0.0
    level: float = -20.0
    phase: float = 0.0


@dataclasses.dataclass
class Burst:
    """Interfering-radar burst on every RX. `start` counts samples from the
    first sample of the frame (chirp k sample s is k Nr + s), so a burst
    runs on into the next chirp when start mod Nr + length exceeds Nr.
    `sweep` is the chirp rate in cycles per sample squared."""
    start: int
    length: int
    level: float = -6.0
    sweep: float = 0.002


@dataclasses.dataclass
class Scene:
    """A generated frame and everything a test needs to run it."""
    desc: dict
    tuning: dict
    rams: dict
    samples: np.ndarray          # [k, x, s] complex, integer valued (complex64 if lean)
    tx_slots: list
    beats: list                  # [port][beat] = (gap, tuser, tdata)
    targets: list
    bursts: list
    gains: np.ndarray            # [v] complex channel gains
    noise_rms: float
    dc: np.ndarray               # [x] complex
    saturated: int
    seed: int

    def target_signal(self):
        """Noise-free target component of the frame, before quantisation."""
        return target_signal(self.targets, self.nr, self.nd, self.num_tx, self.gains)

    @property
    def nr(self):
        return 1 << self.desc["log2_nr"]

    @property
    def nd(self):
        return 1 << self.desc["log2_nd"]

    @property
    def num_tx(self):
        return self.desc["num_tx"]

    def apb_writes(self):
        """(offset, data) APB writes that load the tuning bank, commit it,
        and load the banks of RWIN, DWIN and CAL that the descriptor names,
        and of STEER and UCODE when REFINE_EN is set."""
        writes = [(TUNING_REGS[name][0], value) for name, value in self.tuning.items()]
        writes.append((REG_SHADOW_COMMIT, 1))
        for name, words in self.rams.items():
            bank = self.desc[RAM_BANK_FIELD[name]]
            writes.append((REG_RAM_CTRL, RAM_IDS[name] | (bank << 3)))
            writes.extend((REG_RAM_DATA, int(w)) for w in words)
        return writes


def window_words(kind, length):
    """Window coefficients of one frame size, unsigned, 2^17 is 1.0. The
    frame uses words 0 to length-1 of its bank."""
    n = np.arange(length)
    if kind == "rect":
        w = np.ones(length)
    elif kind == "hann":
        w = 0.5 - 0.5 * np.cos(2 * np.pi * (n + 0.5) / length)
    elif kind == "blackman":
        x = 2 * np.pi * (n + 0.5) / length
        w = 0.42 - 0.5 * np.cos(x) + 0.08 * np.cos(2 * x)
    elif kind == "max":
        # Largest word, a gain just below 2, which drives the paths behind
        # the window into saturation
        w = np.full(length, ((1 << 18) - 1) / (1 << 17))
    else:
        raise ValueError("unknown window %s" % kind)
    return [int(v) for v in np.clip(np.round(w * (1 << 17)), 0, (1 << 18) - 1)]


def solver_program():
    """Words of the default solver program, assembled from its source."""
    with tempfile.TemporaryDirectory() as folder:
        image = os.path.join(folder, "jacobi.hex")
        subprocess.run([sys.executable, UCODE_ASSEMBLER, UCODE_SOURCE, image], check=True)
        with open(image) as handle:
            return [int(line, 16) for line in handle if line.strip()]


def refine_rams(desc):
    """STEER and UCODE words of a frame with REFINE_EN set: the ideal
    steering table of the frame's subarray length and the default program."""
    from kr_model import refine
    length = 16 if refine.elements(desc["log2_naz"]) == 32 else 8
    return {"steer": refine.steer_words(length), "ucode": solver_program()}


def default_tuning(**overrides):
    """Tuning bank at its reset values, with overrides by register name."""
    tuning = {name: reset for name, (_, reset) in TUNING_REGS.items()}
    tuning.update(overrides)
    return tuning


def level_to_amplitude(level):
    """Peak amplitude in LSB of a complex tone at `level` dBFS."""
    return FULL_SCALE * 10.0 ** (level / 20.0)


def target_signal(targets, nr, nd, num_tx, gains, first=0, last=None):
    """Noise-free target component ``[k, x, s]`` (complex, not quantised) of
    chirps `first` to `last` - 1 (all by default)."""
    nvch = geometry.NVCH
    nchirp = num_tx * nd
    last = nchirp if last is None else last
    k = np.arange(first, last)[:, None, None]
    x = np.arange(16)[None, :, None]
    s = np.arange(nr)[None, None, :]
    v = (k % num_tx) * 16 + x
    cells = np.array([geometry.virtual_position(i) for i in range(nvch)])
    az = cells[v, 0]
    el = cells[v, 1]
    signal = np.zeros((last - first, 16, nr), dtype=complex)
    for tgt in targets:
        amp = level_to_amplitude(tgt.level)
        phase = 2 * np.pi * (tgt.range * s / nr + tgt.doppler * k / (num_tx * nd)
                             + tgt.azimuth * az + tgt.elevation * el) + tgt.phase
        signal += amp * gains[v] * np.exp(1j * phase)
    return signal


def target_signal_product(targets, nr, nd, num_tx, gains):
    """target_signal as one matrix product of the slow-time and channel
    terms with the range terms, for scenes of many targets."""
    slow, fast = _product_terms(targets, nr, nd, num_tx, gains)
    return (slow.T @ fast).reshape(num_tx * nd, 16, nr)


def _product_terms(targets, nr, nd, num_tx, gains):
    """Slow-time and channel terms ``[target, k x]`` and range terms
    ``[target, s]`` of target_signal_product."""
    nvch = geometry.NVCH
    nchirp = num_tx * nd
    k = np.arange(nchirp)[:, None]
    x = np.arange(16)[None, :]
    v = (k % num_tx) * 16 + x
    cells = np.array([geometry.virtual_position(i) for i in range(nvch)])
    az = cells[v, 0]
    el = cells[v, 1]
    s = np.arange(nr)
    slow = np.zeros((len(targets), nchirp * 16), dtype=complex)
    fast = np.zeros((len(targets), nr), dtype=complex)
    for index, tgt in enumerate(targets):
        phase = 2 * np.pi * (tgt.doppler * k / (num_tx * nd) + tgt.azimuth * az
                             + tgt.elevation * el) + tgt.phase
        slow[index] = (level_to_amplitude(tgt.level) * gains[v] * np.exp(1j * phase)).ravel()
        fast[index] = np.exp(2j * np.pi * tgt.range * s / nr)
    return slow, fast


def make_scene(log2_nr=7, log2_nd=5, num_tx=2, targets=(), noise_rms=4.0,
               dc=0.0, bursts=(), gains="unit", window="hann",
               dwindow="hann", pace="burst", chirp_gap=16, lead_gap=None,
               seed=1, desc=None, tuning=None, product=False, lean=None):
    """Generate one frame.

    dc     : complex offset in LSB, one value for every RX or 16 values.
    gains  : "unit", "random" (up to 1 dB and 10 degrees), or 192 values.
    desc   : descriptor field overrides (sizes come from the arguments).
    tuning : tuning register overrides by name.
    product: form the target signal with target_signal_product.
    lean   : generate by blocks of chirps (see _lean_samples). None chooses
             it for frames above LEAN_SAMPLES channel samples.
    """
    from kr_model import layout  # descriptor defaults live with the model

    rng = np.random.default_rng(seed)
    nr, nd = 1 << log2_nr, 1 << log2_nd
    log2_naz, log2_nel = geometry.grid_size(num_tx)
    fields = dict(log2_nr=log2_nr, log2_nd=log2_nd, num_tx=num_tx,
                  log2_naz=log2_naz, log2_nel=log2_nel, frame_id=seed & 0xFFFF)
    train_d = min(8, (nd - 1) // 2 - 2)
    fields.update(train_d=train_d, rank_d=min(12, 2 * train_d - 1))
    fields.update(desc or {})
    descriptor = layout.default_descriptor(**fields)
    tune = default_tuning(**(tuning or {}))
    gap = tune["FRAME_GAP"] + 8 if lead_gap is None else lead_gap

    # Channel gains
    nvch = geometry.NVCH
    if isinstance(gains, str) and gains == "unit":
        g = np.ones(nvch, dtype=complex)
    elif isinstance(gains, str) and gains == "random":
        mag = 10.0 ** (rng.uniform(-1.0, 1.0, nvch) / 20.0)
        g = mag * np.exp(1j * np.deg2rad(rng.uniform(-10.0, 10.0, nvch)))
    else:
        g = np.asarray(gains, dtype=complex)

    nchirp = num_tx * nd
    dc_arr = np.broadcast_to(np.asarray(dc, dtype=complex), (16,)).copy()
    if lean is None:
        lean = nchirp * 16 * nr > LEAN_SAMPLES
    if lean:
        if bursts:
            raise ValueError("a lean scene has no interference bursts")
        re, im, saturated = _lean_samples(targets, nr, nd, num_tx, g, dc_arr, noise_rms,
                                          rng, product)
        word = re.astype(np.uint32)
        word &= 0xFFFF
        high = im.astype(np.uint32)
        high <<= 16
        word |= high
        del high
        samples = np.empty(re.shape, dtype=np.complex64)
        samples.real = re
        samples.imag = im
        del re, im
        return _finish_scene(descriptor, tune, g, samples, word, targets, bursts,
                             noise_rms, dc_arr, saturated, seed, window, dwindow, pace,
                             gap, chirp_gap)

    signal = (target_signal_product if product else target_signal)(targets, nr, nd, num_tx, g)

    # DC, noise and interference
    signal += dc_arr[None, :, None]
    if noise_rms > 0:
        signal += noise_rms * (rng.standard_normal(signal.shape)
                               + 1j * rng.standard_normal(signal.shape))
    flat = signal.transpose(0, 2, 1).reshape(nchirp * nr, 16)
    for burst in bursts:
        t = np.arange(burst.length)
        stop = min(burst.start + burst.length, nchirp * nr)
        t = t[:stop - burst.start]
        rx_phase = rng.uniform(0, 2 * np.pi, 16)
        wave = level_to_amplitude(burst.level) * np.exp(
            1j * (np.pi * burst.sweep * t[:, None] ** 2 + rx_phase[None, :]))
        flat[burst.start:stop] += wave
    signal = flat.reshape(nchirp, nr, 16).transpose(0, 2, 1)

    # Quantise
    re = np.round(signal.real)
    im = np.round(signal.imag)
    saturated = int(np.count_nonzero((re > 32767) | (re < -32768))
                    + np.count_nonzero((im > 32767) | (im < -32768)))
    samples = np.clip(re, -32768, 32767) + 1j * np.clip(im, -32768, 32767)
    return _finish_scene(descriptor, tune, g, samples, None, targets, bursts, noise_rms,
                         dc_arr, saturated, seed, window, dwindow, pace, gap, chirp_gap)


def _lean_samples(targets, nr, nd, num_tx, gains, dc_arr, noise_rms, rng, product):
    """Quantised I and Q of a frame (int16 ``[k, x, s]``) and the saturated
    count, made block by block. The whole-frame path draws all I noise
    before all Q noise, so I and Q take one pass each over the chirps, and
    every value is formed by the same operations in the same order."""
    nchirp = num_tx * nd
    block = max(1, LEAN_BLOCK // (16 * nr))
    if product:
        slow, fast = _product_terms(targets, nr, nd, num_tx, gains)
    parts = []
    saturated = 0
    for part in range(2):
        out = np.empty((nchirp, 16, nr), dtype=np.int16)
        for first in range(0, nchirp, block):
            last = min(nchirp, first + block)
            if product:
                signal = (slow.T[16 * first:16 * last] @ fast).reshape(last - first, 16, nr)
            else:
                signal = target_signal(targets, nr, nd, num_tx, gains, first, last)
            signal += dc_arr[None, :, None]
            value = signal.imag if part else signal.real
            if noise_rms > 0:
                value = value + noise_rms * rng.standard_normal(value.shape)
            value = np.round(value)
            saturated += int(np.count_nonzero((value > 32767) | (value < -32768)))
            out[first:last] = np.clip(value, -32768, 32767)
        parts.append(out)
    return parts[0], parts[1], saturated


def _finish_scene(descriptor, tune, g, samples, word, targets, bursts, noise_rms, dc_arr,
                  saturated, seed, window, dwindow, pace, gap, chirp_gap):
    nr = 1 << descriptor["log2_nr"]
    nd = 1 << descriptor["log2_nd"]
    num_tx = descriptor["num_tx"]
    tx_slots = [kk % num_tx for kk in range(num_tx * nd)]
    if word is None:
        beats = beats_from_samples(samples, tx_slots, pace=pace, lead_gap=gap,
                                   chirp_gap=chirp_gap)
    else:
        beats = beats_from_words(word, tx_slots, pace=pace, lead_gap=gap,
                                 chirp_gap=chirp_gap)
    rams = {
        "rwin": window_words(window, nr),
        "dwin": window_words(dwindow, nd),
        "cal": geometry.cal_words(g, num_tx, descriptor["log2_naz"],
                                  descriptor["log2_nel"]),
    }
    if descriptor["refine_en"]:
        rams.update(refine_rams(descriptor))
    return Scene(desc=descriptor, tuning=tune, rams=rams, samples=samples,
                 tx_slots=tx_slots, beats=beats, targets=list(targets),
                 bursts=list(bursts), gains=g, noise_rms=noise_rms, dc=dc_arr,
                 saturated=saturated, seed=seed)


# ============================================================================
# Presets
# ============================================================================

def _random_targets(rng, count, nr, nd, level_range=(-40.0, -20.0)):
    out = []
    for _ in range(count):
        out.append(Target(range=rng.uniform(4, nr - 4),
                          doppler=rng.uniform(-nd / 2 + 2, nd / 2 - 2),
                          azimuth=rng.uniform(-0.4, 0.4),
                          elevation=rng.uniform(-0.2, 0.2),
                          level=rng.uniform(*level_range),
                          phase=rng.uniform(0, 2 * math.pi)))
    return out


def preset(name, seed=1, log2_nr=7, log2_nd=5, num_tx=2, **overrides):
    """Named scenes for the corner cases of the requirements.

    noise         4 LSB rms noise only
    targets       five random point targets on 4 LSB rms noise
    tone_noise    -1 dBFS tone on 4 LSB rms noise
    dc_edge       DC offset plus a -0.5 dBFS tone on the edge of a range
                  exponent group (between bins 8g + 7 and 8g + 8)
    coherent_pair two equal-power coherent targets in one range-Doppler cell,
                  half a 16-element beamwidth apart, 20 dB per-channel SNR
    interference  two targets, three bursts, one straddling a chirp boundary
    refine        two coherent equal-power pairs half a 16-element beamwidth
                  apart in two cells and one single target, 20 dB SNR per
                  channel in the range-Doppler cell, REFINE_EN set with a
                  limit of one. The pairs are marked only with T of 4 or
                  more, because a 32-point azimuth FFT does not split them.
    """
    rng = np.random.default_rng(seed + 1000)
    nr, nd = 1 << log2_nr, 1 << log2_nd
    args = dict(log2_nr=log2_nr, log2_nd=log2_nd, num_tx=num_tx, seed=seed)
    if name == "noise":
        args.update(noise_rms=4.0)
    elif name == "targets":
        args.update(noise_rms=4.0, targets=_random_targets(rng, 5, nr, nd),
                    gains="random")
    elif name == "tone_noise":
        args.update(noise_rms=4.0, targets=[Target(
            range=nr / 4 + 0.3, doppler=nd / 8 + 0.2, azimuth=0.1, level=-1.0)])
    elif name == "dc_edge":
        group = max(1, nr // 32)
        args.update(noise_rms=4.0, dc=complex(1200, -900), targets=[Target(
            range=8 * group + 7.5, doppler=1.0, level=-0.5)])
    elif name == "coherent_pair":
        level = -30.0
        rms = level_to_amplitude(level) / math.sqrt(2) / 10.0
        cell = (nr / 4, nd / 8)
        args.update(noise_rms=rms, targets=[
            Target(range=cell[0], doppler=cell[1], azimuth=0.0, level=level),
            Target(range=cell[0], doppler=cell[1], azimuth=1 / 32, level=level,
                   phase=math.pi / 3)])
    elif name == "interference":
        straddle = 3 * nr - nr // 8
        args.update(noise_rms=4.0, targets=_random_targets(rng, 2, nr, nd),
                    bursts=[Burst(start=nr + nr // 4, length=nr // 8),
                            Burst(start=straddle, length=nr // 4, level=-3.0),
                            Burst(start=(nd - 1) * nr + 5, length=nr // 16)],
                    tuning={"INTF_THRESH": 8000, "INTF_TAPER": 8})
    elif name == "refine":
        level = -30.0
        # Hann windows in both dimensions keep N / 2.25 of the noise gain
        rms = level_to_amplitude(level) * math.sqrt(nr * nd / 2.25 / 200.0)
        cells = [(nr / 4, nd / 8), (nr / 2 + 3, -nd / 4)]
        targets = []
        for number, (rbin, dbin) in enumerate(cells):
            centre = rng.uniform(-0.2, 0.2)
            targets += [Target(range=rbin, doppler=dbin, azimuth=centre - 1 / 64,
                               level=level, phase=rng.uniform(0, 2 * math.pi)),
                        Target(range=rbin, doppler=dbin, azimuth=centre + 1 / 64,
                               level=level, phase=rng.uniform(0, 2 * math.pi))]
        targets.append(Target(range=3 * nr / 4, doppler=3.0, azimuth=0.15, level=level))
        args.update(noise_rms=rms, targets=targets, desc={"refine_en": 1, "refine_limit": 1},
                    tuning={"REFINE_THRESH": 0x0180, "ORDER_THRESH": 0x0680,
                            "MUSIC_STEP": 1, "DC_SHIFT": 0})
    else:
        raise ValueError("unknown preset %s" % name)
    # Descriptor and tuning overrides add to those of the preset
    for key in ("desc", "tuning"):
        if key in args and overrides.get(key) is not None:
            overrides[key] = dict(args[key], **overrides[key])
    args.update(overrides)
    return make_scene(**args)


PRESETS = ("noise", "targets", "tone_noise", "dc_edge", "coherent_pair",
           "interference", "refine")


# ============================================================================
# Input faults
# ============================================================================

FAULTS = ("short", "long", "missing", "tx", "group", "timeout_last")


def inject_fault(scene, kind, chirp, timeout=None):
    """Beats of both ports with one input fault at chirp `chirp`.

    short        the last eight sample times of the chirp are left out
    long         the next chirp loses its chirp start, so the chirp runs on
    missing      the next chirp starts CHIRP_TIMEOUT cycles late
    tx           the chirp carries TX slot (k + 1) mod 12
    group        sample time 5 of the chirp sends group 1 twice
    timeout_last the last eight sample times of the frame are left out
    Returns a new list of two Beats.
    """
    nr = scene.nr
    per_chirp = 2 * nr
    first = chirp * per_chirp
    timeout = scene.tuning["CHIRP_TIMEOUT"] if timeout is None else timeout
    out = []
    for beats in scene.beats:
        if kind in ("short", "timeout_last"):
            if kind == "timeout_last":
                first = (len(beats) // per_chirp - 1) * per_chirp
            cut = range(first + per_chirp - 16, first + per_chirp)
            out.append(beats.edited(delete=cut))
        elif kind == "long":
            start = first + per_chirp
            out.append(beats.edited(user={start: int(beats.user[start]) & ~1}))
        elif kind == "missing":
            start = first + per_chirp
            out.append(beats.edited(gap={start: timeout + 10}))
        elif kind == "tx":
            user = int(beats.user[first])
            tx = (((user >> 1) & 0xF) + 1) % 12
            out.append(beats.edited(user={first: (user & ~0x1E) | (tx << 1)}))
        elif kind == "group":
            index = first + 2 * 5
            out.append(beats.edited(user={index: int(beats.user[index]) | 0x20}))
        else:
            raise ValueError("unknown fault %s" % kind)
    return out
