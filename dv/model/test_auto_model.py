# Landshut-BF automatic-mode checks self-tests

import os
import sys
import types

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import auto_model as auto  # noqa: E402
import lsbf_model as m  # noqa: E402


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
    # A fallback at 100, a ready mark at 150 and a handover map applied for now = 300
    control = types.SimpleNamespace(start=0, stop=400, events=[])
    control.interrupts = m.InterruptModel(0, 400)
    control.hw_event = lambda bit, cycle, sure=True: control.interrupts.event(
        bit, cycle, cycle + m.STATUS_LAG, cycle + m.STATUS_LAG, sure)
    log = auto_log([(100, 0, 1), (120, 1, 0)], [])
    log.gen[150] = [("R", 2)]
    control.auto = types.SimpleNamespace(log=log)
    control.now_trace = np.arange(401, dtype=np.uint64)
    entry = m.Command(300, auto.KIND_MAP, 0, False, 0, 0, auto.SRC_HANDOVER)
    control.applies = [(300 - auto.A, [entry])]
    control.adapt = types.SimpleNamespace()
    control.nav = types.SimpleNamespace()
    auto.open_irq(control, 50)
    control.interrupts.run()
    value, known = control.interrupts.status(101)
    assert not value >> auto.IRQ_FALLBACK & 1 and known >> auto.IRQ_FALLBACK & 1
    value, known = control.interrupts.status(102)
    assert value >> auto.IRQ_FALLBACK & 1 and known >> auto.IRQ_FALLBACK & 1
    assert not known >> auto.IRQ_WEAK & 1
    value, known = control.interrupts.status(151)
    assert not value >> auto.IRQ_WEIGHTS_READY & 1 and known >> auto.IRQ_WEIGHTS_READY & 1
    value, known = control.interrupts.status(152)
    assert value >> auto.IRQ_WEIGHTS_READY & 1
    value, known = control.interrupts.status(301)
    assert not value >> auto.IRQ_HO_DONE & 1 and known >> auto.IRQ_HO_DONE & 1
    value, known = control.interrupts.status(302)
    assert value >> auto.IRQ_HO_DONE & 1
    assert not known >> auto.IRQ_TRAIN_SKIP & 1
