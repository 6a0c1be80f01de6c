# =============================================================================
# cfr_float.py : floating-point two-pass crest-factor reduction
# =============================================================================

import numpy as np

from cfr import BUSY_SLOTS, GENERATORS, PULSE_HALF
from pulse import (CUTOFF_DENOMINATOR, CUTOFF_NUMERATORS, HALF_TAPS, KAISER_BETAS, KAISER_LENGTH,
                   ONE)

# -----------------------------------------------------------------------------
# Pulse
# -----------------------------------------------------------------------------
def float_prototypes():
    taps = np.arange(HALF_TAPS)
    return np.array([np.sinc(taps * numerator / CUTOFF_DENOMINATOR)
                     * np.kaiser(KAISER_LENGTH, beta)[HALF_TAPS - 1 + taps]
                     for numerator, beta in zip(CUTOFF_NUMERATORS, KAISER_BETAS)])


def float_pulse(carriers, weights):
    """Composite pulse for t = -127..127 from exact sines, prototypes and weights.

    carriers: (enabled, frequency word, class, budget); weights in Q2.14.
    """
    prototypes = float_prototypes()
    taps = np.arange(HALF_TAPS)
    half = np.zeros(HALF_TAPS, dtype=np.complex128)
    for (enabled, frequency, pulse_class, _), weight in zip(carriers, weights):
        if not enabled:
            continue
        signed = (frequency & 0xFFFFFFFF) - ((frequency & 0x80000000) << 1)
        rotation = np.exp(2j * np.pi * signed * taps / 2.0 ** 32)
        half += weight / ONE * prototypes[pulse_class] * rotation
    half[0] = 1.0
    return np.concatenate((np.conj(half[:0:-1]), half))


# -----------------------------------------------------------------------------
# One pass
# -----------------------------------------------------------------------------
def find_peaks(magnitude, valid, threshold, window):
    count = len(magnitude)
    padded = np.concatenate((np.zeros(window), magnitude, np.zeros(window)))
    centre = padded[window:window + count]
    peak = valid & (centre > threshold)
    for width in range(1, window + 1):
        peak &= centre > padded[window - width:window - width + count]
        peak &= centre >= padded[window + width:window + width + count]
    return np.flatnonzero(peak)


def float_pass(signal, valid, threshold, window, pulse):
    """signal: complex samples in LSB of Q1.15; threshold in the same unit."""
    magnitude = np.where(valid, np.abs(signal), 0.0)
    slots = find_peaks(magnitude, valid, threshold, window)
    free_from = [0] * GENERATORS
    served = []
    for slot in slots.tolist():
        for unit in range(GENERATORS):
            if free_from[unit] <= slot:
                free_from[unit] = slot + BUSY_SLOTS
                served.append(slot)
                break
    served = np.array(served, dtype=np.int64)
    excess = signal[served] - threshold * signal[served] / magnitude[served]
    removed = np.zeros(len(signal), dtype=np.complex128)
    for tap in range(2 * PULSE_HALF + 1):
        where = served + tap - PULSE_HALF
        inside = (where >= 0) & (where < len(signal))
        removed[where[inside]] += excess[inside] * pulse[tap]
    out = np.where(valid, signal - removed, 0.0)
    return out, slots, served


def float_cfr(signal, valid, threshold, window, pulse):
    """Both passes; returns the output and the qualified peak slots of each pass."""
    first, peaks1, _ = float_pass(signal, valid, threshold, window, pulse)
    second, peaks2, _ = float_pass(first, valid, threshold, window, pulse)
    return second, peaks1, peaks2


# -----------------------------------------------------------------------------
# Error bound
# -----------------------------------------------------------------------------
def error_figures(fixed, reference, signal, fixed_peaks, float_peaks):
    """Error of a fixed-point output against the float one, in dB and LSB.

    Slots within a pulse of a peak that only one of the two found are left out,
    because a magnitude on the threshold may qualify in one and not the other.
    """
    differing = np.setxor1d(np.concatenate(fixed_peaks), np.concatenate(float_peaks))
    keep = np.ones(len(signal), dtype=bool)
    for slot in differing.tolist():
        keep[max(0, slot - 2 * PULSE_HALF):slot + 2 * PULSE_HALF + 1] = False
    error = (fixed - reference)[keep]
    removed = (signal - reference)[keep]
    power = np.mean(np.abs(error) ** 2)
    return {
        "differing_peaks": len(differing),
        "kept": float(keep.mean()),
        "error_db": 10 * np.log10(power / np.mean(np.abs(signal[keep]) ** 2)),
        "error_to_removed_db": 10 * np.log10(power / np.mean(np.abs(removed) ** 2)),
        "max_lsb": float(np.abs(error).max()),
    }
