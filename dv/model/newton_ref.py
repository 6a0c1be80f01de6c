#!/usr/bin/env python3
# =============================================================================
# newton_ref.py : double-precision Newton step reference
# =============================================================================

import argparse
import math
import sys
from fractions import Fraction

import numpy as np

from actuator import basis_terms
from fixedpoint import saturate

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
HISTORY = 8
ROUND_Q14 = 8192
SHIFT_Q14 = 14
LAMBDA_ONE = 1 << 24
LAMBDA_FLOOR = 1 << 15
DIAGONAL_FLOOR = 2.0 ** -20
PIVOT_FRACTION = 0.25
TARGET_DB = -50.0
MU_ONE = 32768
MAX_HALVINGS = 8
FRACTION_ORDER1 = 14
FRACTION_ORDERK = 12
COEF_MIN = -32768
COEF_MAX = 32767
GINV_ONE = 1 << 14
GINV_MIN = -32768
GINV_MAX = 32767


class StepError(Exception):
    pass


def to_signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def binary32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def from_binary32(bits):
    return float(np.array(bits & 0xFFFFFFFF, dtype=np.uint32).view(np.float32))


def effective_lambda(register):
    return max(int(register) & (LAMBDA_ONE - 1), LAMBDA_FLOOR) / LAMBDA_ONE


# -----------------------------------------------------------------------------
# Error and powers
# -----------------------------------------------------------------------------
def error_signal(u_i, u_q, y_i, y_q, gi_re, gi_im):
    u_i, u_q, y_i, y_q = (np.asarray(value, dtype=np.int64) for value in (u_i, u_q, y_i, y_q))
    yg_re = (y_i * gi_re - y_q * gi_im + ROUND_Q14) >> SHIFT_Q14
    yg_im = (y_i * gi_im + y_q * gi_re + ROUND_Q14) >> SHIFT_Q14
    return saturate(u_i - yg_re), saturate(u_q - yg_im)


def powers(u_i, u_q, e_i, e_q):
    """Exact E and P over the processing range, as Python integers."""
    body = slice(HISTORY, None)
    energy = int(np.sum(e_i[body] ** 2 + e_q[body] ** 2))
    power = int(np.sum(np.asarray(u_i[body]) ** 2 + np.asarray(u_q[body]) ** 2))
    return energy, power


# -----------------------------------------------------------------------------
# Gain inverse of an accepted capture
# -----------------------------------------------------------------------------
# A binary32 evaluation of P/Ag lies within about 0.01 LSB of the exact value,
# so only an exact value this close to a half can round either way.
GINV_TIE_WINDOW = Fraction(1, 64)


def gain_inverse_fractions(u_i, u_q, y_i, y_q):
    """Exact P/Ag over the processing range in LSB of Q2.14, or None when Ag is zero."""
    body = slice(HISTORY, None)
    u_i, u_q, y_i, y_q = (np.asarray(part, dtype=np.int64)[body] for part in (u_i, u_q, y_i, y_q))
    power = int(np.sum(u_i * u_i + u_q * u_q))
    ag_re = int(np.sum(u_i * y_i + u_q * y_q))
    ag_im = int(np.sum(u_i * y_q - u_q * y_i))
    magnitude = ag_re * ag_re + ag_im * ag_im
    if magnitude == 0:
        return None
    return tuple(Fraction(GINV_ONE * power * part, magnitude) for part in (ag_re, -ag_im))


def saturate_gi(whole):
    return min(max(whole, GINV_MIN), GINV_MAX)


def gain_inverse(u_i, u_q, y_i, y_q):
    """gi = 1/G = P/Ag over the processing range in Q2.14, or None when Ag is zero."""
    exact = gain_inverse_fractions(u_i, u_q, y_i, y_q)
    if exact is None:
        return None
    return tuple(saturate_gi(math.floor(part + Fraction(1, 2))) for part in exact)


def gain_inverse_choices(u_i, u_q, y_i, y_q):
    """Per component, the values a binary32 evaluation of P/Ag can round to, or None."""
    exact = gain_inverse_fractions(u_i, u_q, y_i, y_q)
    if exact is None:
        return None
    choices = []
    for part in exact:
        low = math.floor(part)
        if abs(part - low - Fraction(1, 2)) < GINV_TIE_WINDOW:
            choices.append((saturate_gi(low), saturate_gi(low + 1)))
        else:
            choices.append((saturate_gi(math.floor(part + Fraction(1, 2))),))
    return tuple(choices)


# -----------------------------------------------------------------------------
# Basis columns, Gram matrix and gradient
# -----------------------------------------------------------------------------
def columns(u_i, u_q, order, memory):
    """Columns p = (k-1)*M + m of phi_p(n) = b_k(n-m) over n = 8 .. end."""
    u_i = np.asarray(u_i, dtype=np.int64)
    u_q = np.asarray(u_q, dtype=np.int64)
    terms = basis_terms(u_i, u_q, order)
    count = len(u_i) - HISTORY
    phi_re = np.empty((count, order * memory), dtype=np.int64)
    phi_im = np.empty((count, order * memory), dtype=np.int64)
    for k, (term_i, term_q) in enumerate(terms):
        for lag in range(memory):
            column = k * memory + lag
            phi_re[:, column] = term_i[HISTORY - lag : HISTORY - lag + count]
            phi_im[:, column] = term_q[HISTORY - lag : HISTORY - lag + count]
    return phi_re, phi_im


def gram(phi_re, phi_im):
    # Products stay below 2^31 and the sums below 2^45, so int64 matmul is exact.
    r_re = phi_re.T @ phi_re + phi_im.T @ phi_im
    r_im = phi_re.T @ phi_im - phi_im.T @ phi_re
    return r_re, r_im


def gradient(phi_re, phi_im, e_i, e_q):
    e_i = np.asarray(e_i[HISTORY:], dtype=np.int64)
    e_q = np.asarray(e_q[HISTORY:], dtype=np.int64)
    return phi_re.T @ e_i + phi_im.T @ e_q, phi_re.T @ e_q - phi_im.T @ e_i


# -----------------------------------------------------------------------------
# Equilibrated, regularized solve
# -----------------------------------------------------------------------------
class Solution:
    def __init__(self, delta, scale, lam, pivots, system):
        self.delta = delta
        self.scale = scale
        self.lam = lam
        self.pivots = pivots
        self.system = system

    @property
    def zeroed(self):
        return int(np.count_nonzero(self.scale == 0))

    @property
    def condition(self):
        return float(np.linalg.cond(self.system))


def equilibrate(r_re, r_im, g_re, g_im, lambda_register):
    r = np.asarray(r_re, dtype=np.float64) + 1j * np.asarray(r_im, dtype=np.float64)
    g = np.asarray(g_re, dtype=np.float64) + 1j * np.asarray(g_im, dtype=np.float64)
    diagonal = np.real(np.diag(r))
    largest = diagonal.max() if diagonal.size else 0.0
    keep = (diagonal > 0) & (diagonal >= DIAGONAL_FLOOR * largest)
    scale = np.zeros(len(diagonal))
    scale[keep] = 1.0 / np.sqrt(diagonal[keep])
    lam = effective_lambda(lambda_register)
    system = scale[:, None] * r * scale[None, :] + lam * np.eye(len(diagonal))
    return system, scale * g, scale, lam


def ldl_pivots(system):
    """Pivots of S = L*Dg*L^H, which equal the ratios of leading minors."""
    factor = np.linalg.cholesky(system)
    return np.abs(np.diag(factor)) ** 2


def solve_reference(r_re, r_im, g_re, g_im, lambda_register):
    system, rhs, scale, lam = equilibrate(r_re, r_im, g_re, g_im, lambda_register)
    z = np.linalg.solve(system, rhs)
    return Solution(scale * z, scale, lam, ldl_pivots(system), system)


# -----------------------------------------------------------------------------
# The same solve in binary32, as the specification describes it
# -----------------------------------------------------------------------------
def solve_binary32(r_re, r_im, g_re, g_im, lambda_register):
    """LDL^H and substitution in binary32.

    Shows what a conforming engine reaches on a given system, so that a miss
    of the target can be told apart from a system the format cannot solve.
    Returns the step, or None where a pivot falls below lambda/4.
    """
    f32 = np.float32
    c64 = np.complex64
    diagonal = np.asarray(r_re, dtype=np.float64).diagonal()
    largest = diagonal.max()
    keep = (diagonal > 0) & (diagonal >= DIAGONAL_FLOOR * largest)
    scale = np.zeros(len(diagonal), dtype=f32)
    scale[keep] = f32(1.0) / np.sqrt(diagonal[keep].astype(f32))
    lam = f32(effective_lambda(lambda_register))
    r32 = (np.asarray(r_re, dtype=np.float64) + 1j * np.asarray(r_im, dtype=np.float64)).astype(c64)
    system = (scale[:, None] * r32 * scale[None, :]).astype(c64)
    system[np.diag_indices_from(system)] += lam
    rhs = (scale * (np.asarray(g_re, dtype=np.float64)
                    + 1j * np.asarray(g_im, dtype=np.float64)).astype(c64)).astype(c64)

    size = len(diagonal)
    lower = np.eye(size, dtype=c64)
    pivots = np.zeros(size, dtype=f32)
    for j in range(size):
        row = lower[j, :j]
        pivots[j] = f32(np.real(system[j, j]) - np.sum((np.abs(row) ** 2).astype(f32) * pivots[:j]))
        if not pivots[j] >= lam * f32(PIVOT_FRACTION):
            return None
        inverse = f32(1.0) / pivots[j]
        for i in range(j + 1, size):
            accumulated = np.sum(lower[i, :j] * np.conj(row) * pivots[:j]).astype(c64)
            lower[i, j] = c64((system[i, j] - accumulated) * inverse)

    def substitute(vector):
        work = vector.astype(c64).copy()
        for i in range(size):
            work[i] = c64(work[i] - np.sum(lower[i, :i] * work[:i]))
        work = (work / pivots).astype(c64)
        for i in range(size - 1, -1, -1):
            work[i] = c64(work[i] - np.sum(np.conj(lower[i + 1:, i]) * work[i + 1:]))
        return work

    z = substitute(rhs)
    return (scale * z).astype(c64)


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
def normalized_error_db(delta_hw, delta_ref):
    reference = np.sum(np.abs(delta_ref) ** 2)
    if reference == 0:
        raise StepError("the reference step is zero, so the normalized error is undefined")
    error = np.sum(np.abs(np.asarray(delta_hw, dtype=np.complex128) - delta_ref) ** 2)
    return 10.0 * np.log10(error / reference) if error > 0 else -np.inf


def candidate(committed_i, committed_q, delta, mu_register, halvings, order, memory):
    """Candidate set in binary32: sat16(rne(a + mu_eff * delta * 2^F_k))."""
    f32 = np.float32
    mu = f32((int(mu_register) & 0xFFFF) / MU_ONE * 2.0 ** -min(int(halvings), MAX_HALVINGS))
    delta = np.asarray(delta, dtype=np.complex64).reshape(order, memory)
    fraction = np.full((order, 1), FRACTION_ORDERK)
    fraction[0] = FRACTION_ORDER1
    scale = (2.0 ** fraction).astype(f32)
    result = []
    for committed, part in ((committed_i, delta.real), (committed_q, delta.imag)):
        step = (mu * part.astype(f32)).astype(f32) * scale
        total = (np.asarray(committed, dtype=f32) + step).astype(f32)
        result.append(np.clip(np.rint(total), COEF_MIN, COEF_MAX).astype(np.int64))
    return result[0], result[1]


class StepCheck:
    """One capture and step read back from the design, against the reference."""

    def __init__(self, params, u, y, gi, lambda_register):
        self.params = params
        self.u_i, self.u_q = (np.asarray(part, dtype=np.int64) for part in u)
        self.y_i, self.y_q = (np.asarray(part, dtype=np.int64) for part in y)
        expected = params.capture + HISTORY
        if len(self.u_i) != expected or len(self.y_i) != expected:
            raise StepError("a capture holds %d samples, read %d of u and %d of y"
                            % (expected, len(self.u_i), len(self.y_i)))
        self.gi = gi
        self.lambda_register = lambda_register
        self.e_i, self.e_q = error_signal(self.u_i, self.u_q, self.y_i, self.y_q, *gi)
        self.energy, self.power = powers(self.u_i, self.u_q, self.e_i, self.e_q)
        phi_re, phi_im = columns(self.u_i, self.u_q, params.order, params.memory)
        self.r = gram(phi_re, phi_im)
        self.g = gradient(phi_re, phi_im, self.e_i, self.e_q)
        self.solution = solve_reference(*self.r, *self.g, lambda_register)

    @property
    def delta(self):
        return self.solution.delta

    def error_db(self, delta_hw):
        return normalized_error_db(delta_hw, self.delta)

    def binary32_error_db(self):
        step = solve_binary32(*self.r, *self.g, self.lambda_register)
        return None if step is None else normalized_error_db(step, self.delta)

    def summary(self):
        solution = self.solution
        return ("%d columns, %d zeroed, lambda %.3g, smallest pivot %.3g, condition %.3g"
                % (len(solution.scale), solution.zeroed, solution.lam, solution.pivots.min(),
                   solution.condition))


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    from check_trace import Unusable, build_params
    from newton_trace import check_segment
    from tracefile import TraceError, read_trace

    parser = argparse.ArgumentParser(
        description="Compare the Newton steps and capture powers of a trace with the reference.")
    parser.add_argument("trace")
    args = parser.parse_args(argv)
    try:
        trace = read_trace(args.trace)
        params = build_params(trace.params)
    except (TraceError, Unusable, ValueError) as error:
        print("newton_ref: UNUSABLE %s: %s" % (args.trace, error))
        return 2
    faults = uncovered = checked = 0
    for segment in trace.segments:
        result = check_segment(segment, params)
        for line in result.lines:
            print(line)
        faults += len(result.faults)
        uncovered += len(result.uncovered)
        checked += result.checked
    if faults:
        print("newton_ref: FAIL %d faults in %d check points" % (faults, checked))
        return 1
    if uncovered or not checked:
        print("newton_ref: NOT COVERED %d check points, %d incomplete" % (checked, uncovered))
        return 2
    print("newton_ref: PASS %d check points" % checked)
    return 0


if __name__ == "__main__":
    sys.exit(main())
