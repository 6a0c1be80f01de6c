# =============================================================================
# measure.py : floating-point PAPR, EVM, out-of-band and ACP
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Defaults
# -----------------------------------------------------------------------------
SEGMENT = 4096
ROLLOFF = 0.1
FILTER_SPAN = 12


def papr_db(signal, level=1e-4):
    power = np.abs(signal) ** 2
    return 10.0 * np.log10(np.quantile(power, 1.0 - level) / power.mean())


# -----------------------------------------------------------------------------
# Matched-filter EVM
# -----------------------------------------------------------------------------
def rrc_taps(rolloff, samples_per_symbol, span=FILTER_SPAN):
    half = int(np.ceil(span * samples_per_symbol / 2))
    t = np.arange(-half, half + 1) / samples_per_symbol
    taps = np.empty_like(t)
    for index, x in enumerate(t):
        if abs(x) < 1e-12:
            taps[index] = 1.0 - rolloff + 4.0 * rolloff / np.pi
        elif abs(abs(4.0 * rolloff * x) - 1.0) < 1e-9:
            taps[index] = rolloff / np.sqrt(2.0) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            taps[index] = (np.sin(np.pi * x * (1 - rolloff))
                           + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) / (
                np.pi * x * (1 - (4 * rolloff * x) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def carrier_evm(reference, output, rate, carrier, symbol_rate, rolloff=ROLLOFF):
    """EVM in percent of output against reference, after the carrier's matched filter."""
    from scipy.signal import fftconvolve

    mix = np.exp(-2j * np.pi * carrier / rate * np.arange(len(reference)))
    taps = rrc_taps(rolloff, rate / symbol_rate)
    wanted = fftconvolve(reference * mix, taps, mode="same")
    error = fftconvolve((output - reference) * mix, taps, mode="same")
    # Drop the filter edges, where the convolution sees zeros.
    trim = len(taps)
    wanted, error = wanted[trim:-trim], error[trim:-trim]
    return 100.0 * np.sqrt(np.mean(np.abs(error) ** 2) / np.mean(np.abs(wanted) ** 2))


# -----------------------------------------------------------------------------
# Spectra
# -----------------------------------------------------------------------------
def spectrum(signal, rate, segment=SEGMENT):
    from scipy.signal import welch

    freq, density = welch(signal, fs=rate, window="hann", nperseg=segment,
                          return_onesided=False, detrend=False)
    order = np.argsort(freq)
    return freq[order], density[order]


def in_band(freq, carriers, rolloff=ROLLOFF):
    """carriers: sequence of (centre frequency, symbol rate)."""
    mask = np.zeros(len(freq), dtype=bool)
    for centre, symbol_rate in carriers:
        mask |= np.abs(freq - centre) <= symbol_rate * (1 + rolloff) / 2
    return mask


def out_of_band_dbc(reference, output, rate, carriers, rolloff=ROLLOFF):
    """Worst density of the removed signal outside the carriers, relative to the carrier density."""
    freq, signal_density = spectrum(reference, rate)
    _, noise_density = spectrum(output - reference, rate)
    band = in_band(freq, carriers, rolloff)
    return 10.0 * np.log10(noise_density[~band].max() / signal_density[band].mean())


def adjacent_channel_db(signal, rate, centre, bandwidth, offset=None):
    """Worse adjacent-channel power of the two sides, relative to the main channel."""
    freq, density = spectrum(signal, rate)
    offset = bandwidth if offset is None else offset

    def power(middle):
        return density[np.abs(freq - middle) <= bandwidth / 2].sum()

    main = power(centre)
    return 10.0 * np.log10(max(power(centre - offset), power(centre + offset)) / main)
