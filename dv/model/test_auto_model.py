# Landshut-BF automatic-mode checks self-tests

import os
import sys
import types

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import adapt_model  # noqa: E402
import auto_model as auto  # noqa: E402
import lsbf_model as m  # noqa: E402
import nav_model  # noqa: E402


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = []

    def ok(self):
        self.passed += 1

    def fail(self, *args):
        self.failed.append(args)


def auto_log(results, meas):
    log = auto.AutoLog(4, 2)
    for cycle, beam, fallback in results:
        log.runs.append((cycle, "W", beam, fallback, 0, 0, 0, 0, 0, 0))
    for cycle, beam, peak in meas:
        log.meas.append((cycle, beam, peak, 0, 0))
    return log


def prediction_of(log):
    return types.SimpleNamespace(auto=[types.SimpleNamespace(log=log)])


def test_adaptive_after_acquisition():
    # The first window has no peak, the second one detects it, results from the third count
    meas = [(100, 1, 0), (200, 1, 1), (300, 1, 1), (400, 1, 1)]
    results = [(150, 1, 1), (250, 1, 1), (350, 1, 0), (450, 1, 0)]
    tally = Tally()
    auto.measure_adaptive(["AUTO_ADAPTIVE", "1", "0", "500"],
                          prediction_of(auto_log(results, meas)), tally)
    assert tally.passed == 1 and not tally.failed

    # A fallback after acquisition fails, and so does a beam that never acquired
    results.append((480, 1, 1))
    tally = Tally()
    auto.measure_adaptive(["AUTO_ADAPTIVE", "1", "0", "500"],
                          prediction_of(auto_log(results, meas)), tally)
    assert tally.failed and tally.failed[0][0] == 480
    tally = Tally()
    auto.measure_adaptive(["AUTO_ADAPTIVE", "2", "0", "500"],
                          prediction_of(auto_log(results, meas)), tally)
    assert tally.failed and tally.passed == 0


def test_swapped_banks_must_be_adaptive():
    swap = m.Command(1000, auto.KIND_SWAP, 0, False, 0b0101, 0, auto.SRC_HANDOVER)
    mapped = m.Command(1000, auto.KIND_MAP, 0, False, 0, 0, auto.SRC_HANDOVER)
    log = auto_log([(500, 0, 0), (600, 2, 0), (700, 2, 1), (2000, 0, 1)], [])
    tally = Tally()
    good = auto.adaptive_swaps(prediction_of(log), 984, [mapped, swap], [0, 2], "case", tally)
    assert not good and len(tally.failed) == 1 and tally.passed == 1
    log = auto_log([(500, 0, 0), (600, 2, 0)], [])
    tally = Tally()
    assert auto.adaptive_swaps(prediction_of(log), 984, [mapped, swap], [0, 2], "case", tally)
    tally = Tally()
    assert not auto.adaptive_swaps(prediction_of(log), 984, [mapped, swap], [1], "case", tally)


def test_interrupts_of_logged_results():
    # A weak fallback at 100, a ready mark at 150 and a handover map applied for now = 300
    control = scene(400)
    log = control.auto.log
    log.runs += [(100, "W", 0, 1, 0, 0, 0, 0, 0, 0), (120, "W", 1, 0, 0, 0, 0, 0, 0, 0)]
    log.weak[(100, 0)] = (1, 0, 1000, 64)
    log.weak[(120, 1)] = (0, 0, 0, 64)
    log.gen[150] = [("R", 2)]
    entry = m.Command(300, auto.KIND_MAP, 0, False, 0, 0, auto.SRC_HANDOVER)
    control.applies = [(300 - auto.A, [entry])]
    auto.open_irq(control, 50)
    control.interrupts.run()
    assert not control.auto.faults
    for bit, cycle in ((auto.IRQ_FALLBACK, 100), (auto.IRQ_WEAK, 100),
                       (auto.IRQ_WEIGHTS_READY, 150), (auto.IRQ_HO_DONE, 300)):
        assert bit_at(control, bit, cycle + 1) == 0
        assert bit_at(control, bit, cycle + 2) == 1
    assert bit_at(control, auto.IRQ_TRAIN_SKIP, 399) == 0
    assert control.adapt.int_stat_mask(200) == 0 and control.nav.int_stat_mask(200) == 0


def test_nothing_left_open():
    assert auto.IRQ_OPEN_IN_AUTO == 0
    assert adapt_model.IRQ_ADAPT | nav_model.IRQ_HANDOVER == auto.IRQ_PREDICTED_IN_AUTO


def test_scheduler_log_lines(tmp_path):
    # One line of each kind in ho.txt and the weak test's inputs in gen.txt
    for name in auto.FILES:
        (tmp_path / name).write_text("")
    (tmp_path / "gen.txt").write_text("64 F 1 1 f6 0000000003e8 000000001900\n")
    prediction = " ".join(["%x" % 0x400, "A", "fffe0000"] + ["1 c002 0004b027 000006ac"] * 4)
    (tmp_path / "ho.txt").write_text("\n".join([
        prediction, "401 E 1 0 0 0 0 0 1", "402 Y 2 0000000000001000 3 1 8", "403 Z 2"]) + "\n")
    log = auto.AutoLog.read(str(tmp_path), 4, 2)
    assert log.scheduler_logged
    assert log.weak[(0x64, 1)] == (1, -10, 1000, 6400)
    assert log.predictions == [(0x400, -2 << 16, [(1, -16382, 0x4B027, 0x6AC)] * 4)]
    assert log.pulses["defer"] == [0x401] and log.pulses["corr_conflict"] == [0x401]
    assert log.windows == [(0x402, 2, 0x1000, 3, 1, 8)] and log.firsts == [(0x403, 2)]

    # Without the scheduler's file the log still reads, and automatic mode fails its check
    (tmp_path / "ho.txt").unlink()
    log = auto.AutoLog.read(str(tmp_path), 4, 2)
    assert not log.scheduler_logged
    control = scene(400)
    control.auto.log = log
    auto.open_irq(control, 50)
    assert control.auto.faults[0][1:] == ("automatic mode logs", "ho.txt", "missing")


def test_weak_bounds():
    # A zero channel vector is weak, a strong one is not, and noise lies in between
    strong = [(1 << 20) | (1 << 20) << 24] * 4
    assert auto.weak_verdict([0] * 4, 0, 1000, 6400, 16, 0x1000, 4) == 1
    assert auto.weak_verdict(strong, 0, 1000, 6400, 16, 0x1000, 4) == 0
    assert auto.weak_verdict(strong, -20, 1000, 6400, 16, 0x1000, 4) is None
    assert auto.weak_verdict([0] * 4, 0, 1000, 6400, 16, 0, 4) == 0

    # WEAK against the bounds, and WEAK without a fallback
    control = scene(400)
    log = control.auto.log
    log.runs += [(100, "W", 0, 1) + (0,) * 6, (200, "W", 1, 0) + (0,) * 6]
    log.weak[(100, 0)] = (0, 0, 1000, 64)
    log.weak[(200, 1)] = (1, 0, 1000, 64)
    auto.judge_weak(control, control.auto)
    assert [f[0] for f in control.auto.faults] == [100, 200]


def test_velocity_alarm():
    # The first negative velocity after INIT raises it once, and freezes the decisions
    control = scheduler_scene()
    vel = {3000: -1, 3400: -2}
    control.auto.log.predictions = [(c, vel.get(c, VEL), beams) for c, _, beams in
                                    control.auto.log.predictions]
    pulses(control, vel_alarm=[3001], conflict=[1802], skip=[4103, 8199], defer=[2205],
           defer_alarm=[2205])
    events = run_events(control)
    assert not control.auto.faults, control.auto.faults
    assert events.counts["vel_alarm"] == 1 and bit_at(control, auto.IRQ_VEL_ALARM, 3002)
    assert not bit_at(control, auto.IRQ_VEL_ALARM, 3001)

    # A decision while frozen must not defer, and a missing alarm is a fault
    control = scheduler_scene()
    control.auto.log.predictions = [(c, -1 if c >= 3000 else VEL, beams) for c, _, beams in
                                    control.auto.log.predictions]
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2205, 6205], defer_alarm=[2205])
    run_events(control)
    faults = [(f[0], f[1].split()[0]) for f in control.auto.faults]
    assert (3000, "VEL_ALARM") in faults and (6204, "HO_DEFER") in faults


def test_deferral_and_its_alarm():
    # No ready next spare at the decision for boundary 4096: a deferral, which reaches the limit
    control = scheduler_scene()
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2205, 6205], defer_alarm=[2205])
    events = run_events(control)
    assert not control.auto.faults, control.auto.faults
    assert events.counts["defer"] == 2 and events.counts["defer_alarm"] == 1
    assert bit_at(control, auto.IRQ_HO_DEFER, 2206) and not bit_at(control, auto.IRQ_HO_DEFER,
                                                                   2205)
    assert bit_at(control, auto.IRQ_DEFER_ALARM, 2206)

    # A deferral missing, one too many, and an alarm a deferral late
    control = scheduler_scene()
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2205, 6205, 9000],
           defer_alarm=[6205])
    run_events(control)
    faults = sorted((f[0], f[1].split()[0]) for f in control.auto.faults)
    assert (8999, "HO_DEFER") in faults and (2204, "DEFER_ALARM") in faults
    assert (6204, "DEFER_ALARM") in faults

    # A spare made ready by a landed swap is handed over, not deferred
    control = scheduler_scene()
    swap = m.Command(2000, auto.KIND_SWAP, 0, True, 1 << 2, 0, auto.SRC_SW)
    control.applies = [(1500, [swap])]
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2205, 6205], defer_alarm=[2205])
    run_events(control)
    assert [(f[0], f[1]) for f in control.auto.faults] == [(2204, "HO_DEFER"), (6204, "HO_DEFER")]

    # A swap that lands while the shadow was still ready from the old mast does not count
    control = scheduler_scene()
    control.applies = [(1500, [swap])]
    control.auto.shadow_trace = [(0, (0, 0, 1, 0)), (1010, (0, 0, 0, 0))]
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2205, 6205], defer_alarm=[2205])
    run_events(control)
    assert not control.auto.faults, control.auto.faults


def test_deferral_on_a_refused_map():
    # A spare made ready in cycle 1500 is handed over, and the map's refusal defers
    control = scheduler_scene()
    swap = m.Command(2000, auto.KIND_SWAP, 0, True, 1 << 2, 0, auto.SRC_SW)
    control.applies = [(1500, [swap])]
    handover = m.Command(4096, auto.KIND_MAP, 0, False, 0x03720F72, 0, auto.SRC_HANDOVER)
    control.auto.hw_commands.append((2210, 2210, handover, 2))
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2211, 6205], defer_alarm=[2211])
    run_events(control)
    assert [(f[0], f[1]) for f in control.auto.faults] == [(6204, "HO_DEFER")]
    assert bit_at(control, auto.IRQ_HO_DEFER, 2212)
    assert not bit_at(control, auto.IRQ_HO_DEFER, 2211)

    # Without its deferral the refusal is a fault
    control = scheduler_scene()
    control.applies = [(1500, [swap])]
    control.auto.hw_commands.append((2210, 2210, handover, 2))
    pulses(control, conflict=[1802], skip=[4103, 8199])
    run_events(control)
    assert (2210, "HO_DEFER after the refused handover map") in [
        (f[0], f[1]) for f in control.auto.faults]


def test_scheduler_slot_conflict():
    # Beam 2 shares slot 0 with the AHEAD beam once both have settled, two geo_valid later
    control = scheduler_scene()
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2205, 6205], defer_alarm=[2205])
    run_events(control)
    assert not control.auto.faults
    assert bit_at(control, auto.IRQ_SLOT_CONFLICT, 1803)
    assert not bit_at(control, auto.IRQ_SLOT_CONFLICT, 1802)

    # At the handover's switch beam 2 outranks beam 0, which becomes blocked in its place
    control = scheduler_scene()
    handover = m.Command(4096, auto.KIND_MAP, 0, False,
                         nav_model.scheduler_map(2, 0, [3, 1], 4), 0, auto.SRC_HANDOVER)
    control.auto.hw_commands.append((3000, 3000, handover, 0))
    control.applies = [(4096 - auto.A, [handover])]
    control.auto.log.masts.append((4096, 1, 0xF, [3, 6, 4, 5]))
    pulses(control, conflict=[1802, 4097], skip=[4103, 8199], defer=[2205, 6205],
           defer_alarm=[2205])
    events = run_events(control)
    assert not control.auto.faults, control.auto.faults
    assert events.counts["conflict"] == 2
    control.auto.faults = []
    pulses(control, conflict=[1802], skip=[4103, 8199], defer=[2205, 6205], defer_alarm=[2205])
    run_events(control)
    assert [f[0] for f in control.auto.faults] == [4096]

    # Raised a geo_valid early, before the masts have settled
    control = scheduler_scene()
    pulses(control, conflict=[1402], skip=[4103, 8199], defer=[2205, 6205], defer_alarm=[2205])
    run_events(control)
    faults = sorted(f[0] for f in control.auto.faults)
    assert faults == [1401, 1800]


def test_scheduler_skips():
    # Every window start lies before the boundary, so each boundary skips
    control = scheduler_scene()
    pulses(control, conflict=[1802], skip=[4103], defer=[2205, 6205], defer_alarm=[2205])
    run_events(control)
    assert [(f[0], f[1], f[2]) for f in control.auto.faults] == [
        (8192, "TRAIN_SKIP at the boundary", "raised for beams [0, 1, 3]")]

    # Far enough ahead the windows are requested and a skip needs a result in flight
    control = scheduler_scene(offset=1000)
    pulses(control, conflict=[1802], skip=[4103], defer=[2205, 6205], defer_alarm=[2205])
    control.auto.log.windows = [(4110, 0, 5100, 0, 1, 8)]
    run_events(control)
    assert [f[0] for f in control.auto.faults] == [4102, 8192]
    control = scheduler_scene(offset=1000)
    pulses(control, conflict=[1802], skip=[8199], defer=[2205, 6205], defer_alarm=[2205])
    control.auto.log.windows = [(4110, 0, 5100, 0, 1, 8)]
    control.auto.log.meas = [(5500, 0, 1, 0, 0)]
    run_events(control)
    assert not control.auto.faults, control.auto.faults
    assert bit_at(control, auto.IRQ_TRAIN_SKIP, 8200)


def test_correlator_takes():
    # A window open on beam 0, then a take of beam 0, one on its slot and one already passed
    control = scene(20000)
    log = control.auto.log
    log.windows = [(5000, 0, 5300, 0, 1, 8), (5400, 0, 5700, 1, 0, 0), (5450, 1, 5800, 0, 0, 0),
                   (5500, 2, 5501, 2, 0, 0), (7000, 3, 7500, 3, 0, 0)]
    log.meas = [(5900, 0, 1, 0, 0)]
    log.firsts = [(5600, 0)]
    pulses(control, corr_skip=[5401, 5503], corr_conflict=[5451])
    events = run_events(control)
    assert not control.auto.faults, control.auto.faults
    assert events.counts["corr_skip"] == 2 and events.counts["corr_conflict"] == 1
    for bit, cycle in ((auto.IRQ_TRAIN_SKIP, 5400), (auto.IRQ_SLOT_CONFLICT, 5450)):
        assert bit_at(control, bit, cycle + 2) and not bit_at(control, bit, cycle + 1)

    # A dropped window sets TRAIN_SKIP four cycles after its take
    control = scene(20000)
    control.auto.log.windows = [(5500, 2, 5501, 2, 0, 0)]
    pulses(control, corr_skip=[5503])
    run_events(control)
    assert not control.auto.faults
    assert bit_at(control, auto.IRQ_TRAIN_SKIP, 5504)
    assert not bit_at(control, auto.IRQ_TRAIN_SKIP, 5503)

    # The same takes without their events, and a skip of a take that had no reason to skip
    control = scene(20000)
    log = control.auto.log
    log.windows = [(5000, 0, 5300, 0, 1, 8), (5400, 0, 5700, 1, 0, 0), (5450, 1, 5800, 0, 0, 0),
                   (5500, 2, 5501, 2, 0, 0), (7000, 3, 7500, 3, 0, 0)]
    log.meas = [(5900, 0, 1, 0, 0)]
    pulses(control, corr_skip=[7001])
    run_events(control)
    assert sorted(f[0] for f in control.auto.faults) == [5400, 5450, 5500, 7000]


# Scenes: now equals the cycle, frames of 4096 samples, 4 beams of 2 elements

VEL = 480 << 16
AHEAD_U = -16382
RANGE = 0x4B027
DELAY = 0x6AC


def scene(stop):
    log = auto.AutoLog(4, 2)
    state = auto.AutoState(log, 0, stop)
    control = types.SimpleNamespace(start=0, stop=stop, applies=[], cancel_cycles=[])
    control.interrupts = m.InterruptModel(0, stop)
    control.hw_event = lambda bit, cycle, sure=True: control.interrupts.event(
        bit, cycle, cycle + m.STATUS_LAG, cycle + m.STATUS_LAG, sure)
    control.now_trace = np.arange(stop + 1, dtype=np.uint64)
    control.boundary_ts = set(range(4096, stop + 4096, 4096))
    control.adapt = adapt_model.AdaptRegs(types.SimpleNamespace(n_beam=4, n_elem=2))
    control.adapt.loop_started(0)
    control.nav = types.SimpleNamespace(ctl_resets=[], auto=lambda cycle: True)
    control.nav.int_stat_mask = types.MethodType(nav_model.NavRegs.int_stat_mask, control.nav)
    control.auto = state
    return control


def scheduler_scene(offset=0):
    """INIT in cycle 1001 on masts 3, 2, 4 and 5, beam 2 on the AHEAD beam's slot, DEFER_LIMIT 1,
    the AHEAD mast passed at every decision, and geo_valid every 400 cycles from 1000."""
    control = scene(10000)
    state = control.auto
    ports = [0, 1, 2, 3]
    word = nav_model.scheduler_map(ports[0], ports[1], ports[2:], 4)
    init = m.Command(1001, auto.KIND_MAP, 0, True, word, 0, auto.SRC_HANDOVER)
    state.hw_commands = [(1001, 1001, init, 0)]
    state.log.masts = [(1002, 1, 0xF, [3, 2, 4, 5])]
    slots = [0, 1, 0, 3]
    beams = [(slots[b], AHEAD_U, RANGE, DELAY) for b in range(4)]
    state.log.predictions = [(c, VEL, beams) for c in range(1000, 10000, 400)]
    state.events = [m.Event("W", 10, addr=0x0E4, data=0x2F200101)]
    for beam in range(4):
        state.events.append(m.Event("W", 10, addr=0x100 + 0x40 * beam + 0x1C, data=offset))
    return control


def pulses(control, **cycles):
    for name in auto.PULSES:
        control.auto.log.pulses[name] = sorted(cycles.get(name, []))


def run_events(control):
    events = auto.SchedulerEvents(control, control.auto)
    events.run()
    control.interrupts.run()
    return events


def bit_at(control, bit, cycle):
    value, known = control.interrupts.status(cycle)
    assert known >> bit & 1
    return value >> bit & 1
