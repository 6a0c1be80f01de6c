# =============================================================================
# adaptation.py : coefficient sets in use while the engine adapts
# =============================================================================

import itertools

import numpy as np

from actuator import limit, volterra
from registers import SWITCH_EARLY, SWITCH_LATE
from switching import INITIAL, Change, group_changes

# -----------------------------------------------------------------------------
# Limits
# -----------------------------------------------------------------------------
CHUNK = 1 << 18
MAX_RUNS = 20000
SWITCH_SPAN = SWITCH_EARLY + SWITCH_LATE
CAPTURE_HISTORY = 8
NON_BANK = ("bypass", "limiter", "limit")


class KnownSet:
    def __init__(self, index, coef_i, coef_q, label):
        self.index = index
        self.coef_i = coef_i
        self.coef_q = coef_q
        self.labels = [label]

    @property
    def label(self):
        text = self.labels[0]
        if len(self.labels) > 1:
            text += " (also %s)" % ", ".join(self.labels[1:3])
            if len(self.labels) > 3:
                text += " and %d more" % (len(self.labels) - 3)
        return text


class Run:
    def __init__(self, lo, hi, known, earliest):
        self.lo = lo
        self.hi = hi
        self.known = known
        self.earliest = earliest


def collect_sets(control, snapshots, adapt_edge):
    """Committed set at the start of adaptation, host sets and read-back banks, without repeats."""
    committed = 0
    for edge, _, version in control.swaps:
        if edge < adapt_edge and version in control.coef_sets:
            committed = version
    entries = [(control.coef_sets[committed], "committed set when ADAPT_EN was set")]
    for version, coefficients in control.coef_sets.items():
        if version != committed:
            entries.append((coefficients, control.set_labels[version]))
    for snapshot in snapshots:
        entries.append(((snapshot.coef_i, snapshot.coef_q), snapshot.describe()))
    known = []
    by_content = {}
    for (coef_i, coef_q), label in entries:
        coef_i = np.asarray(coef_i, dtype=np.int64)
        coef_q = np.asarray(coef_q, dtype=np.int64)
        key = (coef_i.tobytes(), coef_q.tobytes())
        if key in by_content:
            by_content[key].labels.append(label)
            continue
        entry = KnownSet(len(known), coef_i, coef_q, label)
        by_content[key] = entry
        known.append(entry)
    return known


# -----------------------------------------------------------------------------
# Settings other than the bank: certain stretches and switch windows
# -----------------------------------------------------------------------------
def setting_pieces(raw_changes, lo, hi, slots):
    """(first, last, settings) pieces covering lo..hi.

    A piece inside a switch window lists every setting the window permits.
    """
    changes = [Change(edge, kind, value, slots) for edge, kind, value in raw_changes
               if kind in NON_BANK]
    setting = dict(INITIAL)
    pieces = []
    cursor = 0
    for group in group_changes(changes):
        first = min(change.first for change in group)
        last = max(change.last for change in group)
        if first > cursor:
            pieces.append((cursor, first, [dict(setting)]))
        order = {kind: [c for c in sorted(group, key=lambda item: item.edge) if c.kind == kind]
                 for kind in NON_BANK}
        kinds = [kind for kind in NON_BANK if order[kind]]
        options = []
        for state in itertools.product(*[range(len(order[kind]) + 1) for kind in kinds]):
            option = dict(setting)
            for kind, applied in zip(kinds, state):
                if applied:
                    option[kind] = order[kind][applied - 1].value
            options.append(option)
        if last > first:
            pieces.append((first, last, options))
        for kind in kinds:
            setting[kind] = order[kind][-1].value
        cursor = max(cursor, last)
    pieces.append((cursor, slots, [dict(setting)]))
    clipped = []
    for first, last, options in pieces:
        first, last = max(first, lo), min(last, hi)
        if last > first:
            clipped.append((first, last, options))
    return clipped


def finish(actuator, v_i, v_q, setting, lo, hi):
    if setting["bypass"]:
        out_i, out_q = actuator.u_i[lo:hi], actuator.u_q[lo:hi]
    elif setting["limiter"]:
        out_i, out_q, _ = limit(v_i, v_q, setting["limit"])
    else:
        out_i, out_q = v_i, v_q
    live = actuator.valid[lo:hi]
    return np.where(live, out_i, 0), np.where(live, out_q, 0)


# -----------------------------------------------------------------------------
# Which sets explain which slots
# -----------------------------------------------------------------------------
def explained(actuator, known, pieces, seen, lo, hi):
    observed, seen_i, seen_q = seen
    table = np.zeros((len(known), hi - lo), dtype=bool)
    for entry in known:
        for first, last, options in pieces:
            for start in range(first, last, CHUNK):
                stop = min(last, start + CHUNK)
                v_i, v_q = volterra(actuator.terms, entry.coef_i, entry.coef_q, start, stop)
                hit = ~observed[start:stop]
                for option in options:
                    out_i, out_q = finish(actuator, v_i, v_q, option, start, stop)
                    hit |= (out_i == seen_i[start:stop]) & (out_q == seen_q[start:stop])
                table[entry.index, start - lo:stop - lo] = hit
    return table


def unexplained_slots(table):
    """For every set, the sorted slots (region-relative) that it does not explain."""
    return [np.flatnonzero(~row) for row in table]


def schedule(table, lo, start_index):
    """Fewest switches: from each slot, the set that explains the longest run on.

    Where no set explains a slot, the set in use is kept and the slot stays a
    mismatch. Returns the runs and a flag telling whether the search stopped early.
    """
    failures = unexplained_slots(table)
    length = table.shape[1]
    covered = np.flatnonzero(table.any(axis=0))
    runs = []
    current = start_index
    position = 0
    while position < length:
        if len(runs) >= MAX_RUNS:
            runs.append(Run(lo + position, lo + length, current, lo + position))
            return merge_runs(runs), True
        at = np.searchsorted(covered, position)
        stop = int(covered[at]) if at < len(covered) else length
        if stop > position:
            runs.append(Run(lo + position, lo + stop, current, lo + position))
            position = stop
            continue
        reach = np.empty(len(failures), dtype=np.int64)
        for index, fails in enumerate(failures):
            at = np.searchsorted(fails, position)
            reach[index] = fails[at] if at < len(fails) else length
        best = int(np.argmax(reach))
        if reach[current] == reach[best]:
            best = current
        fails = failures[best]
        at = np.searchsorted(fails, position)
        earliest = int(fails[at - 1]) + 1 if at else 0
        if runs:
            earliest = max(earliest, runs[-1].lo - lo)
        runs.append(Run(lo + position, lo + int(reach[best]), best, lo + min(earliest, position)))
        current = best
        position = int(reach[best])
    return merge_runs(runs), False


def merge_runs(runs):
    merged = []
    for run in runs:
        if merged and merged[-1].known == run.known and merged[-1].hi == run.lo:
            merged[-1].hi = run.hi
        else:
            merged.append(run)
    return merged


# -----------------------------------------------------------------------------
# Actuator whose products follow the schedule from the region on
# -----------------------------------------------------------------------------
class ScheduledActuator:
    def __init__(self, actuator, known, runs, lo, hi):
        self.base = actuator
        self.u_i = actuator.u_i
        self.u_q = actuator.u_q
        self.valid = actuator.valid
        self.lo = lo
        self.runs = runs
        self.known = known
        self.v_i = np.zeros(hi - lo, dtype=np.int64)
        self.v_q = np.zeros(hi - lo, dtype=np.int64)
        for run in runs:
            entry = known[run.known]
            for start in range(run.lo, run.hi, CHUNK):
                stop = min(run.hi, start + CHUNK)
                v_i, v_q = volterra(actuator.terms, entry.coef_i, entry.coef_q, start, stop)
                self.v_i[start - lo:stop - lo] = v_i
                self.v_q[start - lo:stop - lo] = v_q

    def output(self, setting, lo, hi):
        bypass, limiter_on, level, _ = setting
        parts = []
        split = min(max(lo, self.lo), hi)
        if split > lo:
            parts.append(self.base.output(setting, lo, split))
        if hi > split:
            live = self.valid[split:hi]
            clip = np.zeros(hi - split, dtype=bool)
            if bypass:
                out_i, out_q = self.u_i[split:hi], self.u_q[split:hi]
            else:
                out_i = self.v_i[split - self.lo:hi - self.lo]
                out_q = self.v_q[split - self.lo:hi - self.lo]
                if limiter_on:
                    out_i, out_q, clip = limit(out_i, out_q, level)
            parts.append((np.where(live, out_i, 0), np.where(live, out_q, 0), clip & live))
        return tuple(np.concatenate([part[index] for part in parts]) for index in range(3))

    def set_at(self, slot):
        for run in self.runs:
            if run.lo <= slot < run.hi:
                return self.known[run.known]
        return None

    def release(self):
        self.base.release()


# -----------------------------------------------------------------------------
# Runs that no event explains
# -----------------------------------------------------------------------------
def short_runs(runs, capture, mode_changes, lo, hi):
    """Runs inside the region shorter than a capture, with no mode change near them.

    A run may have started as early as its earliest slot, where the sets
    before and after it give the same output, and that longest reading counts.

    A trial stays active at least through its evaluation capture, and the
    committed set at least through the next reference or Gram capture, so
    only a freeze, bypass, ADAPT_EN clear or host swap can end a run sooner.
    The switch window is allowed for the implementation-defined switch slots.
    """
    shortest = capture + CAPTURE_HISTORY - SWITCH_SPAN
    edges = np.array(sorted(edge for edge, _ in mode_changes), dtype=np.int64)
    found = []
    for run in runs:
        if run.earliest <= lo or run.hi >= hi or run.hi - run.earliest >= shortest:
            continue
        near = edges[(edges >= run.earliest - SWITCH_SPAN) & (edges <= run.hi + SWITCH_SPAN)]
        if not len(near):
            found.append(run)
    return found


# =============================================================================
# Judgement of an evaluation pair (7.5 step 6)
# =============================================================================
ACCEPT = "accept"
ROLLBACK = "rollback"
REPEAT = "repeat"
MARGIN_ONE = 65536
NORMAL_MIN = np.float32(2.0 ** -126)


def flush(value):
    """Binary32 value with a subnormal result read as zero."""
    value = np.float32(value)
    return np.float32(0.0) if abs(value) < NORMAL_MIN else value


def binary32_value(bits):
    return flush(np.array(bits & 0xFFFFFFFF, dtype=np.uint32).view(np.float32))


def multiply(first, second):
    with np.errstate(over="ignore", under="ignore"):
        return flush(np.float32(first) * np.float32(second))


def power_of(base, exponent):
    result = base
    for _ in range(exponent - 1):
        result = multiply(result, base)
    return result


def drive_weights(p_ref, p_trial, order):
    """A and B of the judgement, from the binary exponent of P_r."""
    if p_trial >= p_ref:
        return np.float32(1.0), np.float32(1.0)
    _, exponent = np.frexp(p_ref)
    scale = np.float32(2.0) ** np.float32(-(int(exponent) - 1))
    return (power_of(multiply(p_ref, scale), order - 1),
            power_of(multiply(p_trial, scale), order - 1))


def judge(e_ref, e_trial, p_ref, p_trial, margin, order):
    """Outcome of a pair from the binary32 words of ADP_EREF, ADP_ETRIAL, ADP_PREF and ADP_PTRIAL."""
    e_ref, e_trial = binary32_value(e_ref), binary32_value(e_trial)
    p_ref, p_trial = binary32_value(p_ref), binary32_value(p_trial)
    with np.errstate(over="ignore", under="ignore"):
        change = flush(p_trial - p_ref)
        if abs(change) > multiply(p_ref, np.float32(0.125)):
            return REPEAT
    weight_ref, weight_trial = drive_weights(p_ref, p_trial, order)
    factor = np.float32(1.0) + np.float32(margin / MARGIN_ONE)
    trial_side = multiply(multiply(e_trial, p_ref), weight_ref)
    reference_side = multiply(multiply(multiply(factor, e_ref), p_trial), weight_trial)
    return ROLLBACK if trial_side > reference_side else ACCEPT
