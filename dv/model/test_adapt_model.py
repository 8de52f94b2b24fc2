# Landshut-BF adaptive loop model self-tests

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import adapt_model as am  # noqa: E402
import check  # noqa: E402
import lsbf_model as m  # noqa: E402


def test_mvdr_unit_gain_and_minimum():
    rng = np.random.default_rng(1)
    n = 8
    x = rng.normal(size=(64, n)) + 1j * rng.normal(size=(64, n))
    h = rng.normal(size=n) + 1j * rng.normal(size=n)
    r = am.covariance(x)
    d = am.loading(0x80, float(np.sum(np.abs(x) ** 2)), n)
    w, q = am.mvdr(r, h, d)
    assert abs(np.vdot(w, h) - 1) < 1e-12
    assert q > 0
    loaded = r + d * np.eye(n)
    power = np.real(np.vdot(w, loaded @ w))
    for _ in range(20):
        other = w + 0.01 * (rng.normal(size=n) + 1j * rng.normal(size=n))
        other = other / np.conj(np.vdot(other, h))
        assert np.real(np.vdot(other, loaded @ other)) >= power - 1e-9


def test_covariance_trace_is_snap_energy_over_64():
    rng = np.random.default_rng(2)
    rows = rng.integers(-3000, 3000, size=(64, 16)) + 1j * rng.integers(-3000, 3000, size=(64, 16))
    energy = int(np.sum(rows.real ** 2 + rows.imag ** 2))
    assert abs(np.trace(am.covariance(rows)).real - energy / 64) < 1e-6 * energy


def silent_element_rows(rng, n, silent):
    rows = rng.integers(-3000, 3000, size=(64, n)) + 1j * rng.integers(-3000, 3000, size=(64, n))
    rows[:, silent] = 0
    return rows


def solver_stat(solution, stat):
    """Failures of the TRAIN_STAT check for one read of the solver's result."""
    failures = []
    checker = type("Stub", (), {})()
    checker.fail = lambda cycle, what, expected, seen: failures.append((what, expected, seen))
    checker.tally = type("Tally", (), {"ok": lambda self: None})()
    window = type("Window", (), {})()
    window.solution = solution
    event = type("Event", (), {})()
    event.data, event.cycle = stat, 0
    am.AdaptChecker.check_solver_stat(checker, window, event, "beam 0")
    return failures


def test_unloaded_silent_element_falls_back_without_weak():
    rng = np.random.default_rng(3)
    n = 16
    rows = silent_element_rows(rng, n, 2)
    energy = int(np.sum(np.abs(rows) ** 2))
    h = rng.normal(size=n) + 1j * rng.normal(size=n)
    h[2] = 0

    # Without loading there is no h^H u, so the highest threshold cannot make it weak
    for q_thresh in (0x1000, 0xFFFF):
        sol = am.solve_scenario(n, 0, q_thresh, energy // 64, energy, h, rows)
        assert sol["w"] is None and sol["q"] is None
        assert sol["weak"] is False
        assert sol["unrepresentable"] is True
    assert solver_stat(sol, 1 << 10) == []
    assert len(solver_stat(sol, 0)) == 1
    assert len(solver_stat(sol, 3 << 9)) == 1
    assert len(solver_stat(sol, 1 << 10 | 5 << 24)) == 1

    # Loading at its reset value makes the same covariance solvable
    sol = am.solve_scenario(n, am.LOAD_RESET, 0x1000, energy // 64, energy, h, rows)
    assert sol["q"] > 0 and abs(np.vdot(sol["w"], h) - 1) < 1e-9
    assert sol["unrepresentable"] is False
    assert len(solver_stat(sol, 1 << 10)) == 1


def test_unloaded_full_rank_may_fall_back():
    rng = np.random.default_rng(4)
    n = 8
    rows = rng.integers(-3000, 3000, size=(64, n)) + 1j * rng.integers(-3000, 3000, size=(64, n))
    energy = int(np.sum(np.abs(rows) ** 2))
    h = 100.0 * (rng.normal(size=n) + 1j * rng.normal(size=n))
    sol = am.solve_scenario(n, 0, 0x0010, 1, energy, h, rows)
    assert sol["q"] > 0 and not sol["weak"]
    assert sol["unrepresentable"] is None
    w_exp = (am.w_exp_range(sol["w"])[0] & 0xFF) << 24
    assert solver_stat(sol, w_exp) == []
    assert solver_stat(sol, 1 << 10) == []


def test_zero_channel_vector_with_zero_energy():
    n = 4
    rows = np.zeros((64, n), dtype=complex)
    h = np.zeros(n, dtype=complex)
    sol = am.solve_scenario(n, am.LOAD_RESET, 0x1000, 1000, 0, h, rows)
    assert sol["q"] == 0 and sol["weak"] is True
    assert solver_stat(sol, 3 << 9) == []
    assert len(solver_stat(sol, 1 << 10)) == 1
    sol = am.solve_scenario(n, am.LOAD_RESET, 0, 1000, 0, h, rows)
    assert sol["weak"] is False and sol["unrepresentable"] is True
    assert solver_stat(sol, 1 << 10) == []
    assert len(solver_stat(sol, 0)) == 1

    # Energy at 0 with a channel vector leaves the covariance singular
    h[0] = 1
    sol = am.solve_scenario(n, am.LOAD_RESET, 0xFFFF, 1000, 0, h, rows)
    assert sol["q"] is None and sol["weak"] is False and sol["unrepresentable"] is True


def test_w_exp_out_of_range_falls_back():
    rng = np.random.default_rng(5)
    n = 8
    rows = rng.integers(-3000, 3000, size=(64, n)) + 1j * rng.integers(-3000, 3000, size=(64, n))
    energy = int(np.sum(np.abs(rows) ** 2))
    full = np.full(n, am.MANT_MAX)
    for h_exp, expected in ((127, True), (-128, False)):
        h = am.from_mantissas(full, -full, h_exp)
        sol = am.solve_scenario(n, am.LOAD_RESET, 0, 1, energy, h, rows)
        assert not sol["weak"]
        assert sol["unrepresentable"] is expected, sol["cause"]
    assert solver_stat(sol, 1 << 10) != []


def test_lagrange_taps():
    assert am.lagrange_taps_exact(0, 3) == [0, 65536, 0]
    assert am.lagrange_taps_exact(0, 2) == [32768, 32768]
    assert am.lagrange_taps_exact(0, 1) == [65536]
    for n_tap in (2, 3, 4, 5):
        for delay in (-32768, -9000, 0, 1234, 32768):
            exact = np.array(am.lagrange_taps_exact(delay, n_tap)) / 65536.0
            ideal = am.lagrange_taps(delay / 65536.0, n_tap)
            assert np.max(np.abs(exact - ideal)) < 2.0 ** -13
            assert np.max(np.abs(exact)) < 1 + 2.0 ** -12


def test_steering_phase_and_delay():
    # Element half a wavelength out, wave from end-fire at the reference carrier
    p = am.path_units([2048], [0], 16384, 0)
    assert p[0] == 2048 * 16384
    assert am.steering_phase(p, 0x4000)[0] == 1 << 23
    delay = am.element_delay(p, am.FS_REF_RESET)[0]
    assert abs(delay / 65536.0 - 0.5 * am.FS / am.F_REF) < 2.0 ** -14


def test_resid_freq_close_to_ideal():
    for spacing in (320, 1000, 8000, 70000):
        for delta in (-30000, -1, 0, 1, 12345, 32767):
            phi1 = 1000
            phi2 = (phi1 + delta) % 65536
            value = am.resid_freq(phi1, phi2, spacing)
            value = value - (1 << 32) if value >> 31 else value
            assert abs(value - delta * 65536.0 / spacing) <= 3


def test_h_mantissas():
    v_re = [5 << 30, -(3 << 29), 0]
    v_im = [7, 0, -(1 << 31)]
    h_i, h_q, h_exp = am.h_mantissas(v_re, v_im)
    assert max(max(abs(x) for x in h_i), max(abs(x) for x in h_q)) < 1 << 23
    for x, mant in zip(v_re, h_i):
        assert abs(x / 2.0 ** 16 - mant * 2.0 ** h_exp) <= 2.0 ** (h_exp - 1)
    h_i, h_q, h_exp = am.h_mantissas([3], [-2])
    assert h_exp == 2 - 23 - 16 and h_i[0] == 3 << 21


def test_peak_test_finds_the_largest_lag():
    ci = [10] * 16
    cq = [0] * 16
    ci[6] = 1 << 40
    p, detect, a, b, power, total = am.peak_test(ci, cq, 0x40)
    assert p == 6 and detect
    assert abs(a[6]) < 1 << 17
    p, detect, *_ = am.peak_test([0] * 16, [0] * 16, 0x40)
    assert p == 0 and not detect


def test_decode_windows():
    params = m.Params(16, 4, 3, 64)
    assert am.decode(0x2000 + 0x400 * 3 + 4 * 255, params) == ("adapt", "train", 3, 255)
    assert am.decode(0x3400 + 0x100 * 2 + 8 * 5 + 4, params) == ("adapt", "weight", 2, 5, 1)
    snap = am.decode(0x8000 + 0x2000 * 1 + 0x80 * 63 + 4 * 15, params)
    assert snap == ("adapt", "snap", 1, 63, 15)
    assert am.decode(0x0B0, params) == ("error",)
    assert am.decode(0x800 + 0x28, params) == ("error",)
    assert am.decode(0x100 + 0x20, params) == ("adapt", "beam", "TRAIN_CFG", 0)
    assert am.decode(0x0C0, params) is None
    small = m.Params(4, 1, 1, 16)
    assert am.decode(0x140 + 0x20, small) == ("error",)
    assert am.decode(0x3000 + 8 * 4, small) == ("error",)


def synthetic_window(corrupt=False):
    """A log with one training window on elements only, read back as the model predicts."""
    params = m.Params(4, 1, 1, 16)
    cycles = 2400
    stim = m.Stimulus(params, cycles)
    rng = np.random.default_rng(3)
    length = 64
    t0 = 900
    spacing = 200

    # Slot 0 and the settings
    seq = (rng.choice([-6000, 6000], length) + 1j * rng.choice([-6000, 6000], length))
    words = am.pack_words(seq)
    for k in range(length):
        stim.write(10 + k, 0x2000 + 4 * k, int(words[k]))
    stim.write(100, 0x098, spacing)
    stim.write(101, 0x120, length | 3 << 12 | 4 << 16 | 1 << 24)

    # Element samples: the sequence from one direction, twice, plus noise
    steer = np.exp(2j * np.pi * 0.3 * np.arange(4))
    xi = rng.integers(-40, 40, size=(cycles, 4))
    xq = rng.integers(-40, 40, size=(cycles, 4))
    for start in (t0 + 3, t0 + spacing + 3):
        burst = np.outer(seq, steer) / 4
        xi[start:start + length] += np.round(burst.real).astype(np.int64)
        xq[start:start + length] += np.round(burst.imag).astype(np.int64)
    stim.samples(0, xi, xq)

    # Reads after the window
    base = 0x100
    addrs = [base + 0x30, base + 0x38, base + 0x3C, base + 0x34]
    addrs += [0x3000 + 8 * e + 4 * part for e in range(4) for part in (0, 1)]
    addrs += [0x8000 + 0x80 * n + 4 * e for n in (0, 63) for e in range(4)]
    for k, addr in enumerate(addrs):
        stim.read(1500 + 4 * k, addr)
    log = stim.log()
    log.measures = [(["ADAPT_WINDOW", "0", str(t0), "0", "zero"], "test")]
    prediction = m.predict(log)

    # Fill the reads with the model's values
    checker = am.AdaptChecker(log, prediction, check.Tally())
    checker.declare(log.measures[0][0], "test")
    window = checker.windows[0]
    checker.predict_window(window, log.end)
    assert window.error is None
    values = {
        base + 0x30: window.new_lag | window.peak << 4 | int(window.detect) << 8
        | (window.h_exp & 0xFF) << 16 | 1 << 11,
        base + 0x38: window.phi2 << 16 | window.phi1,
        base + 0x3C: window.theta,
        base + 0x34: am.resid_freq(window.phi1, window.phi2, window.spacing),
    }
    for e in range(4):
        values[0x3000 + 8 * e] = window.h_i[e] & 0xFFFFFFFF
        values[0x3004 + 8 * e] = window.h_q[e] & 0xFFFFFFFF
        for n in (0, 63):
            values[0x8000 + 0x80 * n + 4 * e] = (int(window.rows_q[n, e]) & 0xFFFF) << 16 | (
                int(window.rows_i[n, e]) & 0xFFFF)
    for event in log.events:
        if event.kind == "R":
            event.data = values[event.addr]
            if corrupt and event.addr == 0x3004:
                event.data ^= 1
    tally = check.Tally()
    am.AdaptChecker(log, prediction, tally).run("/nonexistent")
    return window, tally


def test_checker_accepts_the_model_values():
    window, tally = synthetic_window()
    assert not window.detect
    assert tally.failed == 0, tally.mismatches
    assert tally.passed >= 4 + 8 + 8


def test_checker_catches_a_wrong_channel_vector():
    _, tally = synthetic_window(corrupt=True)
    assert tally.failed == 1
    assert "h[0] Q" in tally.mismatches[0][1]
