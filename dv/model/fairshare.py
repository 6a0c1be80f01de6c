# =============================================================================
# fairshare.py : share measurement, binary32 control and weight rules
# =============================================================================

import numpy as np

from fixedpoint import saturate
from pulse import COS_TABLE, ONE, PHASE_SHIFT, SIN_TABLE, SINCOS_SIZE

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
CIC_STAGES = 3
CIC_BITS = 38
CIC_MASK = (1 << CIC_BITS) - 1
DECIMATION_LOG2_MAX = 7
SETTLE = 640
DECIDE = 2048
WEIGHT_FLOOR = 512
THRESH_MAX = 0xFFFF
STEP_ONE = 256
SHARE_BITS = 16
SHARE_MAX = 0xFFFF
SHARE_TOLERANCE = 2
WINDOW_LOG2 = 2
KC_WORDS = (0x3F1ECFC8, 0x3F11B2FD, 0x3F36154C, 0x3F584BDA)

F32 = np.float32
TINY = float(np.finfo(np.float32).tiny)


def word_to_float(word):
    return np.frombuffer(np.uint32(word).tobytes(), dtype=np.float32)[0]


KC = tuple(word_to_float(word) for word in KC_WORDS)


# -----------------------------------------------------------------------------
# Binary32 steps: round to nearest even, subnormals read and written as zero
# -----------------------------------------------------------------------------
def flush(value):
    value = F32(value)
    return F32(0.0) if abs(float(value)) < TINY else value


def fmul(first, second):
    with np.errstate(over="ignore", under="ignore", invalid="ignore"):
        return flush(flush(first) * flush(second))


def fadd(first, second):
    with np.errstate(over="ignore", under="ignore", invalid="ignore"):
        return flush(flush(first) + flush(second))


def from_int(value):
    # Every integer here is below 2^53, so the conversion through double is exact
    # before the single rounding to binary32.
    return flush(F32(float(int(value))))


def power_of_two(exponent):
    return F32(2.0 ** exponent)


# -----------------------------------------------------------------------------
# Measurement of one frame
# -----------------------------------------------------------------------------
def downmix(signal_i, signal_q, frequency):
    index_in_frame = np.arange(len(signal_i), dtype=np.int64)
    theta = (index_in_frame * (int(frequency) & 0xFFFFFFFF)) & 0xFFFFFFFF
    index = ((theta + (1 << (PHASE_SHIFT - 1))) >> PHASE_SHIFT) % SINCOS_SIZE
    cosine = COS_TABLE[index]
    sine = SIN_TABLE[index]
    mixed_i = (signal_i * cosine + signal_q * sine) >> 14
    mixed_q = (signal_q * cosine - signal_i * sine) >> 14
    return mixed_i, mixed_q


def to_signed(value, bits=CIC_BITS):
    value = value & ((1 << bits) - 1)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def cic_outputs(mixed, pulse_class):
    """Decimated comb outputs of one component, signed, with the slot of each output."""
    shift = DECIMATION_LOG2_MAX - pulse_class
    decimation = 1 << shift
    integrated = np.asarray(mixed, dtype=np.int64)
    # int64 sums wrap modulo 2^64, which 2^38 divides, so the masked result is
    # the modulo 2^38 integrator.
    for _ in range(CIC_STAGES):
        integrated = np.cumsum(integrated, dtype=np.int64)
    taken = integrated[decimation - 1::decimation] & CIC_MASK
    comb = taken
    for _ in range(CIC_STAGES):
        comb = (comb - np.concatenate(([0], comb[:-1]))) & CIC_MASK
    slots = (np.arange(len(taken), dtype=np.int64) + 1) * decimation - 1
    return to_signed(comb), slots


def class_power(mixed_i, mixed_q, pulse_class):
    shift = 3 * (DECIMATION_LOG2_MAX - pulse_class)
    comb_i, slots = cic_outputs(mixed_i, pulse_class)
    comb_q, _ = cic_outputs(mixed_q, pulse_class)
    out_i = saturate(comb_i >> shift)
    out_q = saturate(comb_q >> shift)
    power = out_i * out_i + out_q * out_q
    return int(power[slots >= SETTLE].sum())


def measure_frame(x_i, x_q, removed_i, removed_q, carriers):
    """Sums A_x and A_r per carrier for one frame; None for a disabled carrier.

    carriers: (enabled, frequency word, class, budget) in force for the frame.
    """
    removed_i = saturate(removed_i)
    removed_q = saturate(removed_q)
    sums = []
    for enabled, frequency, pulse_class, _ in carriers:
        if not enabled:
            sums.append(None)
            continue
        signal = class_power(*downmix(x_i, x_q, frequency), pulse_class)
        noise = class_power(*downmix(removed_i, removed_q, frequency), pulse_class)
        sums.append((signal, noise))
    return sums


# -----------------------------------------------------------------------------
# Weights
# -----------------------------------------------------------------------------
def normalize(values):
    total = sum(values)
    if total == 0:
        return [0] * len(values)
    return [value * ONE // total for value in values]


def commit_weights(shadow, enabled_in_force, weights_in_force):
    """shadow: (enabled, frequency, class, budget) per carrier from the shadow registers.

    Kept carriers whose weights sum to zero are seeded from their budgets like
    newly enabled ones, so that a commit never leaves every weight zero while
    an enabled carrier has a budget.
    """
    budget_sum = sum(budget for enabled, _, _, budget in shadow if enabled)
    kept = [bool(entry[0]) and bool(enabled_in_force[carrier])
            for carrier, entry in enumerate(shadow)]
    kept_sum = sum(weights_in_force[carrier] for carrier, keep in enumerate(kept) if keep)
    values = []
    for carrier, (enabled, _, _, budget) in enumerate(shadow):
        if not enabled:
            values.append(0)
        elif kept[carrier] and kept_sum:
            values.append(weights_in_force[carrier])
        elif budget_sum:
            values.append(budget * ONE // budget_sum)
        else:
            values.append(0)
    return normalize(values)


# -----------------------------------------------------------------------------
# Controller
# -----------------------------------------------------------------------------
def threshold_in_force(thresh, offset):
    return min(THRESH_MAX, thresh + offset)


class Decision:
    def __init__(self, carriers):
        count = len(carriers)
        self.enabled = [bool(entry[0]) for entry in carriers]
        self.live = [False] * count
        self.silent = [False] * count
        self.over_budget = [False] * count
        self.margin = [False] * count
        self.over_share = [False] * count
        self.signal = [None] * count
        self.noise = [None] * count
        self.allowance = [None] * count
        self.window_noise = [None] * count
        self.raise_level = [None] * count
        self.frame_raise_level = [None] * count
        self.frame_lower_level = [None] * count
        self.lower_level = [None] * count
        self.share = [None] * count
        self.update = False
        self.raised = False
        self.lowered = False
        self.offset = 0
        self.weights = None

    @property
    def any_silent(self):
        return any(self.silent)


def decide(carriers, weights, sums, settings):
    """Evaluate a used frame.

    settings: dict with floor, log2, weight_step, thr_step, thr_max, raise, lower,
    thresh, offset, and history (per carrier, the sums A_x and A_r added over
    the frames of the last three updates).
    """
    decision = Decision(carriers)
    decision.offset = settings["offset"]
    floor = fmul(from_int(settings["floor"]), power_of_two(settings["log2"] + 8))
    raise_fraction = fmul(from_int(settings["raise"]), power_of_two(-16))
    lower_fraction = fmul(from_int(settings["lower"]), power_of_two(-16))
    for carrier, (enabled, _, pulse_class, budget) in enumerate(carriers):
        if not enabled:
            continue
        signal_sum, noise_sum = sums[carrier]
        scale = power_of_two(DECIMATION_LOG2_MAX - pulse_class)
        signal = fmul(from_int(signal_sum), scale)
        noise = fmul(fmul(from_int(noise_sum), scale), KC[pulse_class])
        amplitude = fmul(from_int(budget), power_of_two(-16))
        allowance = fmul(fmul(signal, amplitude), amplitude)
        decision.signal[carrier] = signal
        decision.noise[carrier] = noise
        decision.allowance[carrier] = allowance
        # The raise and lowering tests take the window (A + three earlier
        # frames) / 4, truncated, instead of the frame alone.
        signal_past, noise_past = settings["history"][carrier]
        window_signal = fmul(from_int((signal_sum + signal_past) >> WINDOW_LOG2), scale)
        window_noise = fmul(fmul(from_int((noise_sum + noise_past) >> WINDOW_LOG2), scale),
                            KC[pulse_class])
        window_allowance = fmul(fmul(window_signal, amplitude), amplitude)
        decision.window_noise[carrier] = window_noise
        decision.raise_level[carrier] = fmul(window_allowance, raise_fraction)
        decision.lower_level[carrier] = fmul(window_allowance, lower_fraction)
        decision.frame_raise_level[carrier] = fmul(allowance, raise_fraction)
        decision.frame_lower_level[carrier] = fmul(allowance, lower_fraction)
        if signal < floor:
            decision.silent[carrier] = True
        else:
            decision.live[carrier] = True
    if not any(decision.live):
        return decision

    total_allowance = None
    total_noise = None
    for carrier in range(len(carriers)):
        if decision.live[carrier]:
            if total_allowance is None:
                total_allowance = decision.allowance[carrier]
                total_noise = decision.noise[carrier]
            else:
                total_allowance = fadd(total_allowance, decision.allowance[carrier])
                total_noise = fadd(total_noise, decision.noise[carrier])
    for carrier in range(len(carriers)):
        if not decision.live[carrier]:
            continue
        noise = decision.noise[carrier]
        allowance = decision.allowance[carrier]
        window_noise = decision.window_noise[carrier]
        decision.over_budget[carrier] = bool(window_noise > decision.raise_level[carrier]
                                             and noise > decision.frame_raise_level[carrier])
        decision.margin[carrier] = bool(window_noise <= decision.lower_level[carrier]
                                        and noise <= decision.frame_lower_level[carrier])
        decision.over_share[carrier] = bool(fmul(noise, total_allowance)
                                            > fmul(total_noise, allowance))
        decision.share[carrier] = (ratio(noise, total_noise),
                                   root_ratio(noise, decision.signal[carrier]))

    decision.update = True
    offset = settings["offset"]
    step = settings["thr_step"]
    in_force = min(0xFFFF, settings["thresh"] + offset)
    if any(decision.over_budget) and in_force + step <= settings["thr_max"]:
        decision.raised = True
        decision.offset = offset + step
    elif offset > 0 and all(decision.margin[carrier] for carrier in range(len(carriers))
                            if decision.live[carrier]):
        decision.lowered = True
        decision.offset = max(0, offset - step)
    weight_step = settings["weight_step"]
    values = []
    for carrier, weight in enumerate(weights):
        if decision.live[carrier] and decision.over_share[carrier]:
            value = weight * (STEP_ONE - weight_step)
        elif decision.live[carrier]:
            value = weight * (STEP_ONE + weight_step)
        elif decision.silent[carrier]:
            value = STEP_ONE * weight
        else:
            values.append(0)
            continue
        values.append(max(WEIGHT_FLOOR, value))
    decision.weights = normalize(values)
    return decision


# -----------------------------------------------------------------------------
# SHARE readback
# -----------------------------------------------------------------------------
def ratio(numerator, denominator):
    # A zero numerator reads zero, also when every noise sum is zero.
    numerator = float(numerator)
    if numerator == 0.0:
        return 0.0
    denominator = float(denominator)
    return float("inf") if denominator == 0.0 else numerator / denominator


def root_ratio(numerator, denominator):
    value = ratio(numerator, denominator)
    return value if value in (0.0, float("inf")) else float(np.sqrt(value))


def share_range(value):
    """Register values within the tolerance of an exact Q0.16 value."""
    scaled = min(float(value) * (1 << SHARE_BITS), float(SHARE_MAX))
    low = max(0, int(np.ceil(scaled - SHARE_TOLERANCE)))
    high = min(SHARE_MAX, int(np.floor(scaled + SHARE_TOLERANCE)))
    return low, high


def share_word(share, evm):
    """The truncated register value, for generated traces."""
    def field(value):
        return min(SHARE_MAX, int(np.floor(min(float(value), 2.0) * (1 << SHARE_BITS))))
    return field(share) | field(evm) << 16
