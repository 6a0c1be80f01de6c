# =============================================================================
# chain.py : full-rate chain of one reset segment against its trace
# =============================================================================

import numpy as np

from actuator import Actuator
from adaptation import (
    ScheduledActuator, collect_sets, explained, schedule, setting_pieces, short_runs,
)
from cfr import Contexts, run_pass
from fairshare import DECIDE, WINDOW_LOG2, decide, measure_frame
from registers import (
    CNT_LIM_CLIP, CNT_UNDERFLOW, CNT_UNSERVED1, CNT_UNSERVED2, CTRL_ENABLE, FSC_EN, LATENCY_CLIP,
    LATENCY_UNDERFLOW, LATENCY_UNSERVED, SWITCH_EARLY, ControlModel, carrier_tuple,
)
from readback import Readback
from switching import apply_fixed, resolve

# -----------------------------------------------------------------------------
# Latencies in edges
# -----------------------------------------------------------------------------
DAC_DELAY = 482
PASS1_DECISION = 57
PASS2_DECISION = 257
OUTPUT_STAGE = 481
UNDERFLOW_STAGE = 1
# Context changes reach back this far through both passes (two pulse halves
# plus two search windows), with room to spare.
RESTART_MARGIN = 600


class Adaptation:
    """Coefficient sets found in use from the start of adaptation to the segment end."""

    def __init__(self, edge, lo, known, runs, stopped, short, unexplained):
        self.edge = edge
        self.lo = lo
        self.known = known
        self.runs = runs
        self.stopped = stopped
        self.short = short
        self.unexplained = unexplained


class PassPair:
    def __init__(self, contexts, pulses, pass1, pass2):
        self.contexts = contexts
        self.pulses = pulses
        self.pass1 = pass1
        self.pass2 = pass2


class Mismatch:
    def __init__(self, edge, kind, text):
        self.edge = edge
        self.kind = kind
        self.text = text


def expand_contexts(table, slots):
    starts = np.array([entry[0] for entry in table] + [slots], dtype=np.int64)
    lengths = np.diff(starts)
    columns = list(zip(*table))
    return Contexts(
        np.repeat(np.array(columns[1], dtype=bool), lengths),
        np.repeat(np.array(columns[2], dtype=np.int64), lengths),
        np.repeat(np.array(columns[3], dtype=np.int64), lengths),
        np.repeat(np.array(columns[4], dtype=np.int64), lengths),
    )


def same_pulse(first, second):
    if first is None or second is None:
        return first is second
    return all(np.array_equal(a, b) for a, b in zip(first, second))


def first_change(contexts, pulses, base):
    if base is None:
        return 0
    start = contexts.first_difference(base.contexts)
    changed = [version for version, taps in pulses.items()
               if not same_pulse(taps, base.pulses.get(version))]
    if changed:
        touched = np.isin(contexts.version, changed) & contexts.active
        touched |= np.isin(base.contexts.version, changed) & base.contexts.active
        hits = np.flatnonzero(touched)
        if hits.size:
            start = min(start, int(hits[0]))
    return start


class Evaluation:
    def __init__(self, segment, params, decisions=(), base=None, offset=None):
        self.segment = segment
        self.offset = offset
        self.params = params
        self.decisions = list(decisions)
        self.mismatches = []
        self.faults = []
        self.uncovered = []

        control = ControlModel(params, segment.apb, segment.last_edge, decisions,
                               segment.holds).run()
        self.control = control
        self.run_controller(base)
        slots = segment.slots
        self.table = control.frame_contexts(slots)
        self.contexts = expand_contexts(self.table, slots)
        self.pulses = control.pulses

        self.adaptation = None
        self.run_datapath(base)
        self.uncovered.extend((0, text) for text in self.resolution.uncovered)
        if not control.hold_known and control.adapt_start is not None:
            late = [update for update in control.updates
                    if update.apply_edge >= control.adapt_start and update.discard_edge is None]
            self.uncovered.extend((update.decision_edge, "weight update from frame %d while "
                                   "adaptation runs, and the trace does not record the CFR hold"
                                   % update.frame) for update in late[:1])
        if not control.hold_known:
            self.uncovered.extend((edge, "%s written while adaptation runs, and the trace does "
                                   "not record the CFR hold" % name)
                                  for edge, name in control.held_settings)
        self.collect_events()
        self.compare_dac()
        self.compare_ready()
        self.compare_apb()
        self.faults.extend((item.edge, item.kind) for item in self.mismatches if item.kind == "apb")
        self.compare_runs()
        self.mismatches.sort(key=lambda item: item.edge)
        self.faults.sort()

    # -------------------------------------------------------------------------
    # Datapath
    # -------------------------------------------------------------------------
    def run_passes(self, previous):
        """Both passes under the current contexts, reusing previous from its first change."""
        slots = self.segment.slots
        segment = self.segment
        table = self.control.frame_contexts(slots)
        contexts = expand_contexts(table, slots)
        pulses = dict(self.control.pulses)
        start = first_change(contexts, pulses, previous)
        if previous is not None and start >= slots:
            return PassPair(contexts, pulses, previous.pass1, previous.pass2)
        restart = max(0, start - RESTART_MARGIN) if previous is not None else 0
        pass1 = run_pass(segment.in_i, segment.in_q, segment.valid, contexts, pulses, restart,
                         previous.pass1 if previous else None)
        pass2 = run_pass(pass1.out_i, pass1.out_q, segment.valid, contexts, pulses, restart,
                         previous.pass2 if previous else None)
        return PassPair(contexts, pulses, pass1, pass2)

    # -------------------------------------------------------------------------
    # Fair-share controller
    # -------------------------------------------------------------------------
    def run_controller(self, base):
        """Replay commits and weight updates in time order, rerunning the passes as needed."""
        control = self.control
        segment = self.segment
        slots = segment.slots
        control.reset_states()
        waiting = list(control.commits)
        current = base
        fresh = False
        self.used_frames = []
        self.window = [[(0, 0)] * self.params.carriers for _ in range((1 << WINDOW_LOG2) - 1)]

        starts = [0] + control.frames.starts(1, slots)
        for frame, next_frame in zip(starts, starts[1:]):
            decision_edge = next_frame + DECIDE
            while waiting and waiting[0].edge <= decision_edge:
                control.resolve_commit(waiting.pop(0))
                fresh = False
            if next_frame > slots or decision_edge > segment.last_edge:
                break
            if not self.frame_usable(frame, next_frame, decision_edge):
                continue
            if not fresh:
                current = self.run_passes(current)
                fresh = True
            decision = self.judge(frame, next_frame, current)
            self.used_frames.append((frame, decision))
            control.note_used_frame(next_frame, decision)
            if decision.update:
                pushed = [decision.sums[carrier] if decision.live[carrier] else (0, 0)
                          for carrier in range(self.params.carriers)]
                self.window = [pushed] + self.window[:-1]
                control.add_update(frame, next_frame, decision)
                fresh = False
        while waiting:
            control.resolve_commit(waiting.pop(0))
            fresh = False
        if not fresh:
            current = self.run_passes(current)
        self.pass1 = current.pass1
        self.pass2 = current.pass2

    def frame_usable(self, frame, next_frame, decision_edge):
        control = self.control
        here = control.frame_contexts_at(frame)
        there = control.frame_contexts_at(next_frame)
        if not here[1]:
            return False
        if (here[2], here[3], here[7]) != (there[2], there[3], there[7]):
            return False
        if not self.fsc_settings(next_frame)[0] & FSC_EN:
            return False
        # A commit or update occupies the edges from its request or decision
        # up to the edge before it applies, so the frame that starts at the
        # apply edge is measured entirely under it.
        for commit in control.commits:
            if commit.edge - 1 <= decision_edge and commit.apply_edge - 1 >= frame - 1:
                return False
        for update in control.updates:
            if update.decision_edge <= decision_edge and update.end_edge - 1 >= frame - 1:
                return False
        return True

    def judge(self, frame, next_frame, current):
        control = self.control
        state = control.applied(frame - 1 if frame else 0)
        carriers = [carrier_tuple(entry) for entry in state.carriers]
        x_i = self.segment.in_i[frame:next_frame]
        x_q = self.segment.in_q[frame:next_frame]
        removed_i = x_i - current.pass2.out_i[frame:next_frame]
        removed_q = x_q - current.pass2.out_q[frame:next_frame]
        sums = measure_frame(x_i, x_q, removed_i, removed_q, carriers)
        fsc_cfg, fsc_thr, fsc_guard = self.fsc_settings(next_frame)
        context = control.frame_contexts_at(next_frame)
        settings = {
            "floor": fsc_cfg >> 16,
            "weight_step": fsc_cfg & 0xFF,
            "thr_step": fsc_thr & 0xFFFF,
            "thr_max": fsc_thr >> 16,
            "raise": fsc_guard & 0xFFFF,
            "lower": fsc_guard >> 16,
            "log2": control.frames.timeline.at(frame - 2),
            "thresh": context[8],
            "offset": state.offset,
            "history": [tuple(sum(frame_sums[carrier][part] for frame_sums in self.window)
                              for part in range(2))
                        for carrier in range(self.params.carriers)],
        }
        decision = decide(carriers, state.weights, sums, settings)
        decision.sums = sums
        return decision

    def fsc_settings(self, next_frame):
        """FSC_CFG, FSC_THR and FSC_GUARD as held in the cycle that ends with edge F'."""
        control = self.control
        return tuple(timeline.at(next_frame - 1)
                     for timeline in (control.fsc_cfg, control.fsc_thr, control.fsc_guard))

    # -------------------------------------------------------------------------
    # Actuator and sample-boundary settings
    # -------------------------------------------------------------------------
    def run_datapath(self, base):
        segment = self.segment
        slots = segment.slots
        observed = np.zeros(slots, dtype=bool)
        seen_i = np.zeros(slots, dtype=np.int64)
        seen_q = np.zeros(slots, dtype=np.int64)
        dac_slots = np.arange(len(segment.dac_valid)) - DAC_DELAY
        keep = (dac_slots >= 0) & (dac_slots < slots)
        observed[dac_slots[keep]] = True
        seen_i[dac_slots[keep]] = segment.dac_i[keep]
        seen_q[dac_slots[keep]] = segment.dac_q[keep]

        reuse = (base is not None and self.pass2 is base.pass2
                 and self.control.changes == base.control.changes
                 and all(np.array_equal(a, b) for key in self.control.coef_sets
                         for a, b in zip(self.control.coef_sets[key],
                                         base.control.coef_sets.get(key, (None, None)))))
        if reuse:
            self.actuator = base.actuator
            self.resolution = base.resolution
            self.adaptation = base.adaptation
            return
        self.actuator = Actuator(self.pass2.out_i, self.pass2.out_q, segment.valid,
                                 self.params.order, self.control.coef_sets,
                                 base.actuator if base is not None else None)
        seen = (observed, seen_i, seen_q)
        changes = self.control.changes
        actuator = self.actuator
        if self.control.adapt_start is not None:
            actuator = self.follow_sets(seen)
            changes = [change for change in changes
                       if change[1] != "bank" or change[0] < self.control.adapt_start]
        if self.offset is not None:
            self.resolution = apply_fixed(changes, actuator, slots, self.offset)
        else:
            self.resolution = resolve(changes, actuator, seen, slots)
        self.actuator.release()

    def follow_sets(self, seen):
        control = self.control
        slots = self.segment.slots
        edge = control.adapt_start
        lo = min(slots, max(0, edge - SWITCH_EARLY))
        readback = Readback(self.segment.apb, self.params)
        known = collect_sets(control, readback.snapshots, edge)
        pieces = setting_pieces(control.changes, lo, slots, slots)
        table = explained(self.actuator, known, pieces, seen, lo, slots)
        runs, stopped = schedule(table, lo, 0)
        unexplained = int((~table.any(axis=0)).sum()) if table.size else 0
        short = short_runs(runs, self.params.capture, control.mode_changes, lo, slots)
        self.adaptation = Adaptation(edge, lo, known, runs, stopped, short, unexplained)
        return ScheduledActuator(self.actuator, known, runs, lo, slots)

    def collect_events(self):
        segment = self.segment
        underflow = np.flatnonzero(segment.ready & ~segment.tvalid) + UNDERFLOW_STAGE
        missed1 = self.pass1.peaks["slot"][~self.pass1.peaks["served"]] + PASS1_DECISION
        missed2 = self.pass2.peaks["slot"][~self.pass2.peaks["served"]] + PASS2_DECISION
        clipped = np.flatnonzero(self.resolution.clip) + OUTPUT_STAGE
        self.events = {
            CNT_UNDERFLOW: (underflow, LATENCY_UNDERFLOW),
            CNT_UNSERVED1: (missed1, LATENCY_UNSERVED),
            CNT_UNSERVED2: (missed2, LATENCY_UNSERVED),
            CNT_LIM_CLIP: (clipped, LATENCY_CLIP),
        }

    # -------------------------------------------------------------------------
    # Comparisons
    # -------------------------------------------------------------------------
    def compare_dac(self):
        segment = self.segment
        slots = segment.slots
        edges = np.arange(len(segment.dac_valid))
        slot = edges - DAC_DELAY
        known = slot < slots
        if not known.all():
            self.uncovered.append((int(edges[~known][0]),
                                   "D record for a slot with no I record"))
        inside = (slot >= 0) & known
        index = np.where(inside, slot, 0)
        expect_v = inside & segment.valid[index]
        expect_i = np.where(expect_v, self.resolution.out_i[index], 0)
        expect_q = np.where(expect_v, self.resolution.out_q[index], 0)
        wrong = known & ((expect_v != segment.dac_valid) | (expect_i != segment.dac_i)
                         | (expect_q != segment.dac_q))
        self.dac_wrong = int(wrong.sum())
        self.faults.extend((edge, "dac") for edge in np.flatnonzero(wrong).tolist())
        for edge in np.flatnonzero(wrong)[:20].tolist():
            text = "DAC expected (%d, %d, %d) seen (%d, %d, %d); %s" % (
                expect_v[edge], expect_i[edge], expect_q[edge], segment.dac_valid[edge],
                segment.dac_i[edge], segment.dac_q[edge], self.describe(edge - DAC_DELAY))
            self.mismatches.append(Mismatch(edge, "dac", text))
        if self.dac_wrong > 20:
            first_hidden = int(np.flatnonzero(wrong)[20])
            self.mismatches.append(Mismatch(first_hidden, "dac", "%d more DAC mismatches"
                                            % (self.dac_wrong - 20)))

    def compare_runs(self):
        adaptation = self.adaptation
        if adaptation is None:
            return
        for run in adaptation.short:
            edge = run.lo + DAC_DELAY
            text = ("coefficient set %d in use for only %d slots (%d..%d) with no mode change "
                    "near, a switch and a switch back" % (run.known, run.hi - run.lo, run.lo,
                                                           run.hi - 1))
            self.mismatches.append(Mismatch(edge, "set", text))
            self.faults.append((edge, "set"))
        if adaptation.stopped:
            self.uncovered.append((adaptation.runs[-1].lo + DAC_DELAY,
                                   "coefficient set search stopped after %d runs"
                                   % len(adaptation.runs)))

    def compare_ready(self):
        segment = self.segment
        ctrl = self.control.ctrl
        expect = np.full(segment.slots, bool(ctrl.reset & CTRL_ENABLE))
        for edge, value in zip(ctrl.edges, ctrl.values):
            expect[edge + 2:] = bool(value & CTRL_ENABLE)
        wrong = np.flatnonzero(expect != segment.ready)
        self.ready_wrong = len(wrong)
        self.faults.extend((edge, "ready") for edge in wrong.tolist())
        for edge in wrong[:5].tolist():
            self.mismatches.append(Mismatch(edge, "ready", "s_axis_tready expected %d seen %d"
                                            % (expect[edge], segment.ready[edge])))

    def compare_apb(self):
        control = self.control
        for record, expected, note in control.writes:
            if expected is not None and expected != record.err:
                why = " (%s)" % note if note else ""
                self.apb_mismatch(record, "write %03x pslverr expected %d seen %d%s"
                                  % (record.addr, expected, record.err, why))
        for record, expected_err, payload in control.reads:
            if expected_err is not None and expected_err != record.err:
                self.apb_mismatch(record, "read %03x pslverr expected %d seen %d"
                                  % (record.addr, expected_err, record.err))
                continue
            if payload is None or record.err:
                continue
            expect = control.expect_read(record, payload, self.events, self.table)
            if expect is None:
                self.uncovered.append((record.edge, "read of %03x (%s) has no modelled value"
                                       % (record.addr, payload[0])))
            elif not expect.accepts(record.data):
                self.apb_mismatch(record, "read %03x expected %s seen %08x"
                                  % (record.addr, expect.show(), record.data))

    def apb_mismatch(self, record, text):
        self.mismatches.append(Mismatch(record.edge, "apb", "%s, trace line %d" % (text, record.line)))

    # -------------------------------------------------------------------------
    # Reporting
    # -------------------------------------------------------------------------
    @property
    def mismatch_count(self):
        return len(self.faults)

    def describe_set(self, slot):
        for run in self.adaptation.runs:
            if run.lo <= slot < run.hi:
                label = self.adaptation.known[run.known].label
                return "coefficient set %d (%s)" % (run.known, label)
        return "no coefficient set"

    def describe(self, slot):
        if slot < 0:
            return "before the first slot"
        parts = []
        for number, result in ((2, self.pass2), (1, self.pass1)):
            near = result.peaks_near(slot)
            if len(near["slot"]):
                nearest = int(np.argmin(np.abs(near["slot"] - slot)))
                peak = int(near["slot"][nearest])
                if near["served"][nearest]:
                    parts.append("pass %d peak at slot %d served by generator %d"
                                 % (number, peak, near["generator"][nearest]))
                else:
                    parts.append("pass %d peak at slot %d unserved" % (number, peak))
        setting = self.resolution.setting_at(slot)
        if setting is not None:
            if setting["bypass"]:
                parts.append("DPD bypass")
            elif self.adaptation is not None and slot >= self.adaptation.lo:
                parts.append("adaptation, %s" % self.describe_set(slot))
            else:
                parts.append("coefficient set %d" % setting["bank"])
                if setting["limiter"]:
                    clipped = "clipped" if self.resolution.clip[slot] else "not clipped"
                    parts.append("limiter at %04x %s" % (setting["limit"], clipped))
        if not self.segment.valid[slot]:
            parts.append("invalid slot")
        parts.append(self.describe_context(slot))
        return "slot %d, %s" % (slot, ", ".join(parts))

    def describe_context(self, slot):
        starts = [entry[0] for entry in self.table]
        entry = self.table[max(0, int(np.searchsorted(starts, slot, side="right")) - 1)]
        frame, active, level, window, version, bank, _, _, _ = entry
        if not active:
            return "CFR inactive since frame start %d" % frame
        source = "reset"
        for state in self.control.states:
            if state.version == version:
                if state.kind == "commit":
                    source = "the commit at edge %d" % state.source.edge
                else:
                    source = "the update from frame %d" % state.source.frame
        return ("context of frame start %d: threshold %04x, window %d, pulse bank %d from %s"
                % (frame, level, window, bank, source))
