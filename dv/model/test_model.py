# =============================================================================
# test_model.py : self-tests of the reference model and trace check
# =============================================================================

import numpy as np
import pytest

import struct

import alignment
import check_trace
import cfr_float
import fairshare
import newton_ref
import newton_trace
import registers
import readback
import tracefile
from scipy import signal as scipy_signal
from actuator import basis_terms, identity_set, volterra
from adaptation import judge
from cfr import Contexts, run_pass
from fixedpoint import cordic_vector
from pulse import (
    COS_TABLE, SIN_TABLE, SYMBOL_RATES_MSPS, carrier_weights, composite_pulse, full_pulse,
)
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
    0x020: 0x00000000, 0x024: 0x00000000, 0x028: 0x00000000, 0x02C: 0x01000108,
    0x030: 0x7FFF0100, 0x034: 0x8FF6CB59, 0x040: 0x0CCD8000, 0x044: 0x00008000, 0x048: 0x00040201,
    0x04C: 0x00000080, 0x050: 0x80208000, 0x054: 0x00000000, 0x058: 0x00000000,
    0x05C: 0x00000000, 0x080: 0x00000000, 0x0B4: 0x00000000, 0x0B8: 0x00000000,
    0x100: 0x00000000,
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
    records = [read(3, 0x038), read(6, 0x140), read(9, 0x404), read(10, 0x0BC),
               write(12, 0x000, 1),
               write(15, 0x10C, 1), write(18, 0x018, 1)]
    control = control_with(records, params)
    assert [err for _, err, _ in control.reads] == [1, 1, 1, 1]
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
               write(1023, 0x100, 7), write(1024, 0x100, 7), write(1027, 0x100, 7)]
    control = ControlModel(Params(), records, 5000, decisions=[0]).run()
    assert [err for _, err, _ in control.writes] == [0, 0, 0, 0, 1, 1, 1, 1, 0]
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
    def nudge(line):
        fields = line.split()
        value = int(fields[-1])
        fields[-1] = str(value - 1 if value == 32767 else value + 1)
        return " ".join(fields)

    def edit(lines):
        return [nudge(line) if line.startswith("D 5000 1 ") else line for line in lines]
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


# -----------------------------------------------------------------------------
# Newton step reference
# -----------------------------------------------------------------------------
LAMBDA_FLOOR = 2.0 ** -9


def hermitian_gram(columns):
    gram = columns.conj().T @ columns
    return gram.real, gram.imag


def test_step_of_a_diagonal_gram_is_known():
    diagonal = np.array([4e6, 9e8, 2.5e5, 1e10])
    wanted = np.array([0.5 - 0.25j, -1.0j, 2.0, 0.125 + 0.5j])
    rhs = diagonal * wanted
    solution = newton_ref.solve_reference(np.diag(diagonal), np.zeros((4, 4)), rhs.real,
                                          rhs.imag, 0)
    assert solution.lam == LAMBDA_FLOOR
    assert np.allclose(solution.delta, wanted / (1.0 + LAMBDA_FLOOR), rtol=1e-12, atol=0)


def test_step_solves_the_equilibrated_regularized_system():
    rng = np.random.default_rng(RNG_SEED)
    basis = rng.integers(-3000, 3000, (400, 6)) + 1j * rng.integers(-3000, 3000, (400, 6))
    basis[:, 3] *= 20
    r_re, r_im = hermitian_gram(basis)
    wanted = rng.normal(size=6) + 1j * rng.normal(size=6)
    rhs = (r_re + 1j * r_im) @ wanted
    solution = newton_ref.solve_reference(r_re, r_im, rhs.real, rhs.imag, 1 << 20)
    assert solution.lam == 2.0 ** -4
    scale = solution.scale
    system = scale[:, None] * (r_re + 1j * r_im) * scale[None, :] + solution.lam * np.eye(6)
    assert np.allclose(system @ (solution.delta / scale), scale * rhs, rtol=1e-12, atol=1e-9)
    small = newton_ref.solve_reference(r_re, r_im, rhs.real, rhs.imag, 0)
    assert np.linalg.norm(small.delta - wanted) / np.linalg.norm(wanted) < 0.05


def test_zero_and_tiny_columns_are_left_out():
    rng = np.random.default_rng(RNG_SEED)
    basis = rng.normal(size=(300, 6)) + 1j * rng.normal(size=(300, 6))
    basis[:, 2] = 0
    r_re, r_im = hermitian_gram(basis)
    largest = r_re.diagonal().max()
    rhs = rng.normal(size=6) + 1j * rng.normal(size=6)
    for power, kept in ((-21, False), (-19, True)):
        scaled = basis.copy()
        scaled[:, 4] *= np.sqrt(2.0 ** power * largest / r_re[4, 4])
        s_re, s_im = hermitian_gram(scaled)
        solution = newton_ref.solve_reference(s_re, s_im, rhs.real, rhs.imag, 0)
        assert solution.scale[2] == 0 and solution.delta[2] == 0
        assert (solution.scale[4] != 0) == kept
        if not kept:
            assert solution.delta[4] == 0
            rest = [0, 1, 3, 5]
            reduced = newton_ref.solve_reference(s_re[np.ix_(rest, rest)], s_im[np.ix_(rest, rest)],
                                                 rhs.real[rest], rhs.imag[rest], 0)
            assert np.allclose(solution.delta[rest], reduced.delta, rtol=1e-12)


def test_near_singular_pair_is_held_by_the_lambda_floor():
    rng = np.random.default_rng(RNG_SEED)
    basis = rng.integers(-2000, 2000, (1024, 8)) + 1j * rng.integers(-2000, 2000, (1024, 8))
    basis[:, 5] = basis[:, 4] + rng.integers(-1, 2, 1024)
    r_re, r_im = hermitian_gram(basis)
    rhs = basis.conj().T @ (rng.normal(size=1024) * 300)
    solution = newton_ref.solve_reference(r_re, r_im, rhs.real, rhs.imag, 1)
    assert solution.lam == LAMBDA_FLOOR
    assert solution.pivots.min() >= LAMBDA_FLOOR * (1 - 1e-9)
    assert solution.condition < 1.5e4
    step = newton_ref.solve_binary32(r_re, r_im, rhs.real, rhs.imag, 1)
    assert newton_ref.normalized_error_db(step, solution.delta) < newton_ref.TARGET_DB


def test_error_signal_rounds_and_saturates():
    e_i, e_q = newton_ref.error_signal([0, 0, 0, -32768], [0, 0, 0, 0],
                                       [3, -3, 5, 32767], [0, 0, 0, 0], 8192, 0)
    assert list(e_i) == [-2, 1, -3, -32768]
    e_i, e_q = newton_ref.error_signal([10], [20], [100], [-50], 0, 16384)
    assert (e_i[0], e_q[0]) == (10 - 50, 20 - 100)


def test_gram_and_gradient_are_exact():
    params = Params(order=3, memory=2, capture=1024)
    u_i, u_q = random_samples(params.capture + 8, 9000.0)
    e_i, e_q = random_samples(params.capture + 8, 700.0, seed=RNG_SEED + 1)
    terms = [(list(map(int, i)), list(map(int, q))) for i, q in basis_terms(u_i, u_q, 3)]
    phi_re, phi_im = newton_ref.columns(u_i, u_q, 3, 2)
    r_re, r_im = newton_ref.gram(phi_re, phi_im)
    g_re, g_im = newton_ref.gradient(phi_re, phi_im, e_i, e_q)
    for p, (k_p, m_p) in enumerate([(k, m) for k in range(3) for m in range(2)]):
        for q, (k_q, m_q) in enumerate([(k, m) for k in range(3) for m in range(2)]):
            total = 0
            for n in range(8, params.capture + 8):
                a = complex(terms[k_p][0][n - m_p], terms[k_p][1][n - m_p])
                b = complex(terms[k_q][0][n - m_q], terms[k_q][1][n - m_q])
                total += a.conjugate() * b
            assert (r_re[p, q], r_im[p, q]) == (total.real, total.imag)
        gradient = sum(complex(terms[k_p][0][n - m_p], -terms[k_p][1][n - m_p])
                       * complex(int(e_i[n]), int(e_q[n])) for n in range(8, params.capture + 8))
        assert (g_re[p], g_im[p]) == (gradient.real, gradient.imag)
    energy, power = newton_ref.powers(u_i, u_q, e_i, e_q)
    assert energy == sum(int(e_i[n]) ** 2 + int(e_q[n]) ** 2 for n in range(8, 1032))
    assert power == sum(int(u_i[n]) ** 2 + int(u_q[n]) ** 2 for n in range(8, 1032))


def test_candidate_rounds_in_binary32():
    coef_i, coef_q = identity_set(2, 2)
    delta = np.array([0.25 + 0.5j, 0, -0.001, 2.5 / 1024 + 3.5j / 1024], dtype=np.complex64)
    new_i, new_q = newton_ref.candidate(coef_i, coef_q, delta, 0x4000, 1, 2, 2)
    assert new_i.tolist() == [[17408, 0], [-1, 2]]
    assert new_q.tolist() == [[2048, 0], [0, 4]]
    new_i, _ = newton_ref.candidate(coef_i, coef_q, np.full(4, 8.0), 0x7FFF, 0, 2, 2)
    assert new_i.tolist() == [[32767, 32767], [32767, 32767]]


# -----------------------------------------------------------------------------
# Newton check points in a trace
# -----------------------------------------------------------------------------
STEP_PARAMS = Params(capture=1024)
STEP_SLOTS = 7600


def plant_capture(depth, rms, seed=RNG_SEED):
    """Capture of a mildly compressing plant: u, the aligned y and gi in Q2.14."""
    rng = np.random.default_rng(seed)
    count = depth + 8
    x = rng.normal(size=count) + 1j * rng.normal(size=count)
    x = np.convolve(x, np.ones(4), mode="same")
    x *= rms * 32768 / np.sqrt(np.mean(np.abs(x) ** 2))
    u = np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64)
    unit = (u[0] + 1j * u[1]) / 32768
    out = 0.9 * np.exp(0.2j) * (unit - 0.15 * unit * np.abs(unit) ** 2)
    y = np.round(out.real * 32768).astype(np.int64), np.round(out.imag * 32768).astype(np.int64)
    u_c = u[0] + 1j * u[1]
    y_c = y[0] + 1j * y[1]
    inverse = 16384 * np.vdot(u_c[8:], u_c[8:]) / np.vdot(u_c[8:], y_c[8:])
    return u, y, (int(round(inverse.real)), int(round(inverse.imag)))


def word(i, q):
    return (int(i) & 0xFFFF) | (int(q) & 0xFFFF) << 16


def step_trace(tmp_path, kind="step", edit_step=None, drop_reads=0, gi_offset=(0, 0), later=(),
               delay=None, held=(), held_capture="gram", powers=None):
    """Trace of one check point. held holds (address, word) reads after it, which end with
    an N held record for a capture of the kind held_capture, and later the reads after
    those, which end with an N reject record. powers gives the power registers read at
    the check point, by address, the model's E_t and P_t of an eval check point aside."""
    params = STEP_PARAMS
    u, y, gi = plant_capture(params.capture, 0.2)
    gi = (gi[0] + gi_offset[0], gi[1] + gi_offset[1])
    reference = newton_ref.StepCheck(params, u, y, gi, 0)
    delta = newton_ref.solve_binary32(*reference.r, *reference.g, 0)
    if edit_step:
        delta = edit_step(delta.copy())
    committed = identity_set(params.order, params.memory)
    mu_reset = readback.RESET_VALUES[registers.ADDR_ADP_CFG] & 0xFFFF
    written = newton_ref.candidate(*committed, delta, mu_reset, 0, params.order, params.memory)

    reads = []
    steps = [(20, "W", 0x008, 0x51, 0xF)]
    edge = 40
    for memory, (part_i, part_q) in ((0, u), (2, y)):
        steps.append((edge, "W", 0x800, memory << 16, 0xF))
        edge += 3
        for i, q in list(zip(part_i, part_q))[drop_reads:]:
            steps.append((edge, "R", 0x804, 0, 0))
            reads.append(word(i, q))
            edge += 3
    singles = [(0x060, word(*gi)), (0x028, 0), (0x054, 0)]
    if delay is not None:
        singles.append((0x06C, delay))
    read_powers = dict(RESET_POWERS if powers is None else powers)
    if kind == "eval":
        read_powers[0x05C] = newton_ref.binary32_bits(float(reference.energy))
        read_powers[0x068] = newton_ref.binary32_bits(float(reference.power))
    singles += sorted(read_powers.items())
    for column, value in enumerate(delta):
        singles += [(0x900 + 8 * column, newton_ref.binary32_bits(value.real)),
                    (0x904 + 8 * column, newton_ref.binary32_bits(value.imag))]
    for bank, (coef_i, coef_q) in ((0, committed), (1, written)):
        for k in range(params.order):
            for lag in range(params.memory):
                singles.append((0x400 + 0x200 * bank + 4 * (8 * k + lag),
                                word(coef_i[k, lag], coef_q[k, lag])))
    def read_all(edge, pairs):
        for addr, value in pairs:
            steps.append((edge, "R", addr, 0, 0))
            reads.append(value)
            edge += 3
        return edge

    edge = read_all(edge, singles)
    additions = {edge: ["N %d %s" % (edge, kind)]}
    if held:
        edge = read_all(edge + 300, held)
        additions[edge] = ["N %d held %s" % (edge, held_capture)]
    if later:
        edge = read_all(edge + 300, later)
        additions[edge] = ["N %d reject" % edge]

    x_i, x_q = random_samples(STEP_SLOTS, 3000.0)
    segment = generate(params, x_i, x_q, np.ones(STEP_SLOTS, dtype=bool), steps, read_data=reads)
    path = tmp_path / ("%s.trace" % kind)
    write_trace(path, segment, params, {"test": kind, "slots": STEP_SLOTS}, additions=additions)
    return str(path)


def test_step_check_point_passes_a_conforming_step(tmp_path, capsys):
    assert check_trace.main([step_trace(tmp_path)]) == 0
    text = capsys.readouterr().out
    assert "meets the -50 dB target" in text
    assert "candidate in bank 1 matches" in text
    assert newton_ref.main([step_trace(tmp_path)]) == 0


def test_step_check_point_finds_a_wrong_step(tmp_path, capsys):
    def bend(delta):
        delta[3] += 0.01 * np.linalg.norm(delta)
        return delta
    assert check_trace.main([step_trace(tmp_path, edit_step=bend)]) == 1
    assert "MISSES the -50 dB target" in capsys.readouterr().out


def test_step_check_point_needs_the_whole_capture(tmp_path, capsys):
    assert check_trace.main([step_trace(tmp_path, drop_reads=1), "--quiet"]) == 2


def test_gain_inverse_is_rounded_and_saturated():
    def capture(u, y):
        pad = [0] * newton_ref.HISTORY
        return ([*pad, *(int(v.real) for v in u)], [*pad, *(int(v.imag) for v in u)],
                [*pad, *(int(v.real) for v in y)], [*pad, *(int(v.imag) for v in y)])
    assert newton_ref.gain_inverse(*capture([300, 200j], [300, 200j])) == (16384, 0)
    assert newton_ref.gain_inverse(*capture([300, 200j], [300j, -200])) == (0, -16384)
    # 16384 * 9/21 = 7021.71 and 16384 * 9/(-21j) = 7021.71j
    assert newton_ref.gain_inverse(*capture([3], [7])) == (7022, 0)
    assert newton_ref.gain_inverse(*capture([3], [-7j])) == (0, 7022)
    # P = 3 and Ag = 32768 give 1.5, a tie, rounded up
    ties = capture([1, 1, 1], [10923, 10923, 10922])
    assert newton_ref.gain_inverse(*ties) == (2, 0)
    assert newton_ref.gain_inverse(*capture([1, 1, 1], [-10923, -10923, -10922])) == (-1, 0)
    # 2.0 and -2.1 lie beyond Q2.14
    assert newton_ref.gain_inverse(*capture([400, -400], [200, -200])) == (32767, 0)
    assert newton_ref.gain_inverse(*capture([400, -400], [-190, 190])) == (-32768, 0)
    assert newton_ref.gain_inverse(*capture([400], [0])) is None
    # binary32 can round the tie of 1.5 either way, but 7021.71 only up
    assert newton_ref.gain_inverse_choices(*ties) == ((1, 2), (0,))
    assert newton_ref.gain_inverse_choices(*capture([3], [7])) == ((7022,), (0,))


@pytest.mark.parametrize("gi_offset", [(1, 0), (0, -1), (-1, 1)])
def test_step_check_point_takes_a_gain_inverse_one_lsb_off(tmp_path, capsys, gi_offset):
    assert check_trace.main([step_trace(tmp_path, gi_offset=gi_offset)]) == 0
    assert "within 1 LSB of P/Ag" in capsys.readouterr().out


# gi is held within one LSB of a binary32 P/Ag of the final y, so a wrong gi is first seen
# two LSB off.
@pytest.mark.parametrize("gi_offset", [(2, 0), (0, -2), (1, 2)])
def test_step_check_point_finds_a_wrong_gain_inverse(tmp_path, capsys, gi_offset):
    assert check_trace.main([step_trace(tmp_path, gi_offset=gi_offset)]) == 1
    text = capsys.readouterr().out
    assert "ADP_GINV at segment 0" in text
    assert "2 LSB from P/Ag" in text


# -----------------------------------------------------------------------------
# Delay fit and error power at the fitted delay
# -----------------------------------------------------------------------------
def delayed_capture(depth, delay, rms=5000.0, noise=0.0, seed=RNG_SEED):
    """u and raw feedback of one periodic band-limited signal, the feedback delayed by delay
    samples from its nominal partner, turned, scaled to 14 bits and quantized."""
    rng = np.random.default_rng(seed)
    length = depth + alignment.RAW_EXTRA
    bins = np.fft.fftfreq(length)
    spectrum = (rng.normal(size=length) + 1j * rng.normal(size=length)) * (np.abs(bins) < 0.08)

    def signal_at(times):
        return np.exp(2j * np.pi * np.outer(times, bins * length / length)) @ spectrum

    u = signal_at(np.arange(depth + 8, dtype=np.float64))
    scale = rms / np.sqrt(np.mean(np.abs(u) ** 2))
    u = np.round(u * scale)
    raw = signal_at(np.arange(length) - alignment.NOMINAL_LAG - delay) * scale
    raw = raw * 0.71 / 4 * np.exp(0.9j)
    raw += noise * (rng.normal(size=length) + 1j * rng.normal(size=length))
    raw = np.round(raw)
    return (u.real.astype(np.int64), u.imag.astype(np.int64),
            raw.real.astype(np.int64), raw.imag.astype(np.int64))


def test_interpolation_at_whole_delays_returns_the_raw_samples():
    _, _, f_i, f_q = delayed_capture(1024, 0.0)
    y_i, y_q = alignment.interpolate(f_i, f_q, 3 * alignment.DELAY_ONE, 1032)
    assert np.array_equal(y_i, 4 * f_i[43:43 + 1032])
    assert np.array_equal(y_q, 4 * f_q[43:43 + 1032])
    y_i, _ = alignment.interpolate(np.full(1200, 9000), np.zeros(1200), 100, 1032)
    assert (y_i == 32767).all()
    with pytest.raises(ValueError):
        alignment.interpolate(f_i, f_q, -40 * alignment.DELAY_ONE, 1032)


@pytest.mark.parametrize("delay, start", [(2.3, None), (-5.71, -1300), (11.02, 2800)])
def test_settled_delay_is_the_plant_delay(delay, start):
    u_i, u_q, f_i, f_q = delayed_capture(1024, delay, noise=0.6)
    assert abs(alignment.coarse_delay(u_i, u_q, f_i, f_q) - 256 * delay) < 64
    fit = alignment.settle(u_i, u_q, f_i, f_q, start)
    assert fit.settled
    assert abs(fit.delay - 256 * delay) <= 1
    assert fit.path[-1] == fit.delay
    near = [alignment.energy_at(u_i, u_q, f_i, f_q, fit.delay + offset) for offset in (-3, 3)]
    assert fit.energy < min(near)


def test_error_power_is_that_of_section_7_3():
    u_i, u_q, f_i, f_q = delayed_capture(1024, 1.5, noise=2.0)
    y_i, y_q = alignment.interpolate(f_i, f_q, 384, 1032)
    energy, gi = alignment.error_power(u_i, u_q, y_i, y_q)
    assert gi == newton_ref.gain_inverse(u_i, u_q, y_i, y_q)
    e_i, e_q = newton_ref.error_signal(u_i, u_q, y_i, y_q, *gi)
    assert energy == int(sum(int(a) ** 2 + int(b) ** 2 for a, b in zip(e_i[8:], e_q[8:])))
    y_g = (y_i + 1j * y_q) * (gi[0] + 1j * gi[1]) / 16384
    assert energy == pytest.approx(np.sum(np.abs((u_i + 1j * u_q - y_g)[8:]) ** 2), rel=0.05)


ALIGN_SLOTS = 3000
ALIGN_FRAME = 1024
ALIGN_DELAY = 2.37


def align_trace(tmp_path, scale=1.0, name="align"):
    """A reference capture at frame start 1024 with its E, P and ADP_DELAY read and marked,
    the feedback port recorded at every edge. scale multiplies the E read."""
    params = STEP_PARAMS
    rng = np.random.default_rng(RNG_SEED)
    bins = np.fft.fftfreq(4096)
    spectrum = (rng.normal(size=4096) + 1j * rng.normal(size=4096)) * (np.abs(bins) < 0.08)

    def signal_at(times):
        return np.exp(2j * np.pi * np.outer(times, bins)) @ spectrum

    x = signal_at(np.arange(ALIGN_SLOTS, dtype=np.float64))
    level = 5000.0 / np.sqrt(np.mean(np.abs(x) ** 2))
    x = np.round(x * level)
    lead = newton_trace.RAW_LEAD + 128 + alignment.NOMINAL_LAG
    feedback = signal_at(np.arange(ALIGN_SLOTS) - lead - ALIGN_DELAY) * level * 0.71 / 4
    feedback = np.round(feedback * np.exp(-1.1j) + 0.6 * rng.normal(size=ALIGN_SLOTS))

    size = params.capture + 8
    u_i = x.real[ALIGN_FRAME:ALIGN_FRAME + size].astype(np.int64)
    u_q = x.imag[ALIGN_FRAME:ALIGN_FRAME + size].astype(np.int64)
    first = ALIGN_FRAME + newton_trace.RAW_LEAD + 128
    raw = slice(first, first + params.capture + alignment.RAW_EXTRA)
    fit = alignment.settle(u_i, u_q, feedback.real[raw].astype(np.int64),
                           feedback.imag[raw].astype(np.int64),
                           int(round(256 * ALIGN_DELAY)) + 3)
    power = int(np.sum(u_i[8:] ** 2 + u_q[8:] ** 2))
    reads = [newton_ref.binary32_bits(fit.energy * scale), newton_ref.binary32_bits(power),
             fit.delay + 3]
    steps = [(10, "W", 0x010, 10, 0xF), (20, "W", 0x008, 0x31, 0xF)]
    steps += [(2600 + 3 * index, "R", addr, 0, 0) for index, addr in enumerate((0x058, 0x064,
                                                                               0x06C))]
    segment = generate(params, x.real.astype(np.int64), x.imag.astype(np.int64),
                       np.ones(ALIGN_SLOTS, dtype=bool), steps, read_data=reads)
    additions = {edge: ["F %d 1 %d %d" % (edge, feedback.real[edge], feedback.imag[edge])]
                 for edge in range(ALIGN_SLOTS)}
    additions[2700].append("K 2700 reference 900 1500")
    path = tmp_path / ("%s.trace" % name)
    write_trace(path, segment, params, {"test": name, "slots": ALIGN_SLOTS}, additions=additions)
    return str(path), fit


def test_alignment_check_passes_e_of_the_fitted_delay(tmp_path, capsys):
    path, fit = align_trace(tmp_path)
    assert abs(fit.delay - 256 * ALIGN_DELAY) <= 1
    assert check_trace.main([path]) == 0
    text = capsys.readouterr().out
    assert "frame start %d" % ALIGN_FRAME in text
    assert "ratio 1.0000" in text


@pytest.mark.parametrize("scale, code", [(1.009, 0), (1.012, 1), (0.985, 1)])
def test_alignment_check_fails_beyond_a_fifth_of_margin(tmp_path, capsys, scale, code):
    path, _ = align_trace(tmp_path, scale)
    assert check_trace.main([path, "--quiet"]) == code


def test_alignment_check_needs_the_feedback_records(tmp_path, capsys):
    path, _ = align_trace(tmp_path)
    text = "".join(line for line in open(path) if not line.startswith("F ") or
                   int(line.split()[1]) < 2000)
    (tmp_path / "short.trace").write_text(text)
    assert check_trace.main([str(tmp_path / "short.trace")]) == 2
    assert "no F records for the raw feedback" in capsys.readouterr().out


REJECT_DELAY = 0x0000036A
RESET_POWERS = {0x058: 0, 0x05C: 0, 0x064: 0, 0x068: 0}
POWER_READS = sorted(RESET_POWERS.items())


def test_reject_check_point_keeps_the_accepted_results(tmp_path, capsys):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = ([(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS) * 2
    assert check_trace.main([step_trace(tmp_path, delay=REJECT_DELAY, later=later)]) == 0
    text = capsys.readouterr().out
    assert "2 reads of ADP_GINV hold" in text
    assert "2 reads of ADP_DELAY hold" in text


def test_reject_check_point_keeps_the_gain_inverse_as_read(tmp_path, capsys):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = [(0x060, word(gi[0] + 1, gi[1])), (0x06C, REJECT_DELAY)] + POWER_READS
    path = step_trace(tmp_path, delay=REJECT_DELAY, later=later, gi_offset=(1, 0))
    assert check_trace.main([path]) == 0
    assert "1 reads of ADP_GINV hold %08x" % word(gi[0] + 1, gi[1]) in capsys.readouterr().out
    later[0] = (0x060, word(*gi))
    path = step_trace(tmp_path, delay=REJECT_DELAY, later=later, gi_offset=(1, 0))
    assert check_trace.main([path, "--quiet"]) == 1


@pytest.mark.parametrize("changed", [0, 1])
def test_reject_check_point_finds_an_overwritten_result(tmp_path, capsys, changed):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = [(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS
    addr, value = later[changed]
    later.append((addr, value + 1))
    assert check_trace.main([step_trace(tmp_path, delay=REJECT_DELAY, later=later)]) == 1
    name = ("ADP_GINV", "ADP_DELAY")[changed]
    assert "%s at segment 0" % name in capsys.readouterr().out


def test_reject_check_point_needs_its_reads(tmp_path, capsys):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = [(0x060, word(*gi))] + POWER_READS
    assert check_trace.main([step_trace(tmp_path, delay=REJECT_DELAY, later=later)]) == 2
    later = [(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS
    assert check_trace.main([step_trace(tmp_path, later=later), "--quiet"]) == 2


def test_reject_check_point_before_any_capture_expects_reset_values(tmp_path):
    params = STEP_PARAMS
    x_i, x_q = random_samples(STEP_SLOTS, 3000.0)
    for value, code in ((0, 0), (0x100, 1)):
        steps = [(20, "W", 0x008, 0x31, 0xF), (400, "R", 0x060, 0, 0), (403, "R", 0x06C, 0, 0)]
        steps += [(406 + 3 * index, "R", addr, 0, 0) for index, (addr, _) in enumerate(POWER_READS)]
        segment = generate(params, x_i, x_q, np.ones(STEP_SLOTS, dtype=bool), steps,
                           read_data=[0, value, 0, 0, 0, 0])
        path = tmp_path / ("reset%d.trace" % code)
        write_trace(path, segment, params, {"test": "reject", "slots": STEP_SLOTS},
                    additions={420: ["N 420 reject"]})
        assert check_trace.main([str(path), "--quiet"]) == code


HELD_GINV = 0x1C402A10
HELD_DELAY = 0x0000046B


def test_held_check_point_replaces_the_kept_results(tmp_path, capsys):
    held = [(0x060, HELD_GINV), (0x06C, HELD_DELAY)] + POWER_READS
    later = held * 2
    path = step_trace(tmp_path, delay=REJECT_DELAY, held=held, later=later)
    assert check_trace.main([path]) == 0
    text = capsys.readouterr().out
    assert "2 reads of ADP_GINV hold %08x" % HELD_GINV in text
    assert "2 reads of ADP_DELAY hold %08x" % HELD_DELAY in text


@pytest.mark.parametrize("changed", [0, 1])
def test_held_check_point_finds_the_older_results(tmp_path, capsys, changed):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    held = [(0x060, HELD_GINV), (0x06C, HELD_DELAY)] + POWER_READS
    later = list(held)
    later[changed] = ((0x060, word(*gi)), (0x06C, REJECT_DELAY))[changed]
    path = step_trace(tmp_path, delay=REJECT_DELAY, held=held, later=later)
    assert check_trace.main([path]) == 1
    name = ("ADP_GINV", "ADP_DELAY")[changed]
    assert "%s at segment 0" % name in capsys.readouterr().out


def test_held_check_point_needs_its_reads(tmp_path):
    held = [(0x060, HELD_GINV)] + POWER_READS
    later = [(0x060, HELD_GINV), (0x06C, HELD_DELAY)] + POWER_READS
    path = step_trace(tmp_path, delay=REJECT_DELAY, held=held, later=later)
    assert check_trace.main([path, "--quiet"]) == 2


HELD_EREF = 0x4B1C2A30
HELD_PREF = 0x4D0A1B2C
HELD_RESULTS = [(0x060, HELD_GINV), (0x06C, HELD_DELAY)]


def test_reject_check_point_keeps_the_power_registers(tmp_path, capsys):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = ([(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS) * 2
    assert check_trace.main([step_trace(tmp_path, delay=REJECT_DELAY, later=later)]) == 0
    text = capsys.readouterr().out
    for name in ("ADP_EREF", "ADP_ETRIAL", "ADP_PREF", "ADP_PTRIAL"):
        assert "2 reads of %s hold 00000000 from the value read before" % name in text


@pytest.mark.parametrize("addr, name", [(0x058, "ADP_EREF"), (0x05C, "ADP_ETRIAL"),
                                        (0x064, "ADP_PREF"), (0x068, "ADP_PTRIAL")])
def test_reject_check_point_finds_a_written_power_register(tmp_path, capsys, addr, name):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = [(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS + [(addr, 0x3F800000)]
    assert check_trace.main([step_trace(tmp_path, delay=REJECT_DELAY, later=later)]) == 1
    assert "%s at segment 0 edge" % name in capsys.readouterr().out


def test_reject_check_point_needs_the_power_registers(tmp_path, capsys):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = [(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS[:3]
    assert check_trace.main([step_trace(tmp_path, delay=REJECT_DELAY, later=later)]) == 2
    assert "ADP_PTRIAL not read since the previous check point" in capsys.readouterr().out


def test_power_registers_unknown_at_the_check_point_are_not_covered(tmp_path, capsys):
    _, _, gi = plant_capture(STEP_PARAMS.capture, 0.2)
    later = [(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS
    path = step_trace(tmp_path, delay=REJECT_DELAY, later=later, powers={0x058: 0})
    assert check_trace.main([path]) == 2
    assert "ADP_ETRIAL unknown" in capsys.readouterr().out


def test_held_reference_capture_replaces_the_reference_powers(tmp_path, capsys):
    held = HELD_RESULTS + [(0x058, HELD_EREF), (0x05C, 0), (0x064, HELD_PREF), (0x068, 0)]
    later = list(held)
    path = step_trace(tmp_path, delay=REJECT_DELAY, held=held, later=later,
                      held_capture="reference")
    assert check_trace.main([path]) == 0
    text = capsys.readouterr().out
    assert "ADP_EREF %08x taken as read" % HELD_EREF in text
    assert "1 reads of ADP_PREF hold %08x" % HELD_PREF in text


@pytest.mark.parametrize("capture, addr, name", [("reference", 0x05C, "ADP_ETRIAL"),
                                                 ("reference", 0x068, "ADP_PTRIAL"),
                                                 ("gram", 0x058, "ADP_EREF"),
                                                 ("gram", 0x064, "ADP_PREF")])
def test_held_check_point_finds_a_written_power_register(tmp_path, capsys, capture, addr, name):
    held = HELD_RESULTS + POWER_READS + [(addr, HELD_EREF)]
    path = step_trace(tmp_path, delay=REJECT_DELAY, held=held, held_capture=capture)
    assert check_trace.main([path]) == 1
    assert "%s at segment 0 edge" % name in capsys.readouterr().out


def test_held_reference_capture_needs_the_reference_powers(tmp_path):
    held = HELD_RESULTS + [(0x05C, 0), (0x064, HELD_PREF), (0x068, 0)]
    path = step_trace(tmp_path, delay=REJECT_DELAY, held=held, held_capture="reference")
    assert check_trace.main([path, "--quiet"]) == 2


def test_eval_check_point_keeps_the_model_trial_powers(tmp_path, capsys):
    params = STEP_PARAMS
    u, y, gi = plant_capture(params.capture, 0.2)
    reference = newton_ref.StepCheck(params, u, y, gi, 0)
    energy = newton_ref.binary32_bits(float(reference.energy))
    later = [(0x060, word(*gi)), (0x06C, REJECT_DELAY)] + POWER_READS
    later = [(addr, energy if addr == 0x05C else value) for addr, value in later]
    later = [(addr, newton_ref.binary32_bits(float(reference.power)) if addr == 0x068 else value)
             for addr, value in later]
    path = step_trace(tmp_path, kind="eval", delay=REJECT_DELAY, later=later)
    assert check_trace.main([path]) == 0
    assert "hold %08x from the model" % energy in capsys.readouterr().out
    later = [(addr, value + 1 if addr == 0x05C else value) for addr, value in later]
    path = step_trace(tmp_path, kind="eval", delay=REJECT_DELAY, later=later)
    assert check_trace.main([path, "--quiet"]) == 1


def test_held_record_names_its_capture(tmp_path):
    path = step_trace(tmp_path, delay=REJECT_DELAY, held=HELD_RESULTS + POWER_READS)
    text = open(path).read().replace(" held gram", " held")
    (tmp_path / "bare.trace").write_text(text)
    with pytest.raises(tracefile.TraceError, match="malformed N record"):
        tracefile.read_trace(str(tmp_path / "bare.trace"))


def test_eval_check_point_compares_powers(tmp_path, capsys):
    path = step_trace(tmp_path, kind="eval")
    assert check_trace.main([path]) == 0
    assert "E_t" in capsys.readouterr().out
    lines = []
    for line in open(path).read().splitlines():
        fields = line.split()
        if fields[:1] == ["A"] and fields[2:4] == ["R", "05c"]:
            fields[4] = "%08x" % (int(fields[4], 16) + 1)
        lines.append(" ".join(fields))
    (tmp_path / "eval_bad.trace").write_text("\n".join(lines) + "\n")
    assert check_trace.main([str(tmp_path / "eval_bad.trace"), "--quiet"]) == 1


# -----------------------------------------------------------------------------
# DAC check while the engine adapts
# -----------------------------------------------------------------------------
ADAPT_SLOTS = 9000


def random_set(rng, params):
    coef_i = rng.integers(-300, 300, (params.order, params.memory))
    coef_q = rng.integers(-300, 300, (params.order, params.memory))
    coef_i[0, 0] = 15000 + rng.integers(-500, 500)
    return coef_i, coef_q


def bank_words(bank, coef, params, edge, kind):
    steps, words = [], []
    for k in range(params.order):
        for lag in range(params.memory):
            value = word(coef[0][k, lag], coef[1][k, lag])
            steps.append((edge, kind, 0x400 + 0x200 * bank + 4 * (8 * k + lag),
                          value if kind == "W" else 0, 0xF if kind == "W" else 0))
            words.append(value)
            edge += 3
    return steps, words


def adaptation_trace(tmp_path, mode):
    """Host set swapped in, then ADAPT_EN and three sets in use, two of them read back."""
    params = Params(capture=1024)
    rng = np.random.default_rng(RNG_SEED)
    sets = [random_set(rng, params) for _ in range(3)]
    loads, _ = bank_words(1, sets[0], params, 100, "W")
    first, first_words = bank_words(1, sets[1], params, 1000, "R")
    second, second_words = bank_words(0, sets[2], params, 3500, "R")
    steps = [(10, "W", 0x010, 10, 0xF)] + loads + [(190, "W", 0x00C, 2, 0xF),
                                                  (500, "W", 0x008, 0x11, 0xF)] + first + second
    runs = [(0, 0), (2000, 1), (3100, 0), (4000, 2)]
    bypass = None
    if mode == "bypass":
        steps += [(2800, "W", 0x008, 0x15, 0xF), (3600, "W", 0x008, 0x11, 0xF)]
        runs = [(0, 0), (2000, 1), (2450, 0), (4000, 2)]
        bypass = (2500, 3300)

    x_i, x_q = random_samples(ADAPT_SLOTS, 6000.0)
    segment = generate(params, x_i, x_q, np.ones(ADAPT_SLOTS, dtype=bool), steps,
                       read_data=first_words + second_words)
    terms = basis_terms(segment.in_i, segment.in_q, params.order)
    outputs = [volterra(terms, coef_i, coef_q, 0, ADAPT_SLOTS) for coef_i, coef_q in sets]
    out_i = np.zeros(ADAPT_SLOTS, dtype=np.int64)
    out_q = np.zeros(ADAPT_SLOTS, dtype=np.int64)
    for (lo, chosen), (hi, _) in zip(runs, runs[1:] + [(ADAPT_SLOTS, 0)]):
        out_i[lo:hi], out_q[lo:hi] = outputs[chosen][0][lo:hi], outputs[chosen][1][lo:hi]
    if mode == "flap":
        out_i[5000:5040], out_q[5000:5040] = outputs[1][0][5000:5040], outputs[1][1][5000:5040]
    if mode == "mix":
        mixed_i, mixed_q = sets[2][0].copy(), sets[2][1].copy()
        mixed_i[0], mixed_q[0] = sets[1][0][0], sets[1][1][0]
        out_i[6000:6001], out_q[6000:6001] = volterra(terms, mixed_i, mixed_q, 6000, 6001)
    if bypass:
        span = slice(*bypass)
        out_i[span], out_q[span] = segment.in_i[span], segment.in_q[span]
    slot = np.arange(ADAPT_SLOTS) - 482
    index = np.maximum(slot, 0)
    segment.dac_valid = slot >= 0
    segment.dac_i = np.where(segment.dac_valid, out_i[index], 0)
    segment.dac_q = np.where(segment.dac_valid, out_q[index], 0)
    path = tmp_path / ("adapt_%s.trace" % mode)
    write_trace(path, segment, params, {"test": "adapt_" + mode, "slots": ADAPT_SLOTS})
    return str(path)


def test_adaptation_sets_explain_every_sample(tmp_path, capsys):
    assert check_trace.main([adaptation_trace(tmp_path, "good")]) == 0
    text = capsys.readouterr().out
    assert "coefficient set 2: bank 1 read at edges 1000..1081" in text
    assert "slots 2000..3099 use coefficient set 2, switched at slot 2000" in text
    assert "slots 4000..8999 use coefficient set 3, switched at slot 4000" in text
    assert "not checked: " in text


def test_adaptation_finds_a_set_switched_back_at_once(tmp_path, capsys):
    assert check_trace.main([adaptation_trace(tmp_path, "flap")]) == 1
    assert "coefficient set 2 in use for only 40 slots" in capsys.readouterr().out


def test_adaptation_finds_a_slot_that_mixes_banks(tmp_path, capsys):
    assert check_trace.main([adaptation_trace(tmp_path, "mix")]) == 1
    text = capsys.readouterr().out
    assert "1 observed slots are explained by no known set" in text
    assert "MISMATCH segment 0 edge 6482" in text


def test_rollback_just_before_a_bypass_switch(tmp_path, capsys):
    assert check_trace.main([adaptation_trace(tmp_path, "bypass")]) == 0
    text = capsys.readouterr().out
    assert "slots 2450..3999 use coefficient set 0, switched at slot 2450" in text
    assert "bypass change at edge 2800: switch slot S=2500" in text


# -----------------------------------------------------------------------------
# Registers of the adaptation loop
# -----------------------------------------------------------------------------
def test_engine_registers_and_windows_without_adaptation():
    params = Params(order=3, memory=2)
    records = [write(3, 0x008, 0x41), read(6, 0x008), read(9, 0x060), read(12, 0x06C),
               read(15, 0x900), read(18, 0x92C), read(21, 0x930), read(24, 0x934),
               write(27, 0x900, 1), write(30, 0x800, 0x1000A), read(33, 0x804),
               read(36, 0x804), write(39, 0x800, 4096 + 8), read(42, 0x804)]
    control = control_with(records, params)
    table = control.frame_contexts(100)
    assert [err for _, err, _ in control.reads] == [0, 0, 0, 0, 0, 1, 1, 0, 0, 0]
    assert control.writes[1][1] == 1
    values = {record.edge: control.expect_read(record, payload, {}, table)
              for record, _, payload in control.reads if payload is not None}
    assert values[6].accepts(0x41) and values[9].accepts(0) and values[12].accepts(0)
    assert values[33].accepts(0xFFFFE001) and not values[33].accepts(0x00004001)
    assert values[42].accepts(0) and not values[42].accepts(1)
    assert control.plain[0x800] == 0x00001009


def test_engine_state_known_again_once_seen_idle():
    idle_bank1 = 1 << 4 | 1 << 5
    records = [write(2, 0x010, 10), write(5, 0x008, 0x11), write(2000, 0x600, 5),
               write(2003, 0x00C, 2), write(2006, 0x008, 0x01), write(2009, 0x604, 7),
               write(2012, 0x00C, 2), read(2020, 0x028), read(2023, 0x400), read(2026, 0x400),
               write(2500, 0x600, 9), write(2503, 0x404, 9)]
    for record, err in zip(records, (0, 0, 1, 1, 0, 0, 0, 0, 0, 0, 1, 0)):
        record.err = err
    records[7].data = idle_bank1
    records[8].data = 0x1234
    control = control_with(records, last_edge=3000)
    assert [expected for _, expected, _ in control.writes] == [0, 0, 1, 1, 0, None, None, 1, 0]
    assert control.resyncs == [2020] and control.coef_bank == 1
    assert control.reads[1][2] is None and control.reads[2][2] == ("value", 0x1234)


def test_adapt_enable_without_a_frame_start_changes_nothing():
    records = [write(5, 0x600, 5), write(8, 0x008, 0x11), write(11, 0x008, 0x01),
               write(14, 0x00C, 2)]
    control = control_with(records)
    assert [expected for _, expected, _ in control.writes] == [0, 0, 0, 0]
    assert control.adapt_start is None and control.coef_bank == 1


# -----------------------------------------------------------------------------
# Target measurements
# -----------------------------------------------------------------------------
RATE = 480e6


def shaped_carrier(count, centre, symbol_rate, seed):
    """QPSK carrier with root-raised-cosine pulses, unit mean power."""
    rng = np.random.default_rng(seed)
    import measure

    spacing = int(round(RATE / symbol_rate))
    length = count // spacing + 1
    symbols = rng.choice([-1, 1], length) + 1j * rng.choice([-1, 1], length)
    train = np.zeros(len(symbols) * spacing, dtype=np.complex128)
    train[::spacing] = symbols
    taps = measure.rrc_taps(measure.ROLLOFF, spacing, span=80)
    signal = np.convolve(train, taps, mode="same")[:count]
    signal *= np.exp(2j * np.pi * centre / RATE * np.arange(count))
    return signal / np.sqrt(np.mean(np.abs(signal) ** 2))


def test_acpr_of_a_known_spectrum():
    import measure

    count = 1 << 17
    layout = [(-60e6, 9.6e6), (-49.44e6, 9.6e6), (40e6, 19.2e6)]
    signal = sum(shaped_carrier(count, centre, rate, seed)
                 for seed, (centre, rate) in enumerate(layout))
    width = measure.channel_bandwidth(9.6e6)
    leak = shaped_carrier(count, -60e6 - width, 9.6e6, 7) * 10 ** (-30 / 20)
    results = measure.carrier_channels(signal + leak, RATE, layout)
    named = {(result.carrier, result.side, result.distance): result.dbc for result in results}
    assert abs(named[(0, "lower", 1)] - (-30.0)) < 0.5
    assert (0, "upper", 1) not in named and (1, "lower", 1) not in named
    assert named[(2, "upper", 1)] < -40
    worst = measure.worst_channel(results, 1)
    assert (worst.carrier, worst.side) == (0, "lower")


def test_block_acpr_of_a_known_spectrum():
    import measure

    count = 1 << 17
    layout = [(-20e6, 9.6e6), (0.0, 9.6e6)]
    centre, width = measure.block_channel(layout)
    assert abs(centre + 10e6) < 1 and abs(width - 30.56e6) < 1
    block = sum(shaped_carrier(count, middle, rate, seed)
                for seed, (middle, rate) in enumerate(layout))
    freq = np.fft.fftfreq(count, 1 / RATE)
    noise = np.fft.fft(np.random.default_rng(RNG_SEED).normal(size=(count, 2)) @ np.array([1, 1j]))
    noise[np.abs(freq - (centre - width)) > width / 2] = 0
    noise = np.fft.ifft(noise)
    noise *= np.sqrt(np.mean(np.abs(block) ** 2) / np.mean(np.abs(noise) ** 2)) * 10 ** (-35 / 20)
    assert abs(measure.block_acpr(block + noise, RATE, layout) + 35.0) < 0.5
    assert measure.block_acpr(block, RATE, layout) < -45
    assert measure.block_acpr(block, RATE, layout, distance=2) < -50
    assert measure.block_acpr(block, RATE, [(-200e6, 38.4e6), (200e6, 38.4e6)]) is None


def test_papr_of_gaussian_noise_at_1e4():
    import measure

    rng = np.random.default_rng(RNG_SEED)
    noise = rng.normal(size=1 << 20) + 1j * rng.normal(size=1 << 20)
    assert abs(measure.papr_db(noise) - 10 * np.log10(np.log(1e4))) < 0.15
    assert measure.enough_for_ccdf(100000) and not measure.enough_for_ccdf(99999)


def test_evm_after_delay_and_gain():
    import measure

    count, lag = 1 << 15, 137.4
    reference = shaped_carrier(count + 512, 10e6, 38.4e6, 3)
    size = 1 << 17
    freq = np.fft.fftfreq(size)
    delayed = np.fft.ifft(np.fft.fft(reference, size) * np.exp(-2j * np.pi * freq * lag))
    noise = np.random.default_rng(RNG_SEED).normal(size=(count, 2)) @ np.array([1, 1j])
    output = 0.7 * np.exp(0.4j) * delayed[512:512 + count] + 0.007 / np.sqrt(2) * noise
    found = measure.aligned_evm(reference[:count + 512], output, 512)
    assert abs(found.lag - lag) < 0.01
    assert abs(found.evm_percent - 1.0) < 0.05


def measured_trace(tmp_path, targets, name):
    count = 40000
    layout = [(-30e6, 9.6e6), (20e6, 19.2e6)]
    signal = 0.1 * sum(shaped_carrier(count, centre, rate, seed)
                       for seed, (centre, rate) in enumerate(layout))
    x_i = np.round(signal.real * 32768).astype(np.int64)
    x_q = np.round(signal.imag * 32768).astype(np.int64)
    segment = generate(Params(), x_i, x_q, np.ones(count, dtype=bool), [])
    plant_delay = 130
    slots = np.arange(count) - 482 - plant_delay
    source = np.where(slots >= 0, x_i[np.maximum(slots, 0)] + 1j * x_q[np.maximum(slots, 0)], 0)
    plant = 0.8j * source / 32768 + 1e-4 * np.random.default_rng(RNG_SEED).normal(size=count)
    early = np.arange(count) < 21000
    plant[early] -= 3.0 * plant[early] * np.abs(plant[early]) ** 2
    additions = {edge: ["Y %d %.9f %.9f" % (edge, value.real, value.imag)]
                 for edge, value in enumerate(plant) if edge >= 2000}
    trailer = ["M early 2000 20999", "M late 21000 %d" % (count - 1), "M short 2000 3000"] + targets
    path = tmp_path / name
    write_trace(path, segment, Params(), {"test": "measure", "carrier_0": "-30 9.6",
                                          "carrier_1": "20 19.2"}, additions, trailer)
    return str(path)


def test_targets_on_measurement_windows(tmp_path, capsys):
    met = measured_trace(tmp_path, ["T late acpr < -40", "T late evm <= 1", "T late acpr < early"],
                         "met.trace")
    assert check_trace.main([met]) == 0
    text = capsys.readouterr().out
    assert "TARGET segment 0 T late acpr < -40" in text and "plant delay 130.00" in text
    missed = measured_trace(tmp_path, ["T late acpr < -70"], "missed.trace")
    assert check_trace.main([missed, "--quiet"]) == 1
    for target in ("T short papr < 8", "T short acpr < -40"):
        short = measured_trace(tmp_path, [target], "short.trace")
        assert check_trace.main([short, "--quiet"]) == 2


def test_engine_wait_may_show_after_a_short_adapt_enable():
    loaded, waiting = 1 << 9, 1 << 12
    records = [write(5, 0x600, 5), write(8, 0x008, 0x11), write(11, 0x008, 0x01),
               read(14, 0x028), write(17, 0x00C, 2), read(20, 0x028), read(23, 0x028)]
    records[3].data = loaded | waiting
    records[4].err = 1
    records[6].data = loaded
    control = control_with(records)
    assert [expected for _, expected, _ in control.writes] == [0, 0, 0, None]
    table = control.frame_contexts(100)
    state = [control.expect_read(record, payload, {}, table) for record, _, payload in control.reads]
    assert state[0].accepts(loaded | waiting) and state[2].accepts(loaded)
    assert not state[2].accepts(loaded | waiting)


# -----------------------------------------------------------------------------
# Judgement of an evaluation pair
# -----------------------------------------------------------------------------
def f32(value):
    return struct.unpack("<f", struct.pack("<f", value))[0]


def bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def judge_by_struct(e_ref, e_trial, p_ref, p_trial, margin, order):
    """Second reading of the rule: Python floats, each result rounded through struct."""
    if abs(f32(p_trial - p_ref)) > f32(p_ref / 8):
        return "repeat"
    weight_ref = weight_trial = 1.0
    if p_trial < p_ref:
        exponent = 0
        while 2.0 ** (exponent + 1) <= p_ref:
            exponent += 1
        base_ref, base_trial = p_ref / 2.0 ** exponent, p_trial / 2.0 ** exponent
        weight_ref, weight_trial = base_ref, base_trial
        for _ in range(order - 2):
            weight_ref = f32(weight_ref * base_ref)
            weight_trial = f32(weight_trial * base_trial)
    factor = 1.0 + margin / 65536.0
    trial = f32(f32(e_trial * p_ref) * weight_ref)
    reference = f32(f32(f32(factor * e_ref) * p_trial) * weight_trial)
    return "rollback" if trial > reference else "accept"


def judged(e_ref, e_trial, p_ref, p_trial, margin=3277, order=7):
    return judge(bits(e_ref), bits(e_trial), bits(p_ref), bits(p_trial), margin, order)


def test_judgement_power_guard_at_both_bounds():
    p_ref = f32(3.0 * 2.0 ** 33)
    high = p_ref * 9 / 8
    low = p_ref * 7 / 8
    above = np.nextafter(np.float32(high), np.float32(np.inf))
    below = np.nextafter(np.float32(low), np.float32(0))
    assert judged(1000.0, 1000.0, p_ref, high) == "accept"
    assert judged(1000.0, 1000.0, p_ref, float(above)) == "repeat"
    assert judged(1000.0, 1000.0, p_ref, low, order=3) == "rollback"
    assert judged(1000.0, 700.0, p_ref, low, order=3) == "accept"
    assert judged(1000.0, 700.0, p_ref, float(below), order=3) == "repeat"


def test_judgement_trial_above_reference_drive_takes_linear_growth():
    p_ref = f32(1.5e9)
    p_trial = f32(1.1 * 1.5e9)
    for order in (3, 7, 9):
        assert judged(1000.0, 1040.0, p_ref, p_trial, order=order) == "accept"
        assert judged(1000.0, 1200.0, p_ref, p_trial, order=order) == "rollback"


def test_judgement_trial_below_reference_drive_takes_order_k_growth():
    p_ref = f32(1.5e9)
    p_trial = f32(0.9 * 1.5e9)
    # the old rule, without A and B, accepts all three
    expected = {3: ("rollback", "accept", "accept"),
                7: ("rollback", "rollback", "accept"),
                9: ("rollback", "rollback", "rollback")}
    for order, outcomes in expected.items():
        seen = tuple(judged(1000.0, e_trial, p_ref, p_trial, order=order)
                     for e_trial in (900.0, 700.0, 450.0))
        assert seen == outcomes, order


def test_judgement_boundary_is_strict():
    p_ref = f32(2.0 ** 40)
    assert judged(1000.0, 1000.0, p_ref, p_ref, margin=0) == "accept"
    above = float(np.nextafter(np.float32(1000.0), np.float32(np.inf)))
    assert judged(1000.0, above, p_ref, p_ref, margin=0) == "rollback"
    factor = 1.0 + 3277 / 65536.0
    limit = f32(factor * 1000.0)
    assert judged(1000.0, limit, p_ref, p_ref) == "accept"
    assert judged(1000.0, float(np.nextafter(np.float32(limit), np.float32(np.inf))),
                  p_ref, p_ref) == "rollback"


def test_judgement_matches_a_second_reading_in_binary32():
    rng = np.random.default_rng(11)
    differ_from_double = 0
    for _ in range(4000):
        order = int(rng.choice((3, 5, 7, 9)))
        margin = int(rng.integers(0, 65536))
        p_ref = f32(float(rng.uniform(1e6, 1e12)))
        p_trial = f32(p_ref * float(rng.uniform(0.86, 1.14)))
        e_ref = f32(float(rng.uniform(1e2, 1e9)))
        ratio = float(rng.uniform(0.3, 3.0))
        e_trial = f32(e_ref * ratio)
        if rng.integers(0, 4) == 0:
            # near the boundary, where binary32 rounding decides
            a = (p_ref / p_trial) ** (order - 1) if p_trial < p_ref else 1.0
            e_trial = f32((1 + margin / 65536) * e_ref * p_trial / (p_ref * a))
        model = judged(e_ref, e_trial, p_ref, p_trial, margin, order)
        assert model == judge_by_struct(e_ref, e_trial, p_ref, p_trial, margin, order)
        if model != "repeat":
            a = (p_ref / p_trial) ** (order - 1) if p_trial < p_ref else 1.0
            exact = "rollback" if e_trial * a > (1 + margin / 65536) * e_ref * p_trial / p_ref \
                else "accept"
            differ_from_double += model != exact
    assert differ_from_double > 0


def test_judgement_reads_subnormal_words_as_zero():
    assert judge(0x00000001, 0x00400000, bits(1e9), bits(1e9), 0, 7) == "accept"


def judgement_trace(tmp_path, outcome, words, margin=None):
    params = Params()
    steps = [(20, "W", 0x008, 0x11, 0xF)]
    reads = []
    edge = 40
    if margin is not None:
        steps.append((edge, "W", 0x040, (margin << 16) | 0x4000, 0xF))
        edge += 3
    for addr, value in zip((0x058, 0x05C, 0x064, 0x068), words):
        steps.append((edge, "R", addr, 0, 0))
        reads.append(value)
        edge += 3
    x_i, x_q = random_samples(2000, 3000.0)
    segment = generate(params, x_i, x_q, np.ones(2000, dtype=bool), steps, read_data=reads)
    path = tmp_path / "judge.trace"
    write_trace(path, segment, params, {"test": "judge", "slots": 2000},
                additions={edge: ["J %d %s" % (edge, outcome)]})
    return str(path)


def test_judgement_records_are_checked(tmp_path, capsys):
    words = [bits(1000.0), bits(700.0), bits(f32(1.5e9)), bits(f32(0.9 * 1.5e9))]
    assert check_trace.main([judgement_trace(tmp_path, "rollback", words)]) == 0
    assert "JUDGE" in capsys.readouterr().out
    assert check_trace.main([judgement_trace(tmp_path, "accept", words), "--quiet"]) == 1
    assert check_trace.main([judgement_trace(tmp_path, "accept", words, margin=0xC000),
                             "--quiet"]) == 0
    words[3] = bits(f32(0.85 * 1.5e9))
    assert check_trace.main([judgement_trace(tmp_path, "repeat", words), "--quiet"]) == 0
    assert check_trace.main([judgement_trace(tmp_path, "rollback", words[:3]), "--quiet"]) == 2


def test_restore_counter_is_mapped_and_cleared_by_a_write():
    records = [read(3, 0x0B8), write(6, 0x0B8, 0, 0x1), read(9, 0x0B8)]
    control = control_with(records)
    assert [err for _, err, _ in control.reads] == [0, 0]
    assert [err for _, err, _ in control.writes] == [0]
    restore = registers.COUNTER_NAMES.index("RESTORE")
    assert 0x080 + 4 * restore == 0x0B8
    assert control.counter_clears[restore] == [6]
    adapting = control_with([write(3, 0x008, 0x11), read(6, 0x0B8)])
    assert adapting.unchecked["engine counter reads"] == 1
# Fair-share measurement
# -----------------------------------------------------------------------------
def float_class_power(signal, frequency, pulse_class):
    """Downmix with Python integers, then a CIC by convolution in double precision."""
    index = [((n * frequency % 2 ** 32 + 2 ** 21) >> 22) % 1024 for n in range(len(signal))]
    cosine = COS_TABLE[index].astype(np.float64)
    sine = SIN_TABLE[index].astype(np.float64)
    mixed_i = np.floor((signal.real * cosine + signal.imag * sine) / 16384.0)
    mixed_q = np.floor((signal.imag * cosine - signal.real * sine) / 16384.0)
    shift = 7 - pulse_class
    decimation = 2 ** shift
    response = np.convolve(np.convolve(np.ones(decimation), np.ones(decimation)),
                           np.ones(decimation))
    taken = np.arange(decimation - 1, len(signal), decimation)
    total = 0.0
    for mixed in (mixed_i, mixed_q):
        filtered = scipy_signal.lfilter(response, [1.0], mixed)[taken]
        scaled = np.clip(np.floor(np.round(filtered) / 2.0 ** (3 * shift)), -32768, 32767)
        total += float((scaled[taken >= fairshare.SETTLE] ** 2).sum())
    return total


@pytest.mark.parametrize("pulse_class", [0, 1, 2, 3])
def test_measurement_matches_a_float_cic(pulse_class):
    rng = np.random.default_rng(40 + pulse_class)
    count = 16384
    signal = rng.integers(-32768, 32768, count) + 1j * rng.integers(-32768, 32768, count)
    frequency = int(rng.integers(0, 2 ** 32))
    expected = float_class_power(signal, frequency, pulse_class)
    mixed = fairshare.downmix(signal.real.astype(np.int64), signal.imag.astype(np.int64), frequency)
    assert fairshare.class_power(*mixed, pulse_class) == expected
    # Full-scale input takes every integrator through its 38-bit wrap.
    assert count ** 3 * 32768 > 2 ** 38


def test_measurement_saturates_the_removed_signal():
    count = 4096
    big = np.full(count, 70000, dtype=np.int64)
    zero = np.zeros(count, dtype=np.int64)
    carriers = [(True, 0, 3, 1000)]
    sums = fairshare.measure_frame(zero, zero, big, zero, carriers)
    clipped = fairshare.measure_frame(zero, zero, np.full(count, 32767), zero, carriers)
    assert sums == clipped and sums[0][0] == 0 and sums[0][1] > 0


# -----------------------------------------------------------------------------
# Fair-share controller
# -----------------------------------------------------------------------------
SETTINGS = {"floor": 0, "log2": 10, "weight_step": 8, "thr_step": 0x100, "thr_max": 0x7FFF,
            "raise": 0xCB59, "lower": 0x8FF6, "thresh": 0x2000, "offset": 0,
            "history": [(0, 0)] * 8}


def carriers_of(classes, budgets):
    return [(True, 0, pulse_class, budget) for pulse_class, budget in zip(classes, budgets)]


def sums_for(signal, noise_over_allowance, classes, budgets):
    """Sums that give each carrier noise at a chosen multiple of its allowance."""
    sums = []
    for ratio_wanted, pulse_class, budget in zip(noise_over_allowance, classes, budgets):
        allowance = signal * (budget / 65536.0) ** 2
        noise = allowance * ratio_wanted / float(fairshare.KC[pulse_class])
        sums.append((signal >> (7 - pulse_class), int(noise) >> (7 - pulse_class)))
    return sums


def test_silent_carrier_is_left_out():
    carriers = carriers_of([3, 3], [8192, 8192])
    settings = dict(SETTINGS, floor=100)
    floor = 100 * 2 ** (10 + 8)
    sums = [(floor // 16, 0), (floor // 16 - 1, 5)]
    decision = fairshare.decide(carriers, [8192, 8192], sums, settings)
    assert decision.live == [True, False] and decision.silent == [False, True]
    assert decision.share[1] is None
    # The silent carrier keeps its weight, the live one steps up, and both are normalized.
    assert decision.weights == [8192 * 264 * 16384 // (8192 * 264 + 8192 * 256),
                                8192 * 256 * 16384 // (8192 * 264 + 8192 * 256)]
    none_live = fairshare.decide(carriers, [8192, 8192], [(0, 0), (0, 0)], settings)
    assert not none_live.update and none_live.silent == [True, True]


def test_over_budget_raises_the_threshold():
    classes, budgets = [2, 0], [6554, 3277]
    sums = sums_for(1 << 36, [1.5, 0.2], classes, budgets)
    decision = fairshare.decide(carriers_of(classes, budgets), [9000, 7384], sums, SETTINGS)
    assert decision.over_budget == [True, False] and decision.raised
    assert decision.offset == 0x100 and decision.over_share == [True, False]
    values = [9000 * 248, 7384 * 264]
    assert decision.weights == [value * 16384 // sum(values) for value in values]


def test_threshold_at_its_maximum_steps_the_weights():
    classes, budgets = [2, 0], [6554, 3277]
    sums = sums_for(1 << 36, [1.5, 0.2], classes, budgets)
    settings = dict(SETTINGS, thr_max=0x2000 + 0x100 - 1)
    decision = fairshare.decide(carriers_of(classes, budgets), [9000, 7384], sums, settings)
    assert not decision.raised and decision.offset == 0
    assert decision.over_share == [True, False]
    values = [9000 * 248, 7384 * 264]
    assert decision.weights == [value * 16384 // sum(values) for value in values]


def test_margin_everywhere_lowers_the_threshold():
    classes, budgets = [1, 1, 1], [3000, 3000, 3000]
    sums = sums_for(1 << 38, [0.1, 0.3, 0.2], classes, budgets)
    settings = dict(SETTINGS, offset=0x80)
    decision = fairshare.decide(carriers_of(classes, budgets), [5461, 5461, 5461], sums, settings)
    assert decision.margin == [True, True, True] and decision.lowered
    assert decision.offset == 0
    assert decision.over_share == [False, True, False]
    shares = [share for share, _ in decision.share]
    assert shares == pytest.approx([0.1 / 0.6, 0.3 / 0.6, 0.2 / 0.6], rel=1e-3)
    evm = decision.share[1][1]
    assert evm == pytest.approx(np.sqrt(0.3) * 3000 / 65536, rel=1e-3)
    one_short = sums_for(1 << 38, [0.1, 0.6, 0.2], classes, budgets)
    decision = fairshare.decide(carriers_of(classes, budgets), [5461, 5461, 5461], one_short,
                                settings)
    assert not decision.lowered and decision.offset == 0x80


def test_guard_levels_set_the_raise_and_the_lowering():
    classes, budgets = [1, 2], [3277, 5243]
    carriers = carriers_of(classes, budgets)
    settings = dict(SETTINGS, offset=0x100)

    # Below the budget but above the raise level of the reset guard
    sums = sums_for(1 << 38, [0.9, 0.1], classes, budgets)
    decision = fairshare.decide(carriers, [8192, 8192], sums, settings)
    assert decision.over_budget == [True, False] and decision.raised
    decision = fairshare.decide(carriers, [8192, 8192], sums, dict(settings, **{"raise": 0xFFFF}))
    assert not decision.raised and not decision.lowered and decision.offset == 0x100

    # Between the two levels nothing moves the threshold
    sums = sums_for(1 << 38, [0.7, 0.1], classes, budgets)
    decision = fairshare.decide(carriers, [8192, 8192], sums, settings)
    assert not decision.raised and not decision.lowered and decision.offset == 0x100
    decision = fairshare.decide(carriers, [8192, 8192], sums, dict(settings, lower=0xC000))
    assert decision.lowered and decision.offset == 0

    # The levels are binary32 products of the allowance, compared strictly above
    # for a raise and at or below for a lowering
    sums = sums_for(1 << 38, [0.3, 0.1], classes, budgets)
    decision = fairshare.decide(carriers, [8192, 8192], sums, settings)
    assert decision.lowered and decision.margin == [True, True]
    noise = decision.noise[0]
    # With no history the window is the frame over four, and the signal sum
    # here is a multiple of four, so the window allowance is exact.
    assert decision.raise_level[0] == fairshare.fmul(decision.allowance[0] * fairshare.F32(0.25),
                                                     fairshare.F32(0xCB59 / 65536.0))
    exact = dict(settings, lower=0, **{"raise": 0})
    decision = fairshare.decide(carriers, [8192, 8192], [(1 << 38 >> 6, 0), (1 << 38 >> 5, 0)],
                                exact)
    assert decision.margin == [True, True] and not decision.raised and decision.lowered
    assert noise > 0


def test_window_adds_three_earlier_frames():
    classes, budgets = [1, 2], [3277, 5243]
    carriers = carriers_of(classes, budgets)
    quiet = sums_for(1 << 38, [0.1, 0.1], classes, budgets)
    loud = sums_for(1 << 38, [1.5, 0.1], classes, budgets)

    # One loud frame among three quiet ones stays under the raise level
    history = [(3 * signal, 3 * noise) for signal, noise in quiet]
    decision = fairshare.decide(carriers, [8192, 8192], loud, dict(SETTINGS, history=history))
    assert decision.noise[0] > decision.allowance[0] and not decision.raised
    assert decision.over_budget == [False, False]

    # Three loud frames behind a quiet one do not raise it either, because
    # the frame must be over the raise level as well
    history = [(3 * signal, 3 * noise) for signal, noise in loud]
    decision = fairshare.decide(carriers, [8192, 8192], quiet, dict(SETTINGS, history=history))
    assert decision.window_noise[0] > decision.raise_level[0] and not decision.raised
    decision = fairshare.decide(carriers, [8192, 8192], loud, dict(SETTINGS, history=history))
    assert decision.over_budget == [True, False] and decision.raised

    # A lowering needs the window and the frame at or below the lower level
    settings = dict(SETTINGS, offset=0x100)
    decision = fairshare.decide(carriers, [8192, 8192], quiet, dict(settings, history=history))
    assert decision.margin == [False, True] and not decision.lowered
    calm = [(3 * signal, 3 * noise) for signal, noise in quiet]
    decision = fairshare.decide(carriers, [8192, 8192], quiet, dict(settings, history=calm))
    assert decision.margin == [True, True] and decision.lowered

    window = (quiet[0][1] + calm[0][1]) >> 2
    scale = fairshare.power_of_two(fairshare.DECIMATION_LOG2_MAX - 1)
    assert decision.window_noise[0] == fairshare.fmul(
        fairshare.fmul(fairshare.from_int(window), scale), fairshare.KC[1])


def test_weight_floor_and_normalization():
    classes, budgets = [0, 3, 3], [4000, 4000, 4000]
    settings = dict(SETTINGS, floor=1)
    floor = 2 ** (10 + 8)
    sums = sums_for(1 << 38, [0.6, 0.1], classes[:2], budgets[:2]) + [(floor // 16 - 1, 0)]
    decision = fairshare.decide(carriers_of(classes, budgets), [1, 0, 16382], sums, settings)
    assert decision.over_share == [True, False, False] and decision.silent[2]
    # Both live carriers are raised to the floor, the one at zero weight included.
    values = [512, 512, 256 * 16382]
    assert decision.weights == [value * 16384 // sum(values) for value in values]
    assert decision.weights[:2] == [1, 1]

    classes, budgets = [0, 3, 3, 3], [4000, 4000, 4000, 4000]
    sums = sums_for(1 << 38, [0.6, 0.1, 0.1, 0.1], classes, budgets)
    weights = [1, 5461, 5461, 5461]
    decision = fairshare.decide(carriers_of(classes, budgets), weights, sums,
                                dict(SETTINGS, weight_step=255))
    values = [512] + [5461 * 511] * 3
    assert decision.weights == [value * 16384 // sum(values) for value in values]
    assert decision.weights[0] == 1
    assert 16384 - 4 < sum(decision.weights) <= 16384


def test_silent_carrier_at_zero_weight_is_raised_to_the_floor():
    carriers = carriers_of([3, 3], [8192, 8192])
    sums = [(1 << 30, 0), (0, 0)]
    decision = fairshare.decide(carriers, [16384, 0], sums, dict(SETTINGS, floor=1))
    assert decision.silent == [False, True]
    values = [16384 * 264, 512]
    assert decision.weights == [value * 16384 // sum(values) for value in values]
    assert decision.weights[1] == 1


@pytest.mark.parametrize("weight_step", [8, 128, 255])
def test_long_run_of_steps_keeps_every_weight_above_zero(weight_step):
    classes, budgets = [0, 1, 2, 3, 0, 1, 2, 3], [2000, 3000, 4000, 5000] * 2
    carriers = carriers_of(classes, budgets)
    settings = dict(SETTINGS, weight_step=weight_step, thr_max=0)
    # Carrier 0 is always over its share and carrier 7 always silent, so both
    # are pushed down by every step while the others grow.
    ratios = [4.0, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1]
    sums = sums_for(1 << 38, ratios, classes[:7], budgets[:7]) + [(0, 0)]
    weights = [2048] * 8
    for _ in range(300):
        decision = fairshare.decide(carriers, weights, sums, dict(settings, floor=1))
        assert decision.update and not decision.raised
        assert decision.over_share[0] and decision.silent[7]
        weights = decision.weights
        assert min(weights) >= 1
        assert 16384 - 8 < sum(weights) <= 16384
    assert weights[0] == weights[7] == 1


def test_threshold_in_force_saturates():
    assert fairshare.threshold_in_force(0xFF00, 0x80) == 0xFF80
    assert fairshare.threshold_in_force(0xFF00, 0x100) == 0xFFFF
    assert fairshare.threshold_in_force(0xFFF0, 0x300) == 0xFFFF
    classes, budgets = [2, 0], [6554, 3277]
    sums = sums_for(1 << 36, [1.5, 0.2], classes, budgets)
    near = dict(SETTINGS, thresh=0xFD00, offset=0x100, thr_max=0xFFFF)
    decision = fairshare.decide(carriers_of(classes, budgets), [9000, 7384], sums, near)
    assert decision.raised and decision.offset == 0x200
    over = dict(near, offset=0x200)
    decision = fairshare.decide(carriers_of(classes, budgets), [9000, 7384], sums, over)
    assert not decision.raised and decision.offset == 0x200


def test_frame_context_holds_the_saturated_threshold():
    records = [write(2, 0x010, 10), write(5, 0x014, 0x0004FF80)]
    control = control_with(records, last_edge=5000)
    state = control.states[0]
    control.add_state(registers.PulseState(1023, "update", 1, True, 7, state.carriers,
                                           state.weights, 0x100))
    table = control.frame_contexts(4096)
    by_frame = {entry[0]: entry for entry in table}
    assert by_frame[1024][2] == 0xFFFF and by_frame[1024][8] == 0xFF80
    assert by_frame[2048][2] == 0xFFFF


def test_controller_enable_reset_value_and_field():
    records = [write(3, 0x02C, 0xFFFFFFFF), read(6, 0x02C), write(9, 0x02C, 0), read(12, 0x02C)]
    control = control_with(records)
    table = control.frame_contexts(100)
    values = [control.expect_read(record, payload, {}, table) for record, _, payload
              in control.reads]
    assert values[0].accepts(0xFFFF01FF) and not values[0].accepts(0xFFFFFFFF)
    assert values[1].accepts(0)
    assert registers.PLAIN_REGISTERS[0x02C][1] & registers.FSC_EN


def test_binary32_steps_round_and_flush():
    assert fairshare.from_int(2 ** 24 + 1) == 2 ** 24
    assert fairshare.from_int(2 ** 24 + 3) == 2 ** 24 + 4
    tiny = np.float32(2.0 ** -70)
    assert fairshare.fmul(tiny, tiny) == 0.0
    assert fairshare.fmul(np.float32(2.0 ** -130), np.float32(2.0 ** 10)) == 0.0
    assert [float(value) for value in fairshare.KC] == pytest.approx(
        [0.62036, 0.56914, 0.71126, 0.84491], abs=1e-5)


# -----------------------------------------------------------------------------
# Commit weights
# -----------------------------------------------------------------------------
def commit_sequence(params, steps):
    """steps: (carrier, enable, budget) per commit; returns the weights after each."""
    records = [write(2, 0x010, 10)]
    edge = 5
    for carrier, enable, budget in steps:
        base = 0x100 + 0x20 * carrier
        records += [write(edge, base, 0x01000000 * (carrier + 1)),
                    write(edge + 3, base + 4, int(enable) | (carrier % 4) << 4),
                    write(edge + 6, base + 8, budget), write(edge + 9, 0x00C, 1)]
        edge += 4096
    control = ControlModel(params, records, edge + 4096, decisions=[0] * len(steps)).run()
    return [commit.weights for commit in control.commits], [commit.valid for commit in
                                                           control.commits]


def test_carriers_enabled_one_by_one_keep_their_weights():
    budgets = [3000, 1500, 4500, 2000]
    steps = [(carrier, True, budget) for carrier, budget in enumerate(budgets)]
    weights, valid = commit_sequence(Params(), steps)
    assert all(valid)
    expected = [0] * 8
    for count in range(1, len(budgets) + 1):
        enabled_sum = sum(budgets[:count])
        values = expected[:count - 1] + [budgets[count - 1] * 16384 // enabled_sum] + [0] * (8 - count)
        total = sum(values)
        expected = [value * 16384 // total for value in values]
        assert weights[count - 1] == expected
        assert 16384 - count < sum(expected) <= 16384


def test_kept_weights_summing_to_zero_are_seeded_from_budgets():
    weights, valid = commit_sequence(Params(), [(0, True, 0), (0, True, 0x1000)])
    assert weights == [[0] * 8, [16384] + [0] * 7]
    assert valid == [True, True]
    shadow = [(True, 0, 1, 0x1000), (True, 0, 1, 0x3000), (False, 0, 1, 0x2000)]
    assert fairshare.commit_weights(shadow, [True, True, False], [0, 0, 0]) == [4096, 12288, 0]
    assert fairshare.commit_weights(shadow, [True, False, False], [0, 0, 0]) == [4096, 12288, 0]
    assert fairshare.commit_weights(shadow, [True, True, False], [0, 16384, 0]) == [0, 16384, 0]
    assert fairshare.commit_weights([(True, 0, 1, 0)], [True], [0]) == [0]


def test_single_carrier_build_disabled_and_enabled_again():
    weights, valid = commit_sequence(Params(carriers=1), [(0, True, 2000), (0, False, 2000),
                                                         (0, True, 900)])
    assert weights == [[16384], [0], [16384]]
    assert valid == [True, False, True]


# -----------------------------------------------------------------------------
# Update timing on model-generated traces
# -----------------------------------------------------------------------------
def fair_share_program(retune=None, controller_off=None, budgets=(2000, 4000)):
    steps = [(2, "W", 0x010, 10, 0xF), (5, "W", 0x02C, 0x00000110, 0xF),
             (8, "W", 0x030, 0x7FFF0080, 0xF)]
    edge = 11
    layout = ((0x08000000, 2, budgets[0]), (0xF0000000, 1, budgets[1]))
    for carrier, (freq, cls, budget) in enumerate(layout):
        for offset, value in ((0x0, freq), (0x4, 1 | cls << 4), (0x8, budget)):
            steps.append((edge, "W", 0x100 + 0x20 * carrier + offset, value, 0xF))
            edge += 3
    steps += [(edge, "W", 0x014, 0x00041800, 0xF), (edge + 3, "W", 0x008, 0x3, 0xF),
              (edge + 6, "W", 0x00C, 0x1, 0xF)]
    if retune is not None:
        steps += [(retune, "W", 0x100, 0x09000000, 0xF), (retune + 3, "W", 0x00C, 0x1, 0xF)]
    if controller_off is not None:
        steps += [(controller_off, "W", 0x02C, 0x00000010, 0xF)]
    for read_edge in range(3000, 40000, 1500):
        steps += [(read_edge, "R", 0x028, 0, 0), (read_edge + 3, "R", 0x018, 0, 0),
                  (read_edge + 6, "R", 0x118, 0, 0), (read_edge + 9, "R", 0x13C, 0, 0),
                  (read_edge + 12, "R", 0x020, 0, 0)]
    return steps


def carrier_signal(count, seed=RNG_SEED):
    rng = np.random.default_rng(seed)
    time = np.arange(count)
    total = np.zeros(count, dtype=np.complex128)
    for frequency, taps in ((2 ** 27, 40), (-(2 ** 28), 20)):
        symbols = rng.normal(size=count) + 1j * rng.normal(size=count)
        shaped = np.convolve(symbols, np.hanning(taps), "same")
        total += shaped / np.std(shaped) * np.exp(2j * np.pi * frequency * time / 2.0 ** 32)
    total *= 4000.0 / np.std(total)
    return (np.clip(np.round(total.real), -32768, 32767).astype(np.int64),
            np.clip(np.round(total.imag), -32768, 32767).astype(np.int64))


FS_SLOTS = 40000


@pytest.fixture(scope="module")
def fair_share_run():
    x_i, x_q = carrier_signal(FS_SLOTS)
    segment = build_segment(Params(), x_i, x_q, np.ones(FS_SLOTS, dtype=bool), fair_share_program())
    return Evaluation(segment, Params(), [0])


def occupied(update):
    return update.decision_edge, update.end_edge


def test_every_update_is_judged_by_a_frame_under_the_one_before(fair_share_run):
    control = fair_share_run.control
    used = [frame for frame, _ in fair_share_run.used_frames]
    assert len(control.updates) >= 3
    for update in control.updates:
        assert update.frame_apply >= update.frame + 1024 + 2 * fairshare.DECIDE
        assert update.frame_apply == control.frames.next_start(update.frame + 1024 + 4096)
        # Frames measured while the update waits drive no second step.
        assert not [frame for frame in used
                    if update.frame < frame < update.frame_apply]
    for earlier, later in zip(control.updates, control.updates[1:]):
        assert later.frame >= earlier.frame_apply
    assert any(update.frame == earlier.frame_apply
               for earlier, update in zip(control.updates, control.updates[1:]))


def test_replayed_passes_match_a_fresh_run(fair_share_run):
    segment = fair_share_run.segment
    first = run_pass(segment.in_i, segment.in_q, segment.valid, fair_share_run.contexts,
                     fair_share_run.pulses)
    second = run_pass(first.out_i, first.out_q, segment.valid, fair_share_run.contexts,
                      fair_share_run.pulses)
    assert np.array_equal(second.out_i, fair_share_run.pass2.out_i)
    assert np.array_equal(second.out_q, fair_share_run.pass2.out_q)
    assert np.array_equal(first.peaks["generator"], fair_share_run.pass1.peaks["generator"])


def test_updates_change_threshold_and_bank_in_the_contexts(fair_share_run):
    table = fair_share_run.table
    by_frame = {entry[0]: entry for entry in table}
    applied = [update for update in fair_share_run.control.updates
               if update.frame_apply < FS_SLOTS]
    assert applied
    for update in applied:
        entry = by_frame[update.frame_apply]
        assert entry[2] == 0x1800 + update.decision.offset
        assert entry[5] == update.state.bank
        before = by_frame[update.frame_apply - 1024]
        assert before[5] != entry[5]


def test_commit_straddling_frame_is_not_used():
    x_i, x_q = carrier_signal(FS_SLOTS)
    retune = 14000
    segment = build_segment(Params(), x_i, x_q, np.ones(FS_SLOTS, dtype=bool),
                            fair_share_program(retune))
    result = Evaluation(segment, Params(), [0, 1])
    commit = result.control.commits[1]
    used = [frame for frame, _ in result.used_frames]
    assert [frame for frame in used if frame - 1 <= commit.edge + fairshare.DECIDE
            and frame + 1024 > commit.edge - 1 and frame < commit.frame] == []
    assert commit.frame in used
    discarded = [update for update in result.control.updates if update.discard_edge is not None]
    for update in discarded:
        assert update.decision_edge <= commit.edge - 1 < update.apply_edge
    assert all(state.source not in discarded for state in result.control.states)


def test_held_frame_starts_delay_an_update():
    x_i, x_q = carrier_signal(FS_SLOTS)
    segment = build_segment(Params(), x_i, x_q, np.ones(FS_SLOTS, dtype=bool), fair_share_program())
    free = Evaluation(segment, Params(), [0])
    first = free.control.updates[0]
    segment.holds = [(0, 0), (first.frame_apply - 1, 1), (first.frame_apply + 2048, 0)]
    held = Evaluation(segment, Params(), [0])
    update = held.control.updates[0]
    assert update.frame == first.frame
    assert update.frame_apply == first.frame_apply + 3072


def test_controller_disabled_uses_no_frame():
    x_i, x_q = carrier_signal(FS_SLOTS)
    segment = build_segment(Params(), x_i, x_q, np.ones(FS_SLOTS, dtype=bool),
                            fair_share_program(controller_off=100))
    result = Evaluation(segment, Params(), [0])
    assert result.used_frames == [] and result.control.updates == []
    assert result.control.share_events == []
    assert not any(result.control.fsc_events.values())
    commit = result.control.commits[0]
    weights = {entry[4] for entry in result.table if entry[0] >= commit.frame}
    assert weights == {commit.version}


def test_decided_update_applies_after_the_controller_is_disabled(fair_share_run):
    first = fair_share_run.control.updates[0]
    x_i, x_q = carrier_signal(FS_SLOTS)
    segment = build_segment(Params(), x_i, x_q, np.ones(FS_SLOTS, dtype=bool),
                            fair_share_program(controller_off=first.decision_edge + 10))
    result = Evaluation(segment, Params(), [0])
    updates = result.control.updates
    assert len(updates) == 1 and updates[0].frame == first.frame
    assert updates[0].frame_apply == first.frame_apply and updates[0].discard_edge is None
    assert updates[0].decision.weights == first.decision.weights
    assert [frame for frame, _ in result.used_frames] == [
        frame for frame, _ in fair_share_run.used_frames if frame <= first.frame]
    in_force = result.control.applied(first.apply_edge)
    assert in_force.weights == first.decision.weights
    assert in_force.offset == first.decision.offset


def test_share_and_status_change_at_the_decision_edge(fair_share_run):
    control = fair_share_run.control
    assert len(control.share_events) == len(fair_share_run.used_frames) > 0
    for (first, last, _), (frame, _) in zip(control.share_events, fair_share_run.used_frames):
        assert first == last == control.frames.next_start(frame + 1) + fairshare.DECIDE
    for first, last in control.fsc_events[registers.ST_THR_RAISED]:
        assert last - first == (registers.LATENCY_COMMIT[1] - registers.LATENCY_COMMIT[0]
                                + registers.RAISE_LATE)
        assert any(update.decision_edge == first for update in control.updates)


# Budgets near full scale leave every carrier well inside its raise level, so
# that a RAISE of zero turns the decision into a raise.
ROOMY_BUDGETS = (0xFFFF, 0xFFFF)


def settings_run(writes):
    """Evaluation of the roomy layout with writes placed relative to a frame end."""
    x_i, x_q = carrier_signal(FS_SLOTS)
    segment = build_segment(Params(), x_i, x_q, np.ones(FS_SLOTS, dtype=bool),
                            fair_share_program(budgets=ROOMY_BUDGETS) + writes)
    return Evaluation(segment, Params(), [0])


@pytest.fixture(scope="module")
def roomy_run():
    return settings_run([])


def judged_frame(run):
    """The second frame that decides an update, and the frame start that ends it."""
    frame = run.control.updates[1].frame
    return frame, run.control.frames.next_start(frame + 1)


@pytest.mark.parametrize("case", ["floor", "enable", "guard", "weight_step"])
def test_settings_written_at_the_edge_before_the_frame_end_are_used(roomy_run, case):
    frame, end = judged_frame(roomy_run)
    before = dict(roomy_run.used_frames)[frame]
    assert not before.raised and all(before.live[:2])
    writes = {
        "floor": [(end - 1, "W", 0x02C, 0xFFFF0110, 0xF)],
        "enable": [(end - 1, "W", 0x02C, 0x00000010, 0xF)],
        "guard": [(end - 4, "W", 0x030, 0x7FFF0040, 0xF), (end - 1, "W", 0x034, 0x8FF60000, 0xF),
                  (end, "W", 0x030, 0x7FFF0100, 0xF)],
        "weight_step": [(end - 1, "W", 0x02C, 0x00000140, 0xF)],
    }[case]
    decision = dict(settings_run(writes).used_frames).get(frame)
    if case == "floor":
        assert decision.silent[:2] == [True, True] and not decision.update
    elif case == "enable":
        assert decision is None
    elif case == "guard":
        assert decision.raised and decision.offset == 0x40
    else:
        assert decision.weights != before.weights and not decision.raised


def test_settings_written_from_the_frame_end_to_the_decision_wait_a_frame(roomy_run, tmp_path):
    frame, end = judged_frame(roomy_run)
    decision_edge = end + fairshare.DECIDE
    writes = [(end, "W", 0x02C, 0xFFFF0110, 0xF), (end + 1, "W", 0x030, 0x7FFF0040, 0xF),
              (end + 700, "W", 0x034, 0x8FF60000, 0xF), (end + 1500, "W", 0x02C, 0x00000140, 0xF),
              (decision_edge - 1, "W", 0x02C, 0x00000010, 0xF)]
    before = dict(roomy_run.used_frames)[frame]
    decision = dict(settings_run(writes).used_frames)[frame]
    assert (decision.update, decision.raised, decision.offset, decision.weights, decision.share) == (
        before.update, before.raised, before.offset, before.weights, before.share)

    # The whole check judges such writes rather than leaving them out.
    x_i, x_q = carrier_signal(FS_SLOTS)
    params = Params()
    segment = generate(params, x_i, x_q, np.ones(FS_SLOTS, dtype=bool),
                       fair_share_program(budgets=ROOMY_BUDGETS) + writes)
    path = tmp_path / "settings.trace"
    write_trace(path, segment, params, {"test": "settings"})
    assert check_trace.main([str(path), "--quiet"]) == 0


def raising_update(roomy_run):
    """The update from the judged frame made to raise by a RAISE of zero, and that write."""
    frame, end = judged_frame(roomy_run)
    guard = [(end - 1, "W", 0x034, 0x8FF60000, 0xF)]
    run = settings_run(guard)
    update = next(update for update in run.control.updates if update.frame == frame)
    assert update.decision.raised and update.discard_edge is None
    return update, guard


def raise_windows(run, decision_edge):
    return [window for window in run.control.fsc_events[registers.ST_THR_RAISED]
            if window[0] == decision_edge]


@pytest.mark.parametrize("late", [1, 2, 3, 4])
def test_commit_just_after_a_raising_decision(roomy_run, late):
    update, guard = raising_update(roomy_run)
    decision_edge = update.decision_edge
    run = settings_run(guard + [(decision_edge + late, "W", 0x00C, 0x1, 0xF)])
    commit = run.control.commits[1]
    same = [entry for entry in run.control.updates if entry.frame == update.frame]
    if late == 1:
        # requested in the cycle that ends at the decision edge, so the frame is not used
        assert same == [] and update.frame not in dict(run.used_frames)
    else:
        assert len(same) == 1 and same[0].discard_edge == commit.edge - 1
        assert same[0].raise_discarded == (late <= registers.RAISE_DISCARD)
    assert len(raise_windows(run, decision_edge)) == (late > registers.RAISE_DISCARD)
    assert run.control.applied(commit.apply_edge).offset == 0


@pytest.mark.parametrize("early", [0, 1])
def test_commit_at_the_edge_that_applies_an_update(roomy_run, early):
    update, guard = raising_update(roomy_run)
    run = settings_run(guard + [(update.apply_edge - early, "W", 0x00C, 0x1, 0xF)])
    commit = run.control.commits[1]
    same = next(entry for entry in run.control.updates if entry.frame == update.frame)
    assert len(raise_windows(run, update.decision_edge)) == 1
    # a commit that completes at the apply edge still discards the update
    assert same.discard_edge == commit.edge - 1 and not same.raise_discarded
    assert run.control.applied(commit.apply_edge).offset == 0
    assert run.control.applied(update.apply_edge).source is not same


def test_check_judges_thr_raised_after_a_discarded_raise(roomy_run, tmp_path):
    update, guard = raising_update(roomy_run)
    decision_edge = update.decision_edge
    x_i, x_q = carrier_signal(FS_SLOTS)
    params = Params()
    segment = generate(params, x_i, x_q, np.ones(FS_SLOTS, dtype=bool),
                       fair_share_program(budgets=ROOMY_BUDGETS) + guard
                       + [(decision_edge + 2, "W", 0x00C, 0x1, 0xF),
                          (decision_edge + 100, "R", 0x020, 0, 0)])
    path = tmp_path / "discard.trace"
    write_trace(path, segment, params, {"test": "discard"})
    assert check_trace.main([str(path), "--quiet"]) == 0
    lines = path.read_text().splitlines()
    later = [index for index, line in enumerate(lines)
             if line.startswith("A ") and " R 020 " in line
             and int(line.split()[1]) == decision_edge + 100]
    assert later and not int(lines[later[0]].split()[4], 16) & 1 << registers.ST_THR_RAISED
    fields = lines[later[0]].split()
    fields[4] = "%08x" % (int(fields[4], 16) | 1 << registers.ST_THR_RAISED)
    lines[later[0]] = " ".join(fields)
    path.write_text("\n".join(lines) + "\n")
    assert check_trace.main([str(path), "--quiet"]) == 1


def test_check_of_weight_share_and_state_reads(tmp_path):
    x_i, x_q = carrier_signal(FS_SLOTS)
    params = Params()
    segment = generate(params, x_i, x_q, np.ones(FS_SLOTS, dtype=bool), fair_share_program())
    path = tmp_path / "fair.trace"
    write_trace(path, segment, params, {"test": "fair"})
    assert check_trace.main([str(path), "--quiet"]) == 0
    lines = path.read_text().splitlines()
    share_reads = [index for index, line in enumerate(lines)
                   if line.startswith("A ") and " R 13c " in line and not line.endswith("00000000 0")]
    state_reads = [index for index, line in enumerate(lines)
                   if line.startswith("A ") and " R 028 " in line and int(line.split()[4], 16) & 0x400]
    assert share_reads and state_reads

    def rewrite(index, change):
        edited = list(lines)
        fields = edited[index].split()
        fields[4] = "%08x" % change(int(fields[4], 16))
        edited[index] = " ".join(fields)
        path.write_text("\n".join(edited) + "\n")
        return check_trace.main([str(path), "--quiet"])

    assert rewrite(share_reads[-1], lambda value: value + 1) == 0
    assert rewrite(share_reads[-1], lambda value: value + 5) == 1
    assert rewrite(share_reads[-1], lambda value: value + (5 << 16)) == 1
    assert rewrite(state_reads[0], lambda value: value & ~0x400) == 1


# -----------------------------------------------------------------------------
# Floating-point CFR reference
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("threshold, flips", [(0x2400, 0), (0x2000, None)])
def test_fixed_point_cfr_stays_close_to_the_float_reference(threshold, flips):
    count = 40000
    x_i, x_q = carrier_signal(count, seed=11)
    carriers = [(True, 0x08000000, 2, 2000), (True, 0xF0000000, 1, 4000)]
    weights = fairshare.commit_weights(carriers, [False, False], [0, 0])
    taps_i, taps_q, _ = composite_pulse(carriers, weights)
    window = 4
    valid = np.ones(count, dtype=bool)
    contexts = contexts_for(count, True, threshold, window)
    pulses = {1: full_pulse(taps_i, taps_q)}
    first = run_pass(x_i, x_q, valid, contexts, pulses)
    second = run_pass(first.out_i, first.out_q, valid, contexts, pulses)
    fixed = second.out_i + 1j * second.out_q
    signal = x_i + 1j * x_q
    reference, peaks1, peaks2 = cfr_float.float_cfr(signal, valid, float(threshold), window,
                                                    cfr_float.float_pulse(carriers, weights))
    assert len(peaks1) > 80
    figures = cfr_float.error_figures(fixed, reference, signal,
                                      (first.peaks["slot"], np.zeros(0, dtype=np.int64)),
                                      (peaks1, np.zeros(0, dtype=np.int64)))
    if flips is not None:
        assert figures["differing_peaks"] == flips
    assert figures["kept"] > 0.8
    # Tap quantization and the rounding of every pulse term leave about half an
    # LSB RMS, far below the -60 dBc noise target. A wrong tap, sign or peak
    # costs tens of dB.
    assert figures["error_db"] < -70
    assert figures["error_to_removed_db"] < -40
    assert figures["max_lsb"] < 16
    assert len(peaks2) <= len(second.peaks["slot"])


def test_float_reference_finds_a_wrong_pulse():
    count = 20000
    x_i, x_q = carrier_signal(count, seed=12)
    carriers = [(True, 0x08000000, 2, 2000), (True, 0xF0000000, 1, 4000)]
    weights = fairshare.commit_weights(carriers, [False, False], [0, 0])
    valid = np.ones(count, dtype=bool)
    signal = x_i + 1j * x_q
    right, _, _ = cfr_float.float_cfr(signal, valid, 11264.0, 4,
                                      cfr_float.float_pulse(carriers, weights))
    wrong, _, _ = cfr_float.float_cfr(signal, valid, 11264.0, 4,
                                      cfr_float.float_pulse(carriers, weights[::-1]))
    assert 10 * np.log10(np.mean(np.abs(right - wrong) ** 2) / np.mean(np.abs(signal) ** 2)) > -60


# -----------------------------------------------------------------------------
# Share estimate against a matched-filter EVM
# -----------------------------------------------------------------------------
def root_raised_cosine(samples_per_symbol, span=12, rolloff=0.1):
    reach = span * samples_per_symbol
    time = np.arange(-reach, reach + 1) / samples_per_symbol
    response = np.empty(len(time))
    for index, value in enumerate(time):
        if abs(value) < 1e-12:
            response[index] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(value) - 1 / (4 * rolloff)) < 1e-9:
            response[index] = rolloff / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            response[index] = ((np.sin(np.pi * value * (1 - rolloff))
                                + 4 * rolloff * value * np.cos(np.pi * value * (1 + rolloff)))
                               / (np.pi * value * (1 - (4 * rolloff * value) ** 2)))
    return response / np.sqrt(np.sum(response ** 2))


def shaped_symbols(rng, count, pulse_class, levels):
    samples_per_symbol = 480 / SYMBOL_RATES_MSPS[pulse_class]
    symbols = int(count / samples_per_symbol) + 40
    values = rng.choice(levels, symbols) + 1j * rng.choice(levels, symbols)
    impulses = np.zeros(int(symbols * samples_per_symbol) + 1, dtype=np.complex128)
    impulses[(np.arange(symbols) * samples_per_symbol).astype(int)] = values
    response = root_raised_cosine(samples_per_symbol)
    shaped = np.convolve(impulses, response)[len(response) // 2:len(response) // 2 + count]
    return shaped / np.sqrt(np.mean(np.abs(shaped) ** 2)), response


@pytest.mark.parametrize("classes", [(0, 2), (1, 3)])
def test_corrected_share_tracks_a_matched_filter_evm(classes):
    count = 1 << 16
    rng = np.random.default_rng(70 + classes[0])
    words = (0x0C000000, 0xF0000000)
    time = np.arange(count)
    total = np.zeros(count, dtype=np.complex128)
    filters = []
    for word, pulse_class, levels in zip(words, classes, ([-1, 1], [-3, -1, 1, 3])):
        shaped, response = shaped_symbols(rng, count, pulse_class, levels)
        frequency = (word - (word >> 31 << 32)) / 2.0 ** 32
        total += shaped * np.exp(2j * np.pi * frequency * time)
        filters.append((response, frequency))
    total *= 4000.0 / np.sqrt(np.mean(np.abs(total) ** 2))
    x_i = np.clip(np.round(total.real), -32768, 32767).astype(np.int64)
    x_q = np.clip(np.round(total.imag), -32768, 32767).astype(np.int64)
    carriers = [(True, word, pulse_class, 3000) for word, pulse_class in zip(words, classes)]
    weights = fairshare.commit_weights(carriers, [False, False], [0, 0])
    taps_i, taps_q, _ = composite_pulse(carriers, weights)
    pulses = {1: full_pulse(taps_i, taps_q)}
    valid = np.ones(count, dtype=bool)
    contexts = contexts_for(count, True, 8400, 4)
    first = run_pass(x_i, x_q, valid, contexts, pulses)
    second = run_pass(first.out_i, first.out_q, valid, contexts, pulses)
    removed_i = x_i - second.out_i
    removed_q = x_q - second.out_q
    sums = fairshare.measure_frame(x_i, x_q, removed_i, removed_q, carriers)
    signal = x_i + 1j * x_q
    removed = removed_i + 1j * removed_q
    inside = slice(2000, count - 2000)
    for (response, frequency), (signal_sum, noise_sum), pulse_class in zip(filters, sums, classes):
        estimate = 10 * np.log10(noise_sum * float(fairshare.KC[pulse_class]) / signal_sum)
        mixer = np.exp(-2j * np.pi * frequency * time)
        matched_signal = np.convolve(signal * mixer, response, "same")[inside]
        matched_noise = np.convolve(removed * mixer, response, "same")[inside]
        matched = 10 * np.log10(np.mean(np.abs(matched_noise) ** 2)
                                / np.mean(np.abs(matched_signal) ** 2))
        assert noise_sum > 0
        assert abs(estimate - matched) < 0.5
