# =============================================================================
# test_model.py : self-tests of the reference model and trace check
# =============================================================================

import numpy as np
import pytest

import check_trace
import registers
from actuator import basis_terms, identity_set, volterra
from cfr import Contexts, run_pass
from fixedpoint import cordic_vector
from pulse import carrier_weights, composite_pulse, full_pulse
from chain import Evaluation
from registers import ControlModel, Params
from tracefile import ApbRecord
from tracegen import build_segment, generate, write_trace

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
SLOTS = 6000
RNG_SEED = 5


def random_samples(count, scale, seed=RNG_SEED):
    rng = np.random.default_rng(seed)
    values = rng.normal(0.0, scale, (2, count))
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def contexts_for(count, active, level=0x2000, window=4, version=1):
    return Contexts(np.full(count, active), np.full(count, level), np.full(count, window),
                    np.full(count, version))


def single_carrier_pulse():
    carriers = [(True, 0, 1, 0x1000)]
    taps_i, taps_q, _ = composite_pulse(carriers, carrier_weights(carriers))
    return {1: full_pulse(taps_i, taps_q)}


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
def test_identity_actuator_returns_input():
    u_i, u_q = random_samples(5000, 9000.0)
    coef_i, coef_q = identity_set(9, 6)
    v_i, v_q = volterra(basis_terms(u_i, u_q, 9), coef_i, coef_q, 0, len(u_i))
    assert np.array_equal(v_i, u_i)
    assert np.array_equal(v_q, u_q)


def test_cfr_without_valid_bank_is_transparent():
    x_i, x_q = random_samples(4000, 12000.0)
    valid = np.ones(4000, dtype=bool)
    result = run_pass(x_i, x_q, valid, contexts_for(4000, False), {0: None})
    assert np.array_equal(result.out_i, x_i)
    assert np.array_equal(result.out_q, x_q)
    assert len(result.peaks["slot"]) == 0


def test_cordic_within_a_few_lsb_of_float():
    rng = np.random.default_rng(RNG_SEED)
    i = rng.integers(-32768, 32768, 20000)
    q = rng.integers(-32768, 32768, 20000)
    keep = np.hypot(i, q) > 2000
    magnitude, phase = cordic_vector(i, q)
    gain = np.prod(np.sqrt(1.0 + 2.0 ** (-2 * np.arange(16))))
    assert np.abs(magnitude - 4 * gain * np.hypot(i, q))[keep].max() < 16
    exact = np.angle(i + 1j * q) / (2 * np.pi) * 65536
    error = (phase - exact + 32768) % 65536 - 32768
    assert np.abs(error[keep]).max() < 8


def test_single_carrier_at_zero_is_real_and_symmetric():
    full_i, full_q = single_carrier_pulse()[1]
    assert not full_q.any()
    assert np.array_equal(full_i, full_i[::-1])
    assert full_i[127] == 16384


def test_weights_follow_budgets():
    carriers = [(True, 0, 0, 1000), (False, 0, 0, 5000), (True, 0, 0, 3000)]
    assert carrier_weights(carriers) == [4096, 0, 12288]
    assert carrier_weights([(True, 0, 0, 0)]) == [0]


def test_single_peak_lands_on_threshold():
    count = 600
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    x_i[300], x_q[300] = 20000, -15000
    result = run_pass(x_i, x_q, np.ones(count, dtype=bool), contexts_for(count, True),
                      single_carrier_pulse())
    peaks = result.peaks
    assert list(peaks["slot"]) == [300] and peaks["served"][0]
    assert result.out_i[300] == 20000 - peaks["excess_i"][0]
    assert abs(np.hypot(result.out_i[300], result.out_q[300]) - 0x2000) < 4


def test_seven_peak_cluster_counts_one_unserved():
    count = 1200
    x_i = np.zeros(count, dtype=np.int64)
    x_q = np.zeros(count, dtype=np.int64)
    slots = [100 + 20 * index for index in range(7)] + [355]
    x_i[slots] = 20000
    result = run_pass(x_i, x_q, np.ones(count, dtype=bool), contexts_for(count, True),
                      single_carrier_pulse())
    peaks = result.peaks
    assert list(peaks["slot"]) == slots
    assert list(peaks["generator"]) == [0, 1, 2, 3, 4, 5, -1, 0]
    assert int((~peaks["served"]).sum()) == 1


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
RESET_TABLE = {
    0x000: 0x564C4450, 0x004: 0x0000C478, 0x008: 0x00000001, 0x00C: 0x00000000,
    0x010: 0x0000000F, 0x014: 0x00044000, 0x018: 0x00044000, 0x01C: 0x00007FFF,
    0x020: 0x00000000, 0x024: 0x00000000, 0x028: 0x00000000, 0x02C: 0x01000008,
    0x030: 0x7FFF0100, 0x040: 0x0CCD4000, 0x044: 0x00008000, 0x048: 0x00040201,
    0x04C: 0x00000080, 0x050: 0x80208000, 0x054: 0x00000000, 0x058: 0x00000000,
    0x05C: 0x00000000, 0x080: 0x00000000, 0x0B4: 0x00000000, 0x100: 0x00000000,
    0x1F8: 0x00000000, 0x400: 0x00004000, 0x404: 0x00000000, 0x600: 0x00000000,
    0x800: 0x00000000,
}


def control_with(records, params=None, last_edge=100):
    return ControlModel(params or Params(), records, last_edge).run()


def read(edge, addr):
    return ApbRecord(edge, False, addr, 0, 0, 0, 0)


def write(edge, addr, data, strobe=0xF):
    return ApbRecord(edge, True, addr, data, strobe, 0, 0)


def test_register_reset_values():
    records = [read(3 + 3 * index, addr) for index, addr in enumerate(RESET_TABLE)]
    control = control_with(records, last_edge=200)
    table = control.frame_contexts(200)
    for record, err, payload in control.reads:
        assert err == 0
        expect = control.expect_read(record, payload, {}, table)
        assert expect.accepts(RESET_TABLE[record.addr]), hex(record.addr)


def test_unmapped_and_read_only_give_pslverr():
    params = Params(carriers=2, order=3, memory=1)
    records = [read(3, 0x034), read(6, 0x140), read(9, 0x404), write(12, 0x000, 1),
               write(15, 0x10C, 1), write(18, 0x018, 1)]
    control = control_with(records, params)
    assert [err for _, err, _ in control.reads] == [1, 1, 1]
    assert [err for _, err, _ in control.writes] == [1, 1, 1]


def test_strobes_and_clamping():
    control = control_with([write(3, 0x010, 0x00000003), write(6, 0x014, 0x000C1234, 0x4),
                            write(9, 0x01C, 0x0000AB00, 0x2)])
    assert control.plain[0x010] == 10
    assert control.plain[0x014] == 0x00084000
    assert control.plain[0x01C] == 0x0000AB00 | 0xFF


def test_counter_clear_meets_increment():
    control = control_with([write(50, 0x080, 0)])
    events = {registers.CNT_UNDERFLOW: (np.array([10, 20, 50]), (0, 0))}
    assert control.expect_counter(registers.CNT_UNDERFLOW, 60, events).values == [1]
    assert control.expect_counter(registers.CNT_UNDERFLOW, 40, events).values == [2]


def test_counter_saturates_with_overflow(monkeypatch):
    monkeypatch.setattr(registers, "COUNT_MAX", 3)
    control = control_with([])
    events = {registers.CNT_UNDERFLOW: (np.arange(5), (0, 0))}
    assert control.expect_counter(registers.CNT_UNDERFLOW, 60, events).values == [3 | 1 << 31]


def test_status_set_wins_over_clear():
    control = control_with([write(30, 0x020, 0x1)])
    events = {registers.CNT_UNDERFLOW: (np.array([30]), (0, 0))}
    assert control.expect_status(40, events).values == [1]
    events = {registers.CNT_UNDERFLOW: (np.array([29]), (0, 0))}
    assert control.expect_status(40, events).values == [0]


def test_commit_refuses_shadow_writes_until_apply():
    records = [write(2, 0x010, 10), write(5, 0x104, 1), write(8, 0x108, 100),
               write(11, 0x00C, 1), write(14, 0x104, 0), write(17, 0x00C, 1),
               write(1023, 0x100, 7), write(1024, 0x100, 7)]
    control = ControlModel(Params(), records, 5000, decisions=[0]).run()
    assert [err for _, err, _ in control.writes] == [0, 0, 0, 0, 1, 1, 1, 0]
    assert control.commits[0].candidates == [1024, 2048, 3072, 4096]
    assert control.commits[0].weights[0] == 16384


def test_swap_needs_host_loaded_bank():
    records = [write(5, 0x00C, 2), write(8, 0x600, 0x00003000), write(11, 0x400, 1),
               write(14, 0x00C, 2), write(17, 0x00C, 2)]
    control = control_with(records)
    assert [err for _, err, _ in control.writes] == [1, 0, 1, 0, 1]
    assert control.coef_bank == 1
    adapting = [write(5, 0x600, 0x00003000), write(8, 0x008, 0x11), write(11, 0x604, 1),
                write(14, 0x00C, 2), write(17, 0x008, 0x01), write(20, 0x00C, 2)]
    control = control_with(adapting)
    assert [err for _, err, _ in control.writes] == [0, 0, 1, 1, 0, 0]


# -----------------------------------------------------------------------------
# Trace check
# -----------------------------------------------------------------------------
def program():
    steps = [(10, "W", 0x010, 10, 0xF)]
    edge = 13
    for carrier, (freq, cls, budget) in enumerate(((0x02000000, 1, 3000), (0xF8000000, 2, 1500))):
        for offset, value in ((0x0, freq), (0x4, 1 | cls << 4), (0x8, budget)):
            steps.append((edge, "W", 0x100 + 0x20 * carrier + offset, value, 0xF))
            edge += 3
    steps += [(edge, "W", 0x014, 0x00042000, 0xF), (edge + 3, "W", 0x008, 0x3, 0xF),
              (edge + 6, "W", 0x00C, 0x1, 0xF), (edge + 9, "W", 0x104, 0, 0xF)]
    edge = 200
    rng = np.random.default_rng(RNG_SEED)
    for k in range(7):
        for lag in range(4):
            a_i = 15000 if (k, lag) == (0, 0) else int(rng.integers(-400, 400))
            a_q = int(rng.integers(-400, 400))
            steps.append((edge, "W", 0x600 + 4 * (8 * k + lag), (a_i & 0xFFFF) | (a_q & 0xFFFF) << 16, 0xF))
            edge += 3
    steps += [(2500, "W", 0x00C, 0x2, 0xF), (3500, "W", 0x01C, 0x2800, 0xF),
              (3503, "W", 0x008, 0xB, 0xF), (4500, "W", 0x008, 0xF, 0xF),
              (5200, "R", 0x028, 0, 0), (5203, "R", 0x084, 0, 0), (5206, "R", 0x08C, 0, 0),
              (5209, "R", 0x118, 0, 0), (5212, "R", 0x020, 0, 0)]
    return steps


@pytest.fixture(scope="module")
def samples():
    x_i, x_q = random_samples(SLOTS, 5000.0)
    tvalid = np.ones(SLOTS, dtype=bool)
    tvalid[[700, 701, 3000]] = False
    return x_i, x_q, tvalid


def make_trace(tmp_path, samples, name="run.trace", offset=-400, decisions=(), edit=None):
    params = Params()
    segment = generate(params, *samples, program(), offset=offset, decisions=decisions)
    path = tmp_path / name
    write_trace(path, segment, params, {"test": "selftest", "slots": SLOTS})
    if edit:
        lines = path.read_text().splitlines()
        path.write_text("\n".join(edit(lines)) + "\n")
    return str(path)


def test_generated_trace_exercises_the_chain(samples):
    segment = generate(Params(), *samples, program())
    assert segment.dac_valid.sum() > 1000
    reads = {record.addr: record.data for record in segment.apb if not record.write}
    assert reads[0x084] > 0 and reads[0x08C] > 0


def test_incremental_run_matches_full_run(samples):
    segment = build_segment(Params(), *samples, program())
    first = Evaluation(segment, Params(), [0])
    again = Evaluation(segment, Params(), [2], base=first)
    fresh = Evaluation(segment, Params(), [2])
    for name in ("out_i", "out_q", "removed_i", "removed_q"):
        assert np.array_equal(getattr(again.pass2, name), getattr(fresh.pass2, name))
    assert np.array_equal(again.resolution.out_i, fresh.resolution.out_i)
    assert np.array_equal(again.pass1.peaks["generator"], fresh.pass1.peaks["generator"])


def test_ready_follows_enable(tmp_path, samples):
    steps = [(100, "W", 0x008, 0x0, 0xF), (200, "W", 0x008, 0x1, 0xF), (203, "R", 0x080, 0, 0)]
    segment = generate(Params(), *samples, steps)
    assert segment.ready[101] and not segment.ready[102] and not segment.ready[201]
    assert segment.ready[202] and not segment.dac_valid[102 + 482]
    path = tmp_path / "enable.trace"
    write_trace(path, segment, Params(), {"test": "enable"})
    assert check_trace.main([str(path), "--quiet"]) == 0
    text = path.read_text().replace("\nI 150 0 1 0 0\n", "\nI 150 1 1 0 0\n")
    path.write_text(text)
    assert check_trace.main([str(path), "--quiet"]) == 1


def test_check_passes_own_trace(tmp_path, samples):
    assert check_trace.main([make_trace(tmp_path, samples), "--quiet"]) == 0


def test_check_finds_late_commit_and_switch(tmp_path, samples, capsys):
    path = make_trace(tmp_path, samples, offset=15, decisions=[2])
    assert check_trace.main([path]) == 0
    text = capsys.readouterr().out
    assert "applied at frame start 3072 (candidate 3 of 4)" in text
    assert "bank change at edge 2500: switch slot S=2515" in text


def test_check_reports_changed_sample(tmp_path, samples, capsys):
    def edit(lines):
        return [line + "1" if line.startswith("D 5000 1 ") else line for line in lines]
    assert check_trace.main([make_trace(tmp_path, samples, edit=edit)]) == 1
    assert "MISMATCH segment 0 edge 5000" in capsys.readouterr().out


def test_check_reports_wrong_pslverr(tmp_path, samples):
    def edit(lines):
        return [line[:-1] + "0" if line.startswith("A") and " W 104 " in line else line
                for line in lines]
    assert check_trace.main([make_trace(tmp_path, samples, edit=edit), "--quiet"]) == 1


def test_check_refuses_short_or_empty_traces(tmp_path, samples):
    def drop_tail(lines):
        return [line for line in lines if not (line.startswith("D ") and int(line.split()[1]) > 4000)]
    assert check_trace.main([make_trace(tmp_path, samples, "short.trace", edit=drop_tail), "--quiet"]) == 2

    def drop_dac(lines):
        return [line for line in lines if not line.startswith("D ")]
    assert check_trace.main([make_trace(tmp_path, samples, "none.trace", edit=drop_dac), "--quiet"]) == 2
    bad = tmp_path / "bad.trace"
    bad.write_text("P test x\nR\nI 0 1 1 4 4\nQ 1\n")
    assert check_trace.main([str(bad), "--quiet"]) == 2


# -----------------------------------------------------------------------------
# Measurements
# -----------------------------------------------------------------------------
def test_measurements_on_known_signals():
    pytest.importorskip("scipy")
    import measure

    count = 1 << 16
    tone = np.exp(2j * np.pi * 0.05 * np.arange(count))
    assert abs(measure.papr_db(tone)) < 1e-9
    assert measure.carrier_evm(tone, tone, 480e6, 24e6, 9.6e6) == 0.0
    assert abs(measure.carrier_evm(tone, 1.01 * tone, 480e6, 24e6, 9.6e6) - 1.0) < 1e-6
    assert measure.adjacent_channel_db(tone, 480e6, 24e6, 9.6e6) < -40
    carriers = [(24e6, 9.6e6)]
    spill = tone + 1e-2 * np.exp(2j * np.pi * 0.3 * np.arange(count))
    assert -45 < measure.out_of_band_dbc(tone, spill, 480e6, carriers) < -15
