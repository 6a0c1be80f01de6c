# =============================================================================
# tracegen.py : model-generated traces for the checker self-tests
# =============================================================================

import numpy as np

from chain import DAC_DELAY, Evaluation
from registers import CTRL_ENABLE, ControlModel
from tracefile import ApbRecord, Segment


def apb_records(program):
    records = []
    for edge, kind, addr, data, strobe in sorted(program, key=lambda item: item[0]):
        records.append(ApbRecord(edge, kind == "W", addr, data, strobe if kind == "W" else 0, 0, 0))
    return records


def build_segment(params, in_i, in_q, tvalid, program):
    slots = len(in_i)
    records = apb_records(program)
    control = ControlModel(params, records, slots - 1).run()
    ready = np.full(slots, bool(control.ctrl.reset & CTRL_ENABLE))
    for edge, value in zip(control.ctrl.edges, control.ctrl.values):
        ready[edge + 2:] = bool(value & CTRL_ENABLE)
    segment = Segment(0, 0)
    live = ready & np.asarray(tvalid, dtype=bool)
    columns = zip(ready.astype(int).tolist(), np.asarray(tvalid, dtype=int).tolist(),
                  np.where(live, in_i, 0).tolist(), np.where(live, in_q, 0).tolist())
    segment.input_rows = ["I %d %d %d %d %d" % (edge, *row) for edge, row in enumerate(columns)]
    segment.input_lines = list(range(slots))
    segment.dac_rows = ["D %d 0 0 0" % edge for edge in range(slots)]
    segment.dac_lines = list(range(slots))
    segment.apb = records
    segment.finish()
    return segment


def generate(params, in_i, in_q, tvalid, program, offset=-400, decisions=(), read_data=None):
    """Return the segment with DAC records, APB responses and read data filled in.

    read_data, when given, is the data of every read in order, for reads the
    model cannot predict (capture, step window and engine-written banks).
    """
    segment = build_segment(params, in_i, in_q, tvalid, program)
    given = iter(read_data or ())
    preset = {}
    for record in segment.apb:
        if not record.write and read_data is not None:
            record.data = preset[id(record)] = next(given)
    model = Evaluation(segment, params, decisions, offset=offset)
    slots = segment.slots
    edges = np.arange(slots)
    slot = edges - DAC_DELAY
    inside = slot >= 0
    index = np.where(inside, slot, 0)
    segment.dac_valid = inside & segment.valid[index]
    segment.dac_i = np.where(segment.dac_valid, model.resolution.out_i[index], 0)
    segment.dac_q = np.where(segment.dac_valid, model.resolution.out_q[index], 0)
    for record, expected, _ in model.control.writes:
        record.err = expected or 0
    for record, expected_err, payload in model.control.reads:
        record.err = expected_err or 0
        record.data = 0
        if id(record) in preset:
            record.data = preset[id(record)]
        elif payload is not None and not expected_err:
            expect = model.control.expect_read(record, payload, model.events, model.table)
            if expect is not None:
                record.data = expect.values[0] & ~expect.dont_care & 0xFFFFFFFF
    return segment


def write_trace(path, segment, params, extra=None, additions=None, trailer=()):
    """additions maps an edge to records written after its D record, trailer follows the last."""
    by_edge = {}
    for record in segment.apb:
        by_edge.setdefault(record.edge, []).append(record)
    with open(path, "w", encoding="ascii") as handle:
        handle.write("P test %s\n" % (extra or {}).get("test", "synthetic"))
        handle.write("P seed %s\n" % (extra or {}).get("seed", 0))
        handle.write("P NUM_CARRIERS %d\nP DPD_ORDER %d\nP DPD_MEMORY %d\nP CAP_DEPTH %d\n"
                     % (params.carriers, params.order, params.memory, params.capture))
        for key, value in (extra or {}).items():
            if key not in ("test", "seed"):
                handle.write("P %s %s\n" % (key, value))
        handle.write("R\n")
        lines = []
        ready = segment.ready.astype(int).tolist()
        tvalid = segment.tvalid.astype(int).tolist()
        in_i = segment.in_i.tolist()
        in_q = segment.in_q.tolist()
        dac_v = segment.dac_valid.astype(int).tolist()
        dac_i = segment.dac_i.tolist()
        dac_q = segment.dac_q.tolist()
        for edge in range(segment.slots):
            lines.append("I %d %d %d %d %d" % (edge, ready[edge], tvalid[edge], in_i[edge], in_q[edge]))
            for record in by_edge.get(edge, ()):
                if record.write:
                    lines.append("A %d W %03x %08x %x %d" % (edge, record.addr, record.data,
                                                             record.strobe, record.err))
                else:
                    lines.append("A %d R %03x %08x - %d" % (edge, record.addr, record.data, record.err))
            lines.append("D %d %d %d %d" % (edge, dac_v[edge], dac_i[edge], dac_q[edge]))
            lines.extend((additions or {}).get(edge, ()))
        lines.extend(trailer)
        handle.write("\n".join(lines) + "\n")
