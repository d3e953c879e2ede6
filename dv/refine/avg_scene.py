# ============================================================================
# avg_scene.py : two-target requests as kr_snap and kr_afft form them
# ============================================================================
"""Refinement requests of a coherent target pair between two Doppler bins,
built by the reference model from a Doppler cube, with and without
DOP_AVG_EN."""
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path[:0] = [os.path.join(ROOT, "dv", "model"), os.path.join(ROOT, "dv", "scene")]

from kr_model import afft, refine, snap  # noqa: E402
from kr_scene.scene import window_words  # noqa: E402

# ============================================================================
# Frame shape
# ============================================================================

NUM_TX = 2
LOG2_ND = 5
LOG2_NAZ = 7
LOG2_NEL = 0
SNR_DB = 20.0
PEAK = 24000.0
RBIN = 5

ND = 1 << LOG2_ND
NVCH = 16 * NUM_TX


def cal_words():
    """Unity gains, virtual channel v on azimuth cell v of elevation row 0."""
    words = np.zeros(384, dtype=np.int64)
    for v in range(NVCH):
        words[2 * v] = 16384
        words[2 * v + 1] = v | (1 << 15)
    return words


def descriptor(avg):
    return dict(num_tx=NUM_TX, log2_nd=LOG2_ND, log2_naz=LOG2_NAZ, log2_nel=LOG2_NEL,
                dop_avg_en=avg)


# ============================================================================
# Doppler cube
# ============================================================================

def doppler_cube(rng, freqs, dbin, offset, phase):
    """Cube cube[t, n, r, x] of two equal-power coherent targets at spatial
    frequencies `freqs`, Doppler dbin + offset bins, after the Hann Doppler
    window and FFT in double precision.

    The noise is white in slow time. Its level gives SNR_DB per channel and
    target in bin dbin, after the window's scalloping loss. Samples are
    rounded to 16 bits with a common exponent of zero.
    """
    window = np.asarray(window_words("hann", ND), dtype=float) / (1 << 17)
    chirp = np.arange(ND)
    slot = np.arange(NUM_TX)
    element = 16 * slot[:, None] + np.arange(16)[None, :]
    doppler = (dbin + offset) / ND

    # Slow-time samples [t, k, x], TX slot t firing at chirp k T + t
    time = chirp[None, :, None] + slot[:, None, None] / NUM_TX
    common = np.exp(2j * np.pi * rng.uniform())
    signal = np.zeros((NUM_TX, ND, 16), dtype=complex)
    for freq, gain in zip(freqs, (1.0, np.exp(1j * phase))):
        signal += gain * np.exp(2j * np.pi * (doppler * time + freq * element[:, None, :]))
    signal *= common

    # Target amplitude in bin dbin and the noise that sets its SNR
    response = abs(np.sum(window * np.exp(2j * np.pi * offset * chirp / ND)))
    sigma = response / np.sqrt(np.sum(window ** 2)) * 10 ** (-SNR_DB / 20)
    noise = sigma / np.sqrt(2) * (rng.standard_normal(signal.shape)
                                  + 1j * rng.standard_normal(signal.shape))
    spectra = np.fft.fft((signal + noise) * window[None, :, None], axis=1)

    scale = PEAK / (2 * response)
    cube = np.zeros((NUM_TX, ND, RBIN + 1, 16), dtype=complex)
    values = spectra * scale
    cube[:, :, RBIN, :] = (np.clip(np.round(values.real), -32768, 32767)
                           + 1j * np.clip(np.round(values.imag), -32768, 32767))
    dexp = np.zeros((RBIN + 1, ND // 8, NUM_TX, 16), dtype=np.int64)
    return cube, dexp


# ============================================================================
# Requests
# ============================================================================

def pair_requests(rng, sep):
    """Requests of one trial without and with Doppler averaging.

    Returns ({avg: (rows, az_fft)}, freqs), rows being the D x M samples of
    the request and az_fft the FFT azimuth it carries."""
    centre = rng.uniform(-0.3, 0.3)
    freqs = np.array([centre - sep / 2, centre + sep / 2])
    dbin = int(rng.integers(2, ND // 2 - 2))
    cube, dexp = doppler_cube(rng, freqs, dbin, 0.5, rng.uniform(0, 2 * np.pi))
    cal = cal_words()
    det = dict(rbin=RBIN, dbin=dbin, index=0, power=0, noise=0)
    out = {}
    for avg in (0, 1):
        desc = descriptor(avg)
        items, _ = snap.snap_detection(cube, dexp, cal, desc, RBIN, dbin)
        record, info = afft.afft_detection(items, det, desc, dict(REFINE_THRESH=0))
        beats = refine.request_beats(items, info, record, det, desc)
        out[avg] = (refine.request_rows(beats), record["azimuth"] & 0xFFFF)
    return out, freqs
