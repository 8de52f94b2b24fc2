# Landshut-BF automatic mode: what the scheduler, tracker and generator do

import bisect
import copy
import os

import numpy as np

A = 16
D_MIN = 20
L_RX = 28
RST_LEN = 16
READ_LAG = 3
KIND_SWAP = 0
KIND_NCO = 1
KIND_MAP = 2
SRC_SW = 0
SRC_HANDOVER = 1
SRC_TRACKER = 2
FREE = 0
READY = 1
COEF_MASK = 0x3FFFF
RX_SHIFT_MASK = 0x1F

# Interrupt bits of the scheduler and the adaptive loop in automatic mode. The logs place every
# one of them and none is left open.
IRQ_TRAIN_SKIP = 8
IRQ_SLOT_CONFLICT = 9
IRQ_WEAK = 10
IRQ_FALLBACK = 11
IRQ_HO_DEFER = 14
IRQ_HO_DONE = 16
IRQ_WEIGHTS_READY = 17
IRQ_DEFER_ALARM = 18
IRQ_VEL_ALARM = 19
IRQ_OPEN_IN_AUTO = 0
IRQ_PREDICTED_IN_AUTO = ((1 << IRQ_TRAIN_SKIP) | (1 << IRQ_SLOT_CONFLICT) | (1 << IRQ_WEAK)
                         | (1 << IRQ_FALLBACK) | (1 << IRQ_HO_DEFER) | (1 << IRQ_HO_DONE)
                         | (1 << IRQ_WEIGHTS_READY) | (1 << IRQ_DEFER_ALARM) | (1 << IRQ_VEL_ALARM))

# Tracker
TRK_PERIOD = 1 << 18
TRK_PLAN_WINDOW = 256
LOAD_OFFSET_MIN = 256
LOAD_WITHIN = 64

FILES = ("cmd.txt", "gen.txt", "discard.txt", "trk.txt")
SCHEDULER_FILE = "ho.txt"
PULSES = ("defer", "defer_alarm", "vel_alarm", "skip", "conflict", "corr_skip",
          "corr_conflict")


class AutoLogError(Exception):
    pass


def _hex(word, where):
    try:
        return int(word, 16)
    except ValueError:
        raise AutoLogError("%s: %r is not hexadecimal" % (where, word))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class AutoLog:
    """Commands taken by the sequencer, generator writes, discards and the tracker's inputs."""

    def __init__(self, n_beam, n_elem):
        self.n_beam = n_beam
        self.n_elem = n_elem
        self.takes = {}
        self.responses = {}
        self.gen = {}
        self.runs = []
        self.busy = [(0, 0)]
        self.discards = {}
        self.masts = []
        self.meas = []
        self.geo = []
        self.predictions = []
        self.pulses = {name: [] for name in PULSES}
        self.windows = []
        self.firsts = []
        self.weak = {}
        self.scheduler_logged = True

    @classmethod
    def read(cls, folder, n_beam, n_elem):
        """Read the four files, or return None when the bench wrote none of them. The
        scheduler's file is needed only once automatic mode runs."""
        paths = [os.path.join(folder, name) for name in FILES]
        present = [os.path.isfile(path) for path in paths]
        if not any(present):
            return None
        if not all(present):
            missing = [path for path, here in zip(paths, present) if not here]
            raise AutoLogError("%s missing" % ", ".join(missing))
        log = cls(n_beam, n_elem)
        scheduler = os.path.join(folder, SCHEDULER_FILE)
        log.scheduler_logged = os.path.isfile(scheduler)
        if log.scheduler_logged:
            paths.append(scheduler)
        for path in paths:
            with open(path) as handle:
                for number, line in enumerate(handle, 1):
                    words = line.split()
                    if words:
                        log._line(words, "%s:%d" % (path, number))
        return log

    def _line(self, words, where):
        expected = {"Q": 9, "P": 5, "C": 6, "S": 5, "R": 3, "B": 3, "D": 3, "V": 6, "T": 3,
                    "U": 7, "E": 2 + len(PULSES), "Y": 7, "Z": 3, "F": 7}
        kind = words[1] if len(words) > 1 else ""
        if kind == "P" and len(words) == 6:
            size = 6
        elif kind == "W":
            size = 6 + 2 * self.n_elem
        elif kind == "M":
            size = 4 + self.n_beam
        elif kind == "G":
            size = 2 + 2 * self.n_beam
        elif kind == "A":
            size = 3 + 4 * self.n_beam
        else:
            size = expected.get(kind)
        if size is None or len(words) != size:
            raise AutoLogError("%s: unknown or malformed line" % where)
        cycle = _hex(words[0], where)
        fields = [_hex(w, where) for w in words[2:]]
        if kind == "Q":
            self.takes.setdefault(cycle, []).append(tuple(fields))
        elif kind == "P":
            self.responses[cycle] = tuple(fields)
        elif kind in ("C", "S", "R"):
            self.gen.setdefault(cycle, []).append((kind,) + tuple(fields))
        elif kind in ("W", "T", "U"):
            self.runs.append((cycle, kind) + tuple(fields))
        elif kind == "B":
            self.busy.append((cycle + 1, fields[0]))
            self.gen.setdefault(cycle, []).append((kind,) + tuple(fields))
        elif kind == "D":
            self.discards[cycle] = fields[0]
        elif kind == "M":
            self.masts.append((cycle, fields[0], fields[1], fields[2:]))
        elif kind == "V":
            self.meas.append((cycle, fields[0], fields[1], signed(fields[2], 16),
                              signed(fields[3], 32)))
        elif kind == "A":
            beams = [(fields[1 + 4 * b], signed(fields[2 + 4 * b], 16), fields[3 + 4 * b],
                      fields[4 + 4 * b]) for b in range(self.n_beam)]
            self.predictions.append((cycle, signed(fields[0], 32), beams))
        elif kind == "E":
            for name, flag in zip(PULSES, fields):
                if flag:
                    self.pulses[name].append(cycle)
        elif kind == "Y":
            self.windows.append((cycle,) + tuple(fields))
        elif kind == "Z":
            self.firsts.append((cycle, fields[0]))
        elif kind == "F":
            self.weak[(cycle, fields[0])] = (fields[1], signed(fields[2], 8), fields[3], fields[4])
        else:
            pairs = [(signed(fields[2 * b], 32), signed(fields[2 * b + 1], 32))
                     for b in range(self.n_beam)]
            self.geo.append((cycle, pairs))

    def busy_at(self, cycle):
        """Generator busy mask in a cycle."""
        value = 0
        for first, mask in self.busy:
            if first > cycle:
                break
            value = mask
        return value


class AutoState:
    """What automatic mode adds to one epoch of the control model."""

    def __init__(self, log, start, stop):
        self.log = log
        self.start = start
        self.stop = stop
        self.faults = []
        self.hw_commands = []
        self.sw_takes = sorted(c for c, takes in log.takes.items()
                               if start <= c <= stop and any(t[0] == SRC_SW for t in takes))
        self.gen_marks = []
        self.gen_active = False
        self.shadow_trace = []
        self.events = []

    def note_shadow(self, cycle, shadow):
        """Record the shadow states whenever one of them changes."""
        if not self.shadow_trace or self.shadow_trace[-1][1] != tuple(shadow):
            self.shadow_trace.append((cycle, tuple(shadow)))

    def fail(self, cycle, what, expected, seen):
        self.faults.append((cycle, what, expected, seen))

    def takes_at(self, cycle):
        """Commands of the scheduler and tracker taken in a cycle, as Command arguments."""
        takes = self.log.takes.get(cycle, [])
        if len(takes) > 1:
            self.fail(cycle, "sequencer insertions", "one a cycle",
                      " ".join("source %d" % t[0] for t in takes))
        return [t for t in takes if t[0] != SRC_SW]

    def check_response(self, cycle, source, reason, ts=None):
        """The outcome logged a cycle after the judgement against the model's, with the
        timestamp given when the log carries it."""
        seen = self.log.responses.get(cycle + 1)
        expected = (source, int(reason != 0), reason)
        if seen is not None and len(seen) == 4 and ts is not None:
            expected += (ts & 0xFFFFFFFFFFFFFFFF,)
            if seen != expected:
                self.fail(cycle + 1, "sequencer outcome (source, refused, reason, T)", expected,
                          seen)
        elif seen != expected:
            self.fail(cycle + 1, "sequencer outcome (source, refused, reason)", expected, seen)


# ---------------------------------------------------------------------------
# Measurement intervals of the training windows

# An interval is known from this many cycles after the correlator takes its window, to the
# sequencer and the tracker, and the tracker judges its load this many cycles after its event
INTERVAL_KNOWN = 6
TRACKER_KNOWN = 3

# Tags beyond L of the 16-lag search, and the cycles from the last tag of the second sequence to
# meas_valid
SEARCH_TAIL = 14
MEAS_AFTER = 92

# Lead of the scheduler's window takes over T0, and the cycles after a boundary they fall within
TAKE_LEAD = 31
TAKE_WITHIN = 64

REG_TRAIN_CFG_OF = 0x20


class Interval:
    """A window the correlator took, with its interval of tags I0 to I1."""

    def __init__(self, beam, take, t0, length, spacing):
        self.beam = beam
        self.take = take
        self.t0 = t0
        self.length = length
        self.spacing = spacing
        self.i0 = t0
        self.i1 = t0 + spacing + length + SEARCH_TAIL
        self.close = None
        self.dropped = None
        self.discard = None

    def __repr__(self):
        return "window of beam %d taken in %d, tags %d to %d" % (self.beam, self.take, self.i0,
                                                                self.i1)


class Intervals:
    """The windows of one epoch that the sequencer and the tracker see. The correlator's takes
    come from the log, and a take followed by the correlator's skip or refusal event in the next
    cycle opened no window (SchedulerEvents judges those events against their rules). A window
    is known from its take plus INTERVAL_KNOWN until it closes, and never after a timestamp load
    or a control-plane reset that follows its take. A window whose first tag is no longer ahead
    is dropped and never known."""

    def __init__(self, control):
        import adapt_model

        self.control = control
        log = control.auto.log
        start, stop = control.start, control.stop
        n_beam = control.params.n_beam
        events = control.events
        lengths = [WriteTimeline(events, 0x100 + 0x40 * b + REG_TRAIN_CFG_OF,
                                 adapt_model.TRAIN_CFG_RESET, 0x03FFF1FF) for b in range(n_beam)]
        spacing = WriteTimeline(events, REG_TRAIN_SPACING, adapt_model.TRAIN_SPACING_RESET,
                                0xFFFFFFFF)
        refused = set(log.pulses["corr_skip"]) | set(log.pulses["corr_conflict"])
        self.windows = [[] for _ in range(n_beam)]
        for take, beam, t0, _, _, _ in sorted(w for w in log.windows if start <= w[0] <= stop):
            if beam >= n_beam or take + CORRELATOR_LAG in refused:
                continue
            length = lengths[beam].at(take) & 0x1FF
            window = Interval(beam, take, t0, length, max(spacing.at(take), length + 64))
            self.windows[beam].append(window)
        ends = {}
        for cycle, beam, _, _, _ in log.meas:
            ends.setdefault(beam, []).append(cycle)
        for beam, windows in enumerate(self.windows):
            for index, window in enumerate(windows):
                later = [c for c in ends.get(beam, []) if c > window.take]
                if index + 1 < len(windows):
                    later = [c for c in later if c < windows[index + 1].take]
                    later.append(windows[index + 1].take)
                window.close = min(later) if later else None
        self.resets = list(control.nav.ctl_resets)

    def _dropped(self, window):
        """A window whose T0 was less than now + 4 at its take, judged once now is known."""
        if window.dropped is None:
            now = self.control.now_at(window.take)
            window.dropped = window.t0 < now + 4
        return window.dropped

    def known(self, beam, cycle):
        """Windows of a beam whose interval is known in a cycle."""
        found = []
        for window in self.windows[beam]:
            if window.take + INTERVAL_KNOWN > cycle:
                break
            if window.close is not None and window.close < cycle:
                continue
            if any(window.take < c <= cycle for c in self.control.load_cycles):
                continue
            if any(window.take < c <= cycle for c in self.resets):
                continue
            if not self._dropped(window):
                found.append(window)
        return found

    def moved(self, beam, ts, cycle):
        """A tracker load's timestamp: the first tag after a known interval that holds it."""
        ends = [w.i1 + 1 for w in self.known(beam, cycle) if w.i0 <= ts <= w.i1]
        return max(ends) if ends else ts


def mast_changes(control, log, n_beam):
    """(cycle, beam, mast) of m_beam_tid: BEAM_CFG outside automatic mode, the scheduler's inside."""
    changes = []
    cfg = [0] * n_beam
    auto = 0
    masts = [0] * n_beam
    shown = [0] * n_beam
    events = [(cycle, 0, beam, value) for cycle, beam, value in control.settings["MAST"]]
    events += [(cycle, 1, on, values) for cycle, on, _, values in log.masts]
    for cycle, kind, first, second in sorted(events, key=lambda e: (e[0], e[1])):
        if kind == 0:
            cfg[first] = second
        else:
            auto = first
            masts = list(second)
        for beam in range(n_beam):
            value = masts[beam] if auto else cfg[beam]
            if value != shown[beam]:
                changes.append((cycle, beam, value))
                shown[beam] = value
    return changes


def open_irq(control, first):
    """Place the interrupt events of automatic mode: the logged solver results, ready marks and
    committed handovers, and the scheduler's and correlator's events, each judged first."""
    state = control.auto
    if state is None:
        return
    start, stop = control.start, control.stop

    # Solver results and ready marks, each in the cycle it was logged
    for entry in state.log.runs:
        cycle = entry[0]
        if entry[1] != "W" or not start <= cycle <= stop:
            continue
        if entry[3]:
            control.hw_event(IRQ_FALLBACK, cycle)
    for cycle, items in state.log.gen.items():
        if start <= cycle <= stop and any(item[0] == "R" for item in items):
            control.hw_event(IRQ_WEIGHTS_READY, cycle)

    # Committed handovers, in the cycle where now is the map's timestamp
    trace = control.now_trace
    for cycle, entries in control.applies:
        for entry in entries:
            if entry.source == SRC_HANDOVER and entry.kind == KIND_MAP and not entry.immediate:
                rows = np.nonzero(trace[cycle - start:] == np.uint64(entry.ts))[0]
                if len(rows):
                    control.hw_event(IRQ_HO_DONE, cycle + int(rows[0]))
                break

    # Weak results, and the events of the scheduler and the correlator
    if not state.log.scheduler_logged:
        state.fail(first, "automatic mode logs", SCHEDULER_FILE, "missing")
    judge_weak(control, state)
    events = SchedulerEvents(control, state)
    events.run()
    state.irq_counts = events.counts
    control.adapt.predicted_from = start
    control.nav.predicted_from = start


def open_correlator_irq(control):
    """Outside automatic mode, place the correlator's skip, drop, discard and refusal events,
    each judged against its rule as in automatic mode."""
    state = control.auto
    if state is None or not state.log.scheduler_logged:
        return
    events = SchedulerEvents(control, state)
    events.correlator()
    for name in ("corr_skip", "corr_conflict"):
        for pulse in events.free[name]:
            state.fail(pulse, "event output %s" % name, "a pulse that a rule allows", "a pulse")
    state.irq_counts = {name: events.counts[name] for name in ("corr_skip", "corr_conflict")}
    control.adapt.correlator_from = control.start


# ---------------------------------------------------------------------------
# Interrupt events of the solver, the scheduler and the correlator

# The event outputs of the scheduler and the correlator pulse in the cycle after their event, as
# the velocity alarm shows against its geo_valid and a skipped window against its take.
SCHEDULER_LAG = 1
CORRELATOR_LAG = 1

# Cycles from a decision, a refused map, a new block or a boundary to the scheduler's event
DECISION_WITHIN = 16
RESPONSE_WITHIN = 8
CHANGE_WITHIN = 8
BOUNDARY_WITHIN = 32

# Slack at the ends of a result in flight, a shadow state or a landed swap
EDGE = 2

# Scheduler and correlator rules
SETTLE = 2
DROP_LATE = 2
CORR_LATE = 4
SCHED_LATE = 32
COUNT_MAX = 255

# A q within this fraction of the weak threshold may be judged either way
WEAK_MARGIN = 1.0 / 64

REG_TRAIN_SPACING = 0x098
REG_TRAIN_CFG = 0x20
REG_LOAD = 0x09C
REG_Q_THRESH = 0x0A0
REG_HO_CFG = 0x0E4
REG_HO_MARGIN = 0x0E8
SHADOW_READY = 1
SHADOW_QUEUED = 2


class WriteTimeline:
    """A register's value in each cycle, from its accepted writes."""

    def __init__(self, events, addr, reset, field):
        self.cycles = [-1]
        self.values = [reset & field]
        for event in events:
            if event.kind == "W" and event.addr == addr and event.resp == 0:
                self.cycles.append(event.cycle)
                self.values.append(_merge(self.values[-1], event.data, event.strb, field))

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def steady(self, first, last):
        """Whether the value held from first to last."""
        return self.at(first) == self.at(last) and not any(
            first < c <= last for c in self.cycles[1:])


def weak_verdict(h_words, h_exp, e_ref, energy, load, q_thresh, n_elem):
    """1 when the weak test must hold, 0 when it cannot and None in between. A positive
    semidefinite R bounds q between |h|^2 / (tr R + d) and |h|^2 / d."""
    threshold = q_thresh / 2.0 ** 16 * e_ref
    if threshold == 0:
        return 0
    if energy == 0 or load == 0:
        return None
    power = sum(signed(w & 0xFFFFFF, 24) ** 2 + signed(w >> 24, 24) ** 2 for w in h_words)
    power *= 2.0 ** (2 * h_exp)
    trace = energy / 64.0
    loading = load / 2.0 ** 12 * trace / n_elem
    if power / loading < threshold * (1 - WEAK_MARGIN):
        return 1
    if power / (trace + loading) > threshold * (1 + WEAK_MARGIN):
        return 0
    return None


def judge_weak(control, state):
    """Place WEAK_TRAIN for every logged result whose WEAK the bounds of q allow."""
    import adapt_model

    log = state.log
    n_elem = log.n_elem
    load = WriteTimeline(state.events, REG_LOAD, adapt_model.LOAD_RESET, 0xFFFF)
    thresh = WriteTimeline(state.events, REG_Q_THRESH, adapt_model.Q_THRESH_RESET, 0xFFFF)
    firsts = {}
    for cycle, beam in log.firsts:
        firsts.setdefault(beam, []).append(cycle)
    bounded = 0
    for entry in log.runs:
        cycle = entry[0]
        if entry[1] != "W" or not control.start <= cycle <= control.stop:
            continue
        beam, fallback = entry[2], entry[3]
        label = "solver result of beam %d" % beam
        inputs = log.weak.get((cycle, beam))
        if inputs is None:
            state.fail(cycle, label, "the weak test's inputs logged with it", "none")
            continue
        weak, h_exp, e_ref, energy = inputs
        if weak and not fallback:
            state.fail(cycle, label, "a fallback when WEAK is set", "adaptive weights")

        # Bound q with the settings the solver sampled after res_valid
        taken = [c for c in firsts.get(beam, []) if c < cycle]
        sampled = taken[-1] + 1 if taken else cycle
        if load.steady(sampled, cycle) and thresh.steady(sampled, cycle):
            verdict = weak_verdict(entry[6 + n_elem:6 + 2 * n_elem], h_exp, e_ref, energy,
                                   load.at(sampled), thresh.at(sampled), n_elem)
            bounded += 1
            if verdict is not None and verdict != weak:
                state.fail(cycle, "%s, WEAK" % label, "%d from the bounds of q" % verdict, weak)
        if weak:
            control.hw_event(IRQ_WEAK, cycle)
    state.weak_bounded = bounded


class SchedulerEvents:
    """The interrupt events of the scheduler and the correlator over one epoch. Each logged pulse
    must be allowed by the rule of its event, and every event that a rule makes certain must
    have been logged. The events are placed in their own cycles."""

    def __init__(self, control, state):
        import adapt_model
        import nav_model

        self.control = control
        self.state = state
        self.log = log = state.log
        self.start, self.stop = start, stop = control.start, control.stop
        self.n_beam = log.n_beam
        self.trace = control.now_trace.astype(np.int64)
        self.counts = {name: 0 for name in PULSES}
        self.used = {}
        self.free = {name: [c for c in log.pulses[name] if start <= c <= stop + 1]
                     for name in PULSES}

        # Settings
        events = state.events
        _, _, reset, field = nav_model.HO_REGS[REG_HO_CFG]
        self.ho_cfg = WriteTimeline(events, REG_HO_CFG, reset, field)
        _, _, reset, field = nav_model.HO_REGS[REG_HO_MARGIN]
        self.margin = WriteTimeline(events, REG_HO_MARGIN, reset, field)
        self.offsets = [WriteTimeline(events, 0x100 + 0x40 * b + adapt_model.BEAM_FIRST, 0,
                                      0xFFFFFFFF) for b in range(self.n_beam)]
        self.train_cfg = [WriteTimeline(events, 0x100 + 0x40 * b + REG_TRAIN_CFG,
                                        adapt_model.TRAIN_CFG_RESET, 0x03FFF1FF)
                          for b in range(self.n_beam)]
        self.spacing = WriteTimeline(events, REG_TRAIN_SPACING, adapt_model.TRAIN_SPACING_RESET,
                                     0xFFFFFFFF)

        # Logged predictions, masts, resets and timestamp loads
        self.geo = [p for p in log.predictions if start <= p[0] <= stop]
        self.geo_cycles = [p[0] for p in self.geo]
        self.masts = [m for m in log.masts if start <= m[0] <= stop]
        self.resets = [c for c in control.nav.ctl_resets if start <= c <= stop]
        self.loads = [int(i) + start for i in np.nonzero(np.diff(self.trace) != 1)[0] + 1]
        stamps = np.array(sorted(t for t in control.boundary_ts if t < 1 << 63), dtype=np.int64)
        self.stamps = [int(t) for t in stamps]
        self.boundaries = [int(i) + start for i in np.nonzero(np.isin(self.trace, stamps))[0]]

        self._sessions()
        self._assignments()
        self._swaps()

    # Helpers

    def now(self, cycle):
        return int(self.trace[min(max(cycle, self.start), self.stop) - self.start])

    def cycle_of(self, stamp, after):
        """First cycle from after on in which now is stamp, None when there is none."""
        rows = np.nonzero(self.trace[max(after - self.start, 0):] == stamp)[0]
        return int(rows[0]) + max(after, self.start) if len(rows) else None

    def take(self, name, first, last):
        """Remove and return the first logged pulse from first to last."""
        pulses = self.free[name]
        index = bisect.bisect_left(pulses, first)
        if index < len(pulses) and pulses[index] <= last:
            self.used.setdefault(name, set()).add(pulses[index])
            return pulses.pop(index)
        return None

    def seen(self, name, first, last):
        return any(first <= c <= last for c in self.log.pulses[name])

    def place(self, bit, name, cycle):
        self.control.hw_event(bit, cycle)
        self.counts[name] += 1

    def geo_at(self, cycle):
        index = bisect.bisect_right(self.geo_cycles, cycle) - 1
        return self.geo[index] if index >= 0 else None

    # The scheduler's sessions, roles and masts

    def _sessions(self):
        """INIT assignments from the scheduler's immediate maps, roles from its maps."""
        applied = {}
        for cycle, entries in self.control.applies:
            for entry in entries:
                applied[id(entry)] = cycle
        self.inits = []
        self.ends = sorted([c for c, auto, _, _ in self.masts if not auto] + self.resets)
        self.switches = []
        self.queued = []
        changes = []
        for cycle, _, cmd, reason in self.state.hw_commands:
            if cmd.source != SRC_HANDOVER or cmd.kind != KIND_MAP:
                continue
            ports = [cmd.arg0 >> 2 * port & 3 for port in range(self.n_beam)]
            if cmd.immediate:
                self.inits.append(cycle)
                changes.append((cycle, ports))
                continue
            if reason:
                continue
            done = None
            if id(cmd) in applied:
                done = self.cycle_of(cmd.ts, applied[id(cmd)])
            if done is not None:
                self.switches.append(done)
                changes.append((done, ports))
            else:
                later = [c for c in self.control.cancel_cycles + self.ends if c > cycle]
                done = min(later) if later else self.stop + 1
            self.queued.append((cycle, done))
        changes += [(c, None) for c in self.ends]
        changes.sort(key=lambda change: change[0])
        self.role_cycles = [c for c, _ in changes]
        self.roles = [ports for _, ports in changes]
        self.init_geo = {}
        for cycle in self.inits:
            index = bisect.bisect_right(self.geo_cycles, cycle) - 1
            if index >= 0 and cycle - self.geo_cycles[index] <= CHANGE_WITHIN:
                self.init_geo[cycle] = self.geo_cycles[index]
        self.init_geos = set(self.init_geo.values())

    def active(self, cycle):
        inits = [c for c in self.inits if c <= cycle]
        return bool(inits) and not any(inits[-1] < c <= cycle for c in self.ends)

    def roles_at(self, cycle):
        index = bisect.bisect_right(self.role_cycles, cycle) - 1
        return self.roles[index] if index >= 0 else None

    def handover_queued(self, cycle):
        return any(first <= cycle <= last for first, last in self.queued)

    def _assignments(self):
        """(cycle, mast or None) of every mast change of each beam."""
        self.assigned = [[(self.start, None)] for _ in range(self.n_beam)]
        for cycle, auto, valid, masts in self.masts:
            for beam in range(self.n_beam):
                value = masts[beam] if auto and valid >> beam & 1 else None
                if value != self.assigned[beam][-1][1]:
                    self.assigned[beam].append((cycle, value))

    def mast_of(self, beam, cycle):
        """(assignment cycle, mast) of a beam in a cycle."""
        changes = self.assigned[beam]
        index = bisect.bisect_right([c for c, _ in changes], cycle) - 1
        return changes[max(index, 0)]

    def settled(self, beam, cycle):
        first, mast = self.mast_of(beam, cycle)
        if mast is None:
            return False
        lo = bisect.bisect_right(self.geo_cycles, first)
        hi = bisect.bisect_right(self.geo_cycles, cycle)
        return hi - lo >= SETTLE

    def _swaps(self):
        """Apply cycles of every swap of each beam."""
        self.landed = [[] for _ in range(self.n_beam)]
        for cycle, entries in self.control.applies:
            mask = 0
            for entry in entries:
                if entry.kind == KIND_SWAP:
                    mask |= entry.arg0
            for beam in range(self.n_beam):
                if mask >> beam & 1:
                    self.landed[beam].append(cycle)
        trace = self.state.shadow_trace
        self.shadow_cycles = [c for c, _ in trace]
        self.shadow_states = [states for _, states in trace]

    def shadow_at(self, beam, cycle):
        index = bisect.bisect_right(self.shadow_cycles, cycle) - 1
        return self.shadow_states[index][beam] if index >= 0 else 0

    def freed(self, beam, after):
        """First cycle from after on in which the beam's shadow went from ready to free."""
        previous = self.shadow_at(beam, after)
        for cycle, states in zip(self.shadow_cycles, self.shadow_states):
            if cycle <= after:
                continue
            if previous == SHADOW_READY and states[beam] == 0:
                return cycle
            previous = states[beam]
        return None

    # Results in flight

    def busy(self, beam, first, last, certain):
        """Whether a result of the beam was in flight in every (certain) or any cycle."""
        for taken, release in self.flight[beam]:
            if certain and taken + EDGE <= first and last <= release - EDGE:
                return True
            if not certain and taken - EDGE <= last and first <= release + EDGE:
                return True
        return False

    def interval_of(self, beam, take):
        """The model's interval of a window taken in a cycle, None when it opened none."""
        intervals = getattr(self.control, "intervals", None)
        if intervals is None:
            return None
        for window in intervals.windows[beam]:
            if window.take == take:
                return window
        return None

    def usual_close(self, window):
        """The cycle in which a window reports meas_valid when it is not discarded."""
        return window.take + window.t0 - self.now(window.take) + window.spacing + \
            window.length + MEAS_AFTER

    def release(self, beam, taken):
        """The cycle a taken window's result stops being in flight."""
        resets = [c for c in self.resets if c > taken]
        end = resets[0] if resets else self.stop + 1
        firsts = [c for c, b in self.log.firsts if b == beam and taken < c < end]

        # A discard before res_valid clears BUSY in the cycle after it
        window = self.interval_of(beam, taken)
        if window is not None and window.discard is not None:
            firsts = [c for c in firsts if c <= window.discard]
            if not firsts:
                return min(end, window.discard + 1)
        if not firsts:
            return end
        first = firsts[0]
        swaps = [c + 1 for c in self.landed[beam] if c >= first]
        freed = self.freed(beam, first)
        return min([end] + swaps[:1] + ([freed] if freed is not None else []))

    # Correlator

    def correlator(self):
        """Judge every window request the correlator took, and its skip and refusal events."""
        log = self.log
        self.flight = [[] for _ in range(self.n_beam)]
        self.windows = [[] for _ in range(self.n_beam)]
        ends = {}
        for cycle, beam, _, _, _ in log.meas:
            ends.setdefault(beam, []).append(cycle)
        lanes = []
        for take, beam, t0, slot, _, _ in sorted(w for w in log.windows
                                                  if self.start <= w[0] <= self.stop):
            label = "window of beam %d taken in cycle %d" % (beam, take)
            if beam >= self.n_beam:
                self.state.fail(take, label, "a beam of the build", beam)
                continue
            now = self.now(take)
            own = [lane for lane in lanes if lane[0] == beam]
            others = [lane for lane in lanes if lane[0] != beam and lane[3] == slot]
            open_sure = any(lane[1] < take < lane[2] for lane in own)
            open_may = any(lane[1] < take <= lane[2] + 1 for lane in own)
            busy_sure = self.busy(beam, take, take, True)
            busy_may = self.busy(beam, take, take, False)
            held_sure = any(lane[1] < take and now < lane[5] for lane in others)
            held_may = any(lane[1] < take <= lane[2] + 1 for lane in others)
            loading = any(take - 64 <= c <= take + 64 for c in self.loads)
            late_sure = t0 < now + CORR_LATE and not loading
            late_may = t0 < now + CORR_LATE + 1 or loading
            lag = CORRELATOR_LAG
            if self.take("corr_skip", take + lag, take + lag) is not None:
                if not (open_may or busy_may):
                    self.state.fail(take, label, "skipped only with a window open or BUSY set",
                                    "TRAIN_SKIP")
                self.place(IRQ_TRAIN_SKIP, "corr_skip", take)
                continue
            if self.take("corr_conflict", take + lag, take + lag) is not None:
                if not held_may or open_sure or busy_sure:
                    self.state.fail(take, label, "refused only on a slot another open window "
                                    "holds", "SLOT_CONFLICT")
                self.place(IRQ_SLOT_CONFLICT, "corr_conflict", take)
                continue
            if open_sure or busy_sure or held_sure:
                self.state.fail(take, label, "skipped or refused (window open %d, BUSY %d, "
                                "slot held %d)" % (open_sure, busy_sure, held_sure), "taken")
            # A skip in the drop's cycle belongs to a later request unless this one may be late,
            # since the events carry no beam. One that no request claims fails as unplaced.
            if late_may and self.take("corr_skip", take + DROP_LATE + lag,
                                      take + DROP_LATE + lag) is not None:
                self.place(IRQ_TRAIN_SKIP, "corr_skip", take + DROP_LATE)
                self.flight[beam].append((take, take + DROP_LATE))
                continue
            if late_sure:
                self.state.fail(take, label, "dropped with TRAIN_SKIP, T0 - now = %d" % (t0 - now),
                                "kept")
            done = [c for c in ends.get(beam, []) if c > take]
            end = done[0] if done else self.stop + 1
            window = self.interval_of(beam, take)
            if window is not None and window.discard is not None:
                end = self.usual_close(window)

            # A control-plane reset closes the window without reporting it
            resets = [c for c in self.resets if c > take]
            if resets:
                end = min(end, resets[0])
            if window is not None and self.active(take) and not loading:
                self.scheduler_take(take, window, label)
            # Keep the window's lane, with the tag up to which it surely holds its slot
            length = self.train_cfg[beam].at(take) & 0x1FF
            spacing = max(self.spacing.at(take), length + 64)
            lanes = [lane for lane in lanes if lane[2] >= take - 1]
            lanes.append((beam, take, end, slot, t0, t0 + spacing + length))
            self.flight[beam].append((take, self.release(beam, take)))
            self.windows[beam].append(take)

        self.discarded()

        # Skips of armed windows whose tags a timestamp load moved past them
        for cycle in list(self.free["corr_skip"]):
            if any(cycle - 64 <= c <= cycle for c in self.loads):
                self.free["corr_skip"].remove(cycle)
                self.place(IRQ_TRAIN_SKIP, "corr_skip", cycle - CORRELATOR_LAG)

    def scheduler_take(self, take, window, label):
        """A window of the scheduler is taken at least TAKE_LEAD cycles before its T0, and
        within TAKE_WITHIN cycles after its boundary."""
        lead = window.t0 - self.now(take)
        if lead < TAKE_LEAD:
            self.state.fail(take, label, "taken at least %d cycles before T0" % TAKE_LEAD,
                            "%d cycles" % lead)
        index = bisect.bisect_right(self.boundaries, take) - 1
        if index >= 0 and take - self.boundaries[index] > TAKE_WITHIN:
            self.state.fail(take, label, "taken within %d cycles after the boundary" %
                            TAKE_WITHIN, "%d cycles" % (take - self.boundaries[index]))

    def discarded(self):
        """A window discarded by a command inside its interval raises TRAIN_SKIP in the apply
        cycle and reports no res_valid or meas_valid after it."""
        for cycle, beam, window in getattr(self.control, "discards", []):
            if not self.start <= cycle <= self.stop:
                continue
            label = "discard of the %s in cycle %d" % (window, cycle)
            pulse = self.take("corr_skip", cycle + CORRELATOR_LAG, cycle + CORRELATOR_LAG)
            merged = cycle + CORRELATOR_LAG in self.used.get("corr_skip", ())
            in_reset = any(r <= cycle <= r + RST_LEN for r in self.resets)
            if pulse is None and not merged and not in_reset:
                self.state.fail(cycle, label, "TRAIN_SKIP in the apply cycle", "not raised")
            if pulse is not None:
                self.place(IRQ_TRAIN_SKIP, "corr_skip", cycle)
            close = self.usual_close(window)
            for kind, reports in (("res_valid", self.log.firsts), ("meas_valid", [
                    (c, b) for c, b, _, _, _ in self.log.meas])):
                late = [c for c, b in reports if b == beam and cycle < c <= close]
                if late:
                    self.state.fail(late[0], label, "no %s after the discard" % kind, "reported")

    # Velocity alarm

    def velocity(self):
        """VEL_ALARM at the first geo_valid with a negative velocity while active."""
        items = [(c, 0, "init") for c in self.inits] + [(c, 0, "end") for c in self.ends]
        items += [(p[0], 1, "geo") for p in self.geo]
        items.sort(key=lambda item: (item[0], item[1]))
        alarm = False
        self.vel_alarm = []
        velocities = dict((p[0], p[1]) for p in self.geo)
        for cycle, _, kind in items:
            if kind == "init" and alarm is not False and alarm == self.init_geo.get(cycle):
                continue
            if kind != "geo":
                if alarm is not False:
                    self.vel_alarm.append((alarm, cycle))
                alarm = False
                continue
            if velocities[cycle] >= 0 or alarm is not False:
                continue
            pulse = self.take("vel_alarm", cycle + SCHEDULER_LAG, cycle + SCHEDULER_LAG)
            if cycle in self.init_geos:
                # The INIT's own geo_valid may be judged before or after the roles are assigned
                if pulse is not None:
                    self.place(IRQ_VEL_ALARM, "vel_alarm", cycle)
                    alarm = cycle
                continue
            if not self.active(cycle):
                if pulse is not None:
                    self.state.fail(cycle, "VEL_ALARM", "only while the scheduler is active",
                                    "raised")
                continue
            if pulse is None:
                self.state.fail(cycle, "VEL_ALARM at geo_valid with velocity %d" %
                                velocities[cycle], "raised", "not raised")
            self.place(IRQ_VEL_ALARM, "vel_alarm", cycle)
            alarm = cycle
        if alarm is not False:
            self.vel_alarm.append((alarm, self.stop + 1))

    def frozen(self, cycle):
        return any(first <= cycle < last for first, last in self.vel_alarm)

    # Slot conflicts of the scheduler

    def blocked_at(self, cycle):
        """Beams blocked by a higher-ranked settled beam on the same slot."""
        ports = self.roles_at(cycle)
        geo = self.geo_at(cycle)
        if ports is None or geo is None or not self.active(cycle):
            return frozenset()
        ranked = [b for b in ports if self.settled(b, cycle)]
        blocked = set()
        for index, beam in enumerate(ranked):
            if any(geo[2][beam][0] == geo[2][other][0] for other in ranked[:index]):
                blocked.add(beam)
        return frozenset(blocked)

    def conflicts(self):
        """SLOT_CONFLICT whenever a beam becomes blocked, at a geo_valid or a role switch."""
        points = sorted(set(self.geo_cycles) | set(self.switches) | set(self.inits)
                        | set(self.ends))
        blocked = frozenset()
        self.blocked = []
        changes = []
        for cycle in points:
            now_blocked = self.blocked_at(cycle)
            if now_blocked - blocked:
                changes.append(cycle)
            blocked = now_blocked
            self.blocked.append((cycle, blocked))
        self.blocked_cycles = [c for c, _ in self.blocked]

        # The geo_valid of an INIT assigns new masts instead, so its block need not be raised
        for cycle in changes:
            if cycle in self.init_geos:
                continue
            if not self.seen("conflict", cycle + SCHEDULER_LAG, cycle + SCHEDULER_LAG
                             + CHANGE_WITHIN):
                self.state.fail(cycle, "SLOT_CONFLICT of the scheduler", "a beam newly blocked "
                                "raises it", "not raised")
        for pulse in list(self.free["conflict"]):
            cycle = pulse - SCHEDULER_LAG
            if not any(cycle - CHANGE_WITHIN <= c <= cycle for c in changes):
                self.state.fail(cycle, "SLOT_CONFLICT of the scheduler", "only when two served "
                                "masts share a slot and a beam becomes blocked", "raised")
            self.free["conflict"].remove(pulse)
            self.place(IRQ_SLOT_CONFLICT, "conflict", cycle)

    def blocked_beams(self, cycle):
        index = bisect.bisect_right(self.blocked_cycles, cycle) - 1
        return self.blocked[index][1] if index >= 0 else frozenset()

    # Handover deferrals and the deferral alarm

    def readiness(self, beam, cycle):
        """True, False or None: whether a spare is ready for handover in a cycle."""
        first, mast = self.mast_of(beam, cycle)
        if mast is None:
            return False
        sure = [c for c in self.landed[beam] if first + EDGE < c < cycle - EDGE]
        maybe = [c for c in self.landed[beam] if first - EDGE <= c <= cycle + EDGE]
        states = [self.shadow_at(beam, c) in (SHADOW_READY, SHADOW_QUEUED)
                  for c in range(first - EDGE, first + EDGE + 1)]
        held_sure = all(states) or self.busy(beam, first, first, True)
        held_may = any(states) or self.busy(beam, first, first, False)
        if len(sure) >= (2 if held_may else 1):
            return True
        if len(maybe) < (2 if held_sure else 1):
            return False
        return None

    def decisions(self):
        """(geo_valid cycle, boundary, outcome) of every handover decision: "defer" when it
        must defer, "allowed" when it may, None when it must not."""
        import nav_model

        decided = set()
        made = []
        loads = list(self.loads)
        for cycle, vel, beams in self.geo:
            while loads and loads[0] <= cycle:
                loads.pop(0)
                decided = set()
            now = self.now(cycle)
            for stamp in self.stamps:
                if not now + 64 <= stamp <= now + 2048 or stamp in decided:
                    continue
                decided.add(stamp)
                if cycle in self.init_geos:
                    made.append((cycle, stamp, "allowed"))
                    continue
                if not self.active(cycle) or self.frozen(cycle) or self.handover_queued(cycle):
                    made.append((cycle, stamp, None))
                    continue
                ports = self.roles_at(cycle)
                ahead = ports[0]
                _, mast = self.mast_of(ahead, cycle)
                past = nav_model.handover_past(beams[ahead][1], beams[ahead][2], vel, stamp, now,
                                               self.margin.at(cycle))
                spares = [b for b in ports[2:] if mast is not None and
                          self.mast_of(b, cycle)[1] == mast + 1]
                ready = self.readiness(spares[0], cycle) if spares else False
                outcome = None
                if past and ready is False:
                    outcome = "defer"
                elif past and ready is None:
                    outcome = "allowed"
                made.append((cycle, stamp, outcome))
        return made

    def deferrals(self):
        """HO_DEFER after a decision without a ready next spare or on a refused map."""
        defers = []
        required = []
        for cycle, _, outcome in self.decisions():
            if outcome is not None:
                required.append((cycle, outcome))
        refused = [c for c, _, cmd, reason in self.state.hw_commands if reason and
                   cmd.source == SRC_HANDOVER and cmd.kind == KIND_MAP and not cmd.immediate]
        for cycle in refused:
            pulse = self.take("defer", cycle + SCHEDULER_LAG,
                              cycle + SCHEDULER_LAG + RESPONSE_WITHIN)
            if pulse is None:
                self.state.fail(cycle, "HO_DEFER after the refused handover map", "raised",
                                "not raised")
                continue
            defers.append(pulse - SCHEDULER_LAG)
        for cycle, outcome in required:
            pulse = self.take("defer", cycle + SCHEDULER_LAG,
                              cycle + SCHEDULER_LAG + DECISION_WITHIN)
            if pulse is None and outcome == "defer":
                self.state.fail(cycle, "HO_DEFER at the decision of geo_valid", "raised, no ready "
                                "next spare", "not raised")
            if pulse is not None:
                defers.append(pulse - SCHEDULER_LAG)
        for pulse in self.free["defer"]:
            self.state.fail(pulse - SCHEDULER_LAG, "HO_DEFER", "only after a decision without a "
                            "ready next spare, or a refused map", "raised")
            defers.append(pulse - SCHEDULER_LAG)
        self.free["defer"] = []
        defers.sort()
        for cycle in defers:
            self.place(IRQ_HO_DEFER, "defer", cycle)
        return defers

    def alarms(self, defers):
        """DEFER_ALARM at the deferral that brings DEFER_CNT to a nonzero DEFER_LIMIT."""
        items = [(c, 0, "clear") for c in self.inits + self.ends]
        items += [(c + 1, 0, "count") for c in self.switches]
        items += [(c, 1, "defer") for c in defers]
        items.sort(key=lambda item: (item[0], item[1]))
        count = 0
        alarm = False
        for cycle, _, kind in items:
            if kind == "clear":
                count, alarm = 0, False
                continue
            if kind == "count":
                count = 0
                continue
            count = min(COUNT_MAX, count + 1)
            limit = self.ho_cfg.at(cycle) >> 8 & 0xFF
            if not limit or count != limit:
                continue
            pulse = self.take("defer_alarm", cycle + SCHEDULER_LAG, cycle + SCHEDULER_LAG)
            if pulse is None and not alarm:
                self.state.fail(cycle, "DEFER_ALARM at DEFER_CNT %d" % count, "raised",
                                "not raised")
            if pulse is not None or not alarm:
                self.place(IRQ_DEFER_ALARM, "defer_alarm", cycle)
            alarm = True
        for pulse in self.free["defer_alarm"]:
            self.state.fail(pulse - SCHEDULER_LAG, "DEFER_ALARM", "only at the deferral that "
                            "reaches DEFER_LIMIT", "raised")
        self.free["defer_alarm"] = []

    # Training windows the scheduler skips

    def window_start(self, beam, boundary, cycle):
        geo = self.geo_at(cycle)
        if geo is None:
            return None
        delay = geo[2][beam][3]
        return self.now(boundary) + self.offsets[beam].at(boundary) + ((delay + 128) >> 8) - 8

    def skip_cause(self, boundary, cycle):
        """Whether a beam serving a mast at a boundary had a reason to skip by a cycle."""
        for beam in range(self.n_beam):
            if self.mast_of(beam, boundary)[1] is None:
                continue
            if self.busy(beam, boundary - EDGE, cycle, False):
                return True
            start = self.window_start(beam, boundary, cycle)
            if start is not None and start < self.now(cycle) + SCHED_LATE + 1:
                return True
        index = bisect.bisect_left(self.boundaries, boundary) - 1
        previous = self.boundaries[index] if index >= 0 else self.start
        return any(previous < c <= boundary for c in self.resets)

    def due(self, beam, boundary):
        first, _ = self.mast_of(beam, boundary)
        windows = [c for c in self.windows[beam] if first < c < boundary]
        if not windows:
            return True
        interval = max(self.ho_cfg.at(boundary) & 0xFF, 1)
        passed = (bisect.bisect_right(self.boundaries, boundary)
                  - bisect.bisect_right(self.boundaries, windows[-1]))
        return passed >= interval

    def skips(self):
        """TRAIN_SKIP of the scheduler in the cycles after a boundary."""
        for pulse in list(self.free["skip"]):
            cycle = pulse - SCHEDULER_LAG
            index = bisect.bisect_right(self.boundaries, cycle) - 1
            boundary = self.boundaries[index] if index >= 0 else None
            if boundary is None or cycle - boundary > BOUNDARY_WITHIN or \
                    not self.skip_cause(boundary, cycle):
                self.state.fail(cycle, "TRAIN_SKIP of the scheduler", "only after a boundary, for "
                                "a result in flight or a window start already passed", "raised")
            self.free["skip"].remove(pulse)
            self.place(IRQ_TRAIN_SKIP, "skip", cycle)

        # Every due beam with a result in flight or a start already passed must skip
        for boundary in self.boundaries:
            if not self.active(boundary) or boundary in self.inits:
                continue
            last = boundary + BOUNDARY_WITHIN
            skipping = []
            for beam in range(self.n_beam):
                if not self.settled(beam, boundary) or beam in self.blocked_beams(boundary) or \
                        not self.due(beam, boundary):
                    continue
                start = self.window_start(beam, boundary, boundary)
                late = start is not None and start < self.now(boundary) + SCHED_LATE
                if late or self.busy(beam, boundary, last, True):
                    skipping.append(beam)
            if skipping and not self.seen("skip", boundary + SCHEDULER_LAG, last + SCHEDULER_LAG):
                self.state.fail(boundary, "TRAIN_SKIP at the boundary", "raised for beams %s" %
                                skipping, "not raised")

    def run(self):
        self.correlator()
        self.velocity()
        self.conflicts()
        self.alarms(self.deferrals())
        self.skips()

        # Every pulse left over had no rule to allow it
        for name in PULSES:
            for pulse in self.free[name]:
                self.state.fail(pulse, "event output %s" % name, "a pulse that a rule allows",
                                "a pulse")


def check_commands(control, state, params):
    """Each scheduler and tracker command against the rules of its source."""
    nav = control.nav
    load_offset = max(nav.regs.get("TRK_CFG", 0x10000000) >> 16, LOAD_OFFSET_MIN)
    meas_cycles = {}
    for cycle, beam, _, _, _ in state.log.meas:
        meas_cycles.setdefault(beam, []).append(cycle)
    boundaries = control.boundary_ts
    applied = {id(entry) for _, entries in control.applies for entry in entries}
    last_map = None
    checked = 0
    for cycle, now, cmd, reason in state.hw_commands:
        checked += 1
        if cmd.source == SRC_HANDOVER and cmd.kind == KIND_MAP and reason == 0:
            expected = role_map(params.n_beam, None if cmd.immediate else last_map)
            if expected is not None and mask_word(cmd.arg0, params.n_beam) != expected:
                state.fail(cycle, "scheduler map word (%s)" % (
                    "initial roles" if cmd.immediate else "after the handover"),
                    "%08x" % expected, "%08x" % mask_word(cmd.arg0, params.n_beam))
            if id(cmd) in applied:
                last_map = cmd.arg0
        if cmd.source == SRC_HANDOVER:
            if cmd.kind == KIND_SWAP:
                if cmd.arg0 == 0 or cmd.arg0 & (cmd.arg0 - 1):
                    state.fail(cycle, "scheduler swap mask", "one beam", "%#x" % cmd.arg0)
                if not cmd.immediate and cmd.ts not in boundaries:
                    state.fail(cycle, "scheduler swap timestamp", "immediate or a frame boundary",
                               cmd.ts)
                if not cmd.immediate and cmd.ts < now + 32:
                    state.fail(cycle, "scheduler timed swap", ">= now + 32 = %d" % (now + 32),
                               cmd.ts)
            elif cmd.kind == KIND_MAP:
                if not cmd.immediate and cmd.ts not in boundaries:
                    state.fail(cycle, "handover map timestamp", "a frame boundary", cmd.ts)
                if not cmd.immediate and not 64 <= cmd.ts - now <= 2048 + LOAD_WITHIN:
                    state.fail(cycle, "handover map timestamp", "64 to 2048 samples ahead",
                               cmd.ts - now)
                check_map_word(state, cycle, cmd.arg0, params.n_beam)
            else:
                state.fail(cycle, "scheduler command kind", "swap or map", cmd.kind)
        else:
            if cmd.kind != KIND_NCO or cmd.immediate:
                state.fail(cycle, "tracker command", "timed NCO load", (cmd.kind, cmd.immediate))
                continue
            event = cmd.ts - load_offset
            on_period = event % TRK_PERIOD == 0
            times = [c for c in meas_cycles.get(cmd.beam, []) if c <= cycle]
            on_meas = bool(times) and control.now_at(times[-1]) == event
            moved = cmd.ts in tracker_stamps(control, cmd.beam, cycle, times[-1:], load_offset)
            if not on_period and not on_meas and not moved:
                state.fail(cycle, "tracker load timestamp",
                           "a multiple of 2^18 or a measurement, plus %d, or the first tag "
                           "after a known interval that holds it" % load_offset, cmd.ts)
            for window in control.intervals.known(cmd.beam, cycle) if control.intervals else []:
                planned = [c for c in tracker_events(control, cycle, times[-1:])
                           if window.take + INTERVAL_KNOWN <= c + TRACKER_KNOWN]
                if planned and window.i0 <= cmd.ts <= window.i1:
                    state.fail(cycle, "tracker load timestamp", "outside the %s, known when it "
                               "was planned" % window, cmd.ts)
    return checked


def tracker_events(control, cycle, meas):
    """Cycles c from which a tracker load taken in a cycle may have been planned: the beam's
    last measurement and the last multiple of 2^18 of the planning window."""
    first = max(control.start, cycle - TRK_PLAN_WINDOW)
    trace = control.now_trace[first - control.start:cycle - control.start + 1]
    rows = np.nonzero(trace % np.uint64(TRK_PERIOD) == 0)[0]
    return list(meas) + [first + int(row) for row in rows[-1:]]


def tracker_stamps(control, beam, cycle, meas, load_offset):
    """Timestamps a tracker load may carry, each moved past an interval known in c + 3."""
    stamps = []
    for event in tracker_events(control, cycle, meas):
        ts = control.now_at(event) + load_offset
        if control.intervals is not None:
            ts = control.intervals.moved(beam, ts, event + TRACKER_KNOWN)
        stamps.append(ts)
    return stamps


def mask_word(word, n_beam):
    kept = 0
    for port in range(n_beam):
        kept |= 3 << 2 * port | 1 << (8 + port) | 3 << (16 + 2 * port) | 1 << (24 + port)
    return word & kept


def role_map(n_beam, previous):
    """The scheduler's map: the initial roles, or the roles after a handover from a map."""
    if previous is None:
        beams = list(range(n_beam))
    else:
        old = [previous >> 2 * port & 3 for port in range(n_beam)]
        beams = [old[2], old[0]] + old[3:] + [old[1]]
    word = 0
    for port, beam in enumerate(beams):
        word |= beam << 2 * port | 1 << (8 + port) | beam << (16 + 2 * port)
        if port < 2:
            word |= 1 << (24 + port)
    return word


def check_map_word(state, cycle, word, n_beam):
    """A scheduler map: every port below N_BEAM enabled, transmit map equal, ports 0 and 1 sent."""
    rx = word & 0xFF
    rx_en = word >> 8 & 0xF
    tx = word >> 16 & 0xFF
    tx_en = word >> 24 & 0xF
    ports = (1 << n_beam) - 1
    mask = (1 << 2 * n_beam) - 1
    if rx_en & ports != ports or tx & mask != rx & mask or tx_en & ports != 3 & ports:
        state.fail(cycle, "scheduler map word", "all ports received, tx map equal, ports 0 and 1 sent",
                   "%08x" % word)


def finish(control, params, events):
    """After the control pass: masts for m_beam_tid, software takes and the commands' rules."""
    state = control.auto
    state.control = control
    state.params = params
    state.events = events
    control.settings["MAST"] = mast_changes(control, state.log, params.n_beam)
    modelled = sorted(c for c in control.pushes if state.start <= c <= state.stop)
    if modelled != state.sw_takes:
        extra = sorted(set(state.sw_takes) ^ set(modelled))
        state.fail(extra[0] if extra else state.start, "software insertion cycles",
                   "two cycles before BVALID", "taken in %s" % extra[:4])
    state.commands_checked = check_commands(control, state, params)
    state.loads_checked = check_tracker(control, state, params, events)


def compare(prediction, tally, log=None):
    """Faults found while the model took the logged commands and writes, and the banks."""
    for state in prediction.auto:
        state.banks_checked = check_generator(state.control, state, state.params, tally)
        print("check: automatic mode: %d scheduler and tracker commands judged and checked, "
              "%d tracker loads against the loop, %d generator ready marks, %d banks judged" % (
                  len(state.hw_commands), getattr(state, "loads_checked", 0),
                  len(state.gen_marks), state.banks_checked))
        counts = getattr(state, "irq_counts", None)
        if counts is not None:
            print("check: automatic mode: events placed after their rules: %s, %d WEAK tests "
                  "bounded" % (", ".join("%s %d" % item for item in counts.items()),
                               getattr(state, "weak_bounded", 0)))
        report_intervals(state)
        check_discard_busy(state)
        for fault in state.faults:
            tally.fail(*fault)
        if not state.faults:
            tally.ok()
    if log is None:
        return
    for words, where in log.measures:
        if words[0] == "HANDOVER_SWAP":
            measure_handover_swap(words, where, log, prediction, tally)
        elif words[0] == "AUTO_ADAPTIVE":
            measure_adaptive(words, prediction, tally)
        elif words[0] in INTERVAL_MEASURES:
            measure_intervals(words, prediction, tally)


# ---------------------------------------------------------------------------
# Commands against the measurement intervals

# Judgements this close to an end of an interval are reported and counted
EDGE_REPORT = 3
REG_TRAIN_STAT = 0x30
TRAIN_STAT_BUSY = 11


def report_intervals(state):
    """Print the windows discarded and the immediate swaps moved past an interval."""
    control = getattr(state, "control", None)
    if control is None or control.intervals is None:
        return
    windows = sum(len(w) for w in control.intervals.windows)
    moved = [(c, n, cmd) for c, n, cmd, _ in state.hw_commands
             if cmd.kind == KIND_SWAP and cmd.immediate and cmd.ts != n + D_MIN]
    print("check: intervals: %d windows taken, %d discarded, %d immediate scheduler swaps moved "
          "past an interval" % (windows, len(control.discards), len(moved)))
    for cycle, beam, window in control.discards[:8]:
        print("check: intervals: %s discarded in cycle %d" % (window, cycle))
    _, inside = interval_edges(state)
    for cycle, beam, ts, window in inside:
        state.fail(cycle, "immediate swap of beam %d" % beam, "outside the %s" % window, ts)


def check_discard_busy(state):
    """TRAIN_STAT.BUSY of a window discarded before its res_valid reads 1 up to the discard and
    0 from the cycle after it until the beam's next window."""
    control = getattr(state, "control", None)
    if control is None or control.intervals is None:
        return
    for cycle, beam, window in control.discards:
        if any(b == beam and window.take < c <= cycle for c, b in state.log.firsts):
            continue
        later = [w.take for w in control.intervals.windows[beam] if w.take > window.take]
        last = later[0] if later else control.stop
        addr = 0x100 + 0x40 * beam + REG_TRAIN_STAT
        for event in state.events:
            if event.kind != "R" or event.addr != addr or event.resp != 0:
                continue
            sampled = event.cycle - READ_LAG
            if window.take + 2 <= sampled <= cycle:
                expected = 1
            elif cycle < sampled <= last:
                expected = 0
            else:
                continue
            seen = event.data >> TRAIN_STAT_BUSY & 1
            if seen != expected:
                state.fail(event.cycle, "TRAIN_STAT.BUSY of beam %d sampled in cycle %d, "
                           "discard in %d" % (beam, sampled, cycle), expected, seen)


def swap_cause(control, beam, cycle):
    """What made a beam's shadow ready last before a cycle: software, training or re-steer."""
    marks = [(c, kind) for c, b, kind in control.ready_marks if b == beam and c <= cycle]
    if not marks:
        return None
    mark, kind = marks[-1]
    if kind == "software":
        return kind
    log = control.auto.log
    results = [e[0] for e in log.runs if e[1] == "W" and e[2] == beam and e[0] < mark]
    requests = [e[0] for e in log.runs if e[1] == "T" and e[2] >> beam & 1 and e[0] < mark]
    if not results and not requests:
        return None
    if results and (not requests or results[-1] >= requests[-1]):
        return "training"
    return "resteer"


def interval_edges(state):
    """(cause, end, offset, cycle, T, window) of every scheduler immediate swap judged with
    now + D_MIN near an end of an interval known in its judgement cycle, and (cycle, beam, T,
    window) of any that the model left inside such an interval."""
    control = state.control
    found = []
    inside = []
    for cycle, now, cmd, reason in state.hw_commands:
        if cmd.source != SRC_HANDOVER or cmd.kind != KIND_SWAP or not cmd.immediate:
            continue
        beam = cmd.arg0.bit_length() - 1
        if control.intervals is None or beam >= control.params.n_beam:
            continue
        x = now + D_MIN
        cause = swap_cause(control, beam, cycle)
        for window in control.intervals.known(beam, cycle):
            if window.i0 <= cmd.ts <= window.i1:
                inside.append((cycle, beam, cmd.ts, window))
            for end, tag in (("start", window.i0), ("end", window.i1)):
                if abs(x - tag) <= EDGE_REPORT:
                    found.append((cause, end, x - tag, cycle, cmd.ts, window))
    return found, inside


INTERVAL_MEASURES = ("INTERVAL_EDGES", "INTERVAL_DISCARD", "INTERVAL_TRACKER")


def measure_intervals(words, prediction, tally):
    if words[0] == "INTERVAL_EDGES":
        measure_interval_edges(words, prediction, tally)
    elif words[0] == "INTERVAL_TRACKER":
        measure_interval_tracker(words, prediction, tally)
    else:
        measure_interval_discard(words, prediction, tally)


def measure_interval_tracker(words, prediction, tally):
    """MEASURE INTERVAL_TRACKER beam T: a tracker load planned for T inside a known interval of
    the beam was posted for the first tag after it."""
    try:
        beam, tag = int(words[1]), int(words[2])
    except (ValueError, IndexError):
        tally.fail(-1, "MEASURE INTERVAL_TRACKER", "beam T", " ".join(words))
        return
    found = []
    for state in prediction.auto:
        control = getattr(state, "control", None)
        if control is None or control.intervals is None:
            continue
        ends = [w.i1 + 1 for w in control.intervals.windows[beam] if w.i0 <= tag <= w.i1]
        for cycle, _, cmd, reason in state.hw_commands:
            if cmd.source == SRC_TRACKER and cmd.beam == beam and cmd.ts in ends:
                found.append((cycle, cmd.ts, reason))
    for cycle, ts, reason in found:
        print("measure: INTERVAL_TRACKER load of beam %d planned for %d posted for %d, judged in "
              "cycle %d with reason %d" % (beam, tag, ts, cycle, reason))
    if not found:
        print("measure: INTERVAL_TRACKER no load of beam %d moved from %d" % (beam, tag))
        tally.fail(-1, "MEASURE INTERVAL_TRACKER beam %d T %d" % (beam, tag),
                   "a load moved past the interval", "none")
    else:
        tally.ok()


def measure_interval_discard(words, prediction, tally):
    """MEASURE INTERVAL_DISCARD beam T: a command of timestamp T discards a window of the beam."""
    try:
        beam, tag = int(words[1]), int(words[2])
    except (ValueError, IndexError):
        tally.fail(-1, "MEASURE INTERVAL_DISCARD", "beam T", " ".join(words))
        return
    found = []
    for control, _ in prediction.epochs:
        for cycle, index, window in getattr(control, "discards", []):
            if index == beam and control.now_at(cycle) + A == tag:
                found.append((cycle, window))
    for cycle, window in found:
        print("measure: INTERVAL_DISCARD the command of T %d discards the %s in cycle %d" % (
            tag, window, cycle))
    if not found:
        print("measure: INTERVAL_DISCARD no window of beam %d discarded by T %d" % (beam, tag))
        tally.fail(-1, "MEASURE INTERVAL_DISCARD beam %d T %d" % (beam, tag),
                   "a window discarded", "none")
    else:
        tally.ok()


def measure_interval_edges(words, prediction, tally):
    """MEASURE INTERVAL_EDGES cause end first last: immediate swaps of shadows that the cause
    made ready were judged with now + D_MIN at every offset from first to last of that end of an
    interval of their beam."""
    try:
        cause, end, first, last = words[1], words[2], int(words[3]), int(words[4])
    except (ValueError, IndexError):
        tally.fail(-1, "MEASURE INTERVAL_EDGES", "cause start|end first last", " ".join(words))
        return
    seen = {}
    for state in prediction.auto:
        if getattr(state, "control", None) is None:
            continue
        for item in interval_edges(state)[0]:
            if item[0] == cause and item[1] == end:
                seen.setdefault(item[2], []).append(item)
    for offset in sorted(seen):
        for _, _, _, cycle, ts, window in seen[offset]:
            print("measure: INTERVAL_EDGES %s %s %+d: swap judged in cycle %d, T %d, %s" % (
                cause, end, offset, cycle, ts, window))
    missing = [k for k in range(first, last + 1) if k not in seen]
    print("measure: INTERVAL_EDGES %s %s: offsets %s seen, %s missing" % (
        cause, end, sorted(seen), missing or "none"))
    if missing:
        tally.fail(-1, "MEASURE INTERVAL_EDGES %s %s" % (cause, end),
                   "every offset from %d to %d" % (first, last), "missing %s" % missing)
    else:
        tally.ok()


def measure_adaptive(words, prediction, tally):
    """MEASURE AUTO_ADAPTIVE beam first last: every solver result of the beam in the bench cycles
    first to last after acquisition was adaptive, and there was at least one. The beam has
    acquired once a window's peak passed its detection test and the next window, which uses the
    moved lag, has reported its measurement."""
    try:
        beam, first, last = int(words[1]), int(words[2]), int(words[3])
    except (ValueError, IndexError):
        tally.fail(-1, "MEASURE AUTO_ADAPTIVE", "beam first last", " ".join(words))
        return
    meas = sorted({(entry[0], entry[2]) for state in prediction.auto for entry in state.log.meas
                   if entry[1] == beam and first <= entry[0] <= last})
    detected = [index for index, (_, peak) in enumerate(meas) if peak]
    acquired = meas[detected[0] + 1][0] if detected and detected[0] + 1 < len(meas) else None
    if acquired is None:
        tally.fail(first, "acquisition of beam %d" % beam, "a detected peak and a later window",
                   "none")
        return
    results = sorted({(entry[0], entry[3]) for state in prediction.auto
                      for entry in state.log.runs
                      if entry[1] == "W" and entry[2] == beam and acquired < entry[0] <= last})
    fallbacks = [cycle for cycle, fallback in results if fallback]
    print("measure: AUTO_ADAPTIVE beam %d: acquired in cycle %d, %d results up to cycle %d, "
          "%d fallbacks%s" % (beam, acquired, len(results), last, len(fallbacks),
                              " (cycles %s)" % fallbacks[:8] if fallbacks else ""))
    if not results:
        tally.fail(first, "results of beam %d" % beam, "at least one", "none")
    elif fallbacks:
        tally.fail(fallbacks[0], "result of beam %d" % beam, "adaptive weights", "a fallback")
    else:
        tally.ok()


# ---------------------------------------------------------------------------
# Tracker loads against a float64 loop fed with the logged measurements and predictions

TRK_REGS = {0x0E4: ("HO_CFG", 0x2F200801, 0x7FFFFFFF), 0x0EC: ("TRK_GAIN", 0x053E14F9, 0xFFFFFFFF),
            0x0F0: ("TRK_CFG", 0x10000000, 0xFFFFFFFF), 0x0F4: ("TRK_ACQ", 0x10C70432, 0xFFFFFFFF)}


def _merge(old, data, strb, field):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask | data & mask) & field


def tracker_config(events, start):
    """(cycle, settings) after every accepted write of the tracker's registers, and restarts."""
    values = {name: reset for name, reset, _ in TRK_REGS.values()}
    timeline = [(start, dict(values))]
    restarts = []
    for event in events:
        if event.kind != "W" or event.resp != 0:
            continue
        if event.addr in TRK_REGS:
            name, _, field = TRK_REGS[event.addr]
            values[name] = _merge(values[name], event.data, event.strb, field)
            timeline.append((event.cycle, dict(values)))
        elif event.addr == 0x0E0 and event.data & event.strb & 1 and event.data & 2:
            restarts.append(event.cycle)
    return timeline, restarts


def loop_settings(values):
    gain = values["TRK_GAIN"]
    cfg = values["TRK_CFG"]
    acq = values["TRK_ACQ"]
    ho_cfg = values["HO_CFG"]
    return {"kp": gain & 0xFFFF, "ki": gain >> 16, "kr": cfg & 0xFFFF,
            "load_offset": max(cfg >> 16, LOAD_OFFSET_MIN), "acq_thresh": acq & 0xFFFF,
            "exit_thresh": acq >> 16, "acq_shift": ho_cfg >> 28 & 7, "trk_en": ho_cfg >> 24 & 0xF}


def word_distance(seen, expected):
    return abs((seen - expected + (1 << 31)) % (1 << 32) - (1 << 31))


def check_tracker(control, state, params, events):
    """Replay every tracked beam's loop and judge each tracker load's frequency and rate."""
    import nav_model

    log = state.log
    start, stop = control.start, control.stop
    timeline, restarts = tracker_config(events, start)
    config_cycles = [cycle for cycle, _ in timeline]

    def settings(cycle):
        return loop_settings(timeline[bisect.bisect_right(config_cycles, cycle) - 1][1])

    trace = control.now_trace.astype(np.int64)
    jumps = np.nonzero(np.diff(trace) != 1)[0] + 1
    loads = [(int(index) + start, int(trace[index] - trace[index - 1] - 1)) for index in jumps]
    periods = np.nonzero(trace % TRK_PERIOD == 0)[0] + start
    geo = [(c, pairs) for c, pairs in log.geo if start <= c <= stop]
    geo_cycles = [c for c, _ in geo]
    posted = {}
    for cycle, now, cmd, reason in state.hw_commands:
        if cmd.source == SRC_TRACKER and cmd.kind == KIND_NCO:
            posted.setdefault((cmd.beam, cmd.ts), []).append((cycle, cmd))
    used = set()

    # Events in cycle order: masts, restarts, timestamp loads, measurements, multiples of 2^18
    timeline_events = [(c, 0, ("M", on, valid, masts)) for c, on, valid, masts in log.masts
                       if start <= c <= stop]
    timeline_events += [(c, 1, ("X",)) for c in restarts if start <= c <= stop]
    timeline_events += [(c, 2, ("L", delta)) for c, delta in loads]
    timeline_events += [(c, 3, ("V",) + tuple(rest)) for c, *rest in log.meas if start <= c <= stop]
    timeline_events += [(int(c), 4, ("P",)) for c in periods]
    timeline_events.sort(key=lambda e: (e[0], e[1]))

    n_beam = params.n_beam
    beams = [nav_model.TrackerBeam() for _ in range(n_beam)]
    tracked = [False] * n_beam
    mast = [None] * n_beam
    updates = [0] * n_beam
    shift = 0
    auto = 0
    valid = 0
    masts = [0] * n_beam
    checked = 0

    def restart(beam):
        beams[beam].restart()
        updates[beam] = 0

    def moved(beam, ts, cycle):
        if control.intervals is None:
            return ts
        return control.intervals.moved(beam, ts, cycle + TRACKER_KNOWN)

    def prediction_candidates(cycle, beam):
        index = bisect.bisect_left(geo_cycles, cycle) - 1
        picks = [geo[index]] if index >= 0 else []
        picks += [g for g in geo[index + 1:] if g[0] <= cycle + LOAD_WITHIN]
        result = []
        for g_cycle, pairs in picks:
            moved = sum(delta for c, delta in loads if g_cycle < c <= cycle)
            result.append((int(trace[g_cycle - start]) + moved, pairs[beam]))
        return result

    def judge(cycle, beam, measurement, cfg):
        nonlocal checked
        now = int(trace[cycle - start])
        ts = moved(beam, now + cfg["load_offset"], cycle)
        candidates = prediction_candidates(cycle, beam)
        before = copy.deepcopy(beams[beam])
        if measurement is not None and measurement[2] and beams[beam].mode == 2:
            updates[beam] += 1
        outcomes = []
        for t_g, (doppler, rate) in candidates or [(now, (0, 0))]:
            trial = copy.deepcopy(before)
            outcomes.append(trial.load(ts, t_g, doppler, rate, measurement, cfg))
            beams[beam] = trial
        found = posted.get((beam, ts))
        if not found:
            return ts, False
        take, cmd = found[0]
        used.add((beam, ts))
        checked += 1
        rate_bound = updates[beam] if cfg["kr"] else 0
        if not candidates:
            state.fail(take, "tracker load of beam %d" % beam, "a prediction before it", "none")
            return ts, True
        if not any(word_distance(cmd.arg0, word) <= 1 and
                   abs(((cmd.arg1 - rate) + (1 << 31)) % (1 << 32) - (1 << 31)) <= rate_bound
                   for word, rate in outcomes):
            state.fail(take, "tracker load of beam %d for T %d (F, R)" % (beam, ts),
                       " or ".join("(%d, %d)" % (nav_model.signed_int(w, 32),
                                                 nav_model.signed_int(r, 32))
                                   for w, r in outcomes) + " within (1, %d)" % rate_bound,
                       "(%d, %d)" % (nav_model.signed_int(cmd.arg0, 32),
                                     nav_model.signed_int(cmd.arg1, 32)))
        return ts, True

    for cycle, _, event in timeline_events:
        cfg = settings(cycle)
        kind = event[0]
        if kind == "M":
            auto, valid, masts = event[1], event[2], list(event[3])
        for beam in range(n_beam):
                now_tracked = bool(auto and valid >> beam & 1 and cfg["trk_en"] >> beam & 1)
                if now_tracked and (not tracked[beam] or masts[beam] != mast[beam]):
                    restart(beam)
                tracked[beam] = now_tracked
                mast[beam] = masts[beam] if now_tracked else None
        if kind == "X":
            for beam in range(n_beam):
                if tracked[beam]:
                    restart(beam)
        elif kind == "L":
            for beam in range(n_beam):
                if beams[beam].t_int is not None:
                    beams[beam].t_int += event[1]
        elif kind == "V":
            beam, peak, phi, resid = event[1:]
            if beam < n_beam and tracked[beam]:
                ts, seen = judge(cycle, beam, (phi & 0xFFFF, resid & 0xFFFFFFFF, peak), cfg)
                near_load = any(cycle <= c <= cycle + 2 * LOAD_WITHIN for c, _ in loads)
                if not seen and not near_load:
                    state.fail(cycle, "tracker load of beam %d after its measurement" % beam,
                               "T %d" % ts, "none")
        elif kind == "P":
            for beam in range(n_beam):
                if not tracked[beam]:
                    continue
                ts = moved(beam, int(trace[cycle - start]) + cfg["load_offset"], cycle)
                if (beam, ts) not in posted:
                    # A waiting or replacing measurement load leaves no load of its own
                    waiting = any(beam == m[1] and cycle - 4 * LOAD_WITHIN <= m[0] <= cycle
                                  + LOAD_WITHIN for m in log.meas)
                    if not waiting and cycle + 2 * LOAD_WITHIN <= stop:
                        state.fail(cycle, "tracker load of beam %d at a multiple of 2^18" % beam,
                                   "T %d" % ts, "none")
                    continue
                judge(cycle, beam, None, cfg)
    for key, items in posted.items():
        if key not in used:
            state.fail(items[0][0], "tracker load of beam %d T %d" % key,
                       "after a measurement or a multiple of 2^18", "another time")
    return checked


# ---------------------------------------------------------------------------
# Generator runs against the generator's rules


class BankRegs:
    """The register view that the bank rules read, with the direction of one run."""

    def __init__(self, adapt, n_beam):
        self.elems = adapt.elems
        self.globals = adapt.globals
        self.beams = [dict(entry) for entry in adapt.beams]

    def direction(self, beam, u, v, carrier):
        self.beams[beam]["DIR"] = (u & 0xFFFF) | (v & 0xFFFF) << 16
        self.beams[beam]["CARRIER"] = carrier & 0xFFFF


def run_length(params):
    return 2 * params.n_elem * params.n_tap + params.n_elem + 110


def check_generator(control, state, params, tally):
    """Judge every bank the generator wrote from INIT on, from the run's logged inputs."""
    import types

    import adapt_model

    log = state.log
    first_auto = control.nav.auto_from
    if first_auto is None:
        return 0
    n_elem, n_tap, n_beam = params.n_elem, params.n_tap, params.n_beam
    length = run_length(params)
    judge = adapt_model.AdaptChecker(types.SimpleNamespace(params=params), None, tally)
    regs = BankRegs(control.adapt, n_beam)

    # Every line of the generator in cycle order
    lines = [(c, item) for c, items in log.gen.items() for item in items
             if control.start <= c <= control.stop]
    lines += [(entry[0], entry[1:]) for entry in log.runs if control.start <= entry[0] <= control.stop]
    lines.sort(key=lambda e: e[0])

    direction = [[] for _ in range(n_beam)]
    results = [[] for _ in range(n_beam)]
    resteers = [[] for _ in range(n_beam)]
    writes = [[] for _ in range(n_beam)]
    shifts = [[] for _ in range(n_beam)]
    held = [None] * n_beam
    last_mark = [control.start] * n_beam
    judged = 0
    for cycle, item in lines:
        kind = item[0]
        if kind == "U":
            beam, u, v, carrier, steer = item[1:]
            if beam < n_beam:
                direction[beam].append((cycle, adapt_model.signed(u, 16), adapt_model.signed(v, 16),
                                        carrier, steer))
        elif kind == "W":
            beam, fallback, theta, phi = item[1:5]
            words = item[5:]
            w = np.array([adapt_model.signed(x & 0xFFFFFF, 24) + 1j * adapt_model.signed(x >> 24, 24)
                          for x in words[:n_elem]])
            h = np.array([adapt_model.signed(x & 0xFFFFFF, 24) + 1j * adapt_model.signed(x >> 24, 24)
                          for x in words[n_elem:]])
            results[beam].append((cycle, fallback, theta, adapt_model.signed(phi, 16), w, h))
        elif kind == "T":
            for beam in range(n_beam):
                if item[1] >> beam & 1:
                    resteers[beam].append(cycle)
        elif kind == "C":
            writes[item[1]].append((cycle, item[2], item[3], item[4]))
        elif kind == "S":
            shifts[item[1]].append((cycle, item[2], item[3]))
        elif kind == "R":
            for beam in range(n_beam):
                if not item[1] >> beam & 1:
                    continue
                start = cycle - length
                if cycle < first_auto:
                    last_mark[beam] = cycle
                    continue
                label = "generated bank of beam %d ready in cycle %d" % (beam, cycle)
                bank = np.zeros((n_elem, n_tap), dtype=complex)
                seen = set()
                for c, elem, tap, data in writes[beam]:
                    if start <= c < cycle:
                        bank[elem, tap] = (adapt_model.signed(data & 0x3FFFF, 18)
                                           + 1j * adapt_model.signed(data >> 18 & 0x3FFFF, 18))
                        seen.add((elem, tap))
                words = [(c, sh, txg) for c, sh, txg in shifts[beam] if start <= c < cycle]
                if len(seen) != n_elem * n_tap or not words:
                    state.fail(cycle, label, "every coefficient and the shifts written in the "
                               "%d cycles before the mark" % length,
                               "%d coefficients, %d shift writes" % (len(seen), len(words)))
                    last_mark[beam] = cycle
                    continue
                _, rx_shift, txg = words[-1]
                shift = rx_shift & 0x1F | (txg & 0x1F) << 8 | (txg >> 5 & 0xFF) << 16
                if not direction[beam]:
                    state.fail(cycle, label, "the generator's direction inputs in gen.txt",
                               "no U line for the beam")
                    last_mark[beam] = cycle
                    continue
                trained = [r for r in results[beam] if last_mark[beam] <= r[0] < start]
                steered = [t for t in resteers[beam] if last_mark[beam] <= t < start]
                options = []
                for picked in directions_near(direction[beam], start):
                    _, u, v, carrier, steer = picked
                    regs.direction(beam, u, v, carrier)
                    a = adapt_model.register_steering(regs, beam, n_elem)
                    if trained:
                        _, fallback, theta, phi, w, h = trained[-1]
                        if not (fallback or steer):
                            weights = w
                        else:
                            weights = a / n_elem
                        w_h = np.vdot(weights, h)
                        rot = (theta / 2.0 ** 32 + phi / 2.0 ** 16
                               - (np.angle(w_h) / (2 * np.pi) if abs(w_h) > 0 else 0.0))
                        mode = "adaptive" if not (fallback or steer) else "steering"
                        options.append((weights, rot, (mode, w, a, rot),
                                        "training result, %s weights" % mode))
                    elif held[beam] is None:
                        options.append((a / n_elem, 0.0, None, "re-steer before any training"))
                    else:
                        mode, w, a0, rot = held[beam]
                        if mode == "adaptive" and not steer:
                            options.append((w * a * np.conj(a0), rot, held[beam],
                                            "re-steer of adaptive weights"))
                        else:
                            options.append((a / n_elem, rot, held[beam],
                                            "re-steer of steering weights"))
                if not trained and not steered:
                    state.fail(cycle, label, "a training result or re-steer request before the "
                               "run", "none")
                outcome = None
                for weights, rot, keep, name in options:
                    trial = adapt_model.AdaptChecker(types.SimpleNamespace(params=params), None,
                                                     types.SimpleNamespace(
                                                         passed=0, failed=0, mismatches=[],
                                                         ok=lambda: None,
                                                         fail=lambda *args: None))
                    quiet = Quiet(trial)
                    quiet.run(label, regs, beam, bank, shift, weights, rot)
                    if not quiet.failed:
                        outcome = (weights, rot, keep, name)
                        break
                if outcome is None and options:
                    outcome = options[0]
                if outcome is not None:
                    judge.judge_bank("%s (%s)" % (label, outcome[3]), regs, beam, bank, shift,
                                     outcome[0], outcome[1])
                    if trained:
                        held[beam] = outcome[2]
                judged += 1
                last_mark[beam] = cycle
    return judged


class Quiet:
    """Runs the bank rules without printing or counting, to find the direction of a run."""

    def __init__(self, checker):
        self.checker = checker
        self.failed = False
        checker.fail = self._fail

    def _fail(self, *args):
        self.failed = True

    def run(self, *args):
        import contextlib
        import io
        with contextlib.redirect_stdout(io.StringIO()):
            self.checker.judge_bank(*args)


def directions_near(changes, cycle, slack=3):
    """The generator's direction inputs in force a few cycles around a cycle."""
    picks = []
    for index, change in enumerate(changes):
        if change[0] <= cycle + slack:
            if change[0] > cycle - slack or index + 1 == len(changes) or \
                    changes[index + 1][0] > cycle - slack:
                picks.append(change)
    at = [c for c in changes if c[0] <= cycle]
    if at:
        picks.sort(key=lambda c: c is not at[-1])
    return picks or [(cycle, 0, 0, 0, 0)]


# ---------------------------------------------------------------------------
# A handover and a bank swap on one sample

MEASURES = ("HANDOVER_SWAP", "AUTO_ADAPTIVE", "INTERVAL_EDGES", "INTERVAL_DISCARD",
            "INTERVAL_TRACKER")
AROUND = 32


def adaptive_swaps(prediction, cycle, entries, beams, label, tally):
    """Each beam swapped in this apply, its bank made from its last result, which was adaptive."""
    runs = []
    for state in prediction.auto:
        runs += [entry for entry in state.log.runs if entry[1] == "W" and entry[0] < cycle]
    masks = 0
    for entry in entries:
        if entry.source == SRC_HANDOVER and entry.kind == KIND_SWAP:
            masks |= entry.arg0
    good = True
    for beam in beams:
        results = [entry for entry in runs if entry[2] == beam]
        fallback = results[-1][3] if results else None
        print("measure: HANDOVER_SWAP beam %d: %s, last result before the apply %s" % (
            beam, "swapped" if masks >> beam & 1 else "not swapped",
            "none" if fallback is None else ("a fallback" if fallback else "adaptive")))
        if not masks >> beam & 1 or fallback != 0:
            tally.fail(cycle, "%s, beam %d" % (label, beam),
                       "swapped in the apply with adaptive weights",
                       "swap %d, last result %s" % (masks >> beam & 1, fallback))
            good = False
        else:
            tally.ok()
    return good


def measure_handover_swap(words, where, log, prediction, tally):
    """MEASURE HANDOVER_SWAP beam boundary [beam ...]: the scheduler's map and the beams' swaps
    apply together, and the samples around the boundary arrive once each, bit for bit, at
    constant latency. Beams after the boundary must swap in adaptive weights."""
    try:
        beam, boundary = int(words[1]), int(words[2])
        adaptive = [int(w) for w in words[3:]]
    except (ValueError, IndexError):
        tally.fail(-1, "MEASURE HANDOVER_SWAP", "beam boundary [beam ...]", " ".join(words))
        return
    label = "handover with the swap of beam %d at %d" % (beam, boundary)
    found = None
    for control, _ in prediction.epochs:
        for cycle, entries in control.applies:
            if entries and entries[0].ts == boundary:
                found = (control, cycle, entries)
    if found is None:
        tally.fail(-1, label, "commands applied for the boundary", "none")
        return
    control, cycle, entries = found
    kinds = [(e.source, e.kind, e.arg0) for e in entries]
    has_map = any(s == SRC_HANDOVER and k == KIND_MAP for s, k, _ in kinds)
    has_swap = any(s == SRC_HANDOVER and k == KIND_SWAP and a >> beam & 1 for s, k, a in kinds)
    print("measure: HANDOVER_SWAP %s applied in cycle %d: %s" % (label, cycle, kinds))
    if not (has_map and has_swap):
        tally.fail(cycle, label, "the scheduler's map and swap in one apply", kinds)
        return
    tally.ok()

    # The last training result before the apply, for each beam named for adaptive weights
    if adaptive:
        if not adaptive_swaps(prediction, cycle, entries, [beam] + adaptive, label, tally):
            return

    # Receive: every port, every tag around the boundary, once, at L_RX
    at = int(np.nonzero(control.now_trace == np.uint64(boundary))[0][0]) + control.start
    seen = log.outputs
    pred = {key: np.concatenate([p[key] for p in prediction.outputs]) for key in
            ("cycle", "port", "tuser", "data", "tid", "unchecked", "tid_unchecked")}
    for port in range(log.params.n_beam):
        lo, hi = at - AROUND + L_RX, at + AROUND + L_RX
        rows = np.nonzero((seen["port"] == port) & (seen["cycle"] >= lo) & (seen["cycle"] <= hi))[0]
        prow = np.nonzero((pred["port"] == port) & (pred["cycle"] >= lo) & (pred["cycle"] <= hi))[0]
        tags = seen["tuser"][rows].astype(np.int64)
        expected_tags = control.now_trace[seen["cycle"][rows] - L_RX - control.start].astype(np.int64)
        same = (len(rows) == len(prow) == 2 * AROUND + 1
                and np.array_equal(seen["cycle"][rows], pred["cycle"][prow])
                and np.array_equal(seen["data"][rows], pred["data"][prow])
                and not ((seen["tid"][rows] != pred["tid"][prow])
                         & ~pred["tid_unchecked"][prow].astype(bool)).any()
                and not pred["unchecked"][prow].astype(bool).any()
                and np.array_equal(tags, expected_tags)
                and np.array_equal(np.diff(tags), np.ones(len(tags) - 1, dtype=np.int64)))
        print("measure: HANDOVER_SWAP port %d: %d samples tagged %d to %d around the boundary, "
              "%s" % (port, len(rows), tags[0] if len(tags) else -1, tags[-1] if len(tags) else -1,
                      "each once, at latency %d and as predicted" % L_RX if same else "differ"))
        if same:
            tally.ok()
        else:
            tally.fail(at, "%s, m_beam port %d" % (label, port),
                       "%d samples tagged in a row, at latency %d, as predicted" % (
                           2 * AROUND + 1, L_RX), "%d samples" % len(rows))

    # Transmit: every m_elem sample of the cycles around the boundary
    txlog = getattr(log, "tx", None)
    paths = getattr(prediction, "tx_paths", [])
    import tx_model
    lo, hi = at - AROUND + tx_model.L_TX, at + AROUND + tx_model.L_TX
    if txlog is None or not paths:
        tally.fail(at, "%s, m_elem" % label, "transmit samples logged and predicted", "none")
        return
    rows = np.nonzero((txlog.out_cycle >= lo) & (txlog.out_cycle <= hi))[0]
    out = paths[0].outputs
    prow = np.nonzero((out["cycle"] >= lo) & (out["cycle"] <= hi))[0]
    same = (len(rows) == len(prow) == 2 * AROUND + 1
            and np.array_equal(txlog.out_cycle[rows], out["cycle"][prow])
            and np.array_equal(txlog.out_data[rows], out["data"][prow]))
    print("measure: HANDOVER_SWAP m_elem: %d samples from cycle %d to %d, %s" % (
        len(rows), lo, hi, "each once, at latency %d and as predicted" % tx_model.L_TX if same
        else "differ"))
    if same:
        tally.ok()
    else:
        tally.fail(at, "%s, m_elem" % label, "%d samples at latency %d, as predicted" % (
            2 * AROUND + 1, tx_model.L_TX), "%d samples" % len(rows))
