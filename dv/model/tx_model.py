# Landshut-BF transmit path model

import os

import numpy as np

import lsbf_model as model

# Fixed timing of the transmit path
L_TX = model.L_TX
LATENCY_LIMIT = 48
# The sample presented at n is rotated by phi[n - ROT_LAG]
ROT_LAG = 15
# INT_STAT.TX_UNDERFLOW reads 1 this many cycles after the cycle of the underflow
UNDERFLOW_SET = 2

# Formats
ROT_SHIFT = 17
CAL_FRAC = 16

IRQ_TX_UNDERFLOW = 7


# ---------------------------------------------------------------------------
# Logs


def read_tx_inputs(path, n_beam):
    """tx.txt: every cycle, the tready mask, the tvalid mask and each port's data."""
    ready = []
    valid = []
    data = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            where = "%s:%d" % (path, number)
            if len(words) != n_beam + 3:
                raise model.LogError("%s: expected %d fields, found %d" % (
                    where, n_beam + 3, len(words)))
            cycle = model._hex(words[0], where)
            if cycle != len(ready):
                raise model.LogError("%s: cycle %d where %d was expected" % (
                    where, cycle, len(ready)))
            ready.append(model._hex(words[1], where))
            valid.append(model._hex(words[2], where))
            data.append([model._hex(w, where) for w in words[3:]])
    return (np.array(ready, dtype=np.int64), np.array(valid, dtype=np.int64),
            np.array(data, dtype=np.int64).reshape(len(ready), n_beam))


def read_elem_outputs(path, n_elem):
    """elem.txt: each cycle with an m_elem sample, the tvalid mask and every element's data."""
    cycles = []
    valid = []
    data = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            where = "%s:%d" % (path, number)
            if len(words) != n_elem + 2:
                raise model.LogError("%s: expected %d fields, found %d" % (
                    where, n_elem + 2, len(words)))
            cycles.append(model._hex(words[0], where))
            valid.append(model._hex(words[1], where))
            data.append([model._hex(w, where) for w in words[2:]])
    return (np.array(cycles, dtype=np.int64), np.array(valid, dtype=np.int64),
            np.array(data, dtype=np.int64).reshape(len(cycles), n_elem))


class TxLog:
    def __init__(self, ready, valid, data, out_cycle, out_valid, out_data):
        self.ready = ready
        self.valid = valid
        self.data = data
        self.out_cycle = out_cycle
        self.out_valid = out_valid
        self.out_data = out_data


def read_tx_log(folder, params):
    tx = os.path.join(folder, "tx.txt")
    elem = os.path.join(folder, "elem.txt")
    for path in (tx, elem):
        if not os.path.isfile(path):
            raise model.LogError("%s missing" % path)
    ready, valid, data = read_tx_inputs(tx, params.n_beam)
    out_cycle, out_valid, out_data = read_elem_outputs(elem, params.n_elem)
    return TxLog(ready, valid, data, out_cycle, out_valid, out_data)


def write_tx_log(folder, txlog, n_beam, n_elem):
    with open(os.path.join(folder, "tx.txt"), "w") as handle:
        for cycle in range(len(txlog.ready)):
            words = ["%08x" % (int(v) & 0xFFFFFFFF) for v in txlog.data[cycle]]
            handle.write("%x %x %x %s\n" % (cycle, txlog.ready[cycle], txlog.valid[cycle],
                                            " ".join(words)))
    with open(os.path.join(folder, "elem.txt"), "w") as handle:
        for row, cycle in enumerate(txlog.out_cycle):
            words = ["%08x" % (int(v) & 0xFFFFFFFF) for v in txlog.out_data[row]]
            handle.write("%x %x %s\n" % (cycle, txlog.out_valid[row], " ".join(words)))


# ---------------------------------------------------------------------------
# Arithmetic


def round_shift(value, shift):
    """Round half up by an arithmetic shift, elementwise over shift."""
    value = np.asarray(value, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    return (value + half) >> shift


def prerotate(vi, vq, cos, sin, conj):
    """Rotate by +phi, or by -phi where conj is set, 18 bits without saturation."""
    sin = np.where(conj, -sin, sin)
    ri = vi * cos - vq * sin
    rq = vq * cos + vi * sin
    return round_shift(ri, ROT_SHIFT), round_shift(rq, ROT_SHIFT)


def spread_beam(wi, wq, coef_i, coef_q):
    """Partial sums of one beam over a block of cycles.

    wi, wq have shape (cycles + N_TAP - 1,) with the N_TAP - 1 older samples
    first, coef_i, coef_q shape (N_ELEM, N_TAP). Returns (cycles, N_ELEM).
    """
    n_tap = coef_i.shape[1]
    cycles = wi.shape[0] - (n_tap - 1)
    acc_i = np.zeros((cycles, coef_i.shape[0]), dtype=np.int64)
    acc_q = np.zeros((cycles, coef_i.shape[0]), dtype=np.int64)
    for k in range(n_tap):
        rows = slice(n_tap - 1 - k, n_tap - 1 - k + cycles)
        tap_i = wi[rows, None]
        tap_q = wq[rows, None]
        acc_i += tap_i * coef_i[None, :, k] - tap_q * coef_q[None, :, k]
        acc_q += tap_q * coef_i[None, :, k] + tap_i * coef_q[None, :, k]
    return acc_i, acc_q


def beam_gain(acc, mant, shift):
    """Scale a beam's partial sum by its transmit mantissa and shift."""
    return round_shift(acc * mant, shift)


def calibrate(si, sq, cal_i, cal_q):
    """Per-element calibration, rounding and saturation to 16 bits."""
    pi = si * cal_i - sq * cal_q
    pq = si * cal_q + sq * cal_i
    ri = round_shift(pi, CAL_FRAC)
    rq = round_shift(pq, CAL_FRAC)
    oi = model.saturate(ri, 16)
    oq = model.saturate(rq, 16)
    return oi, oq, (oi != ri) | (oq != rq)


# ---------------------------------------------------------------------------
# Settings of one epoch


class TxSettings:
    """Transmit settings of one rst_n epoch, replayed from the accepted writes."""

    def __init__(self, params, control, events, stop=None):
        n_beam = params.n_beam
        n_elem = params.n_elem
        start = control.start
        self.params = params
        self.start = start
        self.length = (control.stop if stop is None else stop) - start + 1
        self.tx_en = [(start, 0)]
        self.tx_resets = [start]
        self.tx_conj = [[(start, 0)] for _ in range(n_beam)]
        self.cal_i = [[(start, 0x10000)] for _ in range(n_elem)]
        self.cal_q = [[(start, 0)] for _ in range(n_elem)]

        ctrl = 0
        reset_end = start + model.RST_LEN
        beam_cfg = [0] * n_beam
        cal_i = [0x10000] * n_elem
        cal_q = [0] * n_elem
        for event in events:
            if event.kind != "W":
                continue
            resp = control.write_resp.get(id(event))
            if resp != model.OKAY:
                continue
            where = control.decode(event.addr)
            cycle = event.cycle
            if where[0] == "global" and where[1] == "CTRL":
                new = model.merge(ctrl, event.data, event.strb, 0x6)
                if (new ^ ctrl) & 2:
                    self.tx_en.append((cycle, new >> 1 & 1))
                ctrl = new
            elif where[0] == "global" and where[1] == "RESET":
                bits = event.data & model.strobe_mask(event.strb)
                if bits & 2 and cycle >= reset_end:
                    self.tx_resets.append(cycle)
                    reset_end = cycle + model.RST_LEN
            elif where[0] == "beam" and where[1] == "BEAM_CFG":
                beam = where[2]
                new = model.merge(beam_cfg[beam], event.data, event.strb, model.BEAM_CFG_MASK)
                if (new ^ beam_cfg[beam]) & 1:
                    self.tx_conj[beam].append((cycle, new & 1))
                beam_cfg[beam] = new
            elif where[0] == "elem" and where[1] in ("TX_CAL_I", "TX_CAL_Q"):
                elem = where[2]
                store, series = ((cal_i, self.cal_i) if where[1] == "TX_CAL_I"
                                 else (cal_q, self.cal_q))
                new = model.merge(store[elem], event.data, event.strb, model.GAIN_MASK)
                if new != store[elem]:
                    series[elem].append((cycle, new))
                store[elem] = new

    def per_cycle(self, series, reset):
        return model.fill_one(self.length, self.start, reset,
                              [(c, v) for c, v in series[1:]])


# ---------------------------------------------------------------------------
# Transmit path of one epoch


class TxPath:
    """Predicts tready and every m_elem sample of one rst_n epoch."""

    def __init__(self, params, control, datapath, events, txlog, stop=None, first=None, base=0,
                 settings=None, keep=None, resolve=False):
        self.params = params
        self.seen = None
        if resolve and txlog.out_cycle is not None:
            self.seen = (txlog.out_cycle, txlog.out_data)
        self.control = control
        self.datapath = datapath
        self.start = control.start if first is None else first
        self.stop = control.stop if stop is None else stop
        self.length = self.stop - self.start + 1
        self.out_stop = self.stop if first is None else control.stop
        self.keep = keep
        if settings is None:
            settings = TxSettings(params, control, events, self.stop)
        else:
            settings.start = self.start
            settings.length = self.length
        self.settings = settings
        length = self.length
        have = max(0, min(base + len(txlog.ready), self.stop + 1) - self.start)
        self.ready_seen = np.zeros(length, dtype=np.int64)
        self.valid_in = np.zeros(length, dtype=np.int64)
        self.data_in = np.zeros((length, params.n_beam), dtype=np.int64)
        rows = slice(self.start - base, self.start - base + have)
        self.ready_seen[:have] = txlog.ready[rows]
        self.valid_in[:have] = txlog.valid[rows]
        self.data_in[:have] = txlog.data[rows]

    def run(self):
        params = self.params
        c = self.control
        s = self.settings
        n_beam = params.n_beam
        n_elem = params.n_elem
        n_tap = params.n_tap
        length = self.length
        start = self.start
        cycles = np.arange(length)
        ports = np.arange(n_beam)

        # Path out of reset and enabled
        in_reset = np.zeros(length, dtype=bool)
        for cycle in s.tx_resets:
            at = cycle - start
            in_reset[max(at, 0):max(at + model.RST_LEN, 0)] = True
        tx_en = s.per_cycle(s.tx_en, 0).astype(bool)
        self.ready = ~in_reset & tx_en
        self.ready_amb = np.zeros(length, dtype=bool)

        # Samples taken, zero when not valid
        taken = (self.valid_in[:, None] >> ports) & 1 == 1
        taken &= self.ready[:, None]
        ui, uq = model.unpack_sample(self.data_in)
        ui = np.where(taken, ui, 0)
        uq = np.where(taken, uq, 0)

        # Inverse map of each sample's own tag
        map_word = model.fill_settings(length, start, model.mask_map(model.MAP_RESET, n_beam),
                                       [(smp, None, w) for smp, w in c.map_changes])
        tx_map = (map_word[:, None] >> (16 + 2 * ports)) & 3
        tx_en_port = (map_word[:, None] >> (24 + ports)) & 1 == 1

        # One underflow event per cycle with an enabled port not valid
        self.underflow = self.ready & (tx_en_port & ~taken).any(axis=1)
        for at in np.nonzero(self.underflow)[0]:
            cycle = int(at) + start
            if self.keep is not None and not self.keep[0] <= cycle < self.keep[1]:
                continue
            c.interrupts.event(IRQ_TX_UNDERFLOW, cycle, cycle + UNDERFLOW_SET,
                               cycle + UNDERFLOW_SET)
        vi = np.zeros((length, n_beam), dtype=np.int64)
        vq = np.zeros((length, n_beam), dtype=np.int64)
        for port in range(n_beam):
            for beam in range(n_beam):
                sel = tx_en_port[:, port] & (tx_map[:, port] == beam)
                vi[:, beam] = np.where(sel, ui[:, port], vi[:, beam])
                vq[:, beam] = np.where(sel, uq[:, port], vq[:, beam])

        # Pre-rotation by each beam's NCO, phase tags before rst_n at 0
        phase = np.zeros((length, n_beam), dtype=np.int64)
        phase[ROT_LAG:] = self.datapath.phase[:length - ROT_LAG]
        cos, sin = model.cordic_sincos(phase)
        conj = np.stack([s.per_cycle(s.tx_conj[b], 0) for b in range(n_beam)], axis=1) == 1
        wi, wq = prerotate(vi, vq, cos, sin, conj)

        # Spreader, per bank segment of each beam, with the beam's transmit gain
        si = np.zeros((length, n_elem), dtype=np.int64)
        sq = np.zeros((length, n_elem), dtype=np.int64)
        for beam in range(n_beam):
            segments = c.bank_segments[beam]
            pad_i = np.concatenate([np.zeros(n_tap - 1, dtype=np.int64), wi[:, beam]])
            pad_q = np.concatenate([np.zeros(n_tap - 1, dtype=np.int64), wq[:, beam]])
            words = c.bank_shift_words[beam]
            for index, (first, coef, _) in enumerate(segments):
                last = segments[index + 1][0] if index + 1 < len(segments) else start + length
                lo = max(first - start, 0)
                hi = min(last - start, length)
                if hi <= lo:
                    continue
                word = words[index][1]
                mant = word >> 16 & 0xFF
                gain_shift = word >> 8 & 0x1F
                coef_i = model.signed(coef[:, :, 0], 18)
                coef_q = model.signed(coef[:, :, 1], 18)
                acc_i, acc_q = spread_beam(pad_i[lo:hi + n_tap - 1], pad_q[lo:hi + n_tap - 1],
                                           coef_i, coef_q)
                si[lo:hi] += beam_gain(acc_i, mant, gain_shift)
                sq[lo:hi] += beam_gain(acc_q, mant, gain_shift)

        # Sum over beams, calibration, rounding, saturation
        si = model.saturate(si, 18)
        sq = model.saturate(sq, 18)
        raw_i = np.stack([s.per_cycle(s.cal_i[e], 0x10000) for e in range(n_elem)], axis=1)
        raw_q = np.stack([s.per_cycle(s.cal_q[e], 0) for e in range(n_elem)], axis=1)
        cal_i = model.signed(raw_i, 18)
        cal_q = model.signed(raw_q, 18)
        self.cal_i = cal_i
        self.cal_q = cal_q
        oi, oq, sat = calibrate(si, sq, cal_i, cal_q)

        # Samples in flight at a static setting change may use either value
        self.w_alt = {}
        for beam in range(n_beam):
            changes = self.changes(s.tx_conj[beam])
            for row in sorted(model.window_rows(changes, start, length, L_TX)):
                values = model.in_flight_values(changes, row + start, int(conj[row, beam]), L_TX)
                found = []
                for value in values:
                    ri, rq = prerotate(vi[row, beam], vq[row, beam], cos[row, beam],
                                       sin[row, beam], value == 1)
                    if (int(ri), int(rq)) not in found:
                        found.append((int(ri), int(rq)))
                if len(found) > 1:
                    self.w_alt[row, beam] = found
        self.cal_alt = {}
        for elem in range(n_elem):
            changes_i = self.changes(s.cal_i[elem])
            changes_q = self.changes(s.cal_q[elem])
            rows = (model.window_rows(changes_i, start, length, L_TX)
                    | model.window_rows(changes_q, start, length, L_TX))
            for row in sorted(rows):
                values_i = model.in_flight_values(changes_i, row + start, raw_i[row, elem].item(),
                                                  L_TX)
                values_q = model.in_flight_values(changes_q, row + start, raw_q[row, elem].item(),
                                                  L_TX)
                if len(values_i) > 1 or len(values_q) > 1:
                    self.cal_alt[row, elem] = [
                        (model.signed_int(gi, 18), model.signed_int(gq, 18))
                        for gi in values_i for gq in values_q]
        amb = np.zeros(length, dtype=bool)
        for row, _ in self.w_alt:
            amb[row:row + n_tap] = True
        for row, _ in self.cal_alt:
            amb[row] = True
        self.wi = wi
        self.wq = wq

        # A transmit reset drops the samples in flight
        dropped = np.zeros(length, dtype=bool)
        for cycle in s.tx_resets[1:]:
            at = cycle - start
            dropped[max(at + 1 - L_TX, 0):max(at + model.RST_LEN, 0)] = True

        # Outputs of samples taken while the path was ready
        rows = np.nonzero(self.ready & ~dropped & (cycles + start + L_TX <= self.out_stop))[0]
        data = model.pack_sample(oi[rows], oq[rows])
        unchecked = amb[rows]
        if self.seen is not None:
            unchecked = self.resolve(rows, data, amb)
        self.outputs = {
            "cycle": rows + start + L_TX,
            "source": rows + start,
            "data": data,
            "unchecked": unchecked | self.ready_amb[rows],
            "sat": sat[rows],
        }
        self.maybe_out = self.ready_amb.copy()

    @staticmethod
    def changes(series):
        """Cycles and values of a setting's changes after its reset value."""
        return [cycle for cycle, _ in series[1:]], [value for _, value in series[1:]]

    def resolve(self, rows, data, amb):
        """Choose for every output open to choice the candidates that the logged beat shows.

        Fills data in place and returns the unchecked flags, set only where a sample has too many
        states to search.
        """
        params = self.params
        c = self.control
        n_elem = params.n_elem
        n_beam = params.n_beam
        n_tap = params.n_tap
        start = self.start
        unchecked = np.zeros(len(rows), dtype=bool)
        out_cycle, out_data = self.seen
        order = np.argsort(out_cycle, kind="stable")
        sorted_cycles = np.asarray(out_cycle, dtype=np.int64)[order]

        def lookup(cycle):
            at = int(np.searchsorted(sorted_cycles, cycle))
            if at < len(sorted_cycles) and sorted_cycles[at] == cycle:
                return np.asarray(out_data[order[at]], dtype=np.int64)
            return None

        by_row = {}
        for row, beam in self.w_alt:
            by_row.setdefault(row, []).append(beam)

        chain = model.ChoiceChain()
        last = None
        for at in np.nonzero(amb[rows])[0].tolist():
            row = int(rows[at])
            if last != row - 1:
                chain.reset()
            last = row
            names = [(src, beam) for src in range(row - n_tap + 1, row + 1)
                     for beam in sorted(by_row.get(src, ()))]
            options = [self.w_alt[name] for name in names]

            # Each beam's share at the default taps, and each candidate's change to it
            fixed = np.zeros(n_elem, dtype=np.int64), np.zeros(n_elem, dtype=np.int64)
            moving = {}
            for beam in range(n_beam):
                index = model.segment_index(c.bank_segments[beam], row + start)
                coef = c.bank_segments[beam][index][1]
                word = c.bank_shift_words[beam][index][1]
                mant = word >> 16 & 0xFF
                gain_shift = word >> 8 & 0x1F
                coef_i = model.signed(coef[:, :, 0], 18)
                coef_q = model.signed(coef[:, :, 1], 18)
                acc_i = np.zeros(n_elem, dtype=np.int64)
                acc_q = np.zeros(n_elem, dtype=np.int64)
                for k in range(min(n_tap, row + 1)):
                    ui = int(self.wi[row - k, beam])
                    uq = int(self.wq[row - k, beam])
                    acc_i += ui * coef_i[:, k] - uq * coef_q[:, k]
                    acc_q += uq * coef_i[:, k] + ui * coef_q[:, k]
                deltas = []
                for i, ((src, named), values) in enumerate(zip(names, options)):
                    if named != beam:
                        continue
                    k = row - src
                    di = np.array([v[0] for v in values], dtype=np.int64) - self.wi[src, beam]
                    dq = np.array([v[1] for v in values], dtype=np.int64) - self.wq[src, beam]
                    change_i = di[:, None] * coef_i[None, :, k] - dq[:, None] * coef_q[None, :, k]
                    change_q = dq[:, None] * coef_i[None, :, k] + di[:, None] * coef_q[None, :, k]
                    deltas.append((i, change_i, change_q))
                if deltas:
                    moving[beam] = (acc_i, acc_q, mant, gain_shift, deltas)
                else:
                    fixed[0][:] += beam_gain(acc_i, mant, gain_shift)
                    fixed[1][:] += beam_gain(acc_q, mant, gain_shift)
            cals = [self.cal_alt.get((row, elem), [(int(self.cal_i[row, elem]),
                                                    int(self.cal_q[row, elem]))])
                    for elem in range(n_elem)]
            logged = lookup(row + start + L_TX)

            def evaluate(choice):
                sum_i = np.repeat(fixed[0][None, :], len(choice), axis=0)
                sum_q = np.repeat(fixed[1][None, :], len(choice), axis=0)
                for acc_i, acc_q, mant, gain_shift, deltas in moving.values():
                    part_i = np.repeat(acc_i[None, :], len(choice), axis=0)
                    part_q = np.repeat(acc_q[None, :], len(choice), axis=0)
                    for i, change_i, change_q in deltas:
                        part_i = part_i + change_i[choice[:, i]]
                        part_q = part_q + change_q[choice[:, i]]
                    sum_i = sum_i + beam_gain(part_i, mant, gain_shift)
                    sum_q = sum_q + beam_gain(part_q, mant, gain_shift)
                zi = model.saturate(sum_i, 18)
                zq = model.saturate(sum_q, 18)
                words = []
                for elem in range(n_elem):
                    gains = np.array(cals[elem], dtype=np.int64)
                    oi, oq, _ = calibrate(zi[:, elem, None], zq[:, elem, None],
                                          gains[None, :, 0], gains[None, :, 1])
                    words.append(model.pack_sample(oi, oq))
                return words

            def score(choice):
                words = evaluate(choice)
                if logged is None:
                    return np.ones(len(choice), dtype=bool), np.full(len(choice), n_elem)
                hits = np.zeros(len(choice), dtype=np.int64)
                for elem in range(n_elem):
                    hits += (words[elem] == logged[elem]).any(axis=1)
                return hits == n_elem, hits

            chosen, _ = chain.step(names, [len(values) for values in options], score)
            if chosen is None:
                unchecked[at] = True
                continue
            words = evaluate(chosen[None, :])
            for elem in range(n_elem):
                same = np.nonzero(words[elem][0] == logged[elem])[0] if logged is not None else []
                data[at, elem] = words[elem][0][same[0] if len(same) else 0]
        return unchecked


# ---------------------------------------------------------------------------
# Comparison with the log


def compare(log, txlog, prediction, paths, tally, show=20):
    params = log.params
    n_elem = params.n_elem
    full = (1 << n_elem) - 1

    # tready per cycle
    for path in paths:
        expect = np.where(path.ready, (1 << params.n_beam) - 1, 0)
        bad = (expect != path.ready_seen) & ~path.ready_amb
        bad[len(txlog.ready) - path.start:] = False
        tally.passed += int((~bad & ~path.ready_amb).sum())
        tally.skip("tready cycles next to a CTRL.TX_EN change", int(path.ready_amb.sum()))
        for at in np.nonzero(bad)[0][:show]:
            tally.fail(int(at + path.start), "s_tx_tready", "%x" % expect[at],
                       "%x" % path.ready_seen[at])
        tally.failed += max(0, int(bad.sum()) - show)

    # m_elem samples
    pred_cycle = np.concatenate([p.outputs["cycle"] for p in paths]) if paths else np.zeros(0, int)
    pred_data = (np.concatenate([p.outputs["data"] for p in paths]) if paths
                 else np.zeros((0, n_elem), int))
    pred_source = (np.concatenate([p.outputs["source"] for p in paths]) if paths
                   else np.zeros(0, int))
    pred_unchecked = (np.concatenate([p.outputs["unchecked"] for p in paths]) if paths
                      else np.zeros(0, bool))
    pred_cycle = pred_cycle[pred_cycle <= log.end]
    count = len(pred_cycle)
    pred_data = pred_data[:count]
    pred_source = pred_source[:count]
    pred_unchecked = pred_unchecked[:count]

    _, pi, si = np.intersect1d(pred_cycle, txlog.out_cycle, return_indices=True)
    shown = 0
    valid_bad = txlog.out_valid[si] != full
    data_bad = (pred_data[pi] != txlog.out_data[si]).any(axis=1)
    bad = (valid_bad | data_bad) & ~pred_unchecked[pi]
    tally.skip("m_elem samples whose inputs met a static setting change",
               int(pred_unchecked[pi].sum()))
    tally.passed += int((~bad & ~pred_unchecked[pi]).sum())
    txlog.matched = int((~bad & ~pred_unchecked[pi]).sum())
    for j in np.nonzero(bad)[0]:
        p, s = pi[j], si[j]
        cycle = int(txlog.out_cycle[s])
        if valid_bad[j]:
            tally.fail(cycle, "m_elem_tvalid (source cycle %d)" % pred_source[p], "%x" % full,
                       "%x" % txlog.out_valid[s])
            continue
        elems = np.nonzero(pred_data[p] != txlog.out_data[s])[0]
        e = int(elems[0])
        tally.fail(cycle, "m_elem %d of source cycle %d (%d elements differ)" % (
            e, pred_source[p], len(elems)), "%08x" % pred_data[p][e],
            "%08x" % txlog.out_data[s][e])
        shown += 1

    missing = np.ones(count, dtype=bool)
    missing[pi] = False
    skip = missing & pred_unchecked
    tally.skip("m_elem samples that may or may not appear", int(skip.sum()))
    for j in np.nonzero(missing & ~skip)[0][:show]:
        tally.fail(int(pred_cycle[j]), "m_elem", "sample of source cycle %d" % pred_source[j],
                   "none")
    tally.failed += max(0, int((missing & ~skip).sum()) - show)

    extra = np.ones(len(txlog.out_cycle), dtype=bool)
    extra[si] = False
    maybe = np.zeros(len(txlog.out_cycle), dtype=bool)
    for path in paths:
        source = txlog.out_cycle - L_TX - path.start
        inside = (source >= 0) & (source < path.length)
        maybe[inside] |= path.maybe_out[source[inside]]
    tally.skip("m_elem samples that may or may not appear", int((extra & maybe).sum()))
    for j in np.nonzero(extra & ~maybe)[0][:show]:
        tally.fail(int(txlog.out_cycle[j]), "m_elem", "none",
                   "sample %x" % txlog.out_valid[j])
    tally.failed += max(0, int((extra & ~maybe).sum()) - show)


def measure_latency(words, where, log, tally):
    """MEASURE TX_LATENCY cycles: an impulse's latency seen by the bench."""
    try:
        value = int(words[1])
    except (ValueError, IndexError):
        print("check: error: %s: malformed TX_LATENCY line" % where)
        tally.fail(-1, "MEASURE TX_LATENCY", "a number", " ".join(words))
        return
    txlog = getattr(log, "tx", None)
    matched = getattr(txlog, "matched", 0) if txlog is not None else 0
    total = len(txlog.out_cycle) if txlog is not None else 0
    print("measure: TX_LATENCY impulse %d cycles, %d of %d m_elem samples bit-exact at %d "
          "(limit %d)" % (value, matched, total, L_TX, LATENCY_LIMIT))
    if value > LATENCY_LIMIT or value != L_TX:
        tally.fail(-1, "MEASURE TX_LATENCY", "%d, at most %d" % (L_TX, LATENCY_LIMIT), value)
    elif total == 0 or matched != total:
        tally.fail(-1, "MEASURE TX_LATENCY", "every m_elem sample at %d" % L_TX,
                   "%d of %d" % (matched, total))
    else:
        tally.ok()
