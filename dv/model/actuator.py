# =============================================================================
# actuator.py : Volterra basis, coefficient products and limiter
# =============================================================================

import numpy as np

from fixedpoint import (
    CORDIC_INVG, compare_level, cordic_vector, cordic_vector_update, polar_point, saturate,
)

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
UNSIGNED_MAX = 65535
ROUND_Q15 = 16384
SHIFT_ORDER1 = 11
SHIFT_ORDERK = 9
ROUND_GUARD = 4
GUARD_BITS = 3
IDENTITY_TAP = 16384


def identity_set(order, memory):
    coef_i = np.zeros((order, memory), dtype=np.int64)
    coef_q = np.zeros((order, memory), dtype=np.int64)
    coef_i[0, 0] = IDENTITY_TAP
    return coef_i, coef_q


def is_identity(coef_i, coef_q):
    reference_i, reference_q = identity_set(*coef_i.shape)
    return np.array_equal(coef_i, reference_i) and np.array_equal(coef_q, reference_q)


# -----------------------------------------------------------------------------
# Basis
# -----------------------------------------------------------------------------
def basis_terms(u_i, u_q, order, raw=None):
    if raw is None:
        raw, _ = cordic_vector(u_i, u_q)
    magnitude = np.minimum(UNSIGNED_MAX, ((raw.astype(np.int64) >> 3) * CORDIC_INVG + ROUND_Q15) >> 15)
    terms = [(np.asarray(u_i, dtype=np.int64), np.asarray(u_q, dtype=np.int64))]
    power = magnitude
    for _ in range(2, order + 1):
        terms.append(
            (
                saturate((power * u_i + ROUND_Q15) >> 15),
                saturate((power * u_q + ROUND_Q15) >> 15),
            )
        )
        power = np.minimum(UNSIGNED_MAX, (power * magnitude + ROUND_Q15) >> 15)
    return terms


# -----------------------------------------------------------------------------
# Products and sum
# -----------------------------------------------------------------------------
def delayed(values, delay, lo, hi):
    if lo - delay >= 0:
        return values[lo - delay : hi - delay]
    lead = delay - lo
    return np.concatenate((np.zeros(min(lead, hi - lo), dtype=np.int64), values[: max(0, hi - delay)]))


def volterra(terms, coef_i, coef_q, lo, hi):
    sum_i = np.zeros(hi - lo, dtype=np.int64)
    sum_q = np.zeros(hi - lo, dtype=np.int64)
    order, memory = coef_i.shape
    for k in range(order):
        shift = SHIFT_ORDER1 if k == 0 else SHIFT_ORDERK
        term_i, term_q = terms[k]
        for lag in range(memory):
            a_i = int(coef_i[k, lag])
            a_q = int(coef_q[k, lag])
            if a_i == 0 and a_q == 0:
                continue
            b_i = delayed(term_i, lag, lo, hi)
            b_q = delayed(term_q, lag, lo, hi)
            sum_i += ((a_i * b_i) >> shift) - ((a_q * b_q) >> shift)
            sum_q += ((a_i * b_q) >> shift) + ((a_q * b_i) >> shift)
    return saturate((sum_i + ROUND_GUARD) >> GUARD_BITS), saturate((sum_q + ROUND_GUARD) >> GUARD_BITS)


# -----------------------------------------------------------------------------
# Limiter
# -----------------------------------------------------------------------------
def limit(v_i, v_q, level):
    magnitude, phase = cordic_vector(v_i, v_q)
    clip = magnitude > compare_level(level)
    out_i = v_i.copy()
    out_q = v_q.copy()
    if clip.any():
        edge_i, edge_q = polar_point(np.full(int(clip.sum()), level), phase[clip])
        out_i[clip] = saturate(edge_i)
        out_q[clip] = saturate(edge_q)
    return out_i, out_q, clip


# -----------------------------------------------------------------------------
# Actuator over one run
# -----------------------------------------------------------------------------
class Actuator:
    """Output of the actuator for any setting (bypass, limiter on, limit, bank version)."""

    def __init__(self, u_i, u_q, valid, order, banks, previous=None):
        self.u_i = u_i
        self.u_q = u_q
        self.valid = valid
        self.banks = banks
        if previous is None:
            self.raw, self.phase = cordic_vector(u_i, u_q)
        else:
            self.raw, self.phase = cordic_vector_update(u_i, u_q, previous.u_i, previous.u_q,
                                                        previous.raw, previous.phase)
        self.terms = basis_terms(u_i, u_q, order, self.raw)
        self.cache = {}

    def products(self, version, lo, hi):
        held = self.cache.get(version)
        if held is None or lo < held[0] or hi > held[1]:
            first, last = lo, hi
            if held is not None:
                first, last = min(lo, held[0]), max(hi, held[1])
            coef_i, coef_q = self.banks[version]
            if is_identity(coef_i, coef_q):
                v_i, v_q = self.u_i[first:last], self.u_q[first:last]
            else:
                v_i, v_q = volterra(self.terms, coef_i, coef_q, first, last)
            held = (first, last, v_i, v_q)
            self.cache[version] = held
        first = held[0]
        return held[2][lo - first : hi - first], held[3][lo - first : hi - first]

    def release(self):
        self.terms = None
        self.cache = {}

    def output(self, setting, lo, hi):
        bypass, limiter_on, level, version = setting
        live = self.valid[lo:hi]
        clip = np.zeros(hi - lo, dtype=bool)
        if bypass:
            out_i, out_q = self.u_i[lo:hi], self.u_q[lo:hi]
        else:
            out_i, out_q = self.products(version, lo, hi)
            if limiter_on:
                out_i, out_q, clip = limit(out_i, out_q, level)
        return np.where(live, out_i, 0), np.where(live, out_q, 0), clip & live
