# =============================================================================
# pulse.py : carrier weights and composite cancellation pulse
# =============================================================================

import numpy as np

from fixedpoint import saturate

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
ONE = 16384
HALF_TAPS = 128
SINCOS_SIZE = 1024
SYMBOL_RATES_MSPS = (4.8, 9.6, 19.2, 38.4)
CUTOFF_NUMERATORS = (0, 4, 12, 28)  # 2 f_k = n_k / 400
CUTOFF_DENOMINATOR = 400.0
KAISER_BETAS = (3.5, 5.0, 5.0, 5.0)
KAISER_LENGTH = 255
PHASE_SHIFT = 22


def round_half_away(value):
    value = np.asarray(value, dtype=np.float64)
    return (np.sign(value) * np.floor(np.abs(value) + 0.5)).astype(np.int64)


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
def sincos_table():
    angle = 2.0 * np.pi * np.arange(SINCOS_SIZE) / SINCOS_SIZE
    return round_half_away(ONE * np.cos(angle)), round_half_away(ONE * np.sin(angle))


def prototype_table():
    taps = np.arange(HALF_TAPS)
    table = np.zeros((len(SYMBOL_RATES_MSPS), HALF_TAPS), dtype=np.int64)
    for pulse_class, numerator in enumerate(CUTOFF_NUMERATORS):
        window = np.kaiser(KAISER_LENGTH, KAISER_BETAS[pulse_class])[HALF_TAPS - 1 + taps]
        argument = taps * numerator / CUTOFF_DENOMINATOR
        table[pulse_class] = round_half_away(ONE * np.sinc(argument) * window)
    return table


COS_TABLE, SIN_TABLE = sincos_table()
PROTOTYPES = prototype_table()


# -----------------------------------------------------------------------------
# Weights
# -----------------------------------------------------------------------------
def carrier_weights(carriers):
    """carriers: sequence of (enabled, frequency word, class, budget)."""
    budget_sum = sum(budget for enabled, _, _, budget in carriers if enabled)
    weights = []
    for enabled, _, _, budget in carriers:
        if enabled and budget_sum > 0:
            weights.append((budget * ONE) // budget_sum)
        else:
            weights.append(0)
    return weights


# -----------------------------------------------------------------------------
# Composite pulse
# -----------------------------------------------------------------------------
def composite_pulse(carriers, weights):
    """Return the 128 stored taps (I, Q) and the bank validity."""
    taps = np.arange(1, HALF_TAPS, dtype=np.int64)
    sum_i = np.zeros(HALF_TAPS - 1, dtype=np.int64)
    sum_q = np.zeros(HALF_TAPS - 1, dtype=np.int64)
    valid = False
    for (enabled, frequency, pulse_class, _), weight in zip(carriers, weights):
        if not enabled:
            continue
        valid = True
        amplitude = (weight * PROTOTYPES[pulse_class][1:] + 8192) >> 14
        theta = (taps * (frequency & 0xFFFFFFFF)) & 0xFFFFFFFF
        index = ((theta + (1 << (PHASE_SHIFT - 1))) >> PHASE_SHIFT) % SINCOS_SIZE
        sum_i += (amplitude * COS_TABLE[index] + 8192) >> 14
        sum_q += (amplitude * SIN_TABLE[index] + 8192) >> 14
    pulse_i = np.concatenate(([ONE], saturate(sum_i)))
    pulse_q = np.concatenate(([0], saturate(sum_q)))
    return pulse_i.astype(np.int64), pulse_q.astype(np.int64), valid


def full_pulse(pulse_i, pulse_q):
    """Expand stored taps to t = -127..127 with P[-t] = conj(p[t])."""
    full_i = np.concatenate((pulse_i[:0:-1], pulse_i))
    full_q = np.concatenate((-pulse_q[:0:-1], pulse_q))
    return full_i, full_q
