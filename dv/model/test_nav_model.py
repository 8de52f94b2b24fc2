# Landshut-BF navigation model self-tests

import math
import os
import sys
import types

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import lsbf_model as m  # noqa: E402
import nav_model as nav  # noqa: E402

FS = 400e6
NAV_STATUS = 0x0D0
PRED_POS = 0x0D4
PRED_VEL = 0x0D8
PRED_TS = 0x0DC


def test_rate_is_the_derivative_of_doppler():
    # Doppler at two predicted positions, half a millisecond apart, against the closed form
    x, y, h, carrier = int(50 * 2 ** 10), int(5 * 2 ** 10), int(6 * 2 ** 10), 2 ** 14
    fs_ref = int(round(FS / 28e9 * 2 ** 24))
    vel, acc = 97.2, 0.8
    step = 0.5e-3
    for pos in (0.0, 30.0, 49.0, 50.0, 51.0, 80.0):
        here, _ = nav.mast_geometry(x, y, h, carrier, pos, vel, acc, FS, fs_ref)
        ahead, _ = nav.mast_geometry(x, y, h, carrier, pos + vel * step + acc * step ** 2 / 2,
                                     vel + acc * step, acc, FS, fs_ref)
        behind, _ = nav.mast_geometry(x, y, h, carrier, pos - vel * step + acc * step ** 2 / 2,
                                      vel - acc * step, acc, FS, fs_ref)
        to_hz = FS / 2 ** 32
        slope = (ahead["doppler"] - behind["doppler"]) * to_hz / (2 * step)
        closed = here["rate"] * FS ** 2 / 2 ** 56
        assert abs(slope - closed) < 1e-3 * max(1.0, abs(closed)) + 5.0, (pos, slope, closed)


def test_peak_rate_of_the_mast_pass():
    # 350 km/h, 5 m off the track at 28 GHz passes zero Doppler at about 176 kHz/s
    scene = nav.MastPass(350 / 3.6, 5.0, 0.0, 28e9)
    assert abs(scene.peak_rate() - 176e3) < 1.5e3
    assert abs(scene.doppler([-10 ** 9])[0] - 9.07e3) < 20


def test_handover_decision_matches_reals():
    rng = np.random.default_rng(5)
    for _ in range(200):
        vel = rng.uniform(10, 100)
        dx = rng.uniform(-5, 5)
        r = math.hypot(dx, 5)
        dt = int(rng.integers(64, 2048))
        margin = int(rng.integers(0, 4096))
        geo_u = int(round(dx / r * 2 ** 14))
        geo_range = int(round(r * 2 ** 10))
        geo_vel = int(round(vel * 2 ** 16))
        past = nav.handover_past(geo_u, geo_range, geo_vel, 1000 + dt, 1000, margin)
        real = (vel * dt / FS - dx) * 2 ** 10 - margin
        if abs(real) > 8:
            assert past == (real > 0), (vel, dx, dt, margin)


def test_tracker_pulls_in_a_step():
    cfg = {"kp": 5369, "ki": 1342, "kr": 0, "acq_shift": 2, "acq_thresh": 1074,
           "exit_thresh": 4295}
    beam = nav.TrackerBeam()
    offset_hz = 700.0
    frame = 400000
    phase = 0.0
    nco = 0.0
    t = 0
    word_hz = FS / 2 ** 32
    for k in range(60):
        t += frame
        resid = (offset_hz - nco) * 2 ** 32 / FS
        phase = (phase + (offset_hz - nco) * frame / FS + 0.5) % 1.0 - 0.5
        word, _ = beam.load(t, t, 0, 0, (int(round(phase * 2 ** 16)) & 0xFFFF,
                                          int(round(resid)) & 0xFFFFFFFF, 1), cfg)
        nco = nav.signed_int(word, 32) * word_hz
    assert beam.mode == 2
    assert abs(nco - offset_hz) < 2.0


def nav_log(records, reads, cycles=3000, writes=()):
    params = m.Params(n_elem=4, n_beam=1, n_tap=1, n_mast=16)
    stim = m.Stimulus(params, cycles)
    for cycle, addr, data in writes:
        stim.write(cycle, addr, data)
    for cycle, addr in reads:
        stim.read(cycle, addr)
    log = stim.log()
    for cycle, word in records:
        log.events.append(m.Event("NAV", cycle, data=word))
    log.events.sort(key=lambda e: e.cycle)
    return log


def read_predictions(log, prediction, addr):
    return {r.event.cycle - m.READ_LAG + 1: r for r in prediction.reads
            if r.event.addr == addr}


def test_records_judged_and_counted():
    # In cycle c, now is c: later than now, older than the held one, and equal are judged
    records = [
        (100, nav.make_record(90, 10.0, 50.0, 0.0)),
        (101, nav.make_record(95, 10.5, 50.0, 0.0)),
        (102, nav.make_record(94, 10.0, 50.0, 0.0)),
        (200, nav.make_record(201, 10.0, 50.0, 0.0)),
        (300, nav.make_record(95, 10.0, 50.0, 0.0)),
    ]
    reads = [(50, NAV_STATUS), (320, NAV_STATUS), (1100, PRED_POS), (1101, PRED_VEL),
             (1102, PRED_TS)]
    log = nav_log(records, reads)
    prediction = m.predict(log)
    status = read_predictions(log, prediction, NAV_STATUS)
    assert status[50].value == 0 and status[50].mask == 0xFFFFFFFF
    assert status[320].value >> 16 == 2 and status[320].mask >> 16 == 0xFFFF
    assert status[320].value >> 10 & 1
    ts = read_predictions(log, prediction, PRED_TS)[1102]
    # Ticks at 0, 400, 800: the read at 1100 latches the tick of 800
    assert ts.value == 800 and ts.mask == 0xFFFFFFFF
    checks = prediction.nav_regs[0].checks
    pos = [c for c in checks if c.name == "PRED_POS"][0]
    expected = (10.0 + 50.0 * (800 - 95) / FS) * 2 ** 10
    assert abs(pos.expected - expected) < 1e-6


def test_transfer_while_not_ready_is_an_error():
    log = nav_log([(0, nav.make_record(0, 1.0, 1.0, 0.0))], [])
    prediction = m.predict(log)
    assert prediction.nav_regs[0].errors


def test_resid_from_phase_pairs():
    # An NCO that follows the mast pass exactly gives a residual near zero, one 40 Hz off gives 40
    scene = nav.MastPass(350 / 3.6, 5.0, 0.0, 28e9)
    for offset_hz, expected in ((0.0, 0.0), (40.0, 40.0)):
        log = nav_log([], [], cycles=10)
        phase = 0.0
        cycle = 1000
        for k in range(40):
            f_hz = float(scene.doppler([cycle + 100 - 3 - 40000])[0]) + offset_hz
            a = int(round(phase)) & 0xFFFFFFFF
            b = int(round(phase + f_hz / FS * 2 ** 32 * 200)) & 0xFFFFFFFF
            log.events.append(m.Event("R", cycle, 0x108, a))
            log.events.append(m.Event("R", cycle + 200, 0x108, b))
            phase += f_hz / FS * 2 ** 32 * 2000
            cycle += 2000
        cycles, freqs = nav.phase_pair_freqs(log, 0x108, 0, cycle)
        truth = scene.doppler(cycles - 40000)
        assert abs(nav.residual_rms(truth, freqs) - expected) < 0.5


def test_scheduler_roles_and_maps():
    # Roles at INIT for the next mast 3, and the maps before and after one handover
    assert nav.initial_roles(3, 4) == [(2, 3), (3, 2), (1, 4), (1, 5)]
    assert nav.initial_roles(0, 3) == [(2, 0), (3, None), (1, 1)]
    assert nav.scheduler_map(0, 1, [2, 3], 4) == 0x03E40FE4
    assert nav.scheduler_map(2, 0, [3, 1], 4) == 0x03720F72


def test_scheduler_bits_left_to_the_logs():
    # From INIT on the scheduler's bits are open until its logged events place them
    regs = nav.NavRegs(types.SimpleNamespace(n_beam=4, n_mast=64), 0, [])
    regs.auto_from = 100
    assert regs.int_stat_mask(99) == 0
    assert regs.int_stat_mask(100) == nav.IRQ_HANDOVER
    regs.predicted_from = 0
    assert regs.int_stat_mask(100) == 0


def test_inputs_end_at_samples_until(tmp_path):
    path = tmp_path / "in.txt"
    path.write_text("0 3 00000001 00000002\n1 1 00000003 00000004\n2 3\n3 0\n")
    valid, data = m.read_inputs(str(path), 2, 2)
    assert list(valid) == [3, 1, 3, 0]
    assert data.tolist() == [[1, 2], [3, 4]]
    path.write_text("0 3 00000001 00000002\n1 1\n")
    try:
        m.read_inputs(str(path), 2, 2)
    except m.LogError:
        return
    raise AssertionError("a short line before SAMPLES_UNTIL was accepted")
