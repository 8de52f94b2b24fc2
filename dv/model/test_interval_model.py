# Landshut-BF measurement intervals self-tests

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import auto_model as auto  # noqa: E402
import lsbf_model as m  # noqa: E402
from test_model import CMD_CTRL, PUSH, push  # noqa: E402

SHADOW_CTRL = 0x08C
TRAIN_SPACING = 0x098
TS_LOAD_LO = 0x038
CMD = 0x018

# A window of beam 0 taken in cycle 100 with T0 300 and L 256. TRAIN_SPACING 100 gives
# SP = L + 64, so the interval runs from 300 to 300 + 320 + 256 + 14 = 890.
TAKE = 100
T0 = 300
I1 = T0 + 320 + 256 + auto.SEARCH_TAIL


def stimulus(cycles=2000):
    params = m.Params(n_elem=2, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, cycles)
    stim.write(20, TRAIN_SPACING, 100)
    stim.write(40, SHADOW_CTRL, 0x3)
    return params, stim


def windows_log(params, windows, pulses=None, meas=(), firsts=()):
    log = auto.AutoLog(params.n_beam, params.n_elem)
    for take, beam, t0 in windows:
        log.windows.append((take, beam, t0, beam, 0, 0))
    for name, cycles in (pulses or {}).items():
        log.pulses[name] = sorted(cycles)
    log.meas = [(c, beam, 1, 0, 0) for c, beam in meas]
    log.firsts = list(firsts)
    return log


def control_of(params, stim, windows, **logged):
    log = stim.log()
    control = m.ControlModel(params, 0, log.end, log.events)
    control.auto = auto.AutoState(windows_log(params, windows, **logged), 0, log.end)
    control.run()
    return control


def swap_applies(control):
    return [(cycle, entry.ts) for cycle, entries in control.applies for entry in entries
            if entry.kind == m.KIND_SWAP]


def test_placer_takes_the_latest_interval_of_the_mask():
    seq = m.Sequencer(2)
    shadow = [m.READY, m.READY]
    ends = {0: (100, 200), 1: (150, 400)}

    def place(mask, ts):
        found = [ends[b][1] + 1 for b in ends if mask >> b & 1 and ends[b][0] <= ts <= ends[b][1]]
        return max(found) if found else ts

    # Inside beam 0 only, inside both, and outside
    for now, mask, expected in ((90, 1, 201), (140, 3, 401), (140, 2, 401), (50, 3, 70)):
        cmd = m.Command(0, m.KIND_SWAP, arg0=mask, immediate=True)
        assert seq.judge(cmd, now, shadow, place=place) == m.REASON_NONE
        assert cmd.ts == expected

    # A timed swap, an immediate NCO load and an immediate map keep their timestamps
    timed = m.Command(150, m.KIND_SWAP, arg0=1)
    assert seq.judge(timed, 100, shadow, place=place) == m.REASON_NONE and timed.ts == 150
    for kind in (m.KIND_NCO, m.KIND_MAP):
        cmd = m.Command(0, kind, arg0=0x0FE40FE4 if kind == m.KIND_MAP else 5, immediate=True)
        seq.judge(cmd, 100, shadow, place=place)
        assert cmd.ts == 100 + m.D_MIN


def test_immediate_swap_inside_an_interval_gets_its_end():
    params, stim = stimulus()
    judged = push(stim, 400, m.KIND_SWAP, arg0=1)
    control = control_of(params, stim, [(TAKE, 0, T0)])
    assert control.last_ins_t.get(judged + m.STATUS_LAG) == I1 + 1
    assert swap_applies(control) == [(I1 + 1 - m.A, I1 + 1)]
    assert control.discards == []

    # The same push with the window on the other beam applies at now + D_MIN
    control = control_of(params, stim, [(TAKE, 1, T0)])
    assert swap_applies(control) == [(judged + m.D_MIN - m.A, judged + m.D_MIN)]


def test_swaps_at_the_ends_of_an_interval():
    # now + D_MIN one before the interval, on its first and last tag, and one after it
    for x, expected in ((T0 - 1, T0 - 1), (T0, I1 + 1), (I1, I1 + 1), (I1 + 1, I1 + 1)):
        params, stim = stimulus()
        judged = push(stim, x - m.D_MIN - 12, m.KIND_SWAP, arg0=1)
        assert judged + m.D_MIN == x
        control = control_of(params, stim, [(TAKE, 0, T0)])
        assert swap_applies(control) == [(expected - m.A, expected)], x
        assert control.discards == []


def test_interval_known_from_six_cycles_after_the_take():
    # T0 15 cycles after the take: a swap judged in take + 5 keeps now + D_MIN, lands inside
    # and discards the window, one judged in take + 6 is moved past it
    t0 = TAKE + 15
    end = t0 + 320 + 256 + auto.SEARCH_TAIL
    for judged, applied, discard in ((TAKE + 5, TAKE + 5 + m.D_MIN, True),
                                     (TAKE + 6, end + 1, False)):
        params, stim = stimulus()
        assert push(stim, judged - 12, m.KIND_SWAP, arg0=1) == judged
        control = control_of(params, stim, [(TAKE, 0, t0)])
        assert swap_applies(control) == [(applied - m.A, applied)]
        assert [c for c, _, _ in control.discards] == ([applied - m.A] if discard else [])


def test_timed_commands_inside_discard_once():
    params, stim = stimulus()
    swapped = 0x03010301
    push(stim, 200, m.KIND_SWAP, arg0=1, ts=500)
    push(stim, 220, m.KIND_MAP, arg0=swapped, ts=500)
    push(stim, 240, m.KIND_NCO, arg0=7, beam=0, ts=700)
    push(stim, 260, m.KIND_NCO, arg0=9, beam=1, ts=720)
    control = control_of(params, stim, [(TAKE, 0, T0)])

    # The swap and the map apply together on 500, the swap discards the window, and neither
    # the second command of beam 0 nor the load of beam 1 adds a discard
    applied = {cycle: sorted(e.kind for e in entries) for cycle, entries in control.applies}
    assert applied[500 - m.A] == [m.KIND_SWAP, m.KIND_MAP]
    assert [(c, b) for c, b, _ in control.discards] == [(500 - m.A, 0)]

    # A map change alone never counts
    params, stim = stimulus()
    push(stim, 220, m.KIND_MAP, arg0=swapped, ts=500)
    assert control_of(params, stim, [(TAKE, 0, T0)]).discards == []


def test_skipped_dropped_and_loaded_windows_are_not_known():
    # A take with the correlator's skip event in the next cycle opened no window
    params, stim = stimulus()
    push(stim, 200, m.KIND_SWAP, arg0=1, ts=500)
    control = control_of(params, stim, [(TAKE, 0, T0)],
                         pulses={"corr_skip": [TAKE + auto.CORRELATOR_LAG]})
    assert control.discards == [] and control.intervals.windows[0] == []

    # A window whose T0 was less than now + 4 at its take is dropped
    control = control_of(params, stim, [(TAKE, 0, TAKE + 3)])
    assert control.discards == []

    # A timestamp load after the take forgets the window, one taken after the load is known
    params, stim = stimulus()
    stim.write(30, TS_LOAD_LO, 0x2000)
    stim.write(34, CMD, 1)
    stim.frame(150)
    loaded = 150 + m.D_LOAD
    base = 0x2000 + m.D_LOAD - loaded
    judged = push(stim, 400, m.KIND_SWAP, arg0=1)
    x = base + judged + m.D_MIN
    control = control_of(params, stim, [(TAKE, 0, x - 10)])
    assert swap_applies(control) == [(judged + m.D_MIN - m.A, x)]
    control = control_of(params, stim, [(loaded, 0, x - 10)])
    assert swap_applies(control)[0][1] == x - 10 + 320 + 256 + auto.SEARCH_TAIL + 1


def test_tracker_loads_move_past_known_intervals():
    params, stim = stimulus()
    control = control_of(params, stim, [(TAKE, 0, T0)])
    intervals = control.intervals
    assert intervals.moved(0, 500, TAKE + auto.INTERVAL_KNOWN) == I1 + 1
    assert intervals.moved(0, 500, TAKE + auto.INTERVAL_KNOWN - 1) == 500
    assert intervals.moved(1, 500, 200) == 500
    assert intervals.moved(0, I1 + 1, 200) == I1 + 1

    # A measurement in cycle 240 plans T = 240 + 256 for the interval known in 243, and the
    # multiple of 2^18 in cycle 0 is planned before the window was known
    assert auto.tracker_stamps(control, 0, 250, [240], 256) == [I1 + 1, 256]
    assert auto.tracker_stamps(control, 0, 250, [240], 1000) == [1240, 1000]


def predicted(stim, windows, pushes, **logged):
    """The whole model over a log whose software pushes were taken and accepted as given."""
    log = stim.log()
    log.auto = windows_log(log.params, windows, **logged)
    for judged, kind, ts in pushes:
        log.auto.takes[judged] = [(auto.SRC_SW, kind, 0, 0, ts, 1, 0)]
        log.auto.responses[judged + 1] = (auto.SRC_SW, 0, 0, ts)
    prediction = m.predict(log)
    return prediction.epochs[0][0]


def bit_at(control, bit, cycle):
    value, known = control.interrupts.status(cycle)
    assert known >> bit & 1
    return value >> bit & 1


def test_discard_event_and_reports():
    params, stim = stimulus()
    pushes = [(push(stim, 200, m.KIND_SWAP, arg0=1, ts=500), m.KIND_SWAP, 500)]
    discard = 500 - m.A

    # The correlator's event in the cycle after the discard places TRAIN_SKIP in it
    control = predicted(stim, [(TAKE, 0, T0)], pushes, pulses={"corr_skip": [discard + 1]})
    assert not control.auto.faults
    assert bit_at(control, auto.IRQ_TRAIN_SKIP, discard + 1) == 0
    assert bit_at(control, auto.IRQ_TRAIN_SKIP, discard + 2) == 1
    assert control.adapt.int_stat_mask(discard + 2) & (1 << auto.IRQ_TRAIN_SKIP) == 0

    # Without the event, or with a res_valid or meas_valid after the discard, the check fails
    control = predicted(stim, [(TAKE, 0, T0)], pushes)
    assert [f[2] for f in control.auto.faults] == ["TRAIN_SKIP in the apply cycle"]
    control = predicted(stim, [(TAKE, 0, T0)], pushes, pulses={"corr_skip": [discard + 1]},
                        firsts=[(discard + 1, 0)], meas=[(T0 + 320 + 256 + 92, 0)])
    assert sorted(f[2] for f in control.auto.faults) == ["no meas_valid after the discard",
                                                          "no res_valid after the discard"]

    # A res_valid reported by the discard stands
    control = predicted(stim, [(TAKE, 0, T0)], pushes, pulses={"corr_skip": [discard + 1]},
                        firsts=[(discard, 0)])
    assert not control.auto.faults


def test_busy_clears_after_a_discard_before_res_valid():
    params, stim = stimulus()
    pushes = [(push(stim, 200, m.KIND_SWAP, arg0=1, ts=500), m.KIND_SWAP, 500)]
    discard = 500 - m.A
    control = predicted(stim, [(TAKE, 0, T0)], pushes, pulses={"corr_skip": [discard + 1]})
    events = auto.SchedulerEvents(control, control.auto)
    assert events.release(0, TAKE) == discard + 1

    # TRAIN_STAT.BUSY reads sampled up to the discard show 1, and 0 after it
    state = control.auto
    addr = 0x100 + 0x30
    for sampled, busy, faults in ((discard, 1, 0), (discard + 1, 0, 0), (discard + 1, 1, 1),
                                  (discard, 0, 1)):
        state.faults = []
        state.events = [m.Event("R", sampled + auto.READ_LAG, addr, busy << 11)]
        auto.check_discard_busy(state)
        assert len(state.faults) == faults, (sampled, busy)


def test_interval_edges_are_reported_per_cause():
    params, stim = stimulus()
    control = control_of(params, stim, [(TAKE, 0, T0)])
    state = control.auto
    state.control = control
    for offset in (-1, 0, 1):
        cmd = m.Command(0, m.KIND_SWAP, 0, True, 1, 0, auto.SRC_HANDOVER)
        now = T0 + offset - m.D_MIN
        cmd.ts = now + m.D_MIN if offset < 0 else I1 + 1
        state.hw_commands.append((now, now, cmd, 0))
    control.ready_marks = [(120, 0, "software")]
    found, inside = auto.interval_edges(state)
    assert [(cause, end, offset) for cause, end, offset, _, _, _ in found] == [
        ("software", "start", -1), ("software", "start", 0), ("software", "start", 1)]
    assert not inside

    # A swap left inside a known interval is a fault
    bad = m.Command(600, m.KIND_SWAP, 0, True, 1, 0, auto.SRC_HANDOVER)
    state.hw_commands.append((580, 580, bad, 0))
    auto.report_intervals(state)
    assert state.faults and state.faults[0][1] == "immediate swap of beam 0"


def test_swap_cause_follows_the_last_request_before_the_mark():
    params, stim = stimulus()
    control = control_of(params, stim, [(TAKE, 0, T0)])
    log = control.auto.log
    log.runs = [(100, "W", 0, 0) + (0,) * 6, (300, "T", 0b01), (500, "W", 1, 0) + (0,) * 6]
    control.ready_marks = [(200, 0, "generator"), (400, 0, "generator"), (450, 1, "software")]
    assert auto.swap_cause(control, 0, 250) == "training"
    assert auto.swap_cause(control, 0, 450) == "resteer"
    assert auto.swap_cause(control, 1, 460) == "software"
    assert auto.swap_cause(control, 1, 440) is None
