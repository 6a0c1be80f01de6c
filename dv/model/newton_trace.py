# =============================================================================
# newton_trace.py : Newton check points of a trace against the reference
# =============================================================================

import numpy as np

import alignment
from adaptation import judge
from newton_ref import (
    HISTORY, TARGET_DB, StepCheck, StepError, binary32_bits, candidate, from_binary32,
    gain_inverse, gain_inverse_choices, to_signed,
)
from readback import MEMORY_ALIGNED, MEMORY_RAW, MEMORY_U, Readback
from registers import (
    ADDR_ADP_CFG, ADDR_ADP_DELAY, ADDR_ADP_EREF, ADDR_ADP_GINV, ADDR_ADP_LAMBDA, ADDR_ADP_PREF,
    ADDR_ADP_PTRIAL, ADDR_ADP_ETRIAL, ADDR_ADP_STAT, ADDR_CAP_CFG, ADDR_MASK, ADDR_STATE,
    PLAIN_REGISTERS, FrameClock, Timeline, frame_timeline, merge,
)

# -----------------------------------------------------------------------------
# Fields
# -----------------------------------------------------------------------------
STAT_HALVINGS_SHIFT = 16
STAT_HALVINGS_MASK = 0xF
STATE_COMMIT_SHIFT = 5
MU_MASK = 0xFFFF
MARGIN_SHIFT = 16
SHOWN_COEFFICIENTS = 4
# gi is held within one LSB of gi_f, a binary32 evaluation of P/Ag of the final y rounded
# to Q2.14 (section 7.2), which can round an exact value next to a half either way
GINV_TOLERANCE = 1


# ADP_GINV and ADP_DELAY change only at an accepted capture that is checked or read,
# ADP_EREF and ADP_PREF only at an accepted reference capture, ADP_ETRIAL and
# ADP_PTRIAL only at an accepted evaluation capture
REGISTER_NAMES = {ADDR_ADP_GINV: "ADP_GINV", ADDR_ADP_DELAY: "ADP_DELAY",
                  ADDR_ADP_EREF: "ADP_EREF", ADDR_ADP_ETRIAL: "ADP_ETRIAL",
                  ADDR_ADP_PREF: "ADP_PREF", ADDR_ADP_PTRIAL: "ADP_PTRIAL"}
RESULTS = (ADDR_ADP_GINV, ADDR_ADP_DELAY)
POWERS = (ADDR_ADP_EREF, ADDR_ADP_ETRIAL, ADDR_ADP_PREF, ADDR_ADP_PTRIAL)
REFERENCE_POWERS = (ADDR_ADP_EREF, ADDR_ADP_PREF)


class Kept:
    """A register as the model expects it to be held, value None when unknown."""

    def __init__(self, value, source):
        self.value = value
        self.source = source


def unknown(addrs, source):
    return {addr: Kept(None, source) for addr in addrs}


def word(low, high):
    return (low & 0xFFFF) | (high & 0xFFFF) << 16


class SegmentResult:
    def __init__(self):
        self.lines = []
        self.faults = []
        self.uncovered = []
        self.checked = 0
        self.figures = []


def check_segment(segment, params, readback=None, actuator_input=None):
    readback = readback or Readback(segment.apb, params)
    result = SegmentResult()
    previous = -1
    kept = {addr: Kept(0, "reset") for addr in REGISTER_NAMES}
    for point in segment.checkpoints:
        where = "segment %d edge %d %s" % (segment.index, point.edge, point.kind)
        if point.kind == "reject":
            check_held(readback, point, previous, kept, REGISTER_NAMES, where, result)
        elif point.kind == "held":
            where += " " + point.capture
            taken = RESULTS if point.capture == "gram" else RESULTS + REFERENCE_POWERS
            check_held(readback, point, previous, kept,
                       [addr for addr in POWERS if addr not in taken], where, result)
            kept.update(as_read(readback, point, previous, taken, where, result, needed=True))
        else:
            results, step = check_point(segment, params, readback, point, previous, result)
            kept.update(results)
            kept.update(as_read(readback, point, previous, POWERS, where, result))
            if point.kind == "eval" and step is not None:
                for addr, exact in ((ADDR_ADP_ETRIAL, step.energy), (ADDR_ADP_PTRIAL, step.power)):
                    kept[addr] = Kept(binary32_bits(float(exact)),
                                      "the model at edge %d" % point.edge)
        previous = point.edge
    previous = -1
    for judgement in segment.judgements:
        check_judgement(segment, params, readback, judgement, previous, result)
        previous = judgement.edge
    if segment.captures:
        check_alignments(segment, params, readback, actuator_input, result)
    return result


def check_point(segment, params, readback, point, previous, result):
    """Checks one accepted capture and returns ADP_GINV and ADP_DELAY as the model expects
    them held, and its step reference, or None when it could not be formed."""
    where = "segment %d edge %d %s" % (segment.index, point.edge, point.kind)
    size = params.capture + HISTORY

    u, missing_u = readback.capture_image(MEMORY_U, previous, point.edge, size)
    y, missing_y = readback.capture_image(MEMORY_ALIGNED, previous, point.edge, size)
    ginv = readback.last_read(ADDR_ADP_GINV, point.edge, previous)
    problems = []
    if missing_u:
        problems.append("%d samples of u not read (first index %d)"
                        % (len(missing_u), missing_u[0]))
    if missing_y:
        problems.append("%d samples of aligned y not read (first index %d)"
                        % (len(missing_y), missing_y[0]))
    if ginv is None:
        problems.append("ADP_GINV not read since the previous check point")
    if problems:
        result.uncovered.append((point.edge, "check point %s: %s" % (where, ", ".join(problems))))
        return unknown(RESULTS, "the capture at edge %d was not checked" % point.edge), None

    gi = (to_signed(ginv, 16), to_signed(ginv >> 16, 16))
    exact_gi = gain_inverse(*u, *y)
    choices = gain_inverse_choices(*u, *y)
    if exact_gi is None:
        result.uncovered.append((point.edge, "check point %s: Ag is zero, so gi is undefined"
                                 % where))
        return unknown(RESULTS, "gi undefined at edge %d" % point.edge), None
    offset = max(min(abs(seen - value) for value in values) for seen, values in zip(gi, choices))
    if offset <= GINV_TOLERANCE:
        result.lines.append("NEWTON %s: ADP_GINV (%d, %d) within %d LSB of P/Ag (%d, %d) of the "
                            "final y" % (where, *gi, GINV_TOLERANCE, *exact_gi))
    else:
        result.faults.append((point.edge, "ADP_GINV at %s seen (%d, %d), %d LSB from P/Ag (%d, %d) "
                              "of the final y, where the check against gi_f allows %d LSB "
                              "per component" % (where, *gi, offset, *exact_gi, GINV_TOLERANCE)))
    source = "the check point at edge %d" % point.edge
    delay = readback.last_read(ADDR_ADP_DELAY, point.edge, previous)
    kept = {ADDR_ADP_GINV: Kept(ginv, source),
            ADDR_ADP_DELAY: Kept(delay, source if delay is not None
                                 else "no read at " + source)}

    lambda_register = readback.value_at(ADDR_ADP_LAMBDA, point.edge)
    try:
        step = StepCheck(params, u, y, gi, lambda_register)
    except (StepError, np.linalg.LinAlgError) as error:
        result.uncovered.append((point.edge, "check point %s: %s" % (where, error)))
        return kept, None
    result.checked += 1
    result.lines.append("NEWTON %s: gi (%d, %d), E %d, P %d, %s"
                        % (where, gi[0], gi[1], step.energy, step.power, step.summary()))
    if point.kind == "step":
        check_step(readback, params, point, previous, step, where, result)
    else:
        check_powers(readback, point, previous, step, where, result)
    return kept, step


# -----------------------------------------------------------------------------
# Results kept through rejected captures
# -----------------------------------------------------------------------------
def as_read(readback, point, previous, addrs, where, result, needed=False):
    """Registers taken as last read before the check point. A register not read is unknown
    from here on, and where it is needed the check point is not covered."""
    taken = {}
    for addr in addrs:
        value = readback.last_read(addr, point.edge, previous)
        if value is None:
            taken[addr] = Kept(None, "no read at the check point at edge %d" % point.edge)
            if needed:
                result.uncovered.append((point.edge, "check point %s: %s not read since the "
                                         "previous check point" % (where, REGISTER_NAMES[addr])))
            continue
        taken[addr] = Kept(value, "the value read before edge %d" % point.edge)
        if needed:
            result.lines.append("KEPT %s: %s %08x taken as read" % (where, REGISTER_NAMES[addr],
                                                                      value))
    return taken


def check_held(readback, point, previous, kept, addrs, where, result):
    """Every read of the registers since the previous check point against the values kept,
    which a rejected capture, a Gram capture and a discarded capture leave."""
    checked = 0
    for addr in addrs:
        name = REGISTER_NAMES[addr]
        held = kept[addr]
        reads = readback.reads_between(addr, previous, point.edge)
        if not reads:
            result.uncovered.append((point.edge, "check point %s: %s not read since the "
                                     "previous check point" % (where, name)))
            continue
        if held.value is None:
            result.uncovered.append((point.edge, "check point %s: %s unknown, %s"
                                     % (where, name, held.source)))
            continue
        checked += 1
        wrong = [(edge, data) for edge, data in reads if data != held.value]
        if not wrong:
            result.lines.append("KEPT %s: %d reads of %s hold %08x from %s"
                                % (where, len(reads), name, held.value, held.source))
            continue
        cases = ["edge %d read %08x" % case for case in wrong[:SHOWN_COEFFICIENTS]]
        result.faults.append((point.edge, "%s at %s: %d of %d reads differ from %08x from %s "
                              "(%s)" % (name, where, len(wrong), len(reads), held.value,
                                        held.source, "; ".join(cases))))
    if checked:
        result.checked += 1


# -----------------------------------------------------------------------------
# Step and candidate
# -----------------------------------------------------------------------------
def check_step(readback, params, point, previous, step, where, result):
    count = params.order * params.memory
    delta_hw = readback.step_image(previous, point.edge, count)
    if delta_hw is None:
        result.uncovered.append((point.edge, "check point %s: step window not read in full"
                                 % where))
        return
    try:
        error = step.error_db(delta_hw)
    except StepError as problem:
        result.uncovered.append((point.edge, "check point %s: %s" % (where, problem)))
        return
    conforming = step.binary32_error_db()
    context = ("a binary32 solve by the specification reaches %.1f dB" % conforming
               if conforming is not None else "a binary32 solve by the specification fails")
    verdict = "meets" if error <= TARGET_DB else "MISSES"
    result.lines.append("NEWTON %s: normalized step error %.1f dB %s the %.0f dB target (%s)"
                        % (where, error, verdict, TARGET_DB, context))
    result.figures.append(("step_error_db", error))
    if error > TARGET_DB:
        result.faults.append((point.edge, "step error %.1f dB above %.0f dB at %s"
                              % (error, TARGET_DB, where)))
    check_candidate(readback, params, point, previous, delta_hw, where, result)


def check_candidate(readback, params, point, previous, delta_hw, where, result):
    state = readback.last_read(ADDR_STATE, point.edge, previous)
    if state is None:
        result.lines.append("NEWTON %s: candidate not checked, STATE not read" % where)
        return
    committed_bank = (state >> STATE_COMMIT_SHIFT) & 1
    committed = readback.latest_snapshot(committed_bank, previous, point.edge)
    written = readback.latest_snapshot(1 - committed_bank, previous, point.edge)
    if committed is None or written is None:
        result.lines.append("NEWTON %s: candidate not checked, both banks must be read after "
                            "the step" % where)
        return
    status = readback.last_read(ADDR_ADP_STAT, point.edge, previous)
    halvings = 0 if status is None else (status >> STAT_HALVINGS_SHIFT) & STAT_HALVINGS_MASK
    mu_register = readback.value_at(ADDR_ADP_CFG, point.edge) & MU_MASK
    expect_i, expect_q = candidate(committed.coef_i, committed.coef_q, delta_hw, mu_register,
                                   halvings, params.order, params.memory)
    wrong = np.argwhere((expect_i != written.coef_i) | (expect_q != written.coef_q))
    if not len(wrong):
        result.lines.append("NEWTON %s: candidate in bank %d matches a + mu_eff*delta*2^F "
                            "(MU %#06x, h %d) in all %d coefficients"
                            % (where, 1 - committed_bank, mu_register, halvings, expect_i.size))
        return
    cases = ["a[%d][%d] expected (%d, %d) seen (%d, %d)"
             % (k + 1, lag, expect_i[k, lag], expect_q[k, lag], written.coef_i[k, lag],
                written.coef_q[k, lag]) for k, lag in wrong[:SHOWN_COEFFICIENTS]]
    result.faults.append((point.edge, "candidate at %s differs in %d coefficients: %s"
                          % (where, len(wrong), "; ".join(cases))))


# -----------------------------------------------------------------------------
# Error and input power of an evaluation capture
# -----------------------------------------------------------------------------
def check_powers(readback, point, previous, step, where, result):
    seen_e = readback.last_read(ADDR_ADP_ETRIAL, point.edge, previous)
    seen_p = readback.last_read(ADDR_ADP_PTRIAL, point.edge, previous)
    if seen_e is None or seen_p is None:
        result.uncovered.append((point.edge, "check point %s: ADP_ETRIAL and ADP_PTRIAL must "
                                 "be read before it" % where))
        return
    for name, exact, seen in (("E_t", step.energy, seen_e), ("P_t", step.power, seen_p)):
        expected = binary32_bits(float(exact))
        if expected == seen:
            result.lines.append("NEWTON %s: %s %08x matches %d" % (where, name, seen, exact))
        else:
            result.faults.append((point.edge, "%s at %s expected %08x (%d) seen %08x (%g)"
                                  % (name, where, expected, exact, seen, from_binary32(seen))))


# -----------------------------------------------------------------------------
# Outcome of an evaluation pair against the judgement rule
# -----------------------------------------------------------------------------
def check_judgement(segment, params, readback, judgement, previous, result):
    where = "segment %d edge %d" % (segment.index, judgement.edge)
    names = ("ADP_EREF", "ADP_ETRIAL", "ADP_PREF", "ADP_PTRIAL")
    words = [readback.last_read(addr, judgement.edge, previous)
             for addr in (ADDR_ADP_EREF, ADDR_ADP_ETRIAL, ADDR_ADP_PREF, ADDR_ADP_PTRIAL)]
    missing = [name for name, value in zip(names, words) if value is None]
    if missing:
        result.uncovered.append((judgement.edge, "judgement at %s: %s not read before it"
                                 % (where, ", ".join(missing))))
        return
    margin = readback.value_at(ADDR_ADP_CFG, judgement.edge) >> MARGIN_SHIFT
    expected = judge(*words, margin, params.order)
    result.checked += 1
    values = "E_r %08x E_t %08x P_r %08x P_t %08x MARGIN %d K %d" % (*words, margin, params.order)
    if expected == judgement.outcome:
        result.lines.append("JUDGE %s: %s as the rule gives (%s)" % (where, expected, values))
    else:
        result.faults.append((judgement.edge, "pair judged at %s gave %s, the rule gives %s (%s)"
                              % (where, judgement.outcome, expected, values)))


# -----------------------------------------------------------------------------
# Error power of each capture against the fitted delay
# -----------------------------------------------------------------------------
# u[0] of frame start F is at the actuator input 400 cycles after edge F, and
# f[0] is sampled 81 + PLANT_DELAY - 40 cycles after that, which is edge
# F + 442 + PLANT_DELAY in the numbering of the F records.
CAPTURE_LEAD = 400
RAW_LEAD = CAPTURE_LEAD + 81 - alignment.NOMINAL_LAG + 1
PLANT_DELAY_MASK = 0x3FF
MARGIN_ONE = 65536
MARGIN_SHARE = 5
CAPTURE_REGISTERS = {"reference": (ADDR_ADP_EREF, ADDR_ADP_PREF, "E_r"),
                     "evaluation": (ADDR_ADP_ETRIAL, ADDR_ADP_PTRIAL, "E_t")}


def written_timeline(records, addr):
    timeline = Timeline(PLAIN_REGISTERS[addr][1])
    value = timeline.reset
    for record in records:
        if record.write and not record.err and (record.addr & ADDR_MASK) == addr:
            value = merge(value, record.data, record.strobe)
            timeline.add(record.edge, value)
    return timeline


class RebuiltCapture:
    def __init__(self, frame, u, raw):
        self.frame = frame
        self.u = u
        self.raw = raw


def rebuild_capture(segment, params, mark, actuator_input, energy_power, plant_delays):
    """The frame start whose u gives the P read, with its u and raw feedback, or a reason."""
    size = params.capture + HISTORY
    raw_size = params.capture + alignment.RAW_EXTRA
    clock = FrameClock(frame_timeline(segment.apb))
    last = min(mark.edge, len(actuator_input[0])) - CAPTURE_LEAD - size
    matches = []
    for frame in clock.starts(max(0, mark.before - CAPTURE_LEAD - 2), last):
        u_i = actuator_input[0][frame:frame + size]
        u_q = actuator_input[1][frame:frame + size]
        power = int(np.sum(u_i[HISTORY:] ** 2 + u_q[HISTORY:] ** 2))
        if binary32_bits(float(power)) == energy_power[1]:
            matches.append(frame)
    if len(matches) != 1:
        return None, ("%d frame starts from edge %d to %d give the P read (%08x), so the "
                      "capture cannot be placed" % (len(matches), mark.before, mark.edge,
                                                    energy_power[1]))
    frame = matches[0]
    first = frame + RAW_LEAD + (plant_delays.at(frame + CAPTURE_LEAD) & PLANT_DELAY_MASK)
    if first + raw_size > len(segment.feedback_valid):
        return None, "no F records for the raw feedback from edge %d" % first
    if not segment.feedback_valid[first:first + raw_size].all():
        return None, "adc_valid low in the raw feedback from edge %d" % first
    u = (actuator_input[0][frame:frame + size].astype(np.int64),
         actuator_input[1][frame:frame + size].astype(np.int64))
    raw = (segment.feedback_i[first:first + raw_size].astype(np.int64),
           segment.feedback_q[first:first + raw_size].astype(np.int64))
    return RebuiltCapture(frame, u, raw), None


def check_alignments(segment, params, readback, actuator_input, result):
    """Each marked capture rebuilt from the model's actuator input and the F records, its E
    against the error power where the double-precision fit step of section 7.2 is zero."""
    plant_delays = written_timeline(segment.apb, ADDR_CAP_CFG)
    edges = [mark.edge for mark in segment.captures] + [segment.last_edge + 1]
    for mark, following in zip(segment.captures, edges[1:]):
        energy_addr, power_addr, name = CAPTURE_REGISTERS[mark.kind]
        where = "segment %d edge %d %s capture" % (segment.index, mark.edge, mark.kind)
        reads = [readback.last_read(addr, mark.edge, mark.before)
                 for addr in (energy_addr, power_addr, ADDR_ADP_DELAY)]
        if actuator_input is None:
            result.uncovered.append((mark.edge, "%s: no actuator input from the chain" % where))
            continue
        if None in reads:
            result.uncovered.append((mark.edge, "%s: %s, its P and ADP_DELAY must be read after "
                                     "it" % (where, name)))
            continue
        capture, problem = rebuild_capture(segment, params, mark, actuator_input, reads,
                                           plant_delays)
        if capture is None:
            result.uncovered.append((mark.edge, "%s: %s" % (where, problem)))
            continue
        reported_delay = to_signed(reads[2], 16)
        try:
            fit = alignment.settle(*capture.u, *capture.raw, reported_delay)
            beside = [alignment.energy_at(*capture.u, *capture.raw, fit.delay + offset)
                      for offset in (-1, 1)]
        except ValueError as error:
            result.uncovered.append((mark.edge, "%s: %s" % (where, error)))
            continue
        if fit.energy is None or fit.energy == 0:
            result.uncovered.append((mark.edge, "%s: no error power at the fitted delay" % where))
            continue
        result.checked += 1
        reported = from_binary32(reads[0])
        ratio = reported / fit.energy
        margin = (readback.value_at(ADDR_ADP_CFG, mark.edge) >> MARGIN_SHIFT) / MARGIN_ONE
        limit = margin / MARGIN_SHARE
        walk = " ".join(str(delay) for delay in fit.path)
        result.lines.append(
            "ALIGN %s, frame start %d: %s %.0f reported at ADP_DELAY %d/256, %d at the fitted "
            "delay %d/256 (%s, walk %s), ratio %.4f; %d at %d/256 and %d at %d/256"
            % (where, capture.frame, name, reported, reported_delay, fit.energy, fit.delay,
               "fit step zero" if fit.settled else "closed walk, no zero step", walk, ratio,
               beside[0], fit.delay - 1, beside[1], fit.delay + 1))
        result.figures.append(("align_ratio", ratio))
        if abs(ratio - 1) > limit:
            result.faults.append((mark.edge, "%s at %s is %.4f times the error power of the same "
                                  "capture at its fitted delay %d/256 (ADP_DELAY %d/256), beyond "
                                  "%.1f %%, a fifth of MARGIN: E must be formed from the final y "
                                  "at d_f, where the fit step is zero (section 7.2)"
                                  % (name, where, ratio, fit.delay, reported_delay,
                                     100 * limit)))
        check_rebuilt(readback, params, mark.edge, following, capture, where, result)


def check_rebuilt(readback, params, first, last, capture, where, result):
    """A capture still in the memories and read through CAP_DATA must be the one rebuilt."""
    size = params.capture + HISTORY
    u, missing_u = readback.capture_image(MEMORY_U, first, last, size)
    raw, missing_raw = readback.capture_image(MEMORY_RAW, first, last,
                                              params.capture + alignment.RAW_EXTRA)
    if missing_u or missing_raw:
        return
    same = all(np.array_equal(a, b) for a, b in zip(u + raw, capture.u + capture.raw))
    if same:
        result.lines.append("ALIGN %s: u and raw feedback read through CAP_DATA match the "
                            "capture rebuilt from the trace" % where)
    else:
        result.faults.append((first, "%s: u and raw feedback read through CAP_DATA differ from "
                              "the capture of frame start %d rebuilt from the trace"
                              % (where, capture.frame)))
