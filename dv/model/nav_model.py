# Landshut-BF navigation, handover and tracker model

import bisect
import math

import numpy as np

C = 299792458.0
GEO_PERIOD = 400
L_GEO_MAX = 200
# A status that hardware changes in cycle X reads the new value from X + STATUS_SLACK + 1
STATUS_SLACK = 2
# A record rejected in cycle c counts in REJECT_CNT from c + REJECT_LAG, and a
# counter clear in that same cycle wins
REJECT_LAG = 3
COUNT_MAX = 0xFFFF
RST_LEN = 16

OKAY = 0
SLVERR = 2

IRQ_NAV_STALE = 12
IRQ_NAV_ALARM = 13
IRQ_NAV_REJECT = 15
# Interrupt bits of the scheduler, open in automatic mode unless its logs place them
IRQ_HANDOVER = (1 << 8) | (1 << 9) | (1 << 14) | (1 << 16) | (1 << 18) | (1 << 19)

# Register window offsets: name, type, reset, field mask
NAV_REGS = {
    0x0C0: ("NAV_CTRL", "RW", 0, 0xFF),
    0x0C4: ("COAST_AGE", "RW", 4000000, 0xFFFFFFFF),
    0x0C8: ("MAX_AGE", "RW", 40000000, 0xFFFFFFFF),
    0x0CC: ("SAMPLE_RATE", "RW", 400000000, 0xFFFFFFFF),
    0x0D0: ("NAV_STATUS", "RO", 0, 0),
    0x0D4: ("PRED_POS", "RO", 0, 0),
    0x0D8: ("PRED_VEL", "RO", 0, 0),
    0x0DC: ("PRED_TS", "RO", 0, 0),
}
HO_REGS = {
    0x0E0: ("HO_CTRL", "RWAC", 0, 0x3),
    0x0E4: ("HO_CFG", "RW", 0x2F200801, 0x7FFFFFFF),
    0x0E8: ("HO_MARGIN", "RW", 0x800, 0xFFFFF),
    0x0EC: ("TRK_GAIN", "RW", 0x053E14F9, 0xFFFFFFFF),
    0x0F0: ("TRK_CFG", "RW", 0x10000000, 0xFFFFFFFF),
    0x0F4: ("TRK_ACQ", "RW", 0x10C70432, 0xFFFFFFFF),
    0x0F8: ("HO_STATUS", "RO", 0, 0),
    0x0FC: ("TRK_STATUS", "RO", 0, 0),
}
NAV_LOAD = 1 << 8
CTRL_AUTO = 1 << 2
MAST_WORD_MASK = [0xFFFFFFFF, 0x00FFFFFF, 0x00FFFFFF, 0x8FF3FFFF]


def signed_int(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def merge(old, data, strb, field):
    mask = 0
    for k in range(4):
        if strb >> k & 1:
            mask |= 0xFF << (8 * k)
    mask &= field
    return (old & ~mask) | (data & mask)


# ---------------------------------------------------------------------------
# Records and geometry, float64


def record_fields(word):
    """Timestamp, position, velocity and acceleration of a 160-bit record as integers."""
    return (word & (2 ** 64 - 1), signed_int(word >> 64, 32), signed_int(word >> 96, 32),
            signed_int(word >> 128, 32))


def make_record(t_rec, pos_m, vel_mps, acc_mps2):
    p = int(round(pos_m * 2 ** 10)) & 0xFFFFFFFF
    v = int(round(vel_mps * 2 ** 16)) & 0xFFFFFFFF
    a = int(round(acc_mps2 * 2 ** 16)) & 0xFFFFFFFF
    return (t_rec & (2 ** 64 - 1)) | p << 64 | v << 96 | a << 128


def extrapolate(p_rec, v_rec, a_rec, age, sample_rate):
    """Predicted position (m) and velocity (m/s) after age samples."""
    tau = age / float(sample_rate)
    p = p_rec / 2.0 ** 10
    v = v_rec / 2.0 ** 16
    a = a_rec / 2.0 ** 16
    return p + v * tau + a * tau * tau / 2, v + a * tau


def pred_words(pos, vel):
    """PRED_POS and PRED_VEL as exact reals in register units."""
    return pos * 2 ** 10, vel * 2 ** 16


def mast_geometry(x, y, h, carrier, pos, vel, acc, sample_rate, fs_ref):
    """Outputs of one beam's prediction in their units, as reals, with their bounds.

    x, y, h in 2^-10 m (table units), carrier Q2.14 and fs_ref Q0.24 as integers.
    """
    dx = x / 2.0 ** 10 - pos
    yy = y / 2.0 ** 10
    hh = h / 2.0 ** 10
    r = math.sqrt(dx * dx + yy * yy + hh * hh)
    u = dx / r
    v = yy / r
    f_ref = sample_rate / (fs_ref / 2.0 ** 24)
    fc = carrier / 2.0 ** 14 * f_ref
    doppler = vel * u * fc / C
    term_a = acc * u * fc / C
    term_v = -vel * vel * (1 - u * u) / r * fc / C
    rate = term_a + term_v
    delay = r * sample_rate / C
    to_rate = 2.0 ** 56 / float(sample_rate) ** 2
    values = {
        "range": r * 2 ** 10,
        "delay": delay * 2 ** 8,
        "u": u * 2 ** 14,
        "v": v * 2 ** 14,
        "doppler": doppler * 2 ** 32 / sample_rate,
        "rate": rate * to_rate,
    }
    bounds = {
        "range": 2.0 ** -18 * values["range"] + 2,
        "delay": 2.0 ** -18 * values["delay"] + 2,
        "u": 2,
        "v": 2,
        "doppler": 2.0 ** -16 * abs(values["doppler"]) + 4,
        "rate": 2.0 ** -14 * (abs(term_a) + abs(term_v)) * to_rate + 4,
    }
    return values, bounds


def within(seen, expected, bound, bits=32, wrap=False):
    diff = seen - expected
    if wrap:
        diff = (diff + 2 ** (bits - 1)) % 2 ** bits - 2 ** (bits - 1)
    return abs(diff) <= bound


# ---------------------------------------------------------------------------
# Handover scheduler, integer rules


def handover_past(geo_u, geo_range, geo_vel, boundary, t_g, margin):
    r = min(geo_range >> 4, 2 ** 16 - 1)
    dx = (geo_u * r) >> 10
    v = max(-2 ** 15, min(2 ** 15 - 1, geo_vel >> 12))
    dt = boundary - t_g
    adv = (v * dt * 687) >> 32
    return (adv - dx) > margin


def initial_roles(m0, n_beam):
    """(role, mast) per beam at INIT, None for no mast."""
    roles = [(2, m0), (3, m0 - 1 if m0 > 0 else None)]
    for k in range(2, n_beam):
        roles.append((1, m0 + k - 1))
    return roles


def scheduler_map(ahead, behind, spares, n_beam):
    """Map word: port 0 AHEAD, 1 BEHIND, 2 and 3 spares nearest first, tx on ports 0 and 1."""
    beams = [ahead, behind] + list(spares)
    word = 0
    for port in range(n_beam):
        word |= beams[port] << 2 * port | 1 << (8 + port) | beams[port] << (16 + 2 * port)
    word |= 0x3 << 24
    return word


# ---------------------------------------------------------------------------
# Tracker, float64 with the specification's bounds


class TrackerBeam:
    """One beam's loop with f_int, f_prop and r_loop kept as reals."""

    def __init__(self):
        self.restart()

    def restart(self):
        self.mode = 1
        self.f_int = 0.0
        self.f_prop = 0.0
        self.r_loop = 0.0
        self.t_int = None
        self.acq_sum = 0
        self.acq_n = 0

    def measure(self, phi_meas1, resid_freq, peak_detect, cfg):
        """Apply one measurement (after the f_int advance of its load)."""
        if not peak_detect:
            self.f_prop = 0.0
            return
        e = signed_int(phi_meas1, 16)
        resid = signed_int(resid_freq, 32)
        if self.mode == 1:
            self.acq_sum += resid
            self.acq_n += 1
            if self.acq_n >= 1 << cfg["acq_shift"]:
                m = self.acq_sum >> cfg["acq_shift"]
                self.f_int += m * 2.0 ** 24
                if abs(m) <= cfg["acq_thresh"]:
                    self.mode = 2
                self.acq_sum = 0
                self.acq_n = 0
            return
        # Tracking keeps the average, and leaves on an average beyond EXIT_THRESH
        self.acq_sum += resid
        self.acq_n += 1
        if self.acq_n >= 1 << cfg["acq_shift"]:
            m = self.acq_sum >> cfg["acq_shift"]
            self.acq_sum = 0
            self.acq_n = 0
            if abs(m) > cfg["exit_thresh"]:
                self.mode = 1
                self.f_prop = 0.0
                return
        self.f_int += e * cfg["ki"] * 2.0 ** 8
        self.f_prop = e * cfg["kp"] * 2.0 ** 8
        self.r_loop = max(-2 ** 31, min(2 ** 31 - 1, self.r_loop + e * cfg["kr"] / 2.0 ** 16))

    def load(self, ts, t_g, geo_doppler, geo_rate, measurement=None, cfg=None):
        """(F, R) of the load for timestamp ts, applying a measurement if given."""
        if self.t_int is None:
            self.t_int = ts
        dl = min(max(ts - self.t_int, 0), 2 ** 20 - 1)
        dg = min(max(ts - t_g, 0), 2 ** 20 - 1)
        self.f_int += self.r_loop * dl
        self.t_int = ts
        if measurement is not None:
            self.measure(*measurement, cfg)
        f_ext = geo_doppler * 2.0 ** 24 + geo_rate * dg + self.f_int + self.f_prop
        word = int(math.floor(f_ext / 2.0 ** 24 + 0.5)) % 2 ** 32
        rate = max(-2 ** 31, min(2 ** 31 - 1, geo_rate + int(math.floor(self.r_loop))))
        return word, rate


# ---------------------------------------------------------------------------
# Mast pass, the truth of the residual frequency test


class MastPass:
    """A train at constant speed passing a mast; times in samples from closest approach."""

    def __init__(self, speed, offset, height, carrier, sample_rate=400e6):
        self.speed = speed
        self.offset = offset
        self.height = height
        self.carrier = carrier
        self.sample_rate = sample_rate

    def geometry(self, samples):
        t = np.asarray(samples, dtype=float) / self.sample_rate
        dx = -self.speed * t
        lateral = math.hypot(self.offset, self.height)
        r = np.sqrt(dx * dx + lateral * lateral)
        return dx, r

    def doppler(self, samples):
        dx, r = self.geometry(samples)
        return self.speed * dx / r * self.carrier / C

    def doppler_rate(self, samples):
        dx, r = self.geometry(samples)
        lateral2 = r * r - dx * dx
        return -self.speed ** 2 * lateral2 / r ** 3 * self.carrier / C

    def peak_rate(self):
        return abs(float(self.doppler_rate([0])[0]))


def residual_rms(truth_hz, nco_hz):
    err = np.asarray(truth_hz) - np.asarray(nco_hz)
    err = err[~np.isnan(err)]
    return float(np.sqrt(np.mean(err * err))) if len(err) else float("nan")


# ---------------------------------------------------------------------------
# Register windows and the navigation state of one rst_n epoch


def decode(addr, params):
    """Decode an address of the navigation windows, None for every other address."""
    if addr in NAV_REGS:
        return ("nav", "reg", NAV_REGS[addr][0], addr)
    if addr in HO_REGS:
        return ("nav", "reg", HO_REGS[addr][0], addr)
    if 0x1000 <= addr < 0x2000:
        entry = (addr - 0x1000) >> 4
        if entry >= params.n_mast:
            return ("error",)
        return ("nav", "mast", entry, (addr >> 2) & 3)
    return None


class NavCheck:
    """A read whose value the specification bounds rather than fixes."""

    def __init__(self, event, name, expected, bound, wrap=False):
        self.event = event
        self.name = name
        self.expected = expected
        self.bound = bound
        self.wrap = wrap


class NavRegs:
    """Navigation registers, records, ticks and flags of one rst_n epoch."""

    def __init__(self, params, start, events):
        self.params = params
        self.start = start
        self.regs = {v[0]: v[2] for v in list(NAV_REGS.values()) + list(HO_REGS.values())}
        self.masks = {v[0]: v[3] for v in list(NAV_REGS.values()) + list(HO_REGS.values())}

        # TRK_EN bits of beams from N_BEAM on are reserved
        self.masks["HO_CFG"] &= ~(((0xF << params.n_beam) & 0xF) << 24)
        self.regs["HO_CFG"] &= self.masks["HO_CFG"]
        self.table = {}
        self.records = sorted((e.cycle, e.data) for e in events if e.kind == "NAV")
        self.checks = []
        self.errors = []
        self.auto_from = None
        self.auto_outputs = 0

        # Control-plane resets replayed from the writes, a running one ignores a new start
        self.ctl_resets = []
        end = start
        for event in events:
            if event.kind == "W" and event.addr == 0x014 and event.strb & 1 and event.data & 4:
                if event.cycle >= end:
                    self.ctl_resets.append(event.cycle)
                    end = event.cycle + RST_LEN

        # Replay state
        self.cursor = start - 1
        self.record_index = 0
        self.judge_held = None
        self.held = None
        self.pending = []
        self.reject_cnt = 0
        self.reject_times = []
        self.count_clears = [start]
        self.mast_cur = 0
        self.mast_changes = [(start, 0, start)]
        self.next_tick = start
        self.preds = []
        self.flag_changes = []
        self.stale = False
        self.alarm = False
        self.latched = None

    # Time

    def _ctl_running(self, cycle):
        for first in self.ctl_resets:
            if first <= cycle < first + RST_LEN:
                return True
        return False

    def _age(self, held, cycle):
        return held["age0"] + (cycle - held["cycle"])

    def advance(self, cycle, control):
        """Replay records, ticks and flags up to and including cycle."""
        cycle = min(cycle, control.stop)
        while self.cursor < cycle:
            c = self.cursor + 1
            self.cursor = c
            if c in self.ctl_resets:
                self._ctl_reset(c)
            if any(first + RST_LEN == c for first in self.ctl_resets):
                self.next_tick = c
            self._flags(c, control)
            if self.pending and self.pending[0][0] == c:
                self.held = self.pending.pop(0)[1]
            while self.record_index < len(self.records) and self.records[self.record_index][0] <= c:
                if self.records[self.record_index][0] == c:
                    self._record(c, self.records[self.record_index][1], control)
                self.record_index += 1
            if c == self.next_tick and not self._ctl_running(c):
                self._tick(c, control)
                self.next_tick = c + GEO_PERIOD

    def _ctl_reset(self, c):
        self.judge_held = None
        self.held = None
        self.pending = []
        self.mast_cur = self.regs["NAV_CTRL"] & 0xFF
        self.mast_changes.append((c, self.mast_cur, c + 1 + STATUS_SLACK))
        self.next_tick = None

    def _record(self, c, word, control):
        now = int(control.now_trace[c - control.start])
        if c == self.start or self._ctl_running(c) or any(first - 1 == c for first in
                                                           self.ctl_resets):
            if c == self.start or self._ctl_running(c):
                self.errors.append((c, "s_nav transfer while tready must be low"))
            return
        t_rec, p_rec, v_rec, a_rec = record_fields(word)
        reject = t_rec > now
        if self.judge_held is not None:
            held_ts = now - self._age(self.judge_held, c)
            reject = reject or t_rec < held_ts
        if reject:
            self.reject_cnt = min(COUNT_MAX, self.reject_cnt + 1)
            self.reject_times.append(c)
            control.hw_event(IRQ_NAV_REJECT, c + 1)
            return
        rec = {"cycle": c, "age0": now - t_rec, "p": p_rec, "v": v_rec, "a": a_rec}
        self.judge_held = rec
        self.pending.append((c + 2, rec))

    def _flags(self, c, control):
        held = self.held
        if held is None:
            stale = alarm = False
        else:
            age = self._age(held, c - 1)
            stale = age > self.regs["COAST_AGE"]
            alarm = age > self.regs["MAX_AGE"]
        if stale != self.stale or alarm != self.alarm:
            self.flag_changes.append((c, stale, alarm))
            if stale and not self.stale:
                control.hw_event(IRQ_NAV_STALE, c - 1)
            if alarm and not self.alarm:
                control.hw_event(IRQ_NAV_ALARM, c - 1)
        self.stale = stale
        self.alarm = alarm

    def _tick(self, c, control):
        held = self.held
        if held is None:
            return
        age = self._age(held, c)
        if age > self.regs["MAX_AGE"]:
            return
        rate = self.regs["SAMPLE_RATE"]
        pos, vel = extrapolate(held["p"], held["v"], held["a"], age, rate)
        now = int(control.now_trace[c - control.start])
        self.preds.append({"tick": c, "ts": now & 0xFFFFFFFF, "pos": pos, "vel": vel,
                           "acc": held["a"] / 2.0 ** 16})
        entry = self.table.get(self.mast_cur)
        if entry is not None and all(w is not None for w in entry):
            valid = entry[3] >> 31 & 1
            x = signed_int(entry[0], 32) / 2.0 ** 10
            if valid and self.mast_cur < self.params.n_mast - 1 and pos >= x:
                near = abs(pos - x) * 2 ** 10 < 2
                self.mast_cur += 1
                self.mast_changes.append((c + 1, self.mast_cur,
                                          c + L_GEO_MAX + 1 + STATUS_SLACK, near))

    # Register access

    def judge_write(self, where, event, control):
        if where[1] == "mast":
            return OKAY
        name = where[2]
        if name == "NAV_CTRL":
            value = merge(self.regs[name], event.data, event.strb, 0xFF)
            if value >= self.params.n_mast:
                return SLVERR
        if name == "HO_CTRL" and event.strb & 1 and event.data & 1:
            if not control.ctrl & CTRL_AUTO or self.params.n_beam < 3:
                return SLVERR
        return OKAY

    def apply_write(self, where, event, resp, cycle, control):
        if resp != OKAY:
            return
        if where[1] == "mast":
            entry, word = where[2], where[3]
            words = self.table.setdefault(entry, [None, None, None, None])
            old = words[word]
            if old is None:
                if event.strb & 0xF == 0xF:
                    words[word] = event.data & MAST_WORD_MASK[word]
            else:
                words[word] = merge(old, event.data, event.strb, MAST_WORD_MASK[word])
            return
        name = where[2]
        self.advance(cycle - 1, control)
        if name == "NAV_CTRL":
            self.regs[name] = merge(self.regs[name], event.data, event.strb, 0xFF)
            if event.strb & 2 and event.data & NAV_LOAD:
                self.mast_cur = self.regs[name] & 0xFF
                self.mast_changes.append((cycle, self.mast_cur, cycle + 1 + STATUS_SLACK))
            return
        if self.masks[name] and name != "HO_CTRL":
            self.regs[name] = merge(self.regs[name], event.data, event.strb, self.masks[name])
        if name == "HO_CTRL" and event.data & event.strb & 1:
            self.auto_from = cycle if self.auto_from is None else self.auto_from

    def auto(self, cycle):
        return self.auto_from is not None and cycle >= self.auto_from

    def count_clear(self, cycle):
        self.count_clears.append(cycle)

    def _reject_value(self, cycle):
        index = bisect.bisect_right(self.count_clears, cycle) - 1
        cleared = self.count_clears[index]
        count = sum(1 for t in self.reject_times if cleared < t + REJECT_LAG <= cycle)
        return min(count, COUNT_MAX)

    def _mast_value(self, cycle):
        value = None
        certain = True
        for change in self.mast_changes:
            first, mast, last = change[:3]
            if first <= cycle:
                if cycle < last:
                    certain = False
                value = mast
        return value if certain else None

    def _flag_value(self, cycle):
        stale = alarm = False
        for first, s, a in self.flag_changes:
            if first <= cycle:
                stale, alarm = s, a
        return stale, alarm

    def read(self, where, event, cycle, control):
        """(resp, value, mask) of a read that samples cycle; bounded values go to checks."""
        if where[1] == "mast":
            words = self.table.get(where[2])
            if words is None or words[where[3]] is None:
                return OKAY, 0, 0
            return OKAY, words[where[3]], 0xFFFFFFFF
        self.advance(cycle, control)
        name = where[2]
        if name in ("NAV_CTRL", "COAST_AGE", "MAX_AGE", "SAMPLE_RATE", "HO_CFG", "HO_MARGIN",
                    "TRK_GAIN", "TRK_CFG", "TRK_ACQ"):
            return OKAY, self.regs[name], 0xFFFFFFFF
        if name == "HO_CTRL":
            return (OKAY, 0, 0) if self.auto(cycle) else (OKAY, 0, 0xFFFFFFFF)
        if name == "NAV_STATUS":
            value = 0
            mask = 0xFFFFFFFF
            mast = self._mast_value(cycle)
            if mast is None:
                mask &= ~0xFF
            else:
                value |= mast & 0xFF
            flags = self._flag_value(cycle)
            if flags is None:
                mask &= ~0x300
            else:
                value |= int(flags[0]) << 8 | int(flags[1]) << 9
            held = self.held is not None
            recent = any(cycle - 3 <= p[0] <= cycle + 1 for p in self.pending) or any(
                abs(cycle - first) <= 2 or abs(cycle - first - RST_LEN) <= 2
                for first in self.ctl_resets)
            if recent:
                mask &= ~0x400
            value |= int(held) << 10
            count = self._reject_value(cycle)
            if count is None:
                mask &= ~0xFFFF0000
            else:
                value |= count << 16
            return OKAY, value, mask
        if name in ("PRED_POS", "PRED_VEL", "PRED_TS"):
            if name == "PRED_POS":
                self.latched = self._latch(cycle)
            latched = self.latched
            if latched == "open":
                self.checks.append(NavCheck(event, name, None, None))
                return OKAY, 0, 0
            if latched is None:
                return OKAY, 0, 0xFFFFFFFF
            if name == "PRED_TS":
                return OKAY, latched["ts"], 0xFFFFFFFF
            pos, vel = pred_words(latched["pos"], latched["vel"])
            expected = pos if name == "PRED_POS" else vel
            self.checks.append(NavCheck(event, name, expected, 1, wrap=True))
            return OKAY, 0, 0
        if name == "HO_STATUS":
            if self.auto(cycle):
                return OKAY, 0, 0
            flags = self._flag_value(cycle)
            if flags is None:
                return OKAY, 0, ~(1 << 29) & 0xFFFFFFFF
            return OKAY, int(flags[1]) << 29, 0xFFFFFFFF
        if name == "TRK_STATUS":
            return (OKAY, 0, 0) if self.auto(cycle) else (OKAY, 0, 0xFFFFFFFF)
        raise AssertionError(name)

    def _latch(self, cycle):
        """The prediction a PRED_POS read latches: dict, None for reset values, or open."""
        done = [p for p in self.preds if p["tick"] + L_GEO_MAX + 1 <= cycle]
        maybe = [p for p in self.preds if p["tick"] < cycle < p["tick"] + L_GEO_MAX + 1]
        if maybe:
            return "open"
        if any(first <= cycle for first in self.ctl_resets) and not done:
            return "open"
        return done[-1] if done else None

    def int_stat_mask(self, cycle):
        if not self.auto(cycle):
            return 0
        if getattr(self, "predicted_from", None) is not None and cycle >= self.predicted_from:
            return 0
        return IRQ_HANDOVER


# ---------------------------------------------------------------------------
# Comparison of the bounded reads


def compare(prediction, tally, log=None, show=20):
    if log is not None:
        spans = [(control.start, control.stop) for control, _ in prediction.epochs]
        for event in log.events:
            if event.kind == "NAV" and not any(a <= event.cycle <= b for a, b in spans):
                tally.fail(event.cycle, "s_nav transfer while rst_n is low", "none", "transfer")
    for nav in getattr(prediction, "nav_regs", []):
        if getattr(nav, "auto_unlogged", False):
            print("check: automatic mode from cycle %d without the command and generator logs: "
                  "%d receive outputs, the transmit samples and the beam-state reads after it "
                  "are unchecked" % (nav.auto_from, nav.auto_outputs))
            tally.fail(nav.auto_from, "automatic mode logs", "cmd.txt, gen.txt, discard.txt, trk.txt",
                       "missing")
        for at, what in nav.errors[:show]:
            tally.fail(at, what, "no transfer", "transfer")
        for check in nav.checks:
            event = check.event
            if check.expected is None:
                tally.skip("prediction reads during a tick's update")
                continue
            seen = signed_int(event.data, 32)
            if within(seen, check.expected, check.bound, wrap=check.wrap):
                tally.ok()
            else:
                tally.fail(event.cycle, "read %#06x %s" % (event.addr, check.name),
                           "%.2f within %s" % (check.expected, check.bound), "%d" % seen)


def read_nav_events(path):
    """nav.txt: each s_nav transfer as cycle, tready and the record."""
    import lsbf_model as model
    events = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            where = "%s:%d" % (path, number)
            if len(words) != 3:
                raise model.LogError("%s: expected cycle, tready and record" % where)
            cycle = model._hex(words[0], where)
            if model._hex(words[1], where) != 1:
                raise model.LogError("%s: s_nav_tready not 1 on a transfer" % where)
            events.append(model.Event("NAV", cycle, data=model._hex(words[2], where), line=number))
    return events


# ---------------------------------------------------------------------------
# Automatic mode: commands of the scheduler and tracker are not seen at the ports

# Interrupt bits that stay predictable in automatic mode
IRQ_KEPT_IN_AUTO = (1 << 5) | (1 << IRQ_NAV_STALE) | (1 << IRQ_NAV_ALARM) | (1 << IRQ_NAV_REJECT)
BEAM_STATE_READS = ("SHADOW_STATE", "BEAM_MAP", "NCO_FREQ", "NCO_RATE", "NCO_PHASE", "SEQ_STATUS",
                    "LATE_TS_LO", "LATE_TS_HI", "LATE_CMD", "LAST_INS_NOW_LO", "LAST_INS_NOW_HI",
                    "LAST_INS_T_LO", "LAST_INS_T_HI", "CANCEL_CNT", "OUT_SAT_CNT", "SHIFT0",
                    "SHIFT1", "INT_STAT")
STATE_WRITES = (0x064, 0x08C)


def release_auto(result, control, datapath, events, read_lag):
    """Leave what the scheduler and tracker change from automatic mode on to the bench's checks."""
    nav = control.nav
    if nav.auto_from is None or control.auto is not None:
        return
    nav.auto_unlogged = True
    first = nav.auto_from
    out = datapath.outputs
    if len(out["cycle"]):
        nav.auto_outputs = int(((out["cycle"] >= first) & ~out["unchecked"]).sum())
        out["unchecked"] = out["unchecked"] | (out["cycle"] >= first)
    for path in result.tx_paths:
        if path.control is control:
            path.outputs["unchecked"] = path.outputs["unchecked"] | (path.outputs["cycle"] >= first)
            path.maybe_out[first - path.start:] = True
    for read in control.reads:
        if read.event.cycle - read_lag < first:
            continue
        where = control.decode(read.event.addr)
        if read.note in BEAM_STATE_READS or where[0] == "coef":
            read.mask = IRQ_KEPT_IN_AUTO & read.mask if read.note == "INT_STAT" else 0
    ids = set()
    for event in events:
        if event.kind != "W" or event.cycle < first:
            continue
        where = control.decode(event.addr)
        if event.addr in STATE_WRITES or where[0] == "coef" or (
                len(where) > 1 and where[1] in ("SHIFT0", "SHIFT1")):
            ids.add(id(event))
    control.write_resp.update({key: None for key in ids})
    irq = control.interrupts.irq
    irq[max(first - control.start, 0):] = -1


def phase_pair_freqs(log, addr, first, last, read_lag=3, max_gap=400):
    """NCO frequency in Hz from pairs of NCO_PHASE reads of one beam close together."""
    reads = [e for e in log.events if e.kind == "R" and e.addr == addr and e.resp == OKAY
             and first <= e.cycle <= last]
    cycles = []
    freqs = []
    for a, b in zip(reads[:-1], reads[1:]):
        gap = b.cycle - a.cycle
        if 0 < gap <= max_gap:
            step = signed_int(b.data - a.data, 32)
            cycles.append((a.cycle + b.cycle) / 2.0 - read_lag)
            freqs.append(step / 2.0 ** 32 * 400e6 / gap)
    return np.array(cycles), np.array(freqs)


def measure_resid(words, where, tally, log=None, minimum_points=10):
    """MEASURE RESID_FREQ rms limit points [cycle0 speed offset carrier first last beam].

    The bench's figure comes from its channel model. With the scene given, the checker
    recomputes it from the logged NCO_PHASE reads and the mast pass of this model."""
    try:
        rms = float(words[1])
        limit = float(words[2])
        points = int(words[3])
    except (ValueError, IndexError):
        print("check: error: %s: malformed RESID_FREQ line" % where)
        tally.fail(-1, "MEASURE RESID_FREQ", "rms limit points", " ".join(words))
        return
    print("measure: RESID_FREQ %.2f Hz rms over %d points (target %.1f Hz)" % (rms, points, limit))
    if points < minimum_points or not math.isfinite(rms):
        tally.fail(-1, "MEASURE RESID_FREQ", "%d points at least" % minimum_points, points)
        return
    if rms > limit:
        tally.fail(-1, "MEASURE RESID_FREQ", "<= %.1f Hz" % limit, "%.2f Hz" % rms)
        return
    if log is None or len(words) < 11:
        tally.ok()
        return
    cycle0, speed, offset, carrier = int(words[4]), float(words[5]), float(words[6]), float(words[7])
    first, last, beam = int(words[8]), int(words[9]), int(words[10])
    scene = MastPass(speed, offset, 0.0, carrier)
    cycles, nco = phase_pair_freqs(log, 0x100 + 0x40 * beam + 0x08, first, last)
    truth = scene.doppler(cycles - cycle0)
    own = residual_rms(truth, nco)
    print("measure: RESID_FREQ recomputed from %d NCO phase pairs: %.2f Hz rms" % (len(nco), own))
    if len(nco) < minimum_points or not own <= limit:
        tally.fail(-1, "MEASURE RESID_FREQ (recomputed)", "<= %.1f Hz" % limit, "%.2f Hz" % own)
    elif abs(own - rms) > 0.05 * limit:
        tally.fail(-1, "MEASURE RESID_FREQ", "bench and checker agree", "%.2f, %.2f" % (rms, own))
    else:
        tally.ok()
