# ============================================================================
# double.py : double-precision range-Doppler chain and precision figures
# ============================================================================
"""Double-precision computation of a frame's power map, and the noise floor
measurement that compares the fixed-point map against it.

The double-precision map is in the units of the fixed-point power word, so
the two are compared without any fitted gain. Both start from the same
16-bit input samples and the same quantised window coefficients.
"""
import numpy as np

WIN_ONE = float(1 << 17)


def range_double(samples, rwin_words, nr):
    """Range spectra ``X[k, x, r]`` of ``samples[k, x, s]``, windowed with
    the RWIN coefficients and not scaled."""
    w = np.asarray(rwin_words[:nr], dtype=float) / WIN_ONE
    return np.fft.fft(np.asarray(samples) * w[None, None, :], axis=2)


def doppler_double(range_spectra, dwin_words, nd, num_tx):
    """Doppler spectra ``Y[t, n, r, x]`` from ``X[k, x, r]``, chirp k of TX
    slot k mod T, windowed with DWIN and not scaled."""
    k, nrx, nr = range_spectra.shape
    cube = range_spectra.reshape(nd, num_tx, nrx, nr).transpose(1, 0, 3, 2)
    w = np.asarray(dwin_words[:nd], dtype=float) / WIN_ONE
    return np.fft.fft(cube * w[None, :, None, None], axis=1)


def power_double(doppler_spectra):
    """Non-coherent power ``P[r, n]`` summed over every virtual channel."""
    return np.sum(np.abs(doppler_spectra) ** 2, axis=(0, 3)).T


# ============================================================================
# Measurement
# ============================================================================

def leakage_mask(target_map, noise_power, margin_db=20.0):
    """Cells where the noise-free target response is within `margin_db` of
    the expected noise power per cell. These cells are not noise."""
    return target_map > noise_power * 10.0 ** (-margin_db / 10.0)


def mainlobe_mask(shape, cells, half_range=2, half_doppler=2):
    """Cells within the given half-widths of each (range, Doppler) cell,
    Doppler wrapping."""
    nr, nd = shape
    mask = np.zeros(shape, dtype=bool)
    for r0, n0 in cells:
        rows = np.arange(int(round(r0)) - half_range, int(round(r0)) + half_range + 1)
        rows = rows[(rows >= 0) & (rows < nr)]
        cols = np.arange(int(round(n0)) - half_doppler,
                         int(round(n0)) + half_doppler + 1) % nd
        mask[np.ix_(rows, cols)] = True
    return mask


def floor_figures(fixed_map, double_map, noise_cells, target_cells):
    """Noise floor change and strongest bins, all in dB.

    rise      = 10 log10(mean fixed / mean double) over noise cells
    strongest = 10 log10(max fixed / max double) over cells that are not
                target cells
    peak      = the same ratio of maxima over the noise cells
    """
    fixed_map = np.asarray(fixed_map, dtype=float)
    double_map = np.asarray(double_map, dtype=float)
    rise = 10 * np.log10(fixed_map[noise_cells].mean() / double_map[noise_cells].mean())
    other = ~target_cells
    strongest = 10 * np.log10(fixed_map[other].max() / double_map[other].max())
    peak = 10 * np.log10(fixed_map[noise_cells].max() / double_map[noise_cells].max())
    return rise, strongest, peak


# ============================================================================
# Frame figures
# ============================================================================

def fixed_scale(log2_nr, log2_nd):
    """Amplitude factor from a double-precision transform of the input
    samples to the power-word units of the fixed-point chain.

    The lane output carries 4 fraction bits, the range core scales by
    2^-(log2 Nr - 3), the Doppler alignment by 2^6 and the Doppler core by
    2^-(log2 Nd - 1)."""
    return 2.0 ** (4 - max(0, log2_nr - 3) + 6 - max(0, log2_nd - 1))


def power_map_double(samples, rams, desc):
    """Double-precision power map ``P[r, n]`` in power-word units."""
    nr = 1 << desc["log2_nr"]
    nd = 1 << desc["log2_nd"]
    spectra = range_double(samples, rams["rwin"], nr)
    dop = doppler_double(spectra, rams["dwin"], nd, desc["num_tx"])
    scale = fixed_scale(desc["log2_nr"], desc["log2_nd"])
    return power_double(dop) * scale ** 2


def expected_noise_power(noise_rms, rams, desc):
    """Expected power per cell of white noise of `noise_rms` LSB rms in I
    and Q, in power-word units."""
    nr = 1 << desc["log2_nr"]
    nd = 1 << desc["log2_nd"]
    wr = np.asarray(rams["rwin"][:nr], dtype=float) / WIN_ONE
    wd = np.asarray(rams["dwin"][:nd], dtype=float) / WIN_ONE
    scale = fixed_scale(desc["log2_nr"], desc["log2_nd"])
    channels = 16 * desc["num_tx"]
    return 2 * noise_rms ** 2 * np.sum(wr ** 2) * np.sum(wd ** 2) * channels * scale ** 2


def target_cells(targets, desc):
    """(range, Doppler) peak cell of each target, Doppler in natural order."""
    nr = 1 << desc["log2_nr"]
    nd = 1 << desc["log2_nd"]
    return [(round(t.range) % nr, round(t.doppler) % nd) for t in targets]


def precision_figures(scene, fixed_power):
    """(rise_db, strongest_db, peak_db, noise_cells) of a scene's fixed-point
    map."""
    desc = scene.desc
    double_map = power_map_double(scene.samples, scene.rams, desc)
    noise_power = expected_noise_power(scene.noise_rms, scene.rams, desc)
    if scene.targets:
        target_map = power_map_double(scene.target_signal(), scene.rams, desc)
        noise_cells = ~leakage_mask(target_map, noise_power)
    else:
        noise_cells = np.ones(double_map.shape, dtype=bool)
    mains = mainlobe_mask(double_map.shape, target_cells(scene.targets, desc))
    from .power import value
    rise, strongest, peak = floor_figures(value(fixed_power), double_map, noise_cells,
                                          mains)
    return rise, strongest, peak, int(noise_cells.sum())
