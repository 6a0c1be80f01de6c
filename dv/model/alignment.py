# =============================================================================
# alignment.py : double-precision delay fit and error power of a capture
# =============================================================================

import numpy as np

from newton_ref import HISTORY, error_signal, gain_inverse, powers

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
DELAY_ONE = 256
DELAY_MIN = -8192
DELAY_MAX = 8191
STEP_CLAMP = 4096
NOMINAL_LAG = 40
RAW_EXTRA = 88
CORR_LAGS = 64
CORR_FIRST = 8
CORR_COUNT = 1024
CORR_CENTRE = 32
Y_SCALE = 4
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767
POWER_SHIFT = 14
POWER_MAX = 32767
PRODUCT_SHIFT = 15
MOST_PASSES = 32


class Fit:
    """Where the fit step of section 7.2 rounds to zero, and the capture's E there."""

    def __init__(self, delay, energy, gi, path, steps, settled):
        self.delay = delay
        self.energy = energy
        self.gi = gi
        self.path = path
        self.steps = steps
        self.settled = settled


def complex_of(part_i, part_q):
    return np.asarray(part_i, dtype=np.float64) + 1j * np.asarray(part_q, dtype=np.float64)


# -----------------------------------------------------------------------------
# Regressors and interpolation (section 7.2, steps 3 and 4)
# -----------------------------------------------------------------------------
def regressors(u_i, u_q):
    """du and g per component, exact integers, over every index of the capture."""
    parts = []
    for part in (np.asarray(u_i, dtype=np.int64), np.asarray(u_q, dtype=np.int64)):
        du = np.zeros_like(part)
        du[1:-1] = (part[2:] - part[:-2]) >> 1
        parts.append(du)
    u_i = np.asarray(u_i, dtype=np.int64)
    u_q = np.asarray(u_q, dtype=np.int64)
    p = np.minimum((u_i * u_i + u_q * u_q) >> POWER_SHIFT, POWER_MAX)
    return parts[0], parts[1], (p * u_i) >> PRODUCT_SHIFT, (p * u_q) >> PRODUCT_SHIFT


def lagrange_taps(mu):
    return np.array([-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                     -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6])


def interpolate(f_i, f_q, delay, count):
    """y[n] = 4 * sum h_k(mu) * f[n+40+i0+k], rounded and saturated to 16 bits."""
    whole = delay // DELAY_ONE
    taps = lagrange_taps((delay - whole * DELAY_ONE) / DELAY_ONE)
    result = []
    for part in (np.asarray(f_i, dtype=np.float64), np.asarray(f_q, dtype=np.float64)):
        first = NOMINAL_LAG + whole - 1
        if first < 0 or first + count + 3 > len(part):
            raise ValueError("delay %d/256 reaches beyond the raw feedback" % delay)
        total = sum(taps[k] * part[first + k:first + k + count] for k in range(4))
        value = np.floor(Y_SCALE * total + 0.5)
        result.append(np.clip(value, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64))
    return result[0], result[1]


def fit_step(u_i, u_q, y_i, y_q):
    """-Re(H/G) in samples of the least-squares fit y = G*u + H*du + K*g."""
    du_i, du_q, g_i, g_q = regressors(u_i, u_q)
    body = slice(HISTORY, None)
    columns = np.stack([complex_of(u_i, u_q)[body], complex_of(du_i, du_q)[body],
                        complex_of(g_i, g_q)[body]], axis=1)
    solution = np.linalg.lstsq(columns, complex_of(y_i, y_q)[body], rcond=None)[0]
    return -(solution[1] / solution[0]).real


# -----------------------------------------------------------------------------
# Coarse and fractional delay (section 7.2, steps 1 and 2)
# -----------------------------------------------------------------------------
def coarse_delay(u_i, u_q, f_i, f_q):
    u = complex_of(u_i, u_q)[CORR_FIRST:CORR_FIRST + CORR_COUNT]
    f = complex_of(f_i, f_q)
    lags = np.array([abs(np.vdot(u, f[2 * CORR_FIRST + lag:2 * CORR_FIRST + lag + CORR_COUNT]))
                     for lag in range(CORR_LAGS)])
    peak = int(np.argmax(lags))
    peak = min(max(peak, 1), CORR_LAGS - 2)
    a, b, c = lags[peak - 1], lags[peak], lags[peak + 1]
    curve = a - 2 * b + c
    delta = 0.0 if curve == 0 else min(max((a - c) / (2 * curve), -0.5), 0.5)
    return int(np.rint((peak - CORR_CENTRE + delta) * DELAY_ONE))


# -----------------------------------------------------------------------------
# Delay where the rounded step is zero, and E there
# -----------------------------------------------------------------------------
def error_power(u_i, u_q, y_i, y_q):
    """E of section 7.3 with gi = P/Ag of y, or None when Ag is zero."""
    gi = gain_inverse(u_i, u_q, y_i, y_q)
    if gi is None:
        return None, None
    e_i, e_q = error_signal(u_i, u_q, y_i, y_q, *gi)
    return powers(u_i, u_q, e_i, e_q)[0], gi


def settle(u_i, u_q, f_i, f_q, start=None):
    """Steps the delay on the 1/256 grid until the rounded fit step is zero. A walk that
    returns to a delay it has left has no such delay. It stops at the start when the start
    lies on the closed loop, which a fit from there would also give, and otherwise at the
    delay of the loop with the smallest step."""
    count = len(u_i)
    delay = coarse_delay(u_i, u_q, f_i, f_q) if start is None else int(start)
    path = []
    steps = {}
    settled = False
    for _ in range(MOST_PASSES):
        y_i, y_q = interpolate(f_i, f_q, delay, count)
        step = fit_step(u_i, u_q, y_i, y_q)
        path.append(delay)
        steps[delay] = step
        rounded = int(np.rint(DELAY_ONE * step))
        if rounded == 0:
            settled = True
            break
        following = delay + min(max(rounded, -STEP_CLAMP), STEP_CLAMP)
        following = min(max(following, DELAY_MIN), DELAY_MAX)
        if following in steps or following == delay:
            loop = path[path.index(following):] if following in steps else [delay]
            delay = path[0] if path[0] in loop else min(loop, key=lambda visited:
                                                         abs(steps[visited]))
            break
        delay = following
    y_i, y_q = interpolate(f_i, f_q, delay, count)
    energy, gi = error_power(u_i, u_q, y_i, y_q)
    return Fit(delay, energy, gi, path, steps, settled)


def energy_at(u_i, u_q, f_i, f_q, delay):
    y_i, y_q = interpolate(f_i, f_q, delay, len(u_i))
    return error_power(u_i, u_q, y_i, y_q)[0]
