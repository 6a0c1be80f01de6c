# =============================================================================
# test_cfr_figures.py : self-tests of the CFR figures on synthetic segments
# =============================================================================

import numpy as np
import pytest

import cfr_figures
import measure
from chain import DAC_DELAY
from tracefile import ApbRecord
from tracefile import Window as WindowRecord

RATE = measure.SAMPLE_RATE
LENGTH = 1 << 16
CARRIERS = [(-40e6, 9.6e6), (30e6, 19.2e6)]
BUDGETS = {0: 0.03, 1: 0.06}


# -----------------------------------------------------------------------------
# Synthetic segment
# -----------------------------------------------------------------------------
def shaped(rng, centre, symbol_rate, length):
    per_symbol = RATE / symbol_rate
    symbols = int(length / per_symbol) + 40
    impulses = np.zeros(int(symbols * per_symbol) + 1, dtype=np.complex128)
    points = (rng.choice([-1.0, 1.0], symbols) + 1j * rng.choice([-1.0, 1.0], symbols))
    impulses[np.round(np.arange(symbols) * per_symbol).astype(int)] = points
    taps = measure.rrc_taps(measure.ROLLOFF, per_symbol)
    baseband = np.convolve(impulses, taps, mode="same")[:length]
    baseband /= np.sqrt(np.mean(np.abs(baseband) ** 2))
    return baseband * np.exp(2j * np.pi * centre / RATE * np.arange(length))


class Segment:
    def __init__(self, x, u, reads=()):
        self.in_i = np.round(x.real * 32768).astype(np.int64)
        self.in_q = np.round(x.imag * 32768).astype(np.int64)
        self.valid = np.ones(len(x), dtype=bool)
        self.slots = len(x)
        out = np.concatenate((np.zeros(DAC_DELAY, dtype=np.complex128), u))
        self.dac_valid = np.concatenate((np.zeros(DAC_DELAY, dtype=bool),
                                         np.ones(len(u), dtype=bool)))
        self.dac_i = np.round(out.real * 32768).astype(np.int64)
        self.dac_q = np.round(out.imag * 32768).astype(np.int64)
        self.apb = list(reads)


class Window:
    def __init__(self, segment, name, first, last, line=10):
        self.segment = segment
        self.window = WindowRecord(name, first + DAC_DELAY, last + DAC_DELAY, line)
        self.carriers = CARRIERS
        self.values = {}


def figures(segment, name="w", first=2000, last=LENGTH - 2000, params=None, windows=None,
            line=10):
    window = Window(segment, name, first, last, line)
    parameters = {"budget_%d" % c: str(int(b * 65536)) for c, b in BUDGETS.items()}
    parameters.update(params or {})
    table = windows if windows is not None else {}
    window.figures = cfr_figures.Figures(window, parameters, table)
    table[name] = window
    return window.figures


def composite(rng, scale=0.1):
    return scale * (shaped(rng, *CARRIERS[0], LENGTH) + shaped(rng, *CARRIERS[1], LENGTH)) / 2


def in_band_noise(rng, carrier, level):
    """Noise shaped like the carrier, at level times its rms."""
    centre, symbol_rate = CARRIERS[carrier]
    return level * shaped(rng, centre, symbol_rate, LENGTH)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def test_carrier_evm_of_known_noise():
    rng = np.random.default_rng(1)
    x = composite(rng)
    carrier_rms = 0.1 / 2
    u = x + in_band_noise(rng, 0, 0.04 * carrier_rms)
    found = figures(Segment(x, u))
    assert abs(found.metric("cfr_evm_0") - 4.0) < 0.3
    assert found.metric("cfr_evm_1") < 0.5


def test_share_distance():
    rng = np.random.default_rng(2)
    x = composite(rng)
    carrier_rms = 0.1 / 2
    # EVMs in the ratio of the budgets: on the share
    u = (x + in_band_noise(rng, 0, 0.015 * carrier_rms)
         + in_band_noise(rng, 1, 0.030 * carrier_rms))
    assert figures(Segment(x, u)).metric("cfr_share_0") < 0.3
    # carrier 0 at twice its share of EVM against carrier 1
    u = (x + in_band_noise(rng, 0, 0.030 * carrier_rms)
         + in_band_noise(rng, 1, 0.030 * carrier_rms))
    found = figures(Segment(x, u))
    expected = 20 * np.log10(0.030 / (0.03 * np.sqrt((0.03 ** 2 + 0.03 ** 2)
                                                      / (0.03 ** 2 + 0.06 ** 2))))
    assert abs(found.metric("cfr_share_0") - expected) < 0.4


def masked_noise(rng, carrier, level):
    """White noise kept only inside half the symbol rate around the carrier."""
    centre, symbol_rate = CARRIERS[carrier]
    spectrum = np.fft.fft(rng.standard_normal(LENGTH) + 1j * rng.standard_normal(LENGTH))
    freq = np.fft.fftfreq(LENGTH, 1.0 / RATE)
    spectrum[np.abs(freq - centre) > symbol_rate / 2] = 0.0
    noise = np.fft.ifft(spectrum)
    return level * noise / np.sqrt(np.mean(np.abs(noise) ** 2))


def test_out_of_band_noise_is_seen():
    rng = np.random.default_rng(3)
    x = composite(rng)
    clean = figures(Segment(x, x + masked_noise(rng, 0, 0.002)))
    assert clean.metric("cfr_oob") < -60
    tone = 1e-3 * np.exp(2j * np.pi * 150e6 / RATE * np.arange(LENGTH))
    dirty = figures(Segment(x, x + tone))
    assert dirty.metric("cfr_oob") > -60


def test_ccdf_excess_counts_the_tail():
    rng = np.random.default_rng(4)
    gaussian = 0.05 * (rng.standard_normal(400000) + 1j * rng.standard_normal(400000))
    level = np.sqrt(np.mean(np.abs(gaussian) ** 2) * 10 ** 0.6)
    clipped = np.where(np.abs(gaussian) > level, gaussian / np.abs(gaussian) * level, gaussian)
    above = figures(Segment(gaussian, gaussian), first=0, last=len(gaussian) - 1)
    below = figures(Segment(clipped, clipped * 0.999), first=0, last=len(gaussian) - 1)
    assert above.metric("ccdf7_z") > 2.0
    assert below.metric("ccdf7_z") < 2.0


def test_share_track_reads_the_next_share():
    rng = np.random.default_rng(5)
    x = composite(rng)
    u = x + in_band_noise(rng, 0, 0.04 * 0.05)
    evm = int(0.04 * 65536)
    reads = [ApbRecord(100, False, 0x11C, evm << 16, 0, 0, 5),
             ApbRecord(200, False, 0x11C, (evm // 2) << 16, 0, 0, 20)]
    segment = Segment(x, u, reads)
    assert figures(segment, name="frame0", line=10).metric("share_track_0") > 4.0
    assert figures(segment, name="frame1", line=3).metric("share_track_0") < 0.5
    with pytest.raises(cfr_figures.Unavailable):
        figures(segment, name="frame2", line=30).metric("share_track_0")


def test_window_outside_the_record_is_unavailable():
    rng = np.random.default_rng(6)
    x = composite(rng)
    segment = Segment(x, x)
    with pytest.raises(cfr_figures.Unavailable):
        figures(segment, first=0, last=LENGTH + 10).metric("cfr_evm_0")
