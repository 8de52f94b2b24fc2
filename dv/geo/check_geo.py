#!/usr/bin/env python3
"""Reference model of the geometry predictor: replay a bench log and check it."""

import bisect
import math
import sys
from collections import defaultdict

PERIOD = 400
C_LIGHT = 299792458.0
MAX_LATENCY = 200
M64 = (1 << 64) - 1
FIELD_MASK = [0xFFFFFFFF, 0x00FFFFFF, 0x00FFFFFF, 0x8FF3FFFF]
REG_RESET = {"start": 0, "coast": 4000000, "max": 40000000, "rate": 400000000}
INPUTS = ("T", "RSTN", "CTL", "FSREF", "BM")
# Tests whose predictions may leave the stated ranges, where only the saturation rule is checked
BEYOND_RANGE_TESTS = ("geo_limits",)
OFFSETS = {0xC0: "ctrl", 0xC4: "coast", 0xC8: "max", 0xCC: "rate", 0xD0: "status",
           0xD4: "pos", 0xD8: "vel", 0xDC: "ts"}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Result:
    def __init__(self):
        self.failures = 0
        self.checked = defaultdict(int)
        self.unchecked = defaultdict(int)
        self.worst = defaultdict(float)

    def fail(self, text):
        self.failures += 1
        if self.failures <= 40:
            print("check: FAIL " + text, flush=True)

    def ok(self, kind):
        self.checked[kind] += 1

    def compare(self, kind, seen, expect, bound, where):
        error = abs(seen - expect)
        self.worst[kind] = max(self.worst[kind], error / bound)
        if error > bound:
            self.fail(f"{where} {kind} {seen}, expected {expect:.3f} (bound {bound:.3f})")
        else:
            self.ok(kind)

    def field(self, kind, seen, value, bound, low, high, where, in_range=True):
        """Value beyond a limit by more than the bound must read as that limit."""
        if value > high + bound or value < low - bound:
            limit = high if value > high else low
            if seen != limit:
                self.fail(f"{where} {kind} {seen}, expected the limit {limit} (value {value:.1f})")
            else:
                self.ok(kind + " saturation")
        elif in_range:
            self.compare(kind, seen, min(max(value, low), high), bound, where)
        else:
            self.unchecked[kind] += 1


class Model:
    """Cycle-by-cycle state of the unit as the specification gives it."""

    def __init__(self, n_beam, n_mast, result):
        self.n_beam = n_beam
        self.n_mast = n_mast
        self.result = result
        self.regs = dict(REG_RESET)
        self.table = {}
        self.held = False
        self.age = 0
        self.record = (0, 0, 0)
        self.stale = False
        self.alarm = False
        self.step = 0
        self.index = 0
        self.reject_count = 0
        self.latch_vel = 0
        self.latch_ts = 0
        self.outputs = (0, 0, 0)
        self.judge = None
        self.ticks = []
        self.reads = []

    def entry(self, index):
        words = self.table.get(index)
        return None if words is None else list(words)

    def write_entry(self, index, word, data, mask):
        words = self.table.setdefault(index, [0, 0, 0, 0])
        mask &= FIELD_MASK[word]
        words[word] = (words[word] & ~mask) | (data & mask)


def main():
    logdir = sys.argv[1]
    with open(logdir + "/geo.log") as handle:
        lines = [line.split() for line in handle if line.strip()]
    if not lines or lines[0][0] != "CFG":
        print("check: FAIL log has no header")
        return 1
    n_beam, n_mast, test = int(lines[0][1]), int(lines[0][2]), lines[0][3]
    print(f"check: {test} N_BEAM={n_beam} N_MAST={n_mast}, {len(lines)} log lines", flush=True)
    result = Result()
    model = Model(n_beam, n_mast, result)

    # Sort the log by the cycle of each entry
    events = defaultdict(list)
    win_start = defaultdict(list)
    last = 0
    for fields in lines[1:]:
        # Outputs of the first cycle precede the first reset edge, so they are not defined
        if fields[0] not in INPUTS and int(fields[2 if fields[0] == "WIN" else 1]) == 0:
            continue
        if fields[0] == "WIN":
            win_start[int(fields[1])].append(fields)
            events[int(fields[2])].append(fields)
            last = max(last, int(fields[2]))
        else:
            events[int(fields[1])].append(fields)
            last = max(last, int(fields[1]))

    now = 0
    rst_n = 0
    prev_rst_n = 0
    ctl = 0
    fs_ref = 0
    prev_rate = REG_RESET["rate"]
    prev_fs_ref = 0
    beams = [(0, 0)] * n_beam
    flags_seen = None
    tready_seen = None
    expect_events = {"EVR": set(), "EVS": set(), "EVA": set()}
    seen_events = {"EVR": set(), "EVS": set(), "EVA": set()}
    geos = []
    loads = {}
    flag_errors = 0
    tready_errors = 0
    mast_accesses = []
    reset_cycles = []
    unit_reset_cycles = []

    for cycle in range(last + 1):
        here = events.get(cycle, [])
        prev_rst_n = rst_n
        jumped = False
        for fields in here:
            kind = fields[0]
            if kind == "T":
                now = int(fields[2])
                jumped = True
            elif kind == "RSTN":
                rst_n = int(fields[2])
            elif kind == "CTL":
                ctl = int(fields[2])
            elif kind == "FSREF":
                fs_ref = int(fields[2])
            elif kind == "BM":
                values = [int(x) for x in fields[2:]]
                beams = [(values[2 * b], values[2 * b + 1]) for b in range(n_beam)]
            elif kind in seen_events:
                seen_events[kind].add(cycle)
            elif kind == "LOAD":
                loads[cycle] = int(fields[2])
            elif kind == "FLAG":
                flags_seen = tuple(int(x) for x in fields[2:6])
            elif kind == "TRDY":
                tready_seen = int(fields[2])
            elif kind == "GEO":
                geos.append(fields)
        if cycle and not jumped:
            now = (now + 1) & M64
        if not rst_n:
            model.regs = dict(REG_RESET)
            model.reject_count = 0
            model.latch_vel = 0
            model.latch_ts = 0
            model.outputs = (0, 0, 0)
            reset_cycles.append(cycle)
        for fields in here:
            if fields[0] == "GEO":
                model.outputs = (int(fields[3]), int(fields[4]), int(fields[2]))
        in_reset = (not rst_n) or ctl
        rate_now = model.regs["rate"]
        if in_reset:
            unit_reset_cycles.append(cycle)

        # Flags and ready as they stand in this cycle
        expected = (int(model.stale), int(model.alarm), int(model.held), model.index)
        if flags_seen is not None and flags_seen != expected:
            flag_errors += 1
            if flag_errors <= 5:
                result.fail(f"[{cycle}] stale, alarm, held, index {flags_seen}, expected {expected}")
        ready = int(bool(rst_n and prev_rst_n and not ctl))
        if tready_seen is not None and tready_seen != ready:
            tready_errors += 1
            if tready_errors <= 5:
                result.fail(f"[{cycle}] s_nav_tready {tready_seen}, expected {ready}")

        # Register accesses are judged on the state of their first cycle
        for fields in win_start.get(cycle, []):
            check_access(model, fields, mast_accesses)

        # Judge the record taken in the previous cycle
        accept = None
        if model.judge is not None:
            take_now, stamp, fields = model.judge
            model.judge = None
            if not in_reset:
                later = stamp > take_now
                older = model.held and take_now - stamp > model.age - 1
                if later or older:
                    expect_events["EVR"].add(cycle + 1)
                else:
                    accept = (take_now - stamp + 2, fields)
        for fields in here:
            if fields[0] == "REC":
                model.judge = (now, int(fields[2]), fields)

        # Tick
        if not in_reset and model.step == 0:
            info = {"cycle": cycle, "predict": model.held and model.age <= model.regs["max"],
                    "age": model.age, "record": model.record, "now": now,
                    "index": model.index, "beams": list(beams), "rate": prev_rate,
                    "fs_ref": prev_fs_ref, "entries": [None] * n_beam}
            model.ticks.append(info)
            model.reads.append(info)

        # Entries read by ticks in flight
        for info in model.reads:
            offset = cycle - info["cycle"]
            if offset == 0:
                info["current"] = model.entry(model.index)
            elif offset <= n_beam:
                mast, valid = info["beams"][offset - 1]
                if valid and mast < n_mast:
                    info["entries"][offset - 1] = model.entry(mast)
        model.reads = [i for i in model.reads if cycle - i["cycle"] < n_beam]

        # Next state of record, flags and ticks
        stale = not in_reset and model.held and model.age > model.regs["coast"]
        alarm = not in_reset and model.held and model.age > model.regs["max"]
        if stale and not model.stale:
            expect_events["EVS"].add(cycle + 1)
        if alarm and not model.alarm:
            expect_events["EVA"].add(cycle + 1)
        model.stale, model.alarm = stale, alarm
        if in_reset:
            model.held = False
            model.age = 0
        elif accept is not None:
            model.held = True
            model.age = accept[0]
            model.record = tuple(int(x) for x in accept[1][3:6])
        elif model.held:
            model.age += 1
        model.step = 0 if in_reset else (model.step + 1) % PERIOD

        # Apply the writes acknowledged in this cycle, for the next one
        for fields in here:
            if fields[0] == "WIN":
                apply_write(model, fields, loads, cycle)

        # Reject count
        if not rst_n or any(f[0] == "CLR" for f in here):
            model.reject_count = 0
        elif cycle in seen_events["EVR"]:
            model.reject_count = min(model.reject_count + 1, 65535)

        # Mast index: reset, control reset, load, then the step of a finished prediction
        if not rst_n:
            model.index = 0
        elif ctl:
            model.index = model.regs["start"]
        elif cycle in loads:
            model.index = loads[cycle]
        else:
            for fields in events.get(cycle + 1, []):
                if fields[0] == "GEO":
                    info = match_tick(model.ticks, int(fields[2]))
                    if info is not None and decide_step(info, n_mast):
                        if any(info["cycle"] <= c <= cycle for c in loads):
                            result.ok("cancelled step")
                        else:
                            model.index += 1
                            result.ok("index step")

        prev_rate = rate_now
        prev_fs_ref = fs_ref

    if flag_errors:
        result.fail(f"{flag_errors} cycles with wrong flags or index")
    else:
        result.ok("flag cycles")
    if tready_errors:
        result.fail(f"{tready_errors} cycles with wrong s_nav_tready")
    else:
        result.ok("ready cycles")
    for kind, name in (("EVR", "reject"), ("EVS", "stale"), ("EVA", "alarm")):
        expect = {c for c in expect_events[kind] if c <= last}
        seen = seen_events[kind]
        if expect != seen:
            result.fail(f"{name} events unexpected at {sorted(seen - expect)[:5]}, "
                        f"missing at {sorted(expect - seen)[:5]}")
        else:
            result.ok(name + " event sets")

    check_mast_timing(model, mast_accesses, result)
    check_predictions(model, geos, reset_cycles, unit_reset_cycles, result,
                      test in BEYOND_RANGE_TESTS)

    for kind in sorted(result.checked):
        print(f"check: {result.checked[kind]} {kind} checks")
    for kind in sorted(result.unchecked):
        print(f"check: {result.unchecked[kind]} {kind} outputs outside the stated ranges "
              f"left unchecked")
    for kind in sorted(result.worst):
        print(f"check: largest {kind} error {result.worst[kind]:.3f} of its bound")
    if result.failures:
        print(f"check: {result.failures} failures")
        return 1
    print("check: passed")
    return 0


def check_access(model, fields, mast_accesses):
    result = model.result
    start, ack = int(fields[1]), int(fields[2])
    unit = fields[3]
    we, addr, wdata, wmask, rdata, err = (int(x) for x in fields[4:10])
    if unit == "nav":
        name = OFFSETS.get(addr & 0xFF)
        if ack - start != 1:
            result.fail(f"[{start}] nav access acknowledged after {ack - start} cycles")
        if name is None:
            result.fail(f"[{start}] nav access to unmapped offset {addr:#x}")
            return
        if we:
            bad = name == "ctrl" and \
                ((model.regs["start"] & ~wmask) | (wdata & wmask)) & 0xFF >= model.n_mast
            if err != int(bad):
                result.fail(f"[{start}] nav write {name} err {err}, expected {int(bad)}")
            else:
                result.ok("nav write")
            return
        status = model.index | int(model.stale) << 8 | int(model.alarm) << 9 | \
            int(model.held) << 10 | model.reject_count << 16
        value = {"ctrl": model.regs["start"], "coast": model.regs["coast"],
                 "max": model.regs["max"], "rate": model.regs["rate"], "status": status,
                 "pos": model.outputs[0] & 0xFFFFFFFF, "vel": model.latch_vel,
                 "ts": model.latch_ts}[name]
        if rdata != value or err:
            result.fail(f"[{start}] nav read {name} {rdata:#x} err {err}, expected {value:#x}")
        else:
            result.ok("nav read")
        if name == "pos":
            model.latch_vel = model.outputs[1] & 0xFFFFFFFF
            model.latch_ts = model.outputs[2] & 0xFFFFFFFF
        return
    entry = (addr >> 4) & 0xFF
    word = (addr >> 2) & 3
    if entry >= model.n_mast:
        if not err or ack - start != 2:
            result.fail(f"[{start}] entry {entry} beyond the table: err {err} after {ack - start}")
        else:
            result.ok("mast refusal")
        return
    if err:
        result.fail(f"[{start}] mast access to entry {entry} refused")
        return
    mast_accesses.append((start, ack))
    if not we:
        words = model.entry(entry)
        if words is not None and rdata != words[word]:
            result.fail(f"[{start}] mast read {entry}.{word} {rdata:#x}, expected {words[word]:#x}")
        elif words is not None:
            result.ok("mast read")


def apply_write(model, fields, loads, cycle):
    we, addr, wdata, wmask = (int(x) for x in fields[4:8])
    err = int(fields[9])
    if not we or err:
        return
    if fields[3] == "nav":
        name = OFFSETS.get(addr & 0xFF)
        if name in ("coast", "max", "rate"):
            model.regs[name] = (model.regs[name] & ~wmask) | (wdata & wmask)
        elif name == "ctrl":
            merged = ((model.regs["start"] & ~wmask) | (wdata & wmask)) & 0xFF
            model.regs["start"] = merged
            load = wmask >> 8 & 1 and wdata >> 8 & 1
            if load and loads.get(cycle) != merged:
                model.result.fail(f"[{cycle}] index load to {merged} missing")
            elif not load and cycle in loads:
                model.result.fail(f"[{cycle}] index load without LOAD")
        return
    model.write_entry((addr >> 4) & 0xFF, (addr >> 2) & 3, wdata, wmask)


def match_tick(ticks, stamp):
    for info in reversed(ticks):
        if info["now"] == stamp and info["predict"]:
            return info
    return None


def extrapolate(info):
    rate = float(info["rate"])
    tau = info["age"] / rate
    p_rec, v_rec, a_rec = info["record"]
    p, v, a = p_rec / 1024.0, v_rec / 65536.0, a_rec / 65536.0
    info["pos"] = p + v * tau + 0.5 * a * tau * tau
    info["pos_delta"] = v * tau + 0.5 * a * tau * tau
    info["vel"] = v + a * tau
    info["vel_delta"] = a * tau
    info["acc"] = a


def decide_step(info, n_mast):
    if "pos" not in info:
        extrapolate(info)
    entry = info.get("current")
    return bool(entry is not None and entry[3] >> 31 and info["index"] < n_mast - 1
                and info["pos"] >= signed(entry[0], 32) / 1024.0)


def check_mast_timing(model, accesses, result):
    reads = []
    for info in model.ticks:
        reads.append(info["cycle"])
        for b, (mast, valid) in enumerate(info["beams"]):
            if valid and mast < model.n_mast:
                reads.append(info["cycle"] + 1 + b)
    reads.sort()
    for start, ack in accesses:
        latency = ack - start
        lo = bisect.bisect_left(reads, start)
        met = lo < len(reads) and reads[lo] <= ack
        if latency < 3 or latency > 3 + model.n_beam + 1:
            result.fail(f"[{start}] mast access acknowledged after {latency} cycles")
        elif latency > 3 and not met:
            result.fail(f"[{start}] mast access waited {latency} cycles without meeting a read")
        else:
            result.ok("mast timing")


def check_predictions(model, geos, reset_cycles, unit_reset_cycles, result, beyond_range):
    n_beam = model.n_beam
    state = [[0] * 9 for _ in range(n_beam)]
    latencies = set()
    pending = [i for i in model.ticks if i["predict"]]
    position = 0
    previous_geo = -1
    for fields in geos:
        cycle = int(fields[1])
        stamp = int(fields[2])
        while position < len(pending) and pending[position]["now"] != stamp:
            skipped = pending[position]
            lo = bisect.bisect_left(unit_reset_cycles, skipped["cycle"])
            if not (lo < len(unit_reset_cycles) and unit_reset_cycles[lo] <= cycle):
                result.fail(f"[{skipped['cycle']}] tick made no prediction")
            position += 1
        if position == len(pending):
            result.fail(f"[{cycle}] prediction for {stamp} matches no tick")
            continue
        info = pending[position]
        position += 1
        latencies.add(cycle - info["cycle"])
        # A reset clears the outputs from the cycle after it
        lo = bisect.bisect_left(reset_cycles, max(previous_geo, 0))
        if lo < len(reset_cycles) and reset_cycles[lo] < cycle:
            state = [[0] * 9 for _ in range(n_beam)]
        previous_geo = cycle
        check_one(info, fields, state, result, beyond_range)
    checked = [i for i in pending if "pos" in i]
    if checked:
        longest = max(i["age"] / float(i["rate"]) for i in checked)
        farthest = max(abs(i["pos_delta"]) for i in checked)
        print(f"check: longest extrapolation {longest:.6f} s, {farthest:.3f} m", flush=True)
    if len(latencies) > 1 or any(lat > MAX_LATENCY for lat in latencies):
        result.fail(f"prediction latencies {sorted(latencies)}")
    elif latencies:
        print(f"check: {len(geos)} predictions, latency {min(latencies)} cycles", flush=True)
    if not geos:
        result.fail("no prediction was made")


def check_one(info, fields, state, result, beyond_range):
    cycle = int(fields[1])
    where = f"[{cycle}]"
    if "pos" not in info:
        extrapolate(info)
    rate = float(info["rate"])
    fs_ref = info["fs_ref"] / 2.0 ** 24
    settings_ok = (2.0 ** 24 <= rate <= 2.0 ** 32 - 1 and 2.0 ** -12 <= fs_ref <= 1.0
                   and info["age"] / rate < 64.0)
    train_ok = settings_ok and abs(info["vel"]) <= 256.0 and abs(info["acc"]) <= 64.0
    pos_out, vel_out = int(fields[3]), int(fields[4])
    pos = info["pos"] * 1024.0
    wrapped = pos_out - ((pos + 2 ** 31) % 2 ** 32 - 2 ** 31)
    if train_ok or not beyond_range:
        result.compare("position", wrapped + pos, pos,
                       1.0 + 2.0 ** -22 * abs(info["pos_delta"] * 1024), where)
    else:
        result.unchecked["position"] += 1
    result.field("velocity", vel_out, info["vel"] * 65536.0,
                 1.0 + 2.0 ** -22 * abs(info["vel_delta"] * 65536), -2.0 ** 31, 2.0 ** 31 - 1,
                 where, train_ok or not beyond_range)
    for b in range(len(state)):
        values = [int(x) for x in fields[6 + 9 * b:15 + 9 * b]]
        entry = info["entries"][b]
        ok = entry is not None and bool(entry[3] >> 31)
        if values[0] != int(ok):
            result.fail(f"{where} beam {b} ok {values[0]}, expected {int(ok)}")
            continue
        if not ok:
            if values[1:] != state[b][1:]:
                result.fail(f"{where} beam {b} without a mast changed its outputs")
            else:
                result.ok("held beam")
            continue
        state[b] = values
        x = signed(entry[0], 32) / 1024.0
        y = signed(entry[1], 24) / 1024.0
        h = signed(entry[2], 24) / 1024.0
        ratio = (entry[3] & 0xFFFF) / 2.0 ** 14
        dx = x - info["pos"]
        r = math.sqrt(dx * dx + y * y + h * h)
        in_range = train_ok and 2.0 <= r <= 2.0 ** 21
        if not in_range and not beyond_range:
            result.fail(f"{where} beam {b} outside the stated range (r {r:.1f} m)")
            continue
        u, v = dx / r, y / r
        fc_over_c = ratio * rate / fs_ref / C_LIGHT
        doppler = info["vel"] * u * fc_over_c * 2.0 ** 32 / rate
        term_a = info["acc"] * u
        term_c = info["vel"] ** 2 * (1.0 - u * u) / r
        scale = fc_over_c * 2.0 ** 56 / rate ** 2
        rate_word = (term_a - term_c) * scale
        delay = r * rate / C_LIGHT * 256.0
        at = f"{where} beam {b} (r {r:.2f} m, u {u:.5f})"
        if in_range:
            result.compare("u", values[1], u * 16384.0, 2.0, at)
            result.compare("v", values[2], v * 16384.0, 2.0, at)
        else:
            result.unchecked["u"] += 1
            result.unchecked["v"] += 1
        result.field("range", values[5], r * 1024.0, 2.0 ** -18 * r * 1024.0 + 2.0, 0.0,
                     2.0 ** 32 - 1, at, in_range)
        result.field("delay", values[6], delay, 2.0 ** -18 * delay + 2.0, 0.0, 2.0 ** 32 - 1, at,
                     in_range)
        result.field("doppler", values[7], doppler, 2.0 ** -16 * abs(doppler) + 4.0, -2.0 ** 31,
                     2.0 ** 31 - 1, at, in_range)
        result.field("rate", values[8], rate_word,
                     2.0 ** -14 * (abs(term_a) + abs(term_c)) * scale + 4.0, -2.0 ** 31,
                     2.0 ** 31 - 1, at, in_range)
        if values[3] != entry[3] & 0xFFFF or values[4] != entry[3] >> 16 & 3:
            result.fail(f"{where} beam {b} carrier or slot differ from the entry")
        else:
            result.ok("carrier and slot")


if __name__ == "__main__":
    sys.exit(main())
