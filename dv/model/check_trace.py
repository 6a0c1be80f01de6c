#!/usr/bin/env python3
# =============================================================================
# check_trace.py : replay a top-level trace through the model
# =============================================================================

import argparse
import collections
import sys

from chain import Evaluation
from newton_trace import check_segment
from registers import Params
from targets import check_windows
from tracefile import TraceError, read_trace

# -----------------------------------------------------------------------------
# Limits
# -----------------------------------------------------------------------------
EXIT_MATCH = 0
EXIT_MISMATCH = 1
EXIT_UNUSABLE = 2
SHOWN_MISMATCHES = 8
SHOWN_SWITCHES = 12
SHOWN_RUNS = 24
EVALUATION_BUDGET = 200
# A commit decision can first show at a read sampled three edges before
# completion of the earliest candidate apply edge.
INFLUENCE_MARGIN = 4

PARAM_RANGES = {
    "NUM_CARRIERS": (8, range(1, 9)),
    "DPD_ORDER": (7, range(3, 10)),
    "DPD_MEMORY": (4, range(1, 7)),
    "CAP_DEPTH": (4096, (1024, 2048, 4096, 8192)),
}


class Unusable(Exception):
    pass


def build_params(raw):
    values = {}
    for key, (default, allowed) in PARAM_RANGES.items():
        text = raw.get(key)
        if text is None:
            values[key] = default
            continue
        try:
            value = int(text)
        except ValueError:
            raise Unusable("parameter %s=%s is not a number" % (key, text)) from None
        if value not in allowed:
            raise Unusable("parameter %s=%d is outside the build range" % (key, value))
        values[key] = value
    return Params(values["NUM_CARRIERS"], values["DPD_ORDER"], values["DPD_MEMORY"],
                  values["CAP_DEPTH"])


# -----------------------------------------------------------------------------
# Commit frame search
# -----------------------------------------------------------------------------
class Search:
    """Tries the permitted apply frame of each commit in order, depth first.

    A mismatch before the earliest edge that a decision can influence must be
    cleared by the decisions before it. When no choice clears it, it is taken
    as a real fault and the search is repeated with it set aside, so that later
    commits are still resolved and the report shows only genuine mismatches.
    """

    ROUNDS = 6
    KEPT = 2

    def __init__(self, segment, params):
        self.segment = segment
        self.params = params
        self.known = collections.OrderedDict()
        self.evaluations = 0

    def evaluate(self, decisions, base=None):
        key = tuple(decisions)
        if key in self.known:
            self.known.move_to_end(key)
            return self.known[key]
        self.evaluations += 1
        result = Evaluation(self.segment, self.params, decisions, base)
        self.known[key] = result
        if len(self.known) > self.KEPT:
            self.known.popitem(last=False)
        return result

    def run(self):
        root = self.evaluate([])
        real = set()
        outcome = root
        for _ in range(self.ROUNDS):
            outcome, failed = self.explore([], root, -1, real)
            open_faults = [fault for fault in outcome.faults if fault not in real]
            if not failed or not open_faults or self.evaluations >= EVALUATION_BUDGET:
                break
            real.add(open_faults[0])
        return outcome

    def explore(self, decisions, result, floor, real):
        level = len(decisions)
        commits = result.control.commits
        limit = commits[level].candidates[0] - INFLUENCE_MARGIN if level < len(commits) else None
        if any(fault not in real and fault[0] >= floor and (limit is None or fault[0] < limit)
               for fault in result.faults):
            return result, True
        if limit is None:
            return result, False
        best = None
        for choice in range(len(commits[level].candidates)):
            if choice and self.evaluations >= EVALUATION_BUDGET:
                break
            trial = self.evaluate(decisions + [choice], result)
            outcome, failed = self.explore(decisions + [choice], trial, limit, real)
            if not failed:
                return outcome, False
            best = outcome if best is None else self.better(best, outcome, real)
        return best, True

    @staticmethod
    def better(first, second, real):
        def score(result):
            open_faults = [fault[0] for fault in result.faults if fault not in real]
            return (open_faults[0] if open_faults else float("inf"), -len(open_faults))
        return second if score(second) > score(first) else first


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def report_segment(index, result, shown):
    lines = []
    for commit in result.control.commits:
        if commit.apply_edge > result.segment.last_edge:
            lines.append("  segment %d: commit at edge %d not applied before the trace ends"
                         % (index, commit.edge))
        else:
            lines.append("  segment %d: commit at edge %d applied at frame start %d "
                         "(candidate %d of %d)" % (index, commit.edge, commit.frame,
                                                    commit.choice + 1, len(commit.candidates)))
    lines.extend(report_fairshare(index, result))
    changes = result.resolution.changes
    for change in changes[:SHOWN_SWITCHES]:
        lines.append("  segment %d: %s" % (index, change.describe()))
    if len(changes) > SHOWN_SWITCHES:
        lines.append("  segment %d: %d more setting changes" % (index, len(changes) - SHOWN_SWITCHES))
    lines.extend(report_adaptation(index, result))
    lines.extend(report_scope(index, result))
    for mismatch in result.mismatches[: max(0, SHOWN_MISMATCHES - shown)]:
        lines.append("MISMATCH segment %d edge %d: %s" % (index, mismatch.edge, mismatch.text))
    return lines


def report_fairshare(index, result):
    control = result.control
    used = result.used_frames
    if not used:
        return ["  segment %d: fair share: no frame used" % index]
    lines = ["  segment %d: fair share: %d frames used, %d updates decided"
             % (index, len(used), len(control.updates))]
    for update in control.updates[:SHOWN_SWITCHES]:
        decision = update.decision
        if update.discard_edge is not None:
            fate = "discarded by the commit at edge %d" % update.discard_edge
            if update.raise_discarded:
                fate += " before THR_RAISED"
        else:
            fate = "applied at frame start %d" % update.frame_apply
        step = "threshold raised" if decision.raised else "weights stepped"
        if decision.lowered:
            step += ", threshold lowered"
        lines.append("  segment %d: update from frame %d decided at edge %d, %s, %s, offset %d, "
                     "weights %s" % (index, update.frame, update.decision_edge, fate, step,
                                     decision.offset, " ".join(str(w) for w in decision.weights)))
    if len(control.updates) > SHOWN_SWITCHES:
        lines.append("  segment %d: %d more updates" % (index, len(control.updates) - SHOWN_SWITCHES))
    return lines


def report_adaptation(index, result):
    adaptation = result.adaptation
    if adaptation is None:
        return []
    lines = ["  segment %d: ADAPT_EN set at edge %d, so from slot %d on every DAC sample is "
             "checked against the actuator with one of %d known coefficient sets"
             % (index, adaptation.edge, adaptation.lo, len(adaptation.known))]
    for entry in adaptation.known:
        lines.append("  segment %d: coefficient set %d: %s" % (index, entry.index, entry.label))
    for run in adaptation.runs[:SHOWN_RUNS]:
        switch = ""
        if run.lo > adaptation.lo:
            switch = (", switched at slot %d" % run.lo if run.earliest == run.lo
                      else ", switched at a slot in %d..%d" % (run.earliest, run.lo))
        lines.append("  segment %d: slots %d..%d use coefficient set %d%s"
                     % (index, run.lo, run.hi - 1, run.known, switch))
    if len(adaptation.runs) > SHOWN_RUNS:
        lines.append("  segment %d: %d more runs" % (index, len(adaptation.runs) - SHOWN_RUNS))
    if adaptation.unexplained:
        lines.append("  segment %d: %d observed slots are explained by no known set"
                     % (index, adaptation.unexplained))
    return lines


def report_scope(index, result):
    segment = result.segment
    control = result.control
    unsure = sum(1 for _, expected, _ in control.writes + control.reads if expected is None)
    responses = len(control.writes) + len(control.reads) - unsure
    values = len(control.reads) - sum(control.unchecked.values())
    lines = ["  segment %d: checked: %d DAC records bit-exactly, s_axis_tready, %d APB "
             "responses and %d read values" % (index, len(segment.dac_valid), responses, values)]
    skipped = ["%d %s" % (count, reason) for reason, count in sorted(control.unchecked.items())]
    if unsure:
        skipped.append("%d pslverr responses while the engine state was unknown" % unsure)
    if control.adapt_start is not None:
        skipped.append("STATUS bits 6 to 11 and the engine counters from edge %d"
                       % control.adapt_start)
        skipped.append("engine state, trial and bank tags in STATE while the engine was not "
                       "seen idle")
    if skipped:
        lines.append("  segment %d: not checked: %s" % (index, ", ".join(skipped)))
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a top-level trace against the model.")
    parser.add_argument("trace")
    parser.add_argument("--quiet", action="store_true", help="print the summary line only")
    args = parser.parse_args(argv)

    try:
        trace = read_trace(args.trace)
        params = build_params(trace.params)
        if not trace.segments:
            raise Unusable("no reset record, so no segment to check")
        if trace.dac_records == 0:
            raise Unusable("no D records")
        promised = trace.params.get("slots")
        if promised is not None and trace.dac_records < int(promised):
            raise Unusable("%d D records, the test promised %s" % (trace.dac_records, promised))
    except (TraceError, Unusable, ValueError) as error:
        print("check_trace: UNUSABLE %s: %s" % (args.trace, error))
        return EXIT_UNUSABLE

    lines = []
    mismatches = 0
    uncovered = []
    for index, segment in enumerate(trace.segments):
        result = Search(segment, params).run()
        lines.extend(report_segment(index, result, mismatches))
        mismatches += result.mismatch_count
        uncovered.extend((index, edge, text) for edge, text in result.uncovered)
        newton = check_segment(segment, params,
                               actuator_input=(result.pass2.out_i, result.pass2.out_q))
        for extra in (newton, check_windows(segment, trace.params, result)):
            lines.extend(extra.lines)
            for edge, text in extra.faults:
                lines.append("MISMATCH segment %d edge %d: %s" % (index, edge, text))
            mismatches += len(extra.faults)
            uncovered.extend((index, edge, text) for edge, text in extra.uncovered)
    for index, edge, text in uncovered[:SHOWN_MISMATCHES]:
        lines.append("NOT COVERED segment %d edge %d: %s" % (index, edge, text))

    name = "%s seed %s" % (trace.params.get("test", "?"), trace.params.get("seed", "?"))
    count = len(trace.segments)
    scope = "%d segment%s, %d DAC records, %d APB transfers" % (
        count, "" if count == 1 else "s", trace.dac_records,
        sum(len(segment.apb) for segment in trace.segments))
    if mismatches:
        verdict, code = "FAIL %d mismatches" % mismatches, EXIT_MISMATCH
    elif uncovered:
        verdict, code = "NOT COVERED %d cases" % len(uncovered), EXIT_UNUSABLE
    else:
        verdict, code = "PASS", EXIT_MATCH
    if lines and not args.quiet:
        print("\n".join(lines))
    print("check_trace: %s (%s; %s)" % (verdict, name, scope))
    return code


if __name__ == "__main__":
    sys.exit(main())
