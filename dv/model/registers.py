# =============================================================================
# registers.py : register file, commit and coefficient bank control
# =============================================================================

import bisect
import collections

import numpy as np

from actuator import identity_set
from fairshare import DECIDE, commit_weights, share_range, threshold_in_force
from pulse import composite_pulse, full_pulse

# -----------------------------------------------------------------------------
# Addresses
# -----------------------------------------------------------------------------
ADDR_ID = 0x000
ADDR_BUILD = 0x004
ADDR_CTRL = 0x008
ADDR_CMD = 0x00C
ADDR_FRAME = 0x010
ADDR_CFR_CFG = 0x014
ADDR_CFR_EFF = 0x018
ADDR_LIM_CFG = 0x01C
ADDR_STATUS = 0x020
ADDR_IRQ_EN = 0x024
ADDR_STATE = 0x028
ADDR_FSC_CFG = 0x02C
ADDR_FSC_THR = 0x030
ADDR_FSC_GUARD = 0x034
ADDR_ADP_CFG = 0x040
ADDR_ADP_LAMBDA = 0x044
ADDR_ADP_SCHED = 0x048
ADDR_CAP_CFG = 0x04C
ADDR_CAP_QUAL = 0x050
ADDR_ADP_STAT = 0x054
ADDR_ADP_EREF = 0x058
ADDR_ADP_ETRIAL = 0x05C
ADDR_ADP_GINV = 0x060
ADDR_ADP_PREF = 0x064
ADDR_ADP_PTRIAL = 0x068
ADDR_ADP_DELAY = 0x06C
ADDR_CNT_BASE = 0x080
ADDR_CAR_BASE = 0x100
ADDR_COEF_BASE = 0x400
ADDR_CAP_ADDR = 0x800
ADDR_CAP_DATA = 0x804
ADDR_STEP_BASE = 0x900
ADDR_STEP_END = 0xB00

CAR_STRIDE = 0x20
COEF_BANK_STRIDE = 0x200
COEF_STRIDE = 8
STEP_STRIDE = 8
ADDR_MASK = 0xFFC

ID_VALUE = 0x564C4450

# -----------------------------------------------------------------------------
# Plain read-write registers: reset value and stored bits
# -----------------------------------------------------------------------------
PLAIN_REGISTERS = {
    ADDR_CTRL:       ("CTRL",       0x00000001, 0x0000007F),
    ADDR_FRAME:      ("FRAME",      0x0000000F, 0x0000001F),
    ADDR_CFR_CFG:    ("CFR_CFG",    0x00044000, 0x000FFFFF),
    ADDR_LIM_CFG:    ("LIM_CFG",    0x00007FFF, 0x0000FFFF),
    ADDR_IRQ_EN:     ("IRQ_EN",     0x00000000, 0x00003FFF),
    ADDR_FSC_CFG:    ("FSC_CFG",    0x01000108, 0xFFFF01FF),
    ADDR_FSC_THR:    ("FSC_THR",    0x7FFF0100, 0xFFFFFFFF),
    ADDR_FSC_GUARD:  ("FSC_GUARD",  0x8FF6CB59, 0xFFFFFFFF),
    ADDR_ADP_CFG:    ("ADP_CFG",    0x0CCD8000, 0xFFFFFFFF),
    ADDR_ADP_LAMBDA: ("ADP_LAMBDA", 0x00008000, 0x00FFFFFF),
    ADDR_ADP_SCHED:  ("ADP_SCHED",  0x00040201, 0x00FFFFFF),
    ADDR_CAP_CFG:    ("CAP_CFG",    0x00000080, 0xFFFF03FF),
    ADDR_CAP_QUAL:   ("CAP_QUAL",   0x80208000, 0xFFFFFFFF),
    ADDR_CAP_ADDR:   ("CAP_ADDR",   0x00000000, 0x0003FFFF),
}

ENGINE_REGISTERS = {
    ADDR_ADP_STAT:   "ADP_STAT",
    ADDR_ADP_EREF:   "ADP_EREF",
    ADDR_ADP_ETRIAL: "ADP_ETRIAL",
    ADDR_ADP_GINV:   "ADP_GINV",
    ADDR_ADP_PREF:   "ADP_PREF",
    ADDR_ADP_PTRIAL: "ADP_PTRIAL",
    ADDR_ADP_DELAY:  "ADP_DELAY",
}

COUNTER_NAMES = (
    "UNDERFLOW", "UNSERVED1", "UNSERVED2", "LIM_CLIP", "REJ_CLIP", "REJ_GAP",
    "REJ_UFLOW", "REJ_BYPASS", "REJ_CORR", "REJ_GAIN", "ROLLBACK", "ACCEPT",
    "ITER", "SOLVE_FAIL", "RESTORE",
)
CNT_UNDERFLOW = 0
CNT_UNSERVED1 = 1
CNT_UNSERVED2 = 2
CNT_LIM_CLIP = 3
CNT_FIRST_ENGINE = 4

SHADOW_MASKS = (0xFFFFFFFF, 0x00000031, 0x0000FFFF)

# -----------------------------------------------------------------------------
# Fields
# -----------------------------------------------------------------------------
CTRL_ENABLE = 1 << 0
CTRL_CFR_EN = 1 << 1
CTRL_BYPASS = 1 << 2
CTRL_LIM_EN = 1 << 3
CTRL_ADAPT_EN = 1 << 4
FSC_EN = 1 << 8
CMD_COMMIT = 1 << 0
CMD_SWAP = 1 << 1

FRAME_MIN = 10
FRAME_MAX = 20
WINDOW_MIN = 1
WINDOW_MAX = 8

ST_UNDERFLOW = 0
ST_UNSERVED = 1
ST_LIM_CLIP = 2
ST_COMMIT_DONE = 3
ST_THR_RAISED = 4
ST_SILENT = 5
ST_SWAP_DONE = 13
STATUS_MASK = 0x3FFF
# CAP_REJECT, REJ_LIMIT, SOLVE_FAIL, ROLLBACK, ACCEPT and ITER_DONE
STATUS_ENGINE = 0x0FC0

STATE_COMMIT_PEND = 1 << 0
STATE_SYNTH_BUSY = 1 << 1
STATE_PULSE_BANK = 1 << 2
STATE_PULSE_VALID = 1 << 3
STATE_COEF_ACTIVE = 1 << 4
STATE_COEF_COMMIT = 1 << 5
STATE_TRIAL = 1 << 6
STATE_HOST_LOADED = 8
STATE_UPDATE_PEND = 1 << 10
STATE_ENGINE_SHIFT = 12
STATE_ENGINE_MASK = 0xF
STATE_ENGINE_BITS = STATE_ENGINE_MASK << STATE_ENGINE_SHIFT
STATE_BANK_BITS = STATE_COEF_ACTIVE | STATE_COEF_COMMIT | STATE_TRIAL | 3 << STATE_HOST_LOADED

CFR_EFF_ACTIVE = 1 << 20
CFR_EFF_BANK = 1 << 21
CFR_EFF_VALID = 1 << 22

COUNT_MAX = 0x7FFFFFFF
COUNT_OVERFLOW = 1 << 31

CAPTURE_HISTORY = 8
CAPTURE_RAW_EXTRA = 88
RAW_BITS = 14

# -----------------------------------------------------------------------------
# Timing rules
# -----------------------------------------------------------------------------
SWITCH_EARLY = 420
SWITCH_LATE = 20
COMMIT_BOUND = 3072
# A STATE read this many edges after ADAPT_EN was cleared samples the engine
# after the clear.
RESYNC_DELAY = 4
# Read data comes from state sampled one to three edges before completion.
READ_SAMPLE = (3, 2, 1)
COUNTER_SAMPLE = 2
# Event to counter latencies accepted by the check, as (earliest, latest)
# edges after the nominal event edge.
LATENCY_UNDERFLOW = (0, 8)
LATENCY_UNSERVED = (-2, 8)
LATENCY_CLIP = (-40, 8)
LATENCY_COMMIT = (0, 2)
LATENCY_SWAP = (0, 0)
UPDATE_APPLY = 2 * DECIDE


def strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def merge(old, data, strobe):
    mask = strobe_mask(strobe)
    return (old & ~mask & 0xFFFFFFFF) | (data & mask)


def clamp_plain(addr, value):
    if addr == ADDR_FRAME:
        return min(FRAME_MAX, max(FRAME_MIN, value & 0x1F))
    if addr == ADDR_CFR_CFG:
        window = min(WINDOW_MAX, max(WINDOW_MIN, (value >> 16) & 0xF))
        return (value & 0xFFFF) | (window << 16)
    return value


class Params:
    def __init__(self, carriers=8, order=7, memory=4, capture=4096):
        self.carriers = carriers
        self.order = order
        self.memory = memory
        self.capture = capture

    def build_word(self):
        return (
            self.carriers
            | (self.order << 4)
            | (self.memory << 8)
            | ((self.capture.bit_length() - 1) << 12)
        )


def window_outcomes(first, last, sample, cleared):
    """Whether a bit set once at an edge in first..last shows at sample after a clear."""
    low = first if cleared is None else max(first, cleared)
    outcomes = set()
    if low <= min(last, sample):
        outcomes.add(True)
    if last > sample or (cleared is not None and first < cleared):
        outcomes.add(False)
    return outcomes


def status_window(edge):
    """A controller status bit set at a decision edge, seen as COMMIT_DONE is."""
    return edge + LATENCY_COMMIT[0], edge + LATENCY_COMMIT[1]


# The raise is resolved after the decision, so THR_RAISED may follow it by
# up to four edges (interface specification, section 5.5). A commit whose
# CMD write completes up to RAISE_DISCARD edges after the decision discards
# the raise before it reaches THR_RAISED, and a later one leaves it set.
RAISE_LATE = 4
RAISE_DISCARD = 3


def raise_window(edge):
    return edge + LATENCY_COMMIT[0], edge + LATENCY_COMMIT[1] + RAISE_LATE


def to_signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# -----------------------------------------------------------------------------
# Timelines
# -----------------------------------------------------------------------------
class Timeline:
    """Value of a register after all accepted writes up to an edge."""

    def __init__(self, reset):
        self.edges = []
        self.values = []
        self.reset = reset

    def add(self, edge, value):
        self.edges.append(edge)
        self.values.append(value)

    def at(self, edge):
        index = bisect.bisect_right(self.edges, edge)
        return self.values[index - 1] if index else self.reset


class FrameClock:
    """Frame starts under a FRAME_LOG2 timeline, sampled two edges before."""

    def __init__(self, timeline):
        self.timeline = timeline

    def next_start(self, slot):
        bounds = [edge + 2 for edge in self.timeline.edges]
        while True:
            log2 = self.timeline.at(slot - 2)
            length = 1 << log2
            candidate = -(-slot // length) * length
            later = [bound for bound in bounds if slot < bound <= candidate]
            if not later:
                return candidate
            slot = later[0]

    def starts(self, first, last):
        found = []
        slot = self.next_start(first)
        while slot <= last:
            found.append(slot)
            slot = self.next_start(slot + 1)
        return found


def frame_timeline(records):
    timeline = Timeline(PLAIN_REGISTERS[ADDR_FRAME][1])
    value = timeline.reset
    for record in records:
        if record.write and (record.addr & ADDR_MASK) == ADDR_FRAME:
            value = clamp_plain(ADDR_FRAME, merge(value, record.data, record.strobe))
            timeline.add(record.edge, value)
    return timeline


# -----------------------------------------------------------------------------
# Control model of one reset segment
# -----------------------------------------------------------------------------
class Expect:
    """Accepted read data: any of values, compared outside the don't-care mask."""

    def __init__(self, values, dont_care=0):
        self.values = sorted(set(int(value) & 0xFFFFFFFF for value in values))
        self.dont_care = dont_care

    def accepts(self, seen):
        keep = ~self.dont_care & 0xFFFFFFFF
        return any((seen & keep) == (value & keep) for value in self.values)

    def show(self):
        text = "/".join("%08x" % value for value in self.values[:3])
        if len(self.values) > 3:
            text += "/..."
        if self.dont_care:
            text += " (don't care %08x)" % self.dont_care
        return text


class ShareExpect:
    """SHARE word: each field within 2 LSB of its exact value, or zero when not live."""

    dont_care = 0

    def __init__(self, choices):
        self.ranges = []
        for measured in choices:
            if measured is None:
                self.ranges.append(((0, 0), (0, 0)))
            else:
                self.ranges.append((share_range(measured[0]), share_range(measured[1])))

    @property
    def values(self):
        return [(low + high) // 2 | ((evm_low + evm_high) // 2) << 16
                for (low, high), (evm_low, evm_high) in self.ranges]

    def accepts(self, seen):
        share = seen & 0xFFFF
        evm = seen >> 16 & 0xFFFF
        return any(low <= share <= high and evm_low <= evm <= evm_high
                   for (low, high), (evm_low, evm_high) in self.ranges)

    def show(self):
        return " or ".join("share %04x..%04x evm %04x..%04x" % (low, high, evm_low, evm_high)
                           for (low, high), (evm_low, evm_high) in self.ranges[:3])


class SignExtended:
    """Raw feedback word: I and Q sign-extended from 14 bits."""

    def accepts(self, seen):
        return all(_extends(seen >> shift & 0xFFFF) for shift in (0, 16))

    @staticmethod
    def show():
        return "14-bit I and Q sign-extended to 16 bits"


def _extends(half):
    top = half >> (RAW_BITS - 1)
    return top in (0, (1 << (17 - RAW_BITS)) - 1)


class Commit:
    def __init__(self, edge, candidates, choice, version, carriers):
        self.edge = edge
        self.candidates = candidates
        self.choice = choice
        self.frame = candidates[choice]
        self.version = version
        self.carriers = carriers
        self.bank = None
        self.weights = None
        self.valid = None

    @property
    def apply_edge(self):
        return self.frame - 1


class PulseState:
    """Carriers, weights, pulse bank and threshold offset in force from an apply edge."""

    def __init__(self, edge, kind, bank, valid, version, carriers, weights, offset, source=None):
        self.edge = edge
        self.kind = kind
        self.bank = bank
        self.valid = valid
        self.version = version
        self.carriers = carriers
        self.weights = weights
        self.offset = offset
        self.source = source


class Update:
    """A weight update decided from one frame."""

    def __init__(self, frame, decision_edge, frame_apply, decision, state):
        self.frame = frame
        self.decision_edge = decision_edge
        self.frame_apply = frame_apply
        self.decision = decision
        self.state = state
        self.discard_edge = None
        self.raise_window = None
        self.raise_discarded = False

    @property
    def apply_edge(self):
        return self.frame_apply - 1

    @property
    def end_edge(self):
        return self.discard_edge if self.discard_edge is not None else self.apply_edge


def carrier_tuple(entry):
    frequency, cfg, budget = entry
    return bool(cfg & 1), frequency, (cfg >> 4) & 3, budget


class ControlModel:
    def __init__(self, params, records, last_edge, decisions=(), holds=None):
        self.params = params
        self.records = records
        self.last_edge = last_edge
        self.decisions = list(decisions)
        self.hold = Timeline(0)
        for edge, value in holds or ():
            self.hold.add(edge, value)
        self.hold_known = holds is not None

        self.plain = {addr: reset for addr, (_, reset, _) in PLAIN_REGISTERS.items()}
        self.shadow = [[0, 0, 0] for _ in range(params.carriers)]
        self.coef = np.zeros((2, params.order, params.memory), dtype=np.int64)
        self.coef[0, 0, 0] = 0x00004000
        self.host_loaded = [False, False]
        self.coef_bank = 0

        self.ctrl = Timeline(PLAIN_REGISTERS[ADDR_CTRL][1])
        self.cfr_cfg = Timeline(PLAIN_REGISTERS[ADDR_CFR_CFG][1])
        self.fsc_cfg = Timeline(PLAIN_REGISTERS[ADDR_FSC_CFG][1])
        self.fsc_thr = Timeline(PLAIN_REGISTERS[ADDR_FSC_THR][1])
        self.fsc_guard = Timeline(PLAIN_REGISTERS[ADDR_FSC_GUARD][1])
        self.frames = FrameClock(frame_timeline(records))
        self.commits = []
        self.swaps = []
        self.changes = []
        self.pulses = {0: None}
        self.coef_sets = {0: identity_set(params.order, params.memory)}
        self.set_labels = {0: "identity set loaded by reset"}
        self.next_version = 1
        self.status_clears = [[] for _ in range(STATUS_MASK.bit_length())]
        self.counter_clears = [[] for _ in COUNTER_NAMES]
        self.writes = []
        self.reads = []

        self.adapt_start = None
        self.adapt_clear = None
        self.engine_unknown = False
        self.coef_known = np.ones((2, params.order, params.memory), dtype=bool)
        self.resyncs = []
        self.unchecked = collections.Counter()
        self.episode = None
        self.engine_settling = False
        self.engine_busy_seen = False
        self.mode_changes = []
        self.held_settings = []
        self.state_serial = 0
        self.reset_states()

    # -------------------------------------------------------------------------
    # Commit state seen at an edge
    # -------------------------------------------------------------------------
    def pending(self, edge):
        """COMMIT_PEND after edge: set by the command at the end of its first access cycle."""
        return any(commit.edge - 1 <= edge < commit.apply_edge for commit in self.commits)

    def judged_pending(self, record):
        # A refusable write is judged in its first access cycle, which sees
        # the state left by the edge before it.
        return self.pending(record.edge - 2)

    def held(self, frame):
        return frame > 0 and bool(self.hold.at(frame - 1))

    def applied(self, edge):
        index = bisect.bisect_right(self.state_edges, edge)
        return self.states[max(0, index - 1)]

    def pulse_state(self, edge):
        state = self.applied(edge)
        return state.bank, state.valid, state.version

    def update_pending(self, edge):
        return any(update.decision_edge <= edge < update.end_edge for update in self.updates)

    # -------------------------------------------------------------------------
    # Carriers, weights and pulse banks in force
    # -------------------------------------------------------------------------
    def reset_states(self):
        carriers = tuple((0, 0, 0) for _ in range(self.params.carriers))
        weights = [0] * self.params.carriers
        self.states = [PulseState(-1, "reset", 0, False, 0, carriers, weights, 0)]
        self.state_edges = [-1]
        self.state_serial += 1
        self.context_cache = None
        self.updates = []
        self.fsc_events = {ST_THR_RAISED: [], ST_SILENT: []}
        self.share_events = []
        self.pulses = {0: None}
        self.next_pulse_version = len(self.commits) + 1

    def add_state(self, state):
        self.state_serial += 1
        index = bisect.bisect_right(self.state_edges, state.edge)
        self.states.insert(index, state)
        self.state_edges.insert(index, state.edge)

    def remove_state(self, state):
        self.state_serial += 1
        index = self.states.index(state)
        del self.states[index]
        del self.state_edges[index]

    def resolve_commit(self, commit):
        """Weights and pulse of a commit from the shadow values and the weights in force."""
        for update in self.updates:
            if update.decision_edge <= commit.edge <= update.end_edge:
                update.discard_edge = commit.edge - 1
                self.remove_state(update.state)
                self.pulses.pop(update.state.version, None)
                if (update.raise_window is not None
                        and commit.edge - update.decision_edge <= RAISE_DISCARD):
                    self.fsc_events[ST_THR_RAISED].remove(update.raise_window)
                    update.raise_window = None
                    update.raise_discarded = True
        in_force = self.applied(commit.edge)
        shadow = [carrier_tuple(entry) for entry in commit.carriers]
        enabled_before = [bool(entry[1] & 1) for entry in in_force.carriers]
        weights = commit_weights(shadow, enabled_before, in_force.weights)
        taps_i, taps_q, valid = composite_pulse(shadow, weights)
        commit.weights = weights
        commit.valid = valid
        commit.bank = 1 - in_force.bank
        self.pulses[commit.version] = full_pulse(taps_i, taps_q) if valid else None
        self.add_state(PulseState(commit.apply_edge, "commit", commit.bank, valid, commit.version,
                                  commit.carriers, weights, in_force.offset, commit))

    def resolve_commits(self):
        for commit in self.commits:
            self.resolve_commit(commit)

    def update_frame(self, first):
        """First frame start at or after slot first whose CFR state is not held."""
        frame = self.frames.next_start(first)
        while self.held(frame) and frame - 1 <= self.last_edge:
            frame = self.frames.next_start(frame + 1)
        return frame

    def add_update(self, frame, next_frame, decision):
        edge = next_frame + DECIDE
        in_force = self.applied(edge)
        shadow = [carrier_tuple(entry) for entry in in_force.carriers]
        taps_i, taps_q, valid = composite_pulse(shadow, decision.weights)
        version = self.next_pulse_version
        self.next_pulse_version += 1
        self.pulses[version] = full_pulse(taps_i, taps_q) if valid else None
        frame_apply = self.update_frame(next_frame + UPDATE_APPLY)
        state = PulseState(frame_apply - 1, "update", 1 - in_force.bank, valid, version,
                           in_force.carriers, decision.weights, decision.offset)
        update = Update(frame, edge, frame_apply, decision, state)
        state.source = update
        self.updates.append(update)
        self.add_state(state)
        if decision.raised:
            update.raise_window = raise_window(edge)
            self.fsc_events[ST_THR_RAISED].append(update.raise_window)
        return update

    def note_used_frame(self, next_frame, decision):
        edge = next_frame + DECIDE
        self.share_events.append((edge, edge, decision.share))
        if decision.any_silent:
            self.fsc_events[ST_SILENT].append(status_window(edge))

    # -------------------------------------------------------------------------
    # Address decode
    # -------------------------------------------------------------------------
    def decode(self, addr):
        addr &= ADDR_MASK
        if addr in PLAIN_REGISTERS:
            return ("plain", addr)
        if addr in (ADDR_ID, ADDR_BUILD, ADDR_CFR_EFF, ADDR_STATE) or addr in ENGINE_REGISTERS:
            return ("readonly", addr)
        if addr == ADDR_CMD:
            return ("cmd", addr)
        if addr == ADDR_STATUS:
            return ("status", addr)
        if addr == ADDR_CAP_DATA:
            return ("capdata", addr)
        if ADDR_STEP_BASE <= addr < ADDR_STEP_END:
            column, offset = divmod(addr - ADDR_STEP_BASE, STEP_STRIDE)
            if column < self.params.order * self.params.memory:
                return ("step", (column, offset // 4))
        if ADDR_CNT_BASE <= addr < ADDR_CNT_BASE + 4 * len(COUNTER_NAMES):
            return ("counter", (addr - ADDR_CNT_BASE) // 4)
        if ADDR_CAR_BASE <= addr < ADDR_CAR_BASE + CAR_STRIDE * self.params.carriers:
            carrier, offset = divmod(addr - ADDR_CAR_BASE, CAR_STRIDE)
            return ("carrier", (carrier, offset))
        if ADDR_COEF_BASE <= addr < ADDR_COEF_BASE + 2 * COEF_BANK_STRIDE:
            bank, index = divmod((addr - ADDR_COEF_BASE) // 4, COEF_BANK_STRIDE // 4)
            k, lag = divmod(index, COEF_STRIDE)
            if k < self.params.order and lag < self.params.memory:
                return ("coef", (bank, k, lag))
        return ("unmapped", addr)

    # -------------------------------------------------------------------------
    # Replay
    # -------------------------------------------------------------------------
    def run(self):
        for record in self.records:
            if record.write:
                self.write(record)
            else:
                self.read(record)
        self.reset_states()
        self.resolve_commits()
        return self

    def write(self, record):
        kind, where = self.decode(record.addr)
        edge = record.edge
        expected = 0
        note = ""
        if kind in ("readonly", "capdata", "step", "unmapped"):
            expected = 1
        elif kind == "plain":
            self.write_plain(where, record)
        elif kind == "status":
            cleared = record.data & strobe_mask(record.strobe) & STATUS_MASK
            for bit in range(STATUS_MASK.bit_length()):
                if cleared >> bit & 1:
                    self.status_clears[bit].append(edge)
        elif kind == "counter":
            self.counter_clears[where].append(edge)
        elif kind == "cmd":
            expected, note = self.command(record)
        elif kind == "carrier":
            expected, note = self.write_carrier(where, record)
        elif kind == "coef":
            expected, note = self.write_coef(where, record)
        self.writes.append((record, expected, note))

    def write_plain(self, addr, record):
        _, _, stored = PLAIN_REGISTERS[addr]
        old = self.plain[addr]
        value = clamp_plain(addr, merge(old, record.data, record.strobe)) & stored
        self.plain[addr] = value
        edge = record.edge
        if addr == ADDR_CTRL:
            self.ctrl.add(edge, value)
            if (old ^ value) & CTRL_BYPASS:
                self.changes.append((edge, "bypass", bool(value & CTRL_BYPASS)))
            if (old ^ value) & CTRL_LIM_EN:
                self.changes.append((edge, "limiter", bool(value & CTRL_LIM_EN)))
            if value & ~old & CTRL_ADAPT_EN:
                self.start_adaptation(edge)
            if old & ~value & CTRL_ADAPT_EN:
                self.stop_adaptation(edge)
            if value & ~old & CTRL_BYPASS:
                self.mode_changes.append((edge, "DPD bypass entered"))
            if (old ^ value) & CTRL_CFR_EN and old & CTRL_ADAPT_EN:
                self.held_settings.append((edge, "CFR_EN"))
        elif addr == ADDR_CFR_CFG:
            self.cfr_cfg.add(edge, value)
            if old != value and self.plain[ADDR_CTRL] & CTRL_ADAPT_EN:
                self.held_settings.append((edge, "CFR_CFG"))
        elif addr == ADDR_FSC_CFG:
            self.fsc_cfg.add(edge, value)
        elif addr == ADDR_FSC_THR:
            self.fsc_thr.add(edge, value)
        elif addr == ADDR_FSC_GUARD:
            self.fsc_guard.add(edge, value)
        elif addr == ADDR_LIM_CFG and old != value:
            self.changes.append((edge, "limit", value))

    def write_carrier(self, where, record):
        carrier, offset = where
        if offset >= 0x0C:
            return 1, "read-only carrier register"
        if self.judged_pending(record):
            return 1, "shadow write while COMMIT_PEND"
        field = offset // 4
        old = self.shadow[carrier][field]
        self.shadow[carrier][field] = merge(old, record.data, record.strobe) & SHADOW_MASKS[field]
        return 0, ""

    def write_coef(self, where, record):
        bank, k, lag = where
        if self.plain[ADDR_CTRL] & CTRL_ADAPT_EN:
            return 1, "coefficient write with ADAPT_EN set"
        if self.engine_unknown or self.engine_busy_seen:
            # Engine state and bank tags are not known until STATE shows the
            # engine idle, so the response of the trace is taken.
            if not record.err:
                self.store_coef(bank, k, lag, record)
            return None, "engine state unknown"
        if bank == self.coef_bank:
            return 1, "coefficient write to the active bank"
        self.store_coef(bank, k, lag, record)
        return 0, ""

    def store_coef(self, bank, k, lag, record):
        old = int(self.coef[bank, k, lag])
        self.coef[bank, k, lag] = merge(old, record.data, record.strobe)
        self.coef_known[bank, k, lag] |= (record.strobe & 0xF) == 0xF
        self.host_loaded[bank] = True

    def command(self, record):
        bits = record.data & strobe_mask(record.strobe) & (CMD_COMMIT | CMD_SWAP)
        edge = record.edge
        refused = []
        if bits & CMD_COMMIT and self.judged_pending(record):
            refused.append("COMMIT while COMMIT_PEND")
        unsure = False
        if bits & CMD_SWAP:
            idle = 1 - self.coef_bank
            if self.plain[ADDR_CTRL] & CTRL_ADAPT_EN:
                refused.append("SWAP with ADAPT_EN set")
            elif self.engine_unknown or self.engine_busy_seen:
                unsure = True
            elif not self.host_loaded[idle]:
                refused.append("SWAP with the idle bank not host-loaded")
        if refused:
            return 1, ", ".join(refused)
        if unsure and record.err:
            return None, "SWAP while the engine state is unknown"
        if bits & CMD_COMMIT:
            self.start_commit(edge)
            if self.adapt_start is not None:
                self.mode_changes.append((edge, "carrier commit"))
        if bits & CMD_SWAP:
            self.start_swap(edge)
            self.mode_changes.append((edge, "host swap"))
        return (None, "SWAP while the engine state is unknown") if unsure else (0, "")

    def start_adaptation(self, edge):
        first_frame = self.frames.next_start(edge + 2)
        self.episode = (first_frame, self.adapt_start, self.engine_unknown, self.coef_known.copy())
        if self.adapt_start is None:
            self.adapt_start = edge
        self.engine_unknown = True
        self.engine_settling = False
        self.engine_busy_seen = False
        self.coef_known[:] = False

    def stop_adaptation(self, edge):
        first_frame, adapt_start, engine_unknown, coef_known = self.episode
        if edge < first_frame - 1:
            # Cleared before the first frame start that could begin a capture:
            # the engine never left its wait, so nothing it owns has changed.
            # STATE may still show the wait for a few cycles.
            self.adapt_start = adapt_start
            self.engine_unknown = engine_unknown
            self.coef_known = coef_known
            self.engine_settling = True
            return
        self.adapt_clear = edge
        self.mode_changes.append((edge, "ADAPT_EN cleared"))

    def resync(self, record):
        """Take the bank tags from a STATE read showing the engine idle after an ADAPT_EN clear."""
        data = record.data
        self.engine_unknown = False
        self.coef_bank = (data & STATE_COEF_ACTIVE) // STATE_COEF_ACTIVE
        self.host_loaded = [bool(data >> STATE_HOST_LOADED & 1),
                            bool(data >> (STATE_HOST_LOADED + 1) & 1)]
        self.resyncs.append(record.edge)

    def start_commit(self, edge):
        index = len(self.commits)
        candidates = []
        frame = self.frames.next_start(edge + 2)
        while True:
            held = self.held(frame)
            if not held:
                candidates.append(frame)
            if (frame - 1 >= edge + COMMIT_BOUND and not held) or frame - 1 > self.last_edge:
                break
            frame = self.frames.next_start(frame + 1)
        if not candidates:
            candidates.append(frame)
        choice = self.decisions[index] if index < len(self.decisions) else 0
        self.commits.append(Commit(edge, candidates, choice, index + 1,
                                   tuple(tuple(entry) for entry in self.shadow)))

    def start_swap(self, edge):
        bank = 1 - self.coef_bank
        version = self.add_set(bank, "host set swapped in at edge %d" % edge)
        self.coef_bank = bank
        self.swaps.append((edge, bank, version))
        if version is not None:
            self.changes.append((edge, "bank", version))
        if self.engine_unknown:
            # Which bank was idle is not known here, so the other bank is a
            # candidate as well.
            self.add_set(1 - bank, "bank %d as the host left it at edge %d" % (1 - bank, edge))

    def add_set(self, bank, label):
        if not self.coef_known[bank].all():
            return None
        words = self.coef[bank]
        coef_i = np.array([[to_signed16(int(w)) for w in row] for row in words], dtype=np.int64)
        coef_q = np.array([[to_signed16(int(w) >> 16) for w in row] for row in words], dtype=np.int64)
        version = self.next_version
        self.next_version += 1
        self.coef_sets[version] = (coef_i, coef_q)
        self.set_labels[version] = label
        return version

    # -------------------------------------------------------------------------
    # Reads: static part now, time-dependent part in expect_read
    # -------------------------------------------------------------------------
    def read(self, record):
        kind, where = self.decode(record.addr)
        expected_err = 0
        if kind == "unmapped":
            self.reads.append((record, 1, None))
            return
        if kind == "plain":
            payload = ("value", self.plain[where])
        elif kind == "readonly":
            if where == ADDR_ID:
                payload = ("value", ID_VALUE)
            elif where == ADDR_BUILD:
                payload = ("value", self.params.build_word())
            elif where == ADDR_CFR_EFF:
                payload = ("cfr_eff", None)
            elif where == ADDR_STATE:
                payload = self.read_state(record)
            elif where in ENGINE_REGISTERS and self.adapt_start is not None:
                payload = self.not_checked("engine register reads")
            else:
                payload = ("value", 0)
        elif kind == "cmd":
            payload = ("value", 0)
        elif kind == "status":
            payload = ("status", None)
        elif kind == "counter":
            if where >= CNT_FIRST_ENGINE and self.adapt_start is not None:
                payload = self.not_checked("engine counter reads")
            else:
                payload = ("counter", where)
        elif kind == "carrier":
            carrier, offset = where
            if offset < 0x0C:
                payload = ("value", self.shadow[carrier][offset // 4])
            elif offset == 0x1C:
                payload = ("share", carrier)
            else:
                payload = ("active", where)
        elif kind == "coef":
            bank, k, lag = where
            if self.coef_known[bank, k, lag]:
                payload = ("value", int(self.coef[bank, k, lag]))
            elif self.engine_unknown or self.plain[ADDR_CTRL] & CTRL_ADAPT_EN:
                payload = self.not_checked("coefficient reads after engine writes")
            else:
                # The engine stays idle until ADAPT_EN is set again, so the value
                # read now must also be read later.
                self.coef[bank, k, lag] = record.data
                self.coef_known[bank, k, lag] = True
                payload = self.not_checked("coefficient reads after engine writes")
        elif kind == "step":
            expected_err = None if self.engine_unknown else 0
            payload = self.not_checked("step window reads")
        else:
            expected_err = None if self.engine_unknown else 0
            index = self.plain[ADDR_CAP_ADDR]
            if (record.err if expected_err is None else expected_err) == 0:
                self.plain[ADDR_CAP_ADDR] = (index & ~0xFFFF) | ((index + 1) & 0xFFFF)
            payload = ("capdata", (index >> 16, index & 0xFFFF))
            self.unchecked["capture window read values"] += 1
        self.reads.append((record, expected_err, payload))

    def not_checked(self, reason):
        self.unchecked[reason] += 1
        return None

    def read_state(self, record):
        edge = record.edge
        ready = (self.engine_unknown and not self.plain[ADDR_CTRL] & CTRL_ADAPT_EN
                 and self.adapt_clear is not None and edge >= self.adapt_clear + RESYNC_DELAY
                 and not (record.data >> STATE_ENGINE_SHIFT) & STATE_ENGINE_MASK)
        if ready:
            self.resync(record)
        waiting = 0
        if self.engine_settling:
            waiting = STATE_ENGINE_BITS
            self.engine_busy_seen = bool(record.data & STATE_ENGINE_BITS)
            self.engine_settling = self.engine_busy_seen
        static = (self.coef_bank * (STATE_COEF_ACTIVE | STATE_COEF_COMMIT)
                  | self.host_loaded[0] << STATE_HOST_LOADED
                  | self.host_loaded[1] << (STATE_HOST_LOADED + 1))
        settling = STATE_BANK_BITS | STATE_ENGINE_BITS if self.engine_unknown else 0
        return ("state", (static, settling | waiting))

    # -------------------------------------------------------------------------
    # Frame contexts
    # -------------------------------------------------------------------------
    def frame_contexts_at(self, frame):
        """Context loaded at one frame start, from a table kept until the states change."""
        cache = self.context_cache
        if cache is None or cache[0] != self.state_serial or cache[1] <= frame:
            length = max(frame + 1, self.last_edge + 2)
            table = self.frame_contexts(length)
            self.context_cache = (self.state_serial, length, table, [entry[0] for entry in table])
        _, _, table, starts = self.context_cache
        return table[bisect.bisect_right(starts, frame) - 1]

    def frame_contexts(self, slots):
        """List of (first slot, active, threshold in force, window, version, bank, valid,
        enabled, THRESH)."""
        reset_cfg = PLAIN_REGISTERS[ADDR_CFR_CFG][1]
        table = [(0, False, reset_cfg & 0xFFFF, (reset_cfg >> 16) & 0xF, 0, 0, False, False,
                  reset_cfg & 0xFFFF)]
        for frame in self.frames.starts(1, slots - 1):
            if self.held(frame):
                table.append((frame,) + table[-1][1:])
                continue
            cfg = self.cfr_cfg.at(frame - 2)
            enabled = bool(self.ctrl.at(frame - 2) & CTRL_CFR_EN)
            state = self.applied(frame - 1)
            thresh = cfg & 0xFFFF
            table.append((frame, enabled and state.valid, threshold_in_force(thresh, state.offset),
                          (cfg >> 16) & 0xF, state.version, state.bank, state.valid, enabled,
                          thresh))
        return table

    # -------------------------------------------------------------------------
    # Expected read data
    # -------------------------------------------------------------------------
    def expect_read(self, record, payload, events, contexts):
        kind, data = payload
        edge = record.edge
        samples = [edge - back for back in READ_SAMPLE]
        if kind == "value":
            return Expect([data])
        if kind == "counter":
            return self.expect_counter(data, edge, events)
        if kind == "status":
            return self.expect_status(edge, events)
        if kind == "state":
            static, settling = data
            values = []
            busy = 0
            for sample in samples:
                bank, valid, _ = self.pulse_state(sample)
                pend = self.pending(sample)
                update = self.update_pending(sample)
                busy |= STATE_SYNTH_BUSY if pend or update else 0
                values.append(static | pend * STATE_COMMIT_PEND | update * STATE_UPDATE_PEND
                              | bank * STATE_PULSE_BANK | valid * STATE_PULSE_VALID)
            return Expect(values, busy | settling)
        if kind == "cfr_eff":
            starts = [entry[0] for entry in contexts]
            values = []
            for slot in range(edge - 4, edge + 1):
                entry = contexts[max(0, bisect.bisect_right(starts, slot) - 1)]
                _, active, level, window, _, bank, valid, _, _ = entry
                values.append(level | window << 16 | active * CFR_EFF_ACTIVE
                              | bank * CFR_EFF_BANK | valid * CFR_EFF_VALID)
            return Expect(values)
        if kind == "active":
            carrier, offset = data
            values = []
            for sample in samples:
                state = self.applied(sample)
                if offset == 0x18:
                    values.append(state.weights[carrier])
                else:
                    values.append(state.carriers[carrier][(offset - 0x0C) // 4])
            return Expect(values)
        if kind == "capdata":
            return self.expect_capture(*data)
        if kind == "share":
            return self.expect_share(data, samples)
        return None

    def expect_share(self, carrier, samples):
        choices = set()
        for sample in samples:
            current = None
            for first, last, shares in self.share_events:
                if last <= sample:
                    current = shares[carrier]
                elif first <= sample:
                    choices.add(shares[carrier])
            choices.add(current)
        return ShareExpect(sorted(choices, key=lambda choice: (choice is not None, choice)))

    def expect_capture(self, memory, index):
        sizes = {0: self.params.capture + CAPTURE_HISTORY,
                 1: self.params.capture + CAPTURE_RAW_EXTRA,
                 2: self.params.capture + CAPTURE_RAW_EXTRA}
        if memory in sizes and index >= sizes[memory]:
            return Expect([0])
        if memory == 1:
            return SignExtended()
        return Expect([0], 0xFFFFFFFF)

    def expect_counter(self, index, edge, events):
        times, latency = events.get(index, (None, None))
        clears = self.counter_clears[index]
        sample = edge - COUNTER_SAMPLE
        position = bisect.bisect_right(clears, sample)
        cleared = clears[position - 1] if position else None
        if times is None:
            return Expect([0])
        values = []
        for shift in range(latency[0], latency[1] + 1):
            top = np.searchsorted(times, sample - shift, side="right")
            bottom = 0 if cleared is None else np.searchsorted(times, cleared - shift, side="left")
            count = int(top - bottom)
            values.append(min(count, COUNT_MAX) | (COUNT_OVERFLOW if count > COUNT_MAX else 0))
        return Expect(values)

    def status_sources(self, events):
        sources = {bit: [] for bit in range(STATUS_MASK.bit_length())}
        for index, bit in ((CNT_UNDERFLOW, ST_UNDERFLOW), (CNT_UNSERVED1, ST_UNSERVED),
                           (CNT_UNSERVED2, ST_UNSERVED), (CNT_LIM_CLIP, ST_LIM_CLIP)):
            if index in events:
                sources[bit].append(events[index])
        applied = np.array([commit.apply_edge for commit in self.commits
                            if commit.apply_edge <= self.last_edge], dtype=np.int64)
        sources[ST_COMMIT_DONE].append((applied, LATENCY_COMMIT))
        swapped = np.array([swap[0] - 1 for swap in self.swaps], dtype=np.int64)
        sources[ST_SWAP_DONE].append((swapped, LATENCY_SWAP))
        for bit, windows in self.fsc_events.items():
            sources[bit].extend(("window", first, last) for first, last in windows)
        return sources

    def expect_status(self, edge, events):
        sample = edge - COUNTER_SAMPLE
        fixed = 0
        either = 0
        for bit, feeds in self.status_sources(events).items():
            clears = self.status_clears[bit]
            position = bisect.bisect_right(clears, sample)
            cleared = clears[position - 1] if position else None
            surely = False
            maybe = False
            for feed in feeds:
                if isinstance(feed[0], str):
                    outcomes = window_outcomes(feed[1], feed[2], sample, cleared)
                    surely |= outcomes == {True}
                    maybe |= True in outcomes
                    continue
                times, latency = feed
                outcomes = set()
                for shift in range(latency[0], latency[1] + 1):
                    top = np.searchsorted(times, sample - shift, side="right")
                    bottom = 0 if cleared is None else np.searchsorted(times, cleared - shift)
                    outcomes.add(bool(top > bottom))
                surely |= outcomes == {True}
                maybe |= True in outcomes
            if surely:
                fixed |= 1 << bit
            elif maybe:
                either |= 1 << bit
        if self.adapt_start is not None and sample >= self.adapt_start:
            either |= STATUS_ENGINE
            fixed &= ~STATUS_ENGINE
        return Expect([fixed], either)
