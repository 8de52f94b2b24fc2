#!/usr/bin/env python3
# Landshut-BF log checker

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import adapt_model  # noqa: E402
import auto_model  # noqa: E402
import lsbf_model as model  # noqa: E402
import nav_model  # noqa: E402
import tx_model  # noqa: E402

SHOW = 20
KAISER_BETA = 20.0
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.skipped = {}
        self.mismatches = []

    def ok(self):
        self.passed += 1

    def fail(self, cycle, what, expected, seen):
        self.failed += 1
        self.mismatches.append((cycle, what, expected, seen))

    def skip(self, reason, count=1):
        if count:
            self.skipped[reason] = self.skipped.get(reason, 0) + count


def resp_name(resp):
    return RESP_NAMES.get(resp, str(resp))


# ---------------------------------------------------------------------------
# Time base lookups


class TagIndex:
    """Finds the cycle in which a tag was current, for latency figures."""

    def __init__(self, prediction):
        self.segments = []
        for control, _ in prediction.epochs:
            trace = control.now_trace.astype(np.int64)
            steps = np.nonzero(np.diff(trace) != 1)[0] + 1
            bounds = [0] + list(steps) + [len(trace)]
            for first, last in zip(bounds[:-1], bounds[1:]):
                self.segments.append(
                    (control.start + first, control.start + last - 1, int(trace[first])))

    def latency(self, cycles, tags):
        """Latency of each output, -1 where its tag never occurred before."""
        cycles = np.asarray(cycles, dtype=np.int64)
        tags = np.asarray(tags, dtype=np.uint64).astype(np.int64)
        result = np.full(len(cycles), -1, dtype=np.int64)
        for first, last, now in self.segments:
            source = first + (tags - now)
            hit = (source >= first) & (source <= last) & (source <= cycles)
            result = np.where(hit, cycles - source, result)
        return result


# ---------------------------------------------------------------------------
# Comparisons


def compare_outputs(log, prediction, tally):
    n_beam = log.params.n_beam
    parts = [out for out in prediction.outputs if len(out["cycle"])]
    keys = ("cycle", "port", "tuser", "tid", "data", "unchecked", "tid_unchecked")
    if parts:
        pred = {key: np.concatenate([p[key] for p in parts]) for key in keys}
    else:
        pred = {key: np.zeros(0, dtype=np.int64) for key in keys}
    seen = log.outputs
    tag_index = TagIndex(prediction)

    # Unchecked input cycles over the whole log
    ambiguous = np.zeros(log.end + 1, dtype=bool)
    for _, datapath in prediction.epochs:
        first = datapath.start
        ambiguous[first:first + datapath.length] = datapath.out_amb[:log.end + 1 - first]

    bad_port = seen["port"] >= n_beam
    for i in np.nonzero(bad_port)[0][:SHOW]:
        tally.fail(int(seen["cycle"][i]), "m_beam port %d" % seen["port"][i],
                   "port below %d" % n_beam, "sample")
    tally.failed += max(0, int(bad_port.sum()) - SHOW)

    pred_key = pred["cycle"].astype(np.int64) * n_beam + pred["port"]
    seen_key = seen["cycle"].astype(np.int64) * n_beam + seen["port"]
    unique, counts = np.unique(seen_key, return_counts=True)
    for key in unique[counts > 1][:SHOW]:
        tally.fail(int(key // n_beam), "m_beam port %d" % (key % n_beam),
                   "one sample", "several samples in one cycle")

    _, pi, si = np.intersect1d(pred_key, seen_key, return_indices=True)

    # Samples present in both
    unchecked = pred["unchecked"][pi].astype(bool)
    tally.skip("outputs whose inputs met a static setting change", int(unchecked.sum()))
    tag_bad = pred["tuser"][pi] != seen["tuser"][si]
    data_bad = pred["data"][pi] != seen["data"][si]
    tid_checked = ~pred["tid_unchecked"][pi].astype(bool)
    tally.skip("tid fields during a MAST_IDX change",
               int((~tid_checked & ~unchecked).sum()))
    tid_bad = (pred["tid"][pi] != seen["tid"][si]) & tid_checked
    bad = (tag_bad | data_bad | tid_bad) & ~unchecked
    tally.passed += int((~bad & ~unchecked).sum())
    for j in np.nonzero(bad)[0]:
        p, s = pi[j], si[j]
        cycle = int(seen["cycle"][s])
        port = int(seen["port"][s])
        if tag_bad[j]:
            lat = tag_index.latency([cycle], [seen["tuser"][s]])[0]
            tally.fail(cycle, "m_beam port %d tuser" % port,
                       "%#x" % int(pred["tuser"][p]),
                       "%#x (latency %s)" % (int(seen["tuser"][s]),
                                             lat if lat >= 0 else "unknown"))
        elif data_bad[j]:
            tally.fail(cycle, "m_beam port %d tuser %#x tdata" % (port, int(pred["tuser"][p])),
                       "%08x" % int(pred["data"][p]), "%08x" % int(seen["data"][s]))
        else:
            tally.fail(cycle, "m_beam port %d tuser %#x tid" % (port, int(pred["tuser"][p])),
                       "%04x" % int(pred["tid"][p]), "%04x" % int(seen["tid"][s]))

    # Predicted but not seen
    missing = np.ones(len(pred_key), dtype=bool)
    missing[pi] = False
    skip = missing & pred["unchecked"].astype(bool)
    tally.skip("outputs that may or may not appear", int(skip.sum()))
    for j in np.nonzero(missing & ~skip)[0]:
        tally.fail(int(pred["cycle"][j]), "m_beam port %d" % pred["port"][j],
                   "sample tuser %#x" % int(pred["tuser"][j]), "none")

    # Seen but not predicted
    extra = np.ones(len(seen_key), dtype=bool)
    extra[si] = False
    extra &= ~bad_port
    source = seen["cycle"] - model.L_RX
    inside = (source >= 0) & (source <= log.end)
    maybe = np.zeros(len(seen_key), dtype=bool)
    maybe[inside] = ambiguous[source[inside]]
    tally.skip("outputs that may or may not appear", int((extra & maybe).sum()))
    lat = tag_index.latency(seen["cycle"], seen["tuser"])
    for j in np.nonzero(extra & ~maybe)[0]:
        tally.fail(int(seen["cycle"][j]), "m_beam port %d" % seen["port"][j], "none",
                   "sample tuser %#x (latency %s)" % (
                       int(seen["tuser"][j]), lat[j] if lat[j] >= 0 else "unknown"))
    return tag_index


def compare_writes(prediction, tally):
    for event, resp in prediction.writes:
        if resp is None:
            tally.skip("write responses to addresses the specification leaves open")
        elif resp == "none":
            tally.fail(event.cycle, "write %#06x" % event.byte_addr,
                       "no response while rst_n is low", resp_name(event.resp))
        elif resp != event.resp:
            tally.fail(event.cycle, "write %#06x data %#x strb %x" % (
                event.byte_addr, event.data, event.strb), resp_name(resp), resp_name(event.resp))
        else:
            tally.ok()


def compare_reads(prediction, tally):
    for read in prediction.reads:
        event = read.event
        label = "read %#06x%s" % (event.byte_addr, " " + read.note if read.note else "")
        if read.resp is None:
            tally.skip("reads of addresses the specification leaves open")
            continue
        if read.resp == "none":
            tally.fail(event.cycle, label, "no response while rst_n is low",
                       resp_name(event.resp))
            continue
        if read.resp != event.resp:
            tally.fail(event.cycle, label, resp_name(read.resp), resp_name(event.resp))
            continue
        if read.mask == 0:
            tally.skip("read data not fixed at the sampled cycle")
        elif read.mask != 0xFFFFFFFF:
            tally.skip("read data bits not fixed at the sampled cycle")
        unknown = getattr(event, "unknown", 0)
        if unknown & read.mask:
            tally.fail(event.cycle, label, "%08x (mask %08x)" % (read.value, read.mask),
                       "%08x with unknown bits %08x" % (event.data, unknown))
        elif (event.data ^ read.value) & read.mask:
            tally.fail(event.cycle, label, "%08x (mask %08x)" % (read.value, read.mask),
                       "%08x" % event.data)
        else:
            tally.ok()


def compare_irq(log, prediction, tally):
    seen = np.zeros(log.end + 1, dtype=np.int8)
    level = 0
    last = 0
    for event in log.events:
        if event.kind != "IRQ":
            continue
        cycle = min(event.cycle, log.end + 1)
        seen[last:cycle] = level
        level = 1 if event.value else 0
        last = cycle
    seen[last:] = level
    expected = prediction.irq
    changes = set(np.nonzero(np.diff(seen))[0] + 1)
    known = expected >= 0
    predicted = np.nonzero(known[1:] & known[:-1] & (np.diff(expected) != 0))[0] + 1
    changes.update(predicted.tolist())
    for cycle in sorted(changes):
        if expected[cycle] < 0:
            tally.skip("irq edges inside an event's allowed window")
        elif expected[cycle] != seen[cycle]:
            tally.fail(int(cycle), "irq", int(expected[cycle]), int(seen[cycle]))
        else:
            tally.ok()

    # A level that differs away from any edge
    wrong = (expected >= 0) & (expected != seen)
    reported = {m[0] for m in tally.mismatches if m[1] == "irq"}
    runs = np.nonzero(np.diff(np.concatenate([[0], wrong.astype(np.int8)])) == 1)[0]
    for cycle in runs:
        if int(cycle) not in reported:
            tally.fail(int(cycle), "irq level", int(expected[cycle]), int(seen[cycle]))


# ---------------------------------------------------------------------------
# Measurements


def sfdr(samples_i, samples_q):
    """SFDR in dBc of a complex tone, Kaiser window."""
    signal = np.asarray(samples_i, float) + 1j * np.asarray(samples_q, float)
    count = len(signal)
    window = np.kaiser(count, KAISER_BETA)
    power = np.abs(np.fft.fft(signal * window)) ** 2
    carrier = int(np.argmax(power))
    lobe = int(np.ceil(np.sqrt(1 + (KAISER_BETA / np.pi) ** 2))) + 1
    spurs = power.copy()
    for offset in range(-lobe, lobe + 1):
        spurs[(carrier + offset) % count] = 0
    spur = spurs.max()
    if spur <= 0:
        return float("inf"), carrier
    return 10 * np.log10(power[carrier] / spur), carrier


def run_measures(log, tally, tag_index):
    for words, where in log.measures:
        name = words[0]
        if name == "SFDR":
            try:
                port, first_tag, count = (int(w) for w in words[1:4])
                minimum = float(words[4])
            except (ValueError, IndexError):
                print("check: error: %s: malformed SFDR line" % where)
                tally.fail(-1, "MEASURE SFDR", "port first_tag count min_dbc", " ".join(words))
                continue
            out = log.outputs
            rows = np.nonzero(out["port"] == port)[0]
            rows = rows[np.argsort(out["cycle"][rows], kind="stable")]
            starts = np.nonzero(out["tuser"][rows] == np.uint64(first_tag))[0]
            if not len(starts) or starts[0] + count > len(rows):
                print("measure: SFDR port %d from tag %d: fewer than %d samples" % (
                    port, first_tag, count))
                tally.fail(-1, "MEASURE SFDR port %d" % port, "%d samples" % count, "fewer")
                continue
            take = rows[starts[0]:starts[0] + count]
            si, sq = model.unpack_sample(out["data"][take])
            figure, carrier = sfdr(si, sq)
            print("measure: SFDR port %d tags %d+%d = %.1f dBc (carrier bin %d, min %.1f)" % (
                port, first_tag, count, figure, carrier, minimum))
            if figure < minimum:
                tally.fail(-1, "MEASURE SFDR port %d" % port, ">= %.1f dBc" % minimum,
                           "%.1f dBc" % figure)
            else:
                tally.ok()
        elif name == "LATENCY":
            try:
                value = int(words[1])
            except (ValueError, IndexError):
                tally.fail(-1, "MEASURE LATENCY", "a number", " ".join(words))
                continue
            out = log.outputs
            lat = tag_index.latency(out["cycle"], out["tuser"])
            if not len(lat):
                print("measure: LATENCY no outputs")
                tally.fail(-1, "MEASURE LATENCY", value, "no outputs")
                continue
            print("measure: LATENCY min %d max %d over %d samples (expected %d)" % (
                lat.min(), lat.max(), len(lat), value))
            wrong = np.nonzero(lat != value)[0]
            if len(wrong):
                j = wrong[0]
                tally.fail(int(out["cycle"][j]), "MEASURE LATENCY", value,
                           "%d on %d samples" % (lat[j], len(wrong)))
            else:
                tally.ok()
        elif name == "TX_LATENCY":
            tx_model.measure_latency(words, where, log, tally)
        elif name == "TX_CHECKED_ALL":
            txlog = getattr(log, "tx", None)
            total = len(txlog.out_cycle) if txlog is not None else 0
            matched = getattr(txlog, "matched", 0) if txlog is not None else 0
            print("measure: TX_CHECKED_ALL %d of %d m_elem samples bit-exact" % (matched, total))
            if total == 0 or matched != total:
                tally.fail(-1, "MEASURE TX_CHECKED_ALL", "every m_elem sample bit-exact",
                           "%d of %d" % (matched, total))
            else:
                tally.ok()
        elif name == "RESID_FREQ":
            nav_model.measure_resid(words, where, tally, log)
        elif name in adapt_model.MEASURES or name in auto_model.MEASURES:
            pass
        else:
            print("check: error: %s: unknown measurement %s" % (where, name))
            tally.fail(-1, "MEASURE", "SFDR, LATENCY, TX_LATENCY, TX_CHECKED_ALL or RESID_FREQ", name)


# ---------------------------------------------------------------------------


def check(folder):
    import stream_check
    if stream_check.needs_windows(folder):
        return stream_check.check(folder)
    tally = Tally()
    started = time.time()
    print("check: reading %s" % folder)
    try:
        log = model.read_log(folder)
    except (model.LogError, OSError) as error:
        print("check: error: %s" % error)
        print("check: 0 passed, 1 failed")
        return 1
    traffic = int(np.count_nonzero(log.valid))
    print("check: %s seed %s: %d cycles, %d cycles with element samples, "
          "%d events, %d output samples" % (
              log.extra.get("TEST", "?"), log.extra.get("SEED", "?"), log.end + 1,
              traffic, len(log.events), len(log.outputs["cycle"])))
    if len(log.valid) < log.end:
        print("check: error: in.txt ends at cycle %d, before END %d" % (
            len(log.valid) - 1, log.end))
        print("check: 0 passed, 1 failed")
        return 1

    print("check: running the model")
    prediction = model.predict(log)
    print("check: model done in %.1f s, %d epochs" % (
        time.time() - started, len(prediction.epochs)))

    print("check: comparing output samples")
    tag_index = compare_outputs(log, prediction, tally)
    compared_outputs = tally.passed + tally.failed
    print("check: comparing register accesses and irq")
    compare_writes(prediction, tally)
    compare_reads(prediction, tally)
    compare_irq(log, prediction, tally)
    if getattr(log, "tx", None) is not None:
        print("check: comparing transmit samples")
        tx_model.compare(log, log.tx, prediction, prediction.tx_paths, tally)
    nav_model.compare(prediction, tally, log)
    auto_model.compare(prediction, tally, log)
    run_measures(log, tally, tag_index)
    adapt_model.check_log(log, prediction, tally, folder)

    for reason, count in sorted(tally.skipped.items()):
        print("check: unchecked %d %s" % (count, reason))
    if traffic and compared_outputs == 0:
        print("check: error: element traffic was logged but no output could be compared")
        tally.failed += 1
    if tally.mismatches:
        print("check: first mismatches (cycle in decimal and hex, item, expected, seen)")
        for cycle, what, expected, seen in sorted(tally.mismatches, key=lambda m: m[0])[:SHOW]:
            where = "%d (%xh)" % (cycle, cycle) if cycle >= 0 else "-"
            print("check:   %s %s: expected %s, seen %s" % (where, what, expected, seen))
    print("check: done in %.1f s" % (time.time() - started))
    print("check: %d passed, %d failed" % (tally.passed, tally.failed))
    return 1 if tally.failed else 0


def main(argv):
    if len(argv) != 2:
        print("usage: check.py LOGDIR")
        return 2
    return check(argv[1])


if __name__ == "__main__":
    sys.exit(main(sys.argv))
