# =============================================================================
# cfr.py : one crest-factor reduction pass over a slot array
# =============================================================================

import numpy as np

from fixedpoint import compare_level, cordic_vector_update, polar_point, saturate

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
GENERATORS = 6
PULSE_HALF = 127
PULSE_TAPS = 2 * PULSE_HALF + 1
BUSY_SLOTS = 255
WINDOW_MAX = 8
ROUND_Q14 = 8192
ACCUMULATE_BLOCK = 4096


class Contexts:
    """Per-slot CFR context: active flag, threshold, window and pulse version."""

    def __init__(self, active, level, window, version):
        self.active = np.asarray(active, dtype=bool)
        self.level = np.asarray(level, dtype=np.int64)
        self.window = np.asarray(window, dtype=np.int64)
        self.version = np.asarray(version, dtype=np.int64)
        self.compare = compare_level(self.level)

    def first_difference(self, other):
        if other is None or len(other.active) != len(self.active):
            return 0
        differ = (
            (self.active != other.active)
            | (self.level != other.level)
            | (self.window != other.window)
            | (self.version != other.version)
        )
        hits = np.flatnonzero(differ)
        return int(hits[0]) if hits.size else len(self.active)


class PassResult:
    def __init__(self, source, polar, removed, out, peaks, pulses):
        self.in_i, self.in_q = source
        self.magnitude, self.phase = polar
        self.removed_i, self.removed_q = removed
        self.out_i, self.out_q = out
        self.peaks = peaks
        self.pulses = pulses

    def peaks_near(self, slot, reach=PULSE_HALF):
        peaks = self.peaks
        lo = np.searchsorted(peaks["slot"], slot - reach)
        hi = np.searchsorted(peaks["slot"], slot + reach, side="right")
        return {key: value[lo:hi] for key, value in peaks.items()}


PEAK_FIELDS = ("slot", "served", "generator", "excess_i", "excess_q", "version")


def empty_peaks():
    return {key: np.zeros(0, dtype=bool if key == "served" else np.int64) for key in PEAK_FIELDS}


def _select(peaks, mask):
    return {key: value[mask] for key, value in peaks.items()}


def _join(first, second):
    return {key: np.concatenate((first[key], second[key])) for key in PEAK_FIELDS}


# -----------------------------------------------------------------------------
# Peak search and qualification
# -----------------------------------------------------------------------------
def find_qualified(magnitude, valid, contexts, start):
    count = len(magnitude)
    first = max(0, start - WINDOW_MAX)
    lead = WINDOW_MAX - (start - first)
    padded = np.concatenate(
        (np.zeros(lead, dtype=np.int64), magnitude[first:], np.zeros(WINDOW_MAX, dtype=np.int64))
    )
    span = count - start
    centre = padded[WINDOW_MAX : WINDOW_MAX + span]
    window = contexts.window[start:]
    left_ok = np.ones(span, dtype=bool)
    right_ok = np.ones(span, dtype=bool)
    local_max = np.zeros(span, dtype=bool)
    for width in range(1, WINDOW_MAX + 1):
        left_ok &= centre > padded[WINDOW_MAX - width : WINDOW_MAX - width + span]
        right_ok &= centre >= padded[WINDOW_MAX + width : WINDOW_MAX + width + span]
        local_max |= (window == width) & left_ok & right_ok
    qualified = (
        local_max
        & contexts.active[start:]
        & valid[start:]
        & (centre > contexts.compare[start:])
    )
    return np.flatnonzero(qualified) + start


# -----------------------------------------------------------------------------
# Allocation
# -----------------------------------------------------------------------------
def allocate(slots, free_from):
    generator = np.full(len(slots), -1, dtype=np.int64)
    free_from = list(free_from)
    for index, slot in enumerate(slots.tolist()):
        for unit in range(GENERATORS):
            if free_from[unit] <= slot:
                free_from[unit] = slot + BUSY_SLOTS
                generator[index] = unit
                break
    return generator


def busy_state(peaks, start):
    free_from = [0] * GENERATORS
    recent = peaks["served"] & (peaks["slot"] >= start - BUSY_SLOTS) & (peaks["slot"] < start)
    for slot, unit in zip(peaks["slot"][recent].tolist(), peaks["generator"][recent].tolist()):
        free_from[unit] = max(free_from[unit], slot + BUSY_SLOTS)
    return free_from


# -----------------------------------------------------------------------------
# Cancellation
# -----------------------------------------------------------------------------
def accumulate(acc_i, acc_q, peaks, pulses, sign=1):
    """Add (or take away) the pulses of served peaks into the removed signal."""
    count = len(acc_i)
    offsets = np.arange(PULSE_TAPS, dtype=np.int64) - PULSE_HALF
    for version in np.unique(peaks["version"]).tolist():
        chosen = np.flatnonzero(peaks["version"] == version)
        taps_i, taps_q = (np.asarray(taps, dtype=np.int64) for taps in pulses[version])

        # Every tap of a block of peaks at once, rounded term by term as the
        # generators do. The sums stay far below 2^53, so the float64 weights
        # of bincount add them exactly.
        for first in range(0, len(chosen), ACCUMULATE_BLOCK):
            block = chosen[first:first + ACCUMULATE_BLOCK]
            where = peaks["slot"][block][:, None] + offsets
            excess_i = peaks["excess_i"][block][:, None]
            excess_q = peaks["excess_q"][block][:, None]
            inside = (where >= 0) & (where < count)
            term_i = (excess_i * taps_i - excess_q * taps_q + ROUND_Q14) >> 14
            term_q = (excess_i * taps_q + excess_q * taps_i + ROUND_Q14) >> 14
            where = where[inside]
            if not len(where):
                continue
            low = int(where.min())
            span = int(where.max()) - low + 1
            acc_i[low:low + span] += sign * np.bincount(where - low, term_i[inside],
                                                        minlength=span).astype(np.int64)
            acc_q[low:low + span] += sign * np.bincount(where - low, term_q[inside],
                                                        minlength=span).astype(np.int64)


def compatible_pulses(first, second):
    """True when every version held by both has the same taps."""
    for version in set(first) & set(second):
        one, other = first[version], second[version]
        if (one is None) != (other is None):
            return False
        if one is not None and not all(np.array_equal(a, b) for a, b in zip(one, other)):
            return False
    return True


def peak_keys(peaks):
    chosen = peaks["served"]
    return set(zip(peaks["slot"][chosen].tolist(), peaks["excess_i"][chosen].tolist(),
                   peaks["excess_q"][chosen].tolist(), peaks["version"][chosen].tolist()))


def keyed_peaks(keys):
    rows = sorted(keys)
    columns = list(zip(*rows)) if rows else [(), (), (), ()]
    return {
        "slot": np.array(columns[0], dtype=np.int64),
        "excess_i": np.array(columns[1], dtype=np.int64),
        "excess_q": np.array(columns[2], dtype=np.int64),
        "version": np.array(columns[3], dtype=np.int64),
    }


# -----------------------------------------------------------------------------
# Pass
# -----------------------------------------------------------------------------
def run_pass(in_i, in_q, valid, contexts, pulses, start=0, base=None):
    """Recompute the pass from slot start on; earlier peaks come from base."""
    count = len(in_i)
    if base is None:
        start = 0
        earlier = empty_peaks()
        magnitude, phase = cordic_vector_update(in_i, in_q, None, None, None, None)
    else:
        earlier = _select(base.peaks, base.peaks["slot"] < start)
        magnitude, phase = cordic_vector_update(in_i, in_q, base.in_i, base.in_q,
                                                base.magnitude, base.phase)

    slots = find_qualified(magnitude, valid, contexts, start)
    generator = allocate(slots, busy_state(earlier, start))
    corner_i, corner_q = polar_point(contexts.level[slots], phase[slots])
    fresh = {
        "slot": slots,
        "served": generator >= 0,
        "generator": generator,
        "excess_i": saturate(in_i[slots] - corner_i),
        "excess_q": saturate(in_q[slots] - corner_q),
        "version": contexts.version[slots],
    }
    peaks = _join(earlier, fresh)

    # Peaks kept from base keep their contribution, so only the versions both
    # use must agree. Taken away and added peaks use their own pulse sets.
    if base is None or not compatible_pulses(pulses, base.pulses):
        removed_i = np.zeros(count, dtype=np.int64)
        removed_q = np.zeros(count, dtype=np.int64)
        accumulate(removed_i, removed_q, _select(peaks, peaks["served"]), pulses)
    else:
        removed_i = base.removed_i.copy()
        removed_q = base.removed_q.copy()
        old = peak_keys(_select(base.peaks, base.peaks["slot"] >= start))
        new = peak_keys(fresh)
        accumulate(removed_i, removed_q, keyed_peaks(old - new), base.pulses, -1)
        accumulate(removed_i, removed_q, keyed_peaks(new - old), pulses, 1)

    out_i = np.where(valid, saturate(in_i - removed_i), 0)
    out_q = np.where(valid, saturate(in_q - removed_q), 0)
    return PassResult((in_i, in_q), (magnitude, phase), (removed_i, removed_q),
                      (out_i, out_q), peaks, pulses)
