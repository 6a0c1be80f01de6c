# =============================================================================
# tracefile.py : reader for the top-level test trace
# =============================================================================

import warnings

import numpy as np

# -----------------------------------------------------------------------------
# Record layout
# -----------------------------------------------------------------------------
INPUT_FIELDS = 5
DAC_FIELDS = 4
FEEDBACK_FIELDS = 4
CAPTURE_KINDS = ("reference", "evaluation")
CHECKPOINT_KINDS = ("step", "eval", "reject", "held")
HELD_CAPTURES = ("gram", "reference")
OUTCOMES = ("accept", "rollback", "repeat")
TARGET_OPS = ("<", "<=")
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767


class TraceError(Exception):
    pass


class ApbRecord:
    __slots__ = ("edge", "write", "addr", "data", "strobe", "err", "line")

    def __init__(self, edge, write, addr, data, strobe, err, line):
        self.edge = edge
        self.write = write
        self.addr = addr
        self.data = data
        self.strobe = strobe
        self.err = err
        self.line = line


class Checkpoint:
    __slots__ = ("edge", "kind", "capture", "line")

    def __init__(self, edge, kind, line, capture=None):
        self.edge = edge
        self.kind = kind
        self.capture = capture
        self.line = line


class CaptureMark:
    """A reference or evaluation capture whose results were read before edge, the engine
    first seen in that capture state at edge seen and not yet at edge before."""

    __slots__ = ("edge", "kind", "before", "seen", "line")

    def __init__(self, edge, kind, before, seen, line):
        self.edge = edge
        self.kind = kind
        self.before = before
        self.seen = seen
        self.line = line


class Judgement:
    __slots__ = ("edge", "outcome", "line")

    def __init__(self, edge, outcome, line):
        self.edge = edge
        self.outcome = outcome
        self.line = line


class Window:
    __slots__ = ("name", "first", "last", "line")

    def __init__(self, name, first, last, line):
        self.name = name
        self.first = first
        self.last = last
        self.line = line


class Target:
    __slots__ = ("window", "metric", "op", "limit", "line")

    def __init__(self, window, metric, op, limit, line):
        self.window = window
        self.metric = metric
        self.op = op
        self.limit = limit
        self.line = line


class Segment:
    def __init__(self, index, line):
        self.index = index
        self.line = line
        self.input_rows = []
        self.dac_rows = []
        self.input_lines = []
        self.dac_lines = []
        self.plant_rows = []
        self.plant_lines = []
        self.feedback_rows = []
        self.feedback_lines = []
        self.captures = []
        self.apb = []
        self.checkpoints = []
        self.judgements = []
        self.windows = []
        self.targets = []
        self.hold_rows = []
        self.reset_edge = None

    def finish(self):
        inputs = _parse_block(self.input_rows, self.input_lines, INPUT_FIELDS, "I")
        dac = _parse_block(self.dac_rows, self.dac_lines, DAC_FIELDS, "D")
        self.ready = inputs[:, 0].astype(bool)
        self.tvalid = inputs[:, 1].astype(bool)
        self.valid = self.ready & self.tvalid
        self.in_i = np.where(self.valid, inputs[:, 2], 0)
        self.in_q = np.where(self.valid, inputs[:, 3], 0)
        self.dac_valid = dac[:, 0].astype(bool)
        self.dac_i = dac[:, 1]
        self.dac_q = dac[:, 2]
        self.plant_edge, self.plant = _parse_plant(self.plant_rows, self.plant_lines)
        feedback = _parse_block(self.feedback_rows, self.feedback_lines, FEEDBACK_FIELDS, "F")
        self.feedback_valid = feedback[:, 0].astype(bool)
        self.feedback_i = feedback[:, 1]
        self.feedback_q = feedback[:, 2]
        self.holds = self.hold_rows or None
        del self.hold_rows
        del self.input_rows, self.dac_rows, self.input_lines, self.dac_lines
        del self.plant_rows, self.plant_lines, self.feedback_rows, self.feedback_lines

    @property
    def slots(self):
        return len(self.ready)

    @property
    def last_edge(self):
        return max(len(self.ready), len(self.dac_valid)) - 1


class Trace:
    def __init__(self):
        self.params = {}
        self.segments = []

    @property
    def dac_records(self):
        return sum(len(segment.dac_valid) for segment in self.segments)


# -----------------------------------------------------------------------------
# Sample blocks
# -----------------------------------------------------------------------------
def _parse_block(rows, numbers, fields, tag):
    count = len(rows)
    if count == 0:
        return np.zeros((0, fields - 1), dtype=np.int64)
    text = " ".join(row[2:] for row in rows)
    try:
        with warnings.catch_warnings():
            warnings.simplefilter("error")
            values = np.fromstring(text, dtype=np.int64, sep=" ")
    except (ValueError, DeprecationWarning):
        values = np.zeros(0, dtype=np.int64)
    if values.size == count * fields:
        table = values.reshape(count, fields)
        flags_ok = np.isin(table[:, 1:fields - 2], (0, 1)).all()
        samples = table[:, fields - 2:]
        samples_ok = ((samples >= SAMPLE_MIN) & (samples <= SAMPLE_MAX)).all()
        if np.array_equal(table[:, 0], np.arange(count)) and flags_ok and samples_ok:
            return table[:, 1:]
    for edge, (row, number) in enumerate(zip(rows, numbers)):
        parts = row.split()
        problem = None
        if len(parts) != fields + 1:
            problem = "malformed %s record" % tag
        else:
            try:
                values = [int(part) for part in parts[1:]]
            except ValueError:
                problem = "bad number in %s record" % tag
            else:
                if values[0] != edge:
                    problem = "%s record for edge %d, expected edge %d" % (tag, values[0], edge)
                elif any(flag not in (0, 1) for flag in values[1:fields - 2]):
                    problem = "%s record flag is not 0 or 1" % tag
                elif any(not SAMPLE_MIN <= sample <= SAMPLE_MAX for sample in values[fields - 2:]):
                    problem = "%s record sample outside 16 bits" % tag
        if problem:
            raise TraceError("line %d: %s" % (number, problem))
    raise TraceError("%s records could not be read" % tag)


def _parse_plant(rows, numbers):
    if not rows:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.complex128)
    text = " ".join(row[2:] for row in rows)
    try:
        with warnings.catch_warnings():
            warnings.simplefilter("error")
            values = np.fromstring(text, dtype=np.float64, sep=" ")
    except (ValueError, DeprecationWarning):
        values = np.zeros(0, dtype=np.float64)
    if values.size != 3 * len(rows) or not np.isfinite(values).all():
        for row, number in zip(rows, numbers):
            parts = row.split()
            try:
                if len(parts) != 4 or int(parts[1]) < 0:
                    raise ValueError
                if not all(np.isfinite(float(part)) for part in parts[2:]):
                    raise ValueError
            except ValueError:
                raise TraceError("line %d: malformed Y record" % number) from None
        raise TraceError("Y records could not be read")
    table = values.reshape(len(rows), 3)
    edges = table[:, 0].astype(np.int64)
    if not np.array_equal(edges, table[:, 0]) or (np.diff(edges) <= 0).any():
        raise TraceError("Y record edges are not whole and increasing")
    return edges, table[:, 1] + 1j * table[:, 2]


def _number(text, base=10):
    try:
        return int(text, base)
    except ValueError:
        raise TraceError("bad number '%s'" % text) from None


# -----------------------------------------------------------------------------
# Reader
# -----------------------------------------------------------------------------
def read_trace(path):
    trace = Trace()
    segment = None
    last_edge = -1
    try:
        with open(path, "r", encoding="ascii", errors="strict") as handle:
            lines = handle.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        raise TraceError(str(error)) from None

    for number, line in enumerate(lines, start=1):
        tag = line[:2]
        if tag == "I ":
            if segment is None:
                raise TraceError("line %d: I record before the first R record" % number)
            segment.input_rows.append(line)
            segment.input_lines.append(number)
            continue
        if tag == "D ":
            if segment is None:
                raise TraceError("line %d: D record before the first R record" % number)
            segment.dac_rows.append(line)
            segment.dac_lines.append(number)
            continue
        if tag == "F ":
            if segment is None:
                raise TraceError("line %d: F record before the first R record" % number)
            segment.feedback_rows.append(line)
            segment.feedback_lines.append(number)
            continue
        if tag == "Y ":
            if segment is None:
                raise TraceError("line %d: Y record before the first R record" % number)
            segment.plant_rows.append(line)
            segment.plant_lines.append(number)
            continue
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        try:
            if tag == "A":
                if segment is None or len(fields) != 7 or fields[2] not in ("W", "R"):
                    raise TraceError("malformed A record")
                edge = _number(fields[1])
                write = fields[2] == "W"
                strobe = _number(fields[5], 16) if write else 0
                err = _number(fields[6])
                if err not in (0, 1):
                    raise TraceError("pslverr must be 0 or 1")
                segment.apb.append(ApbRecord(edge, write, _number(fields[3], 16),
                                             _number(fields[4], 16), strobe, err, number))
            elif tag == "P":
                if len(fields) < 3:
                    raise TraceError("malformed P record")
                trace.params[fields[1]] = " ".join(fields[2:])
                continue
            elif tag == "R":
                if segment is not None:
                    segment.finish()
                segment = Segment(len(trace.segments), number)
                trace.segments.append(segment)
                last_edge = -1
                continue
            elif tag == "X":
                if segment is None or len(fields) != 2:
                    raise TraceError("malformed X record")
                edge = _number(fields[1])
                segment.reset_edge = edge
            elif tag == "N":
                if segment is None or len(fields) < 3 or fields[2] not in CHECKPOINT_KINDS:
                    raise TraceError("malformed N record")
                held = fields[2] == "held"
                if len(fields) != (4 if held else 3) or (held and fields[3] not in HELD_CAPTURES):
                    raise TraceError("malformed N record")
                edge = _number(fields[1])
                segment.checkpoints.append(Checkpoint(edge, fields[2], number,
                                                      fields[3] if held else None))
            elif tag == "K":
                if segment is None or len(fields) != 5 or fields[2] not in CAPTURE_KINDS:
                    raise TraceError("malformed K record")
                edge = _number(fields[1])
                segment.captures.append(CaptureMark(edge, fields[2], _number(fields[3]),
                                                    _number(fields[4]), number))
            elif tag == "J":
                if segment is None or len(fields) != 3 or fields[2] not in OUTCOMES:
                    raise TraceError("malformed J record")
                edge = _number(fields[1])
                segment.judgements.append(Judgement(edge, fields[2], number))
            elif tag == "M":
                if segment is None or len(fields) != 4:
                    raise TraceError("malformed M record")
                first, last = _number(fields[2]), _number(fields[3])
                if not 0 <= first < last:
                    raise TraceError("M record needs 0 <= first < last")
                segment.windows.append(Window(fields[1], first, last, number))
                continue
            elif tag == "T":
                if segment is None or len(fields) != 5 or fields[3] not in TARGET_OPS:
                    raise TraceError("malformed T record")
                segment.targets.append(Target(fields[1], fields[2], fields[3], fields[4], number))
                continue
            elif tag == "H":
                if segment is None or len(fields) != 3 or fields[2] not in ("0", "1"):
                    raise TraceError("malformed H record")
                edge = _number(fields[1])
                segment.hold_rows.append((edge, int(fields[2])))
            elif tag == "C":
                continue
            else:
                raise TraceError("unknown record '%s'" % tag)
            behind = max(len(segment.input_rows), len(segment.dac_rows)) - 1
            if edge < max(last_edge, behind):
                raise TraceError("edge %d out of order" % edge)
            last_edge = edge
        except TraceError as error:
            raise TraceError("line %d: %s" % (number, error)) from None
    if segment is not None:
        segment.finish()
    for segment in trace.segments:
        if segment.reset_edge is not None and segment.last_edge > segment.reset_edge:
            raise TraceError("segment %d has records after its reset at edge %d"
                             % (segment.index, segment.reset_edge))
    return trace
