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
SAMPLE_RATE = 480e6
EDGE_SAMPLES = 16
FRACTION_REACH = 0.6
GOLDEN_STEPS = 24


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


# -----------------------------------------------------------------------------
# Adjacent and alternate channel power of a carrier layout
# -----------------------------------------------------------------------------
class ChannelPower:
    def __init__(self, carrier, side, distance, dbc):
        self.carrier = carrier
        self.side = side
        self.distance = distance
        self.dbc = dbc

    def describe(self):
        return "carrier %d %s %s" % (self.carrier, self.side,
                                      "adjacent" if self.distance == 1 else "alternate")


def channel_bandwidth(symbol_rate, rolloff=ROLLOFF):
    return symbol_rate * (1.0 + rolloff)


def block_channel(carriers, rolloff=ROLLOFF):
    """Centre and width of the block from the lowest to the highest carrier band edge."""
    low = min(centre - channel_bandwidth(rate, rolloff) / 2 for centre, rate in carriers)
    high = max(centre + channel_bandwidth(rate, rolloff) / 2 for centre, rate in carriers)
    return (low + high) / 2, high - low


def block_acpr(signal, rate, carriers, distance=1, rolloff=ROLLOFF):
    """Worse channel of the block width, one or two block widths away, against the block.

    Returns None where that channel reaches past half the sample rate.
    """
    centre, width = block_channel(carriers, rolloff)
    if abs(centre) + (distance + 0.5) * width > rate / 2:
        return None
    return adjacent_channel_db(signal, rate, centre, width, distance * width)


def carrier_channels(signal, rate, carriers, rolloff=ROLLOFF):
    """Adjacent (one channel away) and alternate (two away) powers of every carrier, in dBc.

    Each channel is as wide as the carrier's occupied bandwidth and centred one
    or two bandwidths from the carrier. A channel that overlaps another
    carrier, or reaches past half the sample rate, is left out.
    """
    freq, density = spectrum(signal, rate)
    occupied = [(centre, channel_bandwidth(symbol_rate, rolloff))
                for centre, symbol_rate in carriers]

    def power(middle, width):
        return density[np.abs(freq - middle) <= width / 2].sum()

    results = []
    for index, (centre, width) in enumerate(occupied):
        main = power(centre, width)
        for distance in (1, 2):
            for side, sign in (("lower", -1), ("upper", 1)):
                middle = centre + sign * distance * width
                if abs(middle) + width / 2 > rate / 2:
                    continue
                if any(abs(middle - other) < (width + other_width) / 2
                       for other, other_width in occupied):
                    continue
                ratio = power(middle, width) / main
                results.append(ChannelPower(index, side, distance, 10.0 * np.log10(ratio)))
    return results


def worst_channel(results, distance):
    chosen = [result for result in results if result.distance == distance]
    return max(chosen, key=lambda result: result.dbc) if chosen else None


# -----------------------------------------------------------------------------
# Peak-to-average power
# -----------------------------------------------------------------------------
def ccdf_db(signal, probabilities):
    """Level above the mean power, in dB, exceeded with each probability."""
    power = np.abs(signal) ** 2
    levels = np.quantile(power, 1.0 - np.asarray(probabilities, dtype=np.float64))
    return 10.0 * np.log10(levels / power.mean())


def enough_for_ccdf(count, level=1e-4):
    # Ten exceedances at the probability give a level within a few tenths of a dB.
    return count * level >= 10


# -----------------------------------------------------------------------------
# Error vector of the linearized output against the actuator input
# -----------------------------------------------------------------------------
class Alignment:
    def __init__(self, lag, gain, evm_percent):
        self.lag = lag
        self.gain = gain
        self.evm_percent = evm_percent


def aligned_evm(reference, output, max_lag):
    """EVM in percent of output against reference delayed by 0..max_lag samples.

    reference[max_lag + n] lines up with output[n] at lag zero. The delay is
    found by cross-correlation and refined to a fraction of a sample by
    golden-section search on the residual, with one complex gain fitted by
    least squares. Edges of EDGE_SAMPLES are dropped.
    """
    reference = np.asarray(reference, dtype=np.complex128)
    output = np.asarray(output, dtype=np.complex128)
    count = len(output)
    if len(reference) != count + max_lag:
        raise ValueError("reference must be max_lag samples longer than the output")
    size = 1 << int(np.ceil(np.log2(len(reference) + count)))
    correlation = np.fft.ifft(np.fft.fft(output, size) * np.conj(np.fft.fft(reference, size)))
    lags = np.arange(max_lag + 1)
    # A delay of L samples matches output[n] with reference[max_lag + n - L].
    best = int(np.argmax(np.abs(correlation[(lags - max_lag) % size])))
    start = max_lag - best
    seen = output[EDGE_SAMPLES:-EDGE_SAMPLES]

    piece = reference[start:start + count]
    piece_size = 1 << int(np.ceil(np.log2(2 * count)))
    piece_spectrum = np.fft.fft(piece, piece_size)
    piece_freq = np.fft.fftfreq(piece_size)

    def fit(offset):
        shifted = np.fft.ifft(piece_spectrum * np.exp(-2j * np.pi * piece_freq * offset))
        wanted = shifted[EDGE_SAMPLES:count - EDGE_SAMPLES]
        gain = np.sum(np.conj(seen) * wanted) / np.sum(np.abs(seen) ** 2)
        error = seen * gain - wanted
        return np.mean(np.abs(error) ** 2) / np.mean(np.abs(wanted) ** 2), gain

    low, high = -FRACTION_REACH, FRACTION_REACH
    ratio = (np.sqrt(5.0) - 1.0) / 2.0
    first, second = high - ratio * (high - low), low + ratio * (high - low)
    first_cost, second_cost = fit(first)[0], fit(second)[0]
    for _ in range(GOLDEN_STEPS):
        if first_cost < second_cost:
            high, second, second_cost = second, first, first_cost
            first = high - ratio * (high - low)
            first_cost = fit(first)[0]
        else:
            low, first, first_cost = first, second, second_cost
            second = low + ratio * (high - low)
            second_cost = fit(second)[0]
    offset = (low + high) / 2.0
    cost, gain = fit(offset)
    return Alignment(best + offset, gain, 100.0 * np.sqrt(cost))
