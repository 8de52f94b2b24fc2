# Landshut-BF check of long logs, window by window

import itertools
import os
import time

import numpy as np

import adapt_model
import auto_model
import check as checker
import lsbf_model as model
import nav_model
import tx_model

# Cycles of samples predicted at once, and the rows read before and after a window so that the
# skew line, the taps, the pre-rotation lag and the setting changes around it see their inputs
WINDOW = 1 << 18
MARGIN = 512
TAIL = 2 * model.L_RX + model.SKEW_MAX
CHUNK = 1 << 15


def window_cycles():
    value = os.environ.get("LSBF_CHECK_WINDOW")
    return int(value) if value else WINDOW


def needs_windows(folder):
    """Whether a log is longer than one window, from the END line of its events."""
    path = os.path.join(folder, "ev.txt")
    end = None
    try:
        with open(path, "rb") as handle:
            handle.seek(0, os.SEEK_END)
            size = handle.tell()
            handle.seek(max(size - 4096, 0))
            for line in handle.read().decode(errors="replace").splitlines():
                words = line.split()
                if len(words) == 2 and words[1] == "END":
                    end = int(words[0], 16)
    except (OSError, ValueError):
        return False
    return end is not None and end + 1 > window_cycles()


# Hexadecimal digit values by ASCII code, 255 for any other character
DIGITS = np.full(256, 255, dtype=np.uint8)
for _code, _value in zip(b"0123456789abcdef", range(16)):
    DIGITS[_code] = _value
for _code, _value in zip(b"ABCDEF", range(10, 16)):
    DIGITS[_code] = _value


def hex_column(tokens, where):
    """Values of a column of hexadecimal tokens, at most 16 digits each."""
    if not tokens:
        return np.zeros(0, dtype=np.uint64)
    width = max(len(t) for t in tokens)
    if width > 16:
        raise model.LogError("%s: a field of more than 16 digits" % where)
    if min(len(t) for t in tokens) != width:
        tokens = [t.rjust(width, "0") for t in tokens]
    codes = np.frombuffer("".join(tokens).encode("ascii", "replace"), dtype=np.uint8)
    digits = DIGITS[codes].reshape(len(tokens), width)
    if (digits == 255).any():
        raise model.LogError("%s: a field is not hexadecimal" % where)
    value = np.zeros(len(tokens), dtype=np.uint64)
    for k in range(width):
        value = value * np.uint64(16) + digits[:, k].astype(np.uint64)
    return value


def read_table(handle, fields, path, number):
    """The next lines of a log as a table of values, with the line count read."""
    lines = list(itertools.islice(handle, CHUNK))
    if not lines:
        return None, 0
    tokens = "".join(lines).split()
    where = "%s:%d" % (path, number + 1)
    if len(tokens) != fields * len(lines):
        for offset, line in enumerate(lines):
            if len(line.split()) != fields:
                raise model.LogError("%s:%d: expected %d fields, found %d" % (
                    path, number + offset + 1, fields, len(line.split())))
    columns = [hex_column(tokens[k::fields], where) for k in range(fields)]
    return np.stack(columns, axis=1), len(lines)


class RowStream:
    """A log with one line a cycle (in.txt, tx.txt), read forward in rows of cycles."""

    def __init__(self, path, heads, width):
        self.path = path
        self.handle = open(path)
        self.heads = heads
        self.width = width
        self.first = 0
        self.head_rows = np.zeros((0, heads), dtype=np.int64)
        self.data_rows = np.zeros((0, width), dtype=np.int64)
        self.number = 0
        self.done = False
        self.count = 0
        self.traffic = 0

    def _read(self):
        table, lines = read_table(self.handle, self.heads + self.width, self.path, self.number)
        if table is None:
            self.done = True
            return
        expected = self.first + len(self.head_rows)
        cycles = table[:, 0].astype(np.int64)
        wrong = np.nonzero(cycles != expected + np.arange(len(cycles)))[0]
        if len(wrong):
            raise model.LogError("%s:%d: cycle %d where %d was expected" % (
                self.path, self.number + int(wrong[0]) + 1, cycles[wrong[0]],
                expected + int(wrong[0])))
        self.number += lines
        table = table.astype(np.int64)
        self.head_rows = np.concatenate([self.head_rows, table[:, :self.heads]])
        self.data_rows = np.concatenate([self.data_rows, table[:, self.heads:]])
        self.count += len(table)
        if self.heads > 1:
            self.traffic += int(np.count_nonzero(table[:, 1]))

    def rows(self, low, high):
        """Heads and data of cycles low to high, fewer where the log ends."""
        if low < self.first:
            raise AssertionError("rows read backwards")
        self._drop(low)
        while not self.done and self.first + len(self.head_rows) <= high:
            self._read()
            self._drop(low)
        count = max(0, min(high - low + 1, self.first + len(self.head_rows) - low))
        return self.head_rows[:count], self.data_rows[:count]

    def _drop(self, low):
        """Forget the rows before low, which no later window needs."""
        drop = min(max(low - self.first, 0), len(self.head_rows))
        self.head_rows = self.head_rows[drop:]
        self.data_rows = self.data_rows[drop:]
        self.first += drop

    def close(self):
        self.handle.close()


class LineStream:
    """A log with lines sorted by cycle (out.txt, elem.txt), read forward up to a cycle."""

    def __init__(self, path, fields):
        self.path = path
        self.handle = open(path)
        self.fields = fields
        self.number = 0
        self.table = np.zeros((0, fields), dtype=np.uint64)
        self.done = False
        self.count = 0
        self.last_cycle = -1

    def upto(self, limit):
        """Rows of the lines whose cycle is below limit (every line when limit is None)."""
        while not self.done and (limit is None or not len(self.table)
                                 or int(self.table[-1, 0]) < limit):
            table, lines = read_table(self.handle, self.fields, self.path, self.number)
            if table is None:
                self.done = True
                break
            cycles = table[:, 0].astype(np.int64)
            order = np.concatenate([[self.last_cycle], cycles])
            if (np.diff(order) < 0).any():
                bad = int(np.nonzero(np.diff(order) < 0)[0][0])
                raise model.LogError("%s:%d: cycle out of order" % (self.path,
                                                                    self.number + bad + 1))
            self.last_cycle = int(cycles[-1])
            self.number += lines
            self.table = np.concatenate([self.table, table])
        if limit is None:
            taken, self.table = self.table, self.table[:0]
        else:
            split = int(np.searchsorted(self.table[:, 0].astype(np.int64), limit, side="left"))
            taken, self.table = self.table[:split], self.table[split:]
        self.count += len(taken)
        return taken

    def close(self):
        self.handle.close()


class Length:
    """Stands for a whole-log array where only its length is used."""

    def __init__(self, length):
        self.length = length

    def __len__(self):
        return self.length


class WindowView:
    """What the comparisons read of a datapath: the kept rows of one window."""

    def __init__(self, start, length, out_amb):
        self.start = start
        self.length = length
        self.out_amb = out_amb
        self.outputs = model.empty_outputs()
        self.outputs["unchecked"] = np.zeros(0, dtype=bool)


class Counters:
    """Counter events of the kept rows of every window."""

    def __init__(self, control):
        self.control = control
        self.parts = {}

    def add(self, counts, offset, rows):
        for name, (sure, maybe) in counts.items():
            for index in range(sure.shape[1]):
                store = self.parts.setdefault((name, index), ([], []))
                store[0].append(np.nonzero(sure[rows, index])[0] + offset)
                store[1].append(np.nonzero(maybe[rows, index])[0] + offset)

    def counter(self, name, index):
        sure, maybe = self.parts.get((name, index), ([], []))
        sure = np.concatenate(sure) if sure else np.zeros(0, dtype=np.int64)
        maybe = np.concatenate(maybe) if maybe else np.zeros(0, dtype=np.int64)
        return model.CounterTrack(sure, maybe, self.control.count_clears)


def read_light(folder):
    """params.txt, ev.txt, nav.txt and the automatic-mode logs, without the sample logs."""
    for name in ("params.txt", "in.txt", "ev.txt", "out.txt"):
        if not os.path.isfile(os.path.join(folder, name)):
            raise model.LogError("%s missing" % os.path.join(folder, name))
    values, measures = model.read_params(os.path.join(folder, "params.txt"))
    if "SAMPLES_UNTIL" in values:
        raise model.LogError("%s: SAMPLES_UNTIL is no longer written" % folder)
    params = model.Params.from_dict(values)
    events = model.read_events(os.path.join(folder, "ev.txt"))
    ends = [e.cycle for e in events if e.kind == "END"]
    if not ends:
        raise model.LogError("%s: no END line" % os.path.join(folder, "ev.txt"))
    log = model.Log(params, np.zeros(0), np.zeros((0, params.n_elem)), events, None, max(ends),
                    values)
    log.measures = measures
    try:
        log.auto = auto_model.AutoLog.read(folder, params.n_beam, params.n_elem)
    except (auto_model.AutoLogError, OSError) as error:
        raise model.LogError(str(error))
    log.has_tx = values.get("LOG_TX") == "1"
    if log.has_tx:
        log.events.extend(nav_model.read_nav_events(os.path.join(folder, "nav.txt")))
        log.events.sort(key=lambda e: e.cycle)
    return log


def output_rows(rows):
    return {
        "cycle": rows[:, 0].astype(np.int64),
        "port": rows[:, 1].astype(np.int64),
        "tuser": rows[:, 2].astype(np.uint64),
        "tid": rows[:, 3].astype(np.int64),
        "data": rows[:, 4].astype(np.int64),
    }


def window_outputs(outputs, low, high):
    """Predicted outputs whose samples were presented in cycles low to high - 1."""
    source = outputs["cycle"] - model.L_RX
    keep = (source >= low) & (source < high)
    return {key: value[keep] for key, value in outputs.items()}


def run_epoch(log, folder, first, last, events, streams, prediction, tally, size):
    params = log.params
    control = model.ControlModel(params, first, last, events)
    if log.auto is not None:
        control.auto = auto_model.AutoState(log.auto, first, last)
    control.run()
    control.nav.advance(control.stop, control)
    if control.auto is not None:
        auto_model.finish(control, params, events)
        prediction.auto.append(control.auto)
    prediction.nav_regs.append(control.nav)

    length = last - first + 1
    sat_sure = np.zeros(length, dtype=bool)
    sat_maybe = np.zeros(length, dtype=bool)
    counters = Counters(control)
    settings = tx_model.TxSettings(params, control, events) if log.has_tx else None
    phase0 = None
    view_amb = np.zeros(length, dtype=bool)
    windows = 0
    low = first
    while low <= last:
        high = min(low + size, last + 1)
        row_first = max(first, low - MARGIN)
        row_last = min(last, high - 1 + TAIL)
        heads, data = streams["in"].rows(row_first, row_last)
        valid = heads[:, 1] if len(heads) else np.zeros(0, dtype=np.int64)
        datapath = model.Datapath(params, control, valid, data, stop=row_last, first=row_first,
                                  base=row_first, phase0=phase0)
        datapath.out_stop = last
        datapath.run()
        kept = slice(low - row_first, high - row_first)
        sat_sure[low - first:high - first] = datapath.sat_events[0][kept]
        sat_maybe[low - first:high - first] = datapath.sat_events[1][kept]
        counters.add(datapath.counts, low, kept)
        view_amb[low - first:high - first] = datapath.out_amb[kept]

        # Receive outputs of the window against the lines logged for it
        limit = high + model.L_RX if high <= last else last + 1
        seen = output_rows(streams["out"].upto(limit))
        view = WindowView(low, high - low, datapath.out_amb[kept])
        part = model.Prediction()
        part.outputs = [window_outputs(datapath.outputs, low, high)]
        part.epochs = [(control, view)]
        shim = model.Log(params, np.zeros(0), np.zeros((0, params.n_elem)), [], seen, log.end)
        checker.compare_outputs(shim, part, tally)
        prediction.output_count += len(part.outputs[0]["cycle"])
        prediction.seen_count += len(seen["cycle"])

        # Transmit path of the window
        if log.has_tx:
            tx_heads, tx_data = streams["tx"].rows(row_first, row_last)
            txlog = tx_model.TxLog(tx_heads[:, 1] if len(tx_heads) else np.zeros(0, np.int64),
                                   tx_heads[:, 2] if len(tx_heads) else np.zeros(0, np.int64),
                                   tx_data, None, None, None)
            path = tx_model.TxPath(params, control, datapath, events, txlog, stop=row_last,
                                   first=row_first, base=row_first, settings=settings,
                                   keep=(low, high))
            path.run()
            path.ready = path.ready[kept]
            path.ready_seen = path.ready_seen[kept]
            path.ready_amb = path.ready_amb[kept]
            path.maybe_out = path.maybe_out[kept]
            source = path.outputs["source"]
            inside = (source >= low) & (source < high)
            path.outputs = {key: value[inside] for key, value in path.outputs.items()}
            path.start = low
            path.length = high - low
            limit = high + tx_model.L_TX if high <= last else last + 1
            elem = streams["elem"].upto(limit).astype(np.int64)
            logged = min(streams["tx"].count, high)
            shim_tx = tx_model.TxLog(Length(logged), None, None, elem[:, 0], elem[:, 1],
                                     elem[:, 2:])
            tx_model.compare(shim, shim_tx, None, [path], tally)
            prediction.tx_matched += getattr(shim_tx, "matched", 0)
            prediction.tx_seen += len(elem)

        # Carry the NCO phases into the next window
        next_first = max(first, high - MARGIN)
        if high <= last:
            phase0 = datapath.phase[next_first - row_first].copy()
        windows += 1
        print("check: window %d, cycles %d to %d done" % (windows, low, high - 1), flush=True)
        low = high

    control.interrupts.bulk_events(model.IRQ_RX_SAT, sat_sure, sat_maybe)
    if control.auto is not None and control.nav.auto_from is not None:
        auto_model.open_irq(control, control.nav.auto_from)
    elif control.auto is not None:
        auto_model.open_correlator_irq(control)
    control.interrupts.run()

    # Register reads that need the counters or the interrupt pass
    for event, _, name, index, cycle in control.deferred:
        if name == "INT_STAT":
            value, mask = control.interrupts.status(cycle)
            mask &= ~control.adapt.int_stat_mask(cycle)
            mask &= ~control.nav.int_stat_mask(cycle)
            control.reads.append(model.ReadPrediction(event, model.OKAY, value, mask, name))
            continue
        value = counters.counter(name, index).value(cycle)
        if value is None:
            control.reads.append(model.ReadPrediction(event, model.OKAY, 0, 0, name))
        else:
            control.reads.append(model.ReadPrediction(event, model.OKAY, value, 0xFFFFFFFF,
                                                      name))
    whole = WindowView(first, length, view_amb)
    nav_model.release_auto(prediction, control, whole, events, model.READ_LAG)
    for event in events:
        if event.kind == "W":
            prediction.writes.append((event, control.write_resp.get(id(event))))
    prediction.reads.extend(control.reads)
    prediction.epochs.append((control, whole))
    prediction.irq[first:last + 1] = control.interrupts.irq[:last - first + 1]
    return windows


def check(folder):
    """Check a log longer than one window. Returns the exit code."""
    tally = checker.Tally()
    started = time.time()
    size = window_cycles()
    print("check: reading %s window by window (%d cycles a window)" % (folder, size))
    try:
        log = read_light(folder)
        streams = {"in": RowStream(os.path.join(folder, "in.txt"), 2, log.params.n_elem),
                   "out": LineStream(os.path.join(folder, "out.txt"), 5)}
        if log.has_tx:
            streams["tx"] = RowStream(os.path.join(folder, "tx.txt"), 3, log.params.n_beam)
            streams["elem"] = LineStream(os.path.join(folder, "elem.txt"), log.params.n_elem + 2)
    except (model.LogError, OSError) as error:
        print("check: error: %s" % error)
        print("check: 0 passed, 1 failed")
        return 1
    print("check: %s seed %s: %d cycles, %d events" % (
        log.extra.get("TEST", "?"), log.extra.get("SEED", "?"), log.end + 1, len(log.events)))

    prediction = model.Prediction()
    prediction.irq = np.zeros(log.end + 1, dtype=np.int8)
    prediction.output_count = 0
    prediction.seen_count = 0
    prediction.tx_matched = 0
    prediction.tx_seen = 0
    windows = 0
    try:
        for first, last, events in model.epochs_of(log):
            windows += run_epoch(log, folder, first, last, events, streams, prediction, tally,
                                 size)
        rest = streams["out"].upto(None)
        for row in rest[:checker.SHOW]:
            tally.fail(int(row[0]), "m_beam port %d" % row[1], "none", "sample after the last epoch")
    except model.LogError as error:
        print("check: error: %s" % error)
        tally.fail(-1, "log", "readable", str(error))
    if streams["in"].count < log.end:
        tally.fail(-1, "in.txt", "a line for every cycle to END %d" % log.end,
                   "%d lines" % streams["in"].count)
    print("check: model and output comparison done in %.1f s over %d windows: %d predicted and "
          "%d logged m_beam samples, %d m_elem samples" % (
              time.time() - started, windows, prediction.output_count, prediction.seen_count,
              prediction.tx_seen))
    if streams["in"].traffic and prediction.seen_count + prediction.output_count == 0:
        print("check: error: element traffic was logged but no output could be compared")
        tally.failed += 1

    # Outside every epoch the block refuses accesses
    inside = set()
    for first, last, events in model.epochs_of(log):
        inside.update(id(e) for e in events)
    for event in log.events:
        if event.kind == "W" and id(event) not in inside:
            prediction.writes.append((event, "none"))
        if event.kind == "R" and id(event) not in inside:
            prediction.reads.append(model.ReadPrediction(event, "none"))

    print("check: comparing register accesses and irq")
    checker.compare_writes(prediction, tally)
    checker.compare_reads(prediction, tally)
    checker.compare_irq(log, prediction, tally)
    nav_model.compare(prediction, tally, log)
    auto_model.compare(prediction, tally)
    for words, where in log.measures:
        if words[0] == "RESID_FREQ":
            nav_model.measure_resid(words, where, tally, log)
        elif words[0] in auto_model.INTERVAL_MEASURES:
            auto_model.measure_intervals(words, prediction, tally)
        else:
            tally.fail(-1, "MEASURE %s" % words[0], "a measurement of a log within one window",
                       where)
    for stream in streams.values():
        stream.close()

    for reason, count in sorted(tally.skipped.items()):
        print("check: unchecked %d %s" % (count, reason))
    if tally.mismatches:
        print("check: first mismatches (cycle in decimal and hex, item, expected, seen)")
        for cycle, what, expected, seen in sorted(tally.mismatches, key=lambda m: m[0])[
                :checker.SHOW]:
            where = "%d (%xh)" % (cycle, cycle) if cycle >= 0 else "-"
            print("check:   %s %s: expected %s, seen %s" % (where, what, expected, seen))
    print("check: done in %.1f s" % (time.time() - started))
    print("check: %d passed, %d failed" % (tally.passed, tally.failed))
    return 1 if tally.failed else 0
