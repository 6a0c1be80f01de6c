# =============================================================================
# switching.py : sample-boundary switch points of actuator settings
# =============================================================================

import itertools

import numpy as np

from registers import SWITCH_EARLY, SWITCH_LATE

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
KINDS = ("bypass", "limiter", "limit", "bank")
INITIAL = {"bypass": False, "limiter": False, "limit": 0x7FFF, "bank": 0}
MAX_STATES = 512


def setting_tuple(setting):
    return (setting["bypass"], setting["limiter"], setting["limit"], setting["bank"])


class Change:
    def __init__(self, edge, kind, value, slots):
        self.edge = edge
        self.kind = kind
        self.value = value
        self.first = min(slots, max(0, edge - SWITCH_EARLY))
        self.last = min(slots, max(0, edge + SWITCH_LATE))
        self.switch = self.first
        self.feasible = None
        self.cost = 0

    def describe(self):
        text = "%s change at edge %d: " % (self.kind, self.edge)
        if self.feasible is None:
            return text + "no switch slot matches, closest S=%d (%d mismatching slots)" % (
                self.switch, self.cost)
        low, high = self.feasible
        if low == high:
            return text + "switch slot S=%d (S-c=%d)" % (low, low - self.edge)
        return text + "switch slot S=%d..%d, output identical there" % (low, high)


class Resolution:
    def __init__(self, slots):
        self.out_i = np.zeros(slots, dtype=np.int64)
        self.out_q = np.zeros(slots, dtype=np.int64)
        self.clip = np.zeros(slots, dtype=bool)
        self.spans = []
        self.changes = []
        self.uncovered = []

    def fill(self, actuator, setting, lo, hi):
        if hi <= lo:
            return
        out_i, out_q, clip = actuator.output(setting_tuple(setting), lo, hi)
        self.out_i[lo:hi] = out_i
        self.out_q[lo:hi] = out_q
        self.clip[lo:hi] = clip
        self.spans.append((lo, hi, dict(setting)))

    def setting_at(self, slot):
        for lo, hi, setting in self.spans:
            if lo <= slot < hi:
                return setting
        return None


# -----------------------------------------------------------------------------
# Grouping
# -----------------------------------------------------------------------------
def group_changes(changes):
    groups = []
    for change in sorted(changes, key=lambda item: (item.first, item.edge)):
        if groups and change.first < max(member.last for member in groups[-1]):
            groups[-1].append(change)
        else:
            groups.append([change])
    return groups


def mismatch(actuator, setting, lo, hi, seen):
    out_i, out_q, _ = actuator.output(setting_tuple(setting), lo, hi)
    observed, seen_i, seen_q = seen
    return observed[lo:hi] & ((out_i != seen_i[lo:hi]) | (out_q != seen_q[lo:hi]))


# -----------------------------------------------------------------------------
# One change: closed form over the window
# -----------------------------------------------------------------------------
def resolve_single(change, actuator, setting, seen):
    lo, hi = change.first, change.last
    after = dict(setting)
    after[change.kind] = change.value
    if hi > lo:
        wrong_before = mismatch(actuator, setting, lo, hi, seen).astype(np.int64)
        wrong_after = mismatch(actuator, after, lo, hi, seen).astype(np.int64)
        before_sum = np.concatenate(([0], np.cumsum(wrong_before)))
        after_sum = np.concatenate((np.cumsum(wrong_after[::-1])[::-1], [0]))
        cost = before_sum + after_sum
        best = int(np.argmin(cost))
        change.switch = lo + best
        change.cost = int(cost[best])
        if change.cost == 0:
            zero = np.flatnonzero(cost == 0)
            change.feasible = (lo + int(zero[0]), lo + int(zero[-1]))
    else:
        change.switch = lo
        change.feasible = (lo, lo)
    return after


# -----------------------------------------------------------------------------
# Overlapping changes: best monotone path through the setting lattice
# -----------------------------------------------------------------------------
def resolve_group(group, actuator, setting, seen, result):
    order = {kind: [c for c in sorted(group, key=lambda item: item.edge) if c.kind == kind]
             for kind in KINDS}
    kinds = [kind for kind in KINDS if order[kind]]
    dims = [len(order[kind]) + 1 for kind in kinds]
    states = list(itertools.product(*[range(size) for size in dims]))
    if len(states) > MAX_STATES:
        result.uncovered.append("%d overlapping setting changes near edge %d"
                                % (len(group), group[0].edge))
        return None
    lo = min(change.first for change in group)
    hi = max(change.last for change in group)
    settings = []
    for state in states:
        current = dict(setting)
        for kind, applied in zip(kinds, state):
            if applied:
                current[kind] = order[kind][applied - 1].value
        settings.append(current)
    outputs = [actuator.output(setting_tuple(current), lo, hi) for current in settings]
    observed, seen_i, seen_q = seen
    wrong = np.array(
        [observed[lo:hi] & ((out_i != seen_i[lo:hi]) | (out_q != seen_q[lo:hi]))
         for out_i, out_q, _ in outputs],
        dtype=np.int64,
    ).reshape(len(states), hi - lo)

    index = {state: position for position, state in enumerate(states)}
    below = [[index[other] for other in states
              if all(o <= s for o, s in zip(other, state))] for state in states]
    big = np.iinfo(np.int64).max // 4
    cost = np.full(len(states), big, dtype=np.int64)
    cost[index[tuple([0] * len(kinds))]] = 0
    history = np.zeros((hi - lo, len(states)), dtype=np.int64)
    for slot in range(lo, hi):
        allowed = np.ones(len(states), dtype=bool)
        for axis, kind in enumerate(kinds):
            need = sum(1 for change in order[kind] if change.last <= slot)
            may = sum(1 for change in order[kind] if change.first <= slot)
            column = np.array([state[axis] for state in states])
            allowed &= (column >= need) & (column <= may)
        reach = np.array([cost[members].min() for members in below])
        cost = np.where(allowed, reach + wrong[:, slot - lo], big)
        history[slot - lo] = cost

    full = tuple(size - 1 for size in dims)
    total = 0
    if hi > lo:
        total = int(min(history[-1][index[other]] for other in states
                        if all(o <= s for o, s in zip(other, full))))

    def backtrack(early):
        state = full
        path = []
        for step in range(hi - lo - 1, -1, -1):
            row = history[step]
            members = [other for other in states if all(o <= s for o, s in zip(other, state))]
            best = min(row[index[other]] for other in members)
            ties = [other for other in members if row[index[other]] == best]
            if not (early and state in ties):
                state = max(ties, key=sum) if early else min(ties, key=sum)
            path.append(state)
        path.reverse()
        return path

    def switches(path):
        found = {}
        for axis, kind in enumerate(kinds):
            for number, change in enumerate(order[kind]):
                found[id(change)] = next((lo + step for step, state in enumerate(path)
                                          if state[axis] > number), hi)
        return found

    path = backtrack(early=True)
    earliest = switches(path)
    latest = switches(backtrack(early=False))
    for change in group:
        change.switch = earliest[id(change)]
        change.cost = total
        change.feasible = (earliest[id(change)], latest[id(change)]) if total == 0 else None

    chosen = np.array([index[state] for state in path], dtype=np.int64)
    steps = np.arange(hi - lo)
    result.out_i[lo:hi] = np.array([out[0] for out in outputs]).reshape(len(states), -1)[chosen, steps]
    result.out_q[lo:hi] = np.array([out[1] for out in outputs]).reshape(len(states), -1)[chosen, steps]
    result.clip[lo:hi] = np.array([out[2] for out in outputs]).reshape(len(states), -1)[chosen, steps]
    run_start = 0
    for step in range(1, hi - lo + 1):
        if step == hi - lo or chosen[step] != chosen[run_start]:
            result.spans.append((lo + run_start, lo + step, settings[chosen[run_start]]))
            run_start = step
    final = dict(setting)
    for kind in kinds:
        final[kind] = order[kind][-1].value
    return final


# -----------------------------------------------------------------------------
# Whole run
# -----------------------------------------------------------------------------
def resolve(raw_changes, actuator, seen, slots):
    result = Resolution(slots)
    changes = [Change(edge, kind, value, slots) for edge, kind, value in raw_changes]
    result.changes = changes
    setting = dict(INITIAL)
    cursor = 0
    for group in group_changes(changes):
        lo = min(change.first for change in group)
        hi = max(change.last for change in group)
        result.fill(actuator, setting, cursor, lo)
        if hi <= lo:
            for change in group:
                change.feasible = (change.first, change.first)
                setting[change.kind] = change.value
        elif len(group) == 1:
            change = group[0]
            after = resolve_single(change, actuator, setting, seen)
            result.fill(actuator, setting, lo, change.switch)
            result.fill(actuator, after, change.switch, hi)
            setting = after
        else:
            final = resolve_group(group, actuator, setting, seen, result)
            if final is None:
                return result
            setting = final
        cursor = hi
    result.fill(actuator, setting, cursor, slots)
    return result


# -----------------------------------------------------------------------------
# Fixed switch offset, for generated traces
# -----------------------------------------------------------------------------
def apply_fixed(raw_changes, actuator, slots, offset):
    result = Resolution(slots)
    setting = dict(INITIAL)
    cursor = 0
    for edge, kind, value in sorted(raw_changes, key=lambda item: item[0]):
        change = Change(edge, kind, value, slots)
        switch = min(change.last, max(change.first, edge + offset))
        change.switch = switch
        change.feasible = (switch, switch)
        result.changes.append(change)
        if switch > cursor:
            result.fill(actuator, setting, cursor, switch)
            cursor = switch
        setting[kind] = value
    result.fill(actuator, setting, cursor, slots)
    return result
