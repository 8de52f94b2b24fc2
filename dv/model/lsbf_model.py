# Landshut-BF reference model

import bisect
import itertools
import os

import numpy as np

import adapt_model
import auto_model
import nav_model

# Fixed timing
A = 16
D_MIN = 20
D_LOAD = 17
L_RX = 28
L_TX = 25
RST_LEN = 16
# A read returns the state of the cycle this many cycles before RVALID rises
READ_LAG = 3
GUARD_LEN = 64
QUEUE_DEPTH = 16
SKEW_MAX = 8
COUNT_MAX = 0xFFFF

# A counter increment of the sample presented in cycle p becomes visible
# somewhere in p + 1 .. p + COUNT_WINDOW, because the specification does not
# place the counters in the pipeline.
COUNT_WINDOW = L_RX + 2

# A hardware event in cycle E shows in INT_STAT and in the status registers
# from E + STATUS_LAG, with the status enable of cycle E + 1.
STATUS_LAG = 2

# The control-plane reset reaches the queue and the queued marks through the
# apply's register stage, this many cycles after the cycle that starts it, so
# an apply of that cycle still completes with its flip and guard.
CTL_QUEUE_LAG = 1

# When the sequencer log does not carry a hardware command's epoch, the model
# takes the epoch of the tracker's cycle c for a tracker load, and otherwise
# of the cycle in which the source loaded its request register, the one before
# the request was first seen.
REQ_PLAN_LAG = 1

# A push that waited for the sequencer is planned in the cycle the sequencer
# first saw it: the cycle its write was taken (an A event) plus the lag of the
# log's pushes that did not wait, the shortest one. Without A events a push is
# planned in its judgement cycle.

# Receive saturation events of the sample presented in cycle p: ingest
# rounding in p + RX_SAT_INGEST, beam output stage in p + RX_SAT_OUTPUT
RX_SAT_INGEST = 5
RX_SAT_OUTPUT = L_RX - 2

# A generator run of a re-steer takes its request at the earliest in the cycle
# after it, and holds the shadow from that start cycle to its ready mark
GEN_RUN_EXTRA = 110

# FRAME_NEXT has no fixed cycle after a boundary, so a change may read the old
# value for this many cycles after the first that can show the new one
FRAME_NEXT_SLACK = 1

# Formats
COEF_MASK = 0x3FFFF
GAIN_MASK = 0x3FFFF
IRQ_BITS = 21
IRQ_ALL = (1 << IRQ_BITS) - 1
MAP_RESET = 0x0FE40FE4
CORDIC_X0 = 5093968
SINCOS_AMP = 131071
ATAN = [
    2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
    5215, 2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5,
]

ID_VALUE = 0x4C534246
VERSION_VALUE = 0x00010000

# AXI responses
OKAY = 0
SLVERR = 2

# Command kinds, sources, refusal reasons
KIND_SWAP = 0
KIND_NCO = 1
KIND_MAP = 2
SRC_SW = 0
SRC_TRACKER = 2
TRK_LOAD_OFFSET_MIN = 256
TRK_PLAN_WINDOW = 256
REASON_NONE = 0
REASON_LATE = 1
REASON_FULL = 2
REASON_SWAP = 3
REASON_INVALID = 4
REASON_STALE = 5

# Shadow states
FREE = 0
READY = 1
QUEUED = 2
GUARD = 3

# Interrupt bits
IRQ_LATE = 0
IRQ_QFULL = 1
IRQ_CANCEL = 2
IRQ_SWAP_REFUSED = 3
IRQ_CMD_INVALID = 4
IRQ_TS_LOADED = 5
IRQ_RX_SAT = 6
IRQ_TX_UNDERFLOW = 7
IRQ_SWAP_DONE = 20
REASON_IRQ = {
    REASON_LATE: IRQ_LATE,
    REASON_FULL: IRQ_QFULL,
    REASON_SWAP: IRQ_SWAP_REFUSED,
    REASON_INVALID: IRQ_CMD_INVALID,
    REASON_STALE: IRQ_CANCEL,
}

# Global register offsets
GLOBAL_REGS = {
    0x000: "ID",
    0x004: "VERSION",
    0x008: "CAP0",
    0x00C: "CAP1",
    0x010: "CTRL",
    0x014: "RESET",
    0x018: "CMD",
    0x020: "INT_STAT",
    0x024: "INT_STAT_EN",
    0x028: "INT_SIG_EN",
    0x02C: "INT_FORCE",
    0x030: "TS_NOW_LO",
    0x034: "TS_NOW_HI",
    0x038: "TS_LOAD_LO",
    0x03C: "TS_LOAD_HI",
    0x040: "FRAME_LEN",
    0x044: "FRAME_NEXT_LO",
    0x048: "FRAME_NEXT_HI",
    0x04C: "ELEM_EN",
    0x050: "CMD_TS_LO",
    0x054: "CMD_TS_HI",
    0x058: "CMD_ARG0",
    0x05C: "CMD_ARG1",
    0x060: "CMD_CTRL",
    0x064: "CMD_PUSH",
    0x068: "SEQ_STATUS",
    0x06C: "LATE_TS_LO",
    0x070: "LATE_TS_HI",
    0x074: "LATE_CMD",
    0x078: "LAST_INS_NOW_LO",
    0x07C: "LAST_INS_NOW_HI",
    0x080: "LAST_INS_T_LO",
    0x084: "LAST_INS_T_HI",
    0x088: "CANCEL_CNT",
    0x08C: "SHADOW_CTRL",
    0x090: "SHADOW_STATE",
    0x094: "BEAM_MAP",
}
BEAM_REGS = {
    0x00: "NCO_FREQ",
    0x04: "NCO_RATE",
    0x08: "NCO_PHASE",
    0x0C: "BEAM_CFG",
    0x10: "SHIFT0",
    0x14: "SHIFT1",
    0x18: "OUT_SAT_CNT",
}
ELEM_REGS = {
    0x00: "DC",
    0x04: "GAIN_I",
    0x08: "GAIN_Q",
    0x0C: "SKEW",
    0x10: "FS_CNT",
    0x14: "SAT_CNT",
    0x18: "MISS_CNT",
    0x1C: "TX_CAL_I",
    0x20: "TX_CAL_Q",
}
BEAM_CFG_MASK = 0xFF33
# SHIFT0 and SHIFT1: receive shift, transmit shift and transmit mantissa
SHIFT_MASK = 0x00FF1F1F
SHIFT_RESET = 0x00800700
RX_SHIFT_MASK = 0x1F
CMD_CTRL_MASK = 0x133

INFINITY = 1 << 62


class Params:
    def __init__(self, n_elem=16, n_beam=4, n_tap=3, n_mast=64):
        self.n_elem = n_elem
        self.n_beam = n_beam
        self.n_tap = n_tap
        self.n_mast = n_mast

    @classmethod
    def from_dict(cls, values):
        return cls(
            int(values.get("N_ELEM", 16)),
            int(values.get("N_BEAM", 4)),
            int(values.get("N_TAP", 3)),
            int(values.get("N_MAST", 64)),
        )

    def as_dict(self):
        return {
            "N_ELEM": self.n_elem,
            "N_BEAM": self.n_beam,
            "N_TAP": self.n_tap,
            "N_MAST": self.n_mast,
        }


# ---------------------------------------------------------------------------
# Bit helpers


def signed(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return value - ((value >> (bits - 1)) << bits)


def signed_int(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    limit = 1 << (bits - 1)
    return np.clip(value, -limit, limit - 1)


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def merge(old, data, strb, field_mask=0xFFFFFFFF):
    mask = strobe_mask(strb)
    return ((old & ~mask) | (data & mask)) & field_mask


def pack_sample(i, q):
    return (np.asarray(q, dtype=np.int64) & 0xFFFF) << 16 | (
        np.asarray(i, dtype=np.int64) & 0xFFFF
    )


def unpack_sample(word):
    word = np.asarray(word, dtype=np.int64)
    return signed(word, 16), signed(word >> 16, 16)


# ---------------------------------------------------------------------------
# Receive datapath


def ingest(xi, xq, dc_i, dc_q, gain_i, gain_q):
    """Return yi, yq and the saturation flag, all arrays of the input shape."""
    di = np.asarray(xi, dtype=np.int64) - dc_i
    dq = np.asarray(xq, dtype=np.int64) - dc_q
    pi = di * gain_i - dq * gain_q
    pq = di * gain_q + dq * gain_i
    ri = (pi + (1 << 15)) >> 16
    rq = (pq + (1 << 15)) >> 16
    yi = saturate(ri, 16)
    yq = saturate(rq, 16)
    return yi, yq, (yi != ri) | (yq != rq)


def full_scale(xi, xq):
    return (xi == -32768) | (xi == 32767) | (xq == -32768) | (xq == 32767)


def round_shift(acc, shift):
    if shift == 0:
        return acc
    return (acc + (1 << (shift - 1))) >> shift


def combine(xi, xq, coef_i, coef_q, shift):
    """Combine one beam over a block of cycles.

    xi, xq have shape (cycles + N_TAP - 1, N_ELEM) with the N_TAP - 1 older
    rows first; coef_i, coef_q have shape (N_ELEM, N_TAP). Returns zi, zq and
    the saturation flag for the last `cycles` rows.
    """
    n_tap = coef_i.shape[1]
    cycles = xi.shape[0] - (n_tap - 1)
    acc_i = np.zeros(cycles, dtype=np.int64)
    acc_q = np.zeros(cycles, dtype=np.int64)
    for k in range(n_tap):
        rows = slice(n_tap - 1 - k, n_tap - 1 - k + cycles)
        tap_i = xi[rows]
        tap_q = xq[rows]
        acc_i += tap_i @ coef_i[:, k] - tap_q @ coef_q[:, k]
        acc_q += tap_q @ coef_i[:, k] + tap_i @ coef_q[:, k]
    ri = round_shift(acc_i, shift)
    rq = round_shift(acc_q, shift)
    zi = saturate(ri, 18)
    zq = saturate(rq, 18)
    return zi, zq, (zi != ri) | (zq != rq)


def cordic_sincos(phase):
    """Integer CORDIC of the interface specification, section Rotator."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFFFFFF
    angle = phase >> 8
    quadrant = angle >> 22
    z = angle & ((1 << 22) - 1)
    x = np.full(phase.shape, CORDIC_X0, dtype=np.int64)
    y = np.zeros(phase.shape, dtype=np.int64)
    for i, step in enumerate(ATAN):
        up = z >= 0
        x_shift = x >> i
        y_shift = y >> i
        x, y = np.where(up, x - y_shift, x + y_shift), np.where(
            up, y + x_shift, y - x_shift
        )
        z = np.where(up, z - step, z + step)

    # Rotate by whole quarter turns
    rx = np.select([quadrant == 1, quadrant == 2, quadrant == 3], [-y, -x, y], x)
    ry = np.select([quadrant == 1, quadrant == 2, quadrant == 3], [x, -y, -x], y)
    cos = np.clip((rx + 32) >> 6, -SINCOS_AMP, SINCOS_AMP)
    sin = np.clip((ry + 32) >> 6, -SINCOS_AMP, SINCOS_AMP)
    return cos, sin


def nco_phase(cycles, loads, phase0=0):
    """Phase of one NCO for sample cycles 0 .. cycles - 1.

    loads is a list of (cycle, frequency word, rate) sorted by cycle, each
    setting f[cycle] and r[cycle]. Phase, frequency and rate start at 0, or
    for a window of a longer run at phase0 and the last load before it.
    """
    phase = np.zeros(cycles, dtype=np.int64)
    if cycles == 0:
        return phase
    freq = np.zeros(cycles, dtype=np.int64)
    mask56 = (1 << 56) - 1
    before = [ld for ld in loads if ld[0] < 0]
    bounds = [before[-1] if before else (0, 0, 0)] + [ld for ld in loads if 0 <= ld[0] < cycles]
    for index, (first, word, rate) in enumerate(bounds):
        last = bounds[index + 1][0] if index + 1 < len(bounds) else cycles
        low = max(first, 0)
        if last <= low:
            continue
        steps = np.arange(low - first, last - first, dtype=np.int64)
        rate = signed_int(rate, 32)
        freq[low:last] = ((word & 0xFFFFFFFF) << 24) + rate * steps & mask56

    # Accumulate the frequency word, modulo 2^32
    increment = (freq >> 24).astype(np.uint64)
    total = np.cumsum(increment, dtype=np.uint64) + np.uint64(phase0 & 0xFFFFFFFF)
    phase[0] = phase0 & 0xFFFFFFFF
    phase[1:] = (total[:-1] & np.uint64(0xFFFFFFFF)).astype(np.int64)
    return phase


def rotate(zi, zq, cos, sin):
    ri = zi * cos + zq * sin
    rq = zq * cos - zi * sin
    si = (ri + (1 << 18)) >> 19
    sq = (rq + (1 << 18)) >> 19
    oi = saturate(si, 16)
    oq = saturate(sq, 16)
    return oi, oq, (oi != si) | (oq != sq)


# ---------------------------------------------------------------------------
# Register values that may not be fixed at every cycle


class Timeline:
    """Value of a register over cycles, unknown inside change windows."""

    def __init__(self, value):
        self.first = [-INFINITY]
        self.certain = [-INFINITY]
        self.values = [value]
        self.latest_certain = [-INFINITY]

    def set(self, first, certain, value):
        self.first.append(first)
        self.certain.append(certain)
        self.values.append(value)
        self.latest_certain.append(max(self.latest_certain[-1], certain))

    def get(self, cycle):
        """Return the value at a cycle, or None when it is not fixed."""
        index = bisect.bisect_right(self.first, cycle) - 1
        if cycle < self.latest_certain[index]:
            return None
        return self.values[index]

    def last(self):
        return self.values[-1]


# ---------------------------------------------------------------------------
# Timed command queue


class Command:
    def __init__(self, ts, kind, beam=0, immediate=False, arg0=0, arg1=0,
                 source=SRC_SW):
        self.ts = ts
        self.kind = kind
        self.beam = beam
        self.immediate = immediate
        self.arg0 = arg0
        self.arg1 = arg1
        self.source = source

    def __repr__(self):
        return "Command(ts=%d, kind=%d, beam=%d, arg0=%#x, arg1=%#x)" % (
            self.ts,
            self.kind,
            self.beam,
            self.arg0,
            self.arg1,
        )


def map_ports(word, n_beam):
    """Yield (port, beam, enabled) for the receive and transmit maps."""
    rx = [((word >> 2 * p) & 3, (word >> (8 + p)) & 1) for p in range(n_beam)]
    tx = [((word >> (16 + 2 * p)) & 3, (word >> (24 + p)) & 1)
          for p in range(n_beam)]
    return rx, tx


def mask_map(word, n_beam):
    kept = 0
    for p in range(n_beam):
        kept |= 3 << 2 * p | 1 << (8 + p) | 3 << (16 + 2 * p) | 1 << (24 + p)
    return word & kept


class Sequencer:
    """Sorted queue with judgement, apply and cancel."""

    def __init__(self, n_beam):
        self.n_beam = n_beam
        self.queue = []

    def invalid(self, cmd):
        if cmd.kind == 3:
            return True
        if cmd.kind == KIND_NCO:
            return cmd.beam >= self.n_beam
        if cmd.kind == KIND_SWAP:
            return cmd.arg0 == 0 or cmd.arg0 >> self.n_beam != 0
        for half in map_ports(cmd.arg0, self.n_beam):
            beams = [beam for beam, enabled in half if enabled]
            if any(beam >= self.n_beam for beam in beams):
                return True
            if len(set(beams)) != len(beams):
                return True
        return False

    def judge(self, cmd, now, shadow, count=None, stale=False, place=None):
        """Return the refusal reason (REASON_NONE when accepted). An immediate swap takes its
        timestamp from place when given, which keeps it out of the measurement intervals."""
        if count is None:
            count = len(self.queue)
        if cmd.immediate:
            cmd.ts = now + D_MIN
            if place is not None and cmd.kind == KIND_SWAP:
                cmd.ts = place(cmd.arg0, cmd.ts)
        if stale:
            return REASON_STALE
        if self.invalid(cmd):
            return REASON_INVALID
        if cmd.ts < now + D_MIN:
            return REASON_LATE
        if count >= QUEUE_DEPTH:
            return REASON_FULL
        if cmd.kind == KIND_SWAP:
            for beam in range(self.n_beam):
                if cmd.arg0 >> beam & 1 and shadow[beam] != READY:
                    return REASON_SWAP
        return REASON_NONE

    def insert(self, cmd):
        keys = [entry.ts for entry in self.queue]
        self.queue.insert(bisect.bisect_right(keys, cmd.ts), cmd)

    def due(self, now):
        """Remove and return every entry applied in a cycle with this now."""
        taken = []
        while self.queue and self.queue[0].ts - A == now:
            taken.append(self.queue.pop(0))
        return taken

    def cancel(self, keep=None):
        cancelled = [entry for entry in self.queue if entry is not keep]
        self.queue = [entry for entry in self.queue if entry is keep]
        return cancelled


def combine_entries(entries):
    """Merge entries of one timestamp: swap masks OR, last NCO load and map win."""
    swap_mask = 0
    nco = {}
    map_word = None
    for entry in entries:
        if entry.kind == KIND_SWAP:
            swap_mask |= entry.arg0
        elif entry.kind == KIND_NCO:
            nco[entry.beam] = (entry.arg0 & 0xFFFFFFFF, entry.arg1 & 0xFFFFFFFF)
        elif entry.kind == KIND_MAP:
            map_word = entry.arg0
    return swap_mask, nco, map_word


# ---------------------------------------------------------------------------
# Interrupt status, three-valued


class InterruptModel:
    """INT_STAT and irq over one reset epoch.

    Every bit carries two flags, "can be 0" and "can be 1", so an event whose
    cycle is not fixed gives an unknown bit and irq instead of a guess. The
    concrete trajectory lets each event land as early as allowed.
    """

    def __init__(self, start, stop):
        self.start = start
        self.stop = stop
        length = stop - start + 2
        self.maybe = [0] * length
        self.ends = [[] for _ in range(length)]
        self.early = [0] * length
        self.clears = {}
        self.forces = {}
        self.status_enable = Timeline(IRQ_ALL)
        self.signal_enable = Timeline(0)
        self.bulk = []
        self.events = []

    def _index(self, cycle):
        return cycle - self.start

    def enabled(self, bit, cause):
        """Whether an event in cycle cause sets its bit."""
        return bool(self.status_enable.get(cause + 1) >> bit & 1)

    def event(self, bit, cause, first, certain, sure=True):
        """A hardware event in cycle cause, visible from first to certain."""
        self.events.append((bit, cause, first, certain, sure))

    def _place(self, bit, cause, first, certain, sure):
        if not self.enabled(bit, cause):
            return
        last = certain if sure else certain + 1
        for cycle in range(max(first, self.start), min(last, self.stop + 1)):
            self.maybe[self._index(cycle)] |= 1 << bit
        if sure and certain <= self.stop:
            self.ends[self._index(certain)].append((bit, first))
        if first <= self.stop:
            self.early[self._index(first)] |= 1 << bit

    def bulk_events(self, bit, sure, maybe, lag=0):
        """Events of bool arrays over the epoch's cycles, each event lag cycles later."""
        self.bulk.append((bit, np.asarray(sure, bool), np.asarray(maybe, bool), lag))

    def write_clear(self, cycle, bits):
        self.clears[cycle] = self.clears.get(cycle, 0) | bits

    def write_force(self, cycle, bits):
        self.forces[cycle] = self.forces.get(cycle, 0) | bits

    def set_status_enable(self, cycle, value):
        self.status_enable.set(cycle, cycle, value & IRQ_ALL)

    def set_signal_enable(self, cycle, value):
        self.signal_enable.set(cycle, cycle, value & IRQ_ALL)

    def _expand_bulk(self):
        length = self.stop - self.start + 1
        for bit, sure, maybe, lag in self.bulk:
            enable = np.zeros(length + lag + 1, dtype=bool)
            timeline = self.status_enable
            for index, first in enumerate(timeline.first):
                enable[max(first - self.start, 0):] = timeline.values[index] >> bit & 1

            # Event in p + lag, status enable of the cycle after, bit set from p + lag + STATUS_LAG
            count = min(len(sure), length)
            source = np.arange(count)
            enabled = enable[source + lag + 1]
            show = source + lag + STATUS_LAG
            inside = show < length
            for index in show[sure[:count] & ~maybe[:count] & enabled & inside]:
                self.ends[index].append((bit, self.start + int(index)))
                self.early[index] |= 1 << bit
            for index in show[maybe[:count] & enabled & inside]:
                self.maybe[index] |= 1 << bit
                self.early[index] |= 1 << bit

    def run(self):
        for event in self.events:
            self._place(*event)
        self._expand_bulk()
        length = self.stop - self.start + 1
        self.can0 = [0] * length
        self.can1 = [0] * length
        self.value = [0] * length
        self.irq = np.zeros(length, dtype=np.int8)
        self.irq_concrete = np.zeros(length, dtype=np.int8)
        can0 = IRQ_ALL
        can1 = 0
        value = 0
        last_clear = [-INFINITY] * IRQ_BITS
        for index in range(length):
            cycle = self.start + index
            if index > 0:
                signal = self.signal_enable.get(cycle - 1)
                sure_one = can1 & ~can0 & signal
                if sure_one:
                    self.irq[index] = 1
                elif can1 & signal:
                    self.irq[index] = -1
                self.irq_concrete[index] = 1 if value & signal else 0
            clear = self.clears.get(cycle, 0)
            force = self.forces.get(cycle, 0)
            maybe = self.maybe[index]
            if clear:
                for bit in range(IRQ_BITS):
                    if clear >> bit & 1:
                        last_clear[bit] = cycle
            sure_end = 0
            open_end = 0
            for bit, first in self.ends[index]:
                if last_clear[bit] > first:
                    open_end |= 1 << bit
                else:
                    sure_end |= 1 << bit

            # Clear, then the sets that win against it
            can0 |= clear
            can1 &= ~clear
            can1 |= maybe | open_end
            can1 |= sure_end | force
            can0 &= ~(sure_end | force)
            value = (value & ~clear) | self.early[index] | force
            self.can0[index] = can0
            self.can1[index] = can1
            self.value[index] = value

    def status(self, cycle):
        """Return (value, known mask) of INT_STAT in a cycle."""
        index = cycle - self.start
        can0 = self.can0[index]
        can1 = self.can1[index]
        known = ~(can0 & can1) & 0xFFFFFFFF
        return can1 & ~can0 & IRQ_ALL, known

    def status_concrete(self, cycle):
        return self.value[cycle - self.start]


# ---------------------------------------------------------------------------
# Saturating event counters


class CounterTrack:
    """A 16-bit counter fed by per-sample events of uncertain landing cycle."""

    def __init__(self, sure, maybe, clears):
        self.sure = np.sort(np.asarray(sure, dtype=np.int64))
        self.any = np.sort(
            np.concatenate([self.sure, np.asarray(maybe, dtype=np.int64)])
        )
        self.clears = sorted(clears)

    def bounds(self, cycle):
        index = bisect.bisect_right(self.clears, cycle) - 1
        cleared = self.clears[index]

        # Certain: presented after the clear and landed by this cycle
        low = np.searchsorted(self.sure, cleared, "left")
        high = np.searchsorted(self.sure, cycle - COUNT_WINDOW, "right")
        sure = max(0, high - low)

        # Possible: presented before this cycle, may land after the clear
        low = np.searchsorted(self.any, cleared - COUNT_WINDOW, "left")
        high = np.searchsorted(self.any, cycle - 1, "right")
        possible = max(0, high - low)
        return min(sure, COUNT_MAX), min(possible, COUNT_MAX)

    def value(self, cycle):
        low, high = self.bounds(cycle)
        return low if low == high else None

    def concrete(self, cycle):
        """Count with every increment landing one cycle after the sample."""
        index = bisect.bisect_right(self.clears, cycle) - 1
        cleared = self.clears[index]
        low = np.searchsorted(self.sure, cleared, "left")
        high = np.searchsorted(self.sure, cycle - 1, "right")
        return min(max(0, high - low), COUNT_MAX)


# ---------------------------------------------------------------------------
# Logs


class Event:
    def __init__(self, kind, cycle, addr=0, data=0, strb=0xF, resp=0, value=0,
                 line=0):
        self.kind = kind
        self.cycle = cycle
        # The block ignores address bits 1:0, so every access is judged at its word address
        self.addr = addr & ~3
        self.byte_addr = addr
        self.data = data
        self.strb = strb
        self.resp = resp
        self.value = value
        self.line = line

    def __repr__(self):
        return "Event(%s, %d, addr=%#x, data=%#x)" % (
            self.kind,
            self.cycle,
            self.addr,
            self.data,
        )


class LogError(Exception):
    pass


class Log:
    """Contents of a log folder: params, inputs, events and outputs."""

    def __init__(self, params, valid, data, events, outputs=None, end=None,
                 extra=None):
        self.params = params
        self.valid = np.asarray(valid, dtype=np.int64)
        self.data = np.asarray(data, dtype=np.int64)
        self.events = events
        self.outputs = outputs if outputs is not None else empty_outputs()
        self.end = end if end is not None else len(self.valid) - 1
        self.extra = extra if extra is not None else {}
        self.measures = []


def empty_outputs():
    return {
        "cycle": np.zeros(0, dtype=np.int64),
        "port": np.zeros(0, dtype=np.int64),
        "tuser": np.zeros(0, dtype=np.uint64),
        "tid": np.zeros(0, dtype=np.int64),
        "data": np.zeros(0, dtype=np.int64),
    }


def _hex(token, where):
    try:
        return int(token, 16)
    except ValueError:
        raise LogError("%s: not a hex number: %r" % (where, token))


def _hex_unknown(token, where):
    """Read data as a value and a mask of unknown bits, an X or Z digit counting as four."""
    value = 0
    unknown = 0
    for digit in token:
        value <<= 4
        unknown <<= 4
        if digit in "xXzZ":
            unknown |= 0xF
        else:
            value |= _hex(digit, where)
    return value, unknown


def read_params(path):
    values = {}
    measures = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            where = "%s:%d" % (path, number)
            if words[0] == "MEASURE":
                if len(words) < 2:
                    raise LogError("%s: empty MEASURE line" % where)
                measures.append((words[1:], where))
                continue
            if len(words) != 2:
                raise LogError("%s: expected NAME value" % where)
            values[words[0]] = words[1]
    for name in ("N_ELEM", "N_BEAM", "N_TAP", "N_MAST"):
        if name not in values:
            raise LogError("%s: %s missing" % (path, name))
        try:
            int(values[name])
        except ValueError:
            raise LogError("%s: %s is not decimal" % (path, name))
    return values, measures


def read_inputs(path, n_elem, samples_until=None):
    """Valid masks of every cycle and the samples of the cycles before samples_until."""
    valid = []
    data = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            where = "%s:%d" % (path, number)
            cycle = _hex(words[0], where)
            fields = 2 if samples_until is not None and cycle >= samples_until else n_elem + 2
            if len(words) != fields:
                raise LogError("%s: expected %d fields, found %d" % (where, fields, len(words)))
            if cycle != len(valid):
                raise LogError("%s: cycle %d where %d was expected" % (
                    where, cycle, len(valid)))
            valid.append(_hex(words[1], where))
            if fields > 2:
                data.append([_hex(w, where) for w in words[2:]])
    data = np.array(data, dtype=np.int64).reshape(len(data), n_elem)
    return np.array(valid, dtype=np.int64), data


def read_events(path):
    events = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            where = "%s:%d" % (path, number)
            if len(words) < 2:
                raise LogError("%s: short line" % where)
            cycle = _hex(words[0], where)
            kind = words[1]
            unknown = 0
            if kind == "R" and len(words) == 5:
                data, unknown = _hex_unknown(words[3], where)
                words[3] = "%x" % data
            fields = [_hex(w, where) for w in words[2:]]
            expected = {"W": 4, "R": 3, "A": 1, "F": 0, "RSTN": 1, "IRQ": 1, "END": 0}
            if kind not in expected or len(fields) != expected[kind]:
                raise LogError("%s: unknown or malformed event" % where)
            if kind == "W":
                event = Event("W", cycle, fields[0], fields[1], fields[2],
                              fields[3], line=number)
            elif kind == "R":
                event = Event("R", cycle, fields[0], fields[1], resp=fields[2],
                              line=number)
                event.unknown = unknown
            elif kind == "A":
                event = Event("A", cycle, fields[0], line=number)
            elif kind in ("RSTN", "IRQ"):
                event = Event(kind, cycle, value=fields[0], line=number)
            else:
                event = Event(kind, cycle, line=number)
            events.append(event)
    events.sort(key=lambda e: e.cycle)
    return events


def read_outputs(path):
    columns = [[], [], [], [], []]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            where = "%s:%d" % (path, number)
            if len(words) != 5:
                raise LogError("%s: expected 5 fields" % where)
            for column, word in zip(columns, words):
                column.append(_hex(word, where))
    return {
        "cycle": np.array(columns[0], dtype=np.int64),
        "port": np.array(columns[1], dtype=np.int64),
        "tuser": np.array(columns[2], dtype=np.uint64),
        "tid": np.array(columns[3], dtype=np.int64),
        "data": np.array(columns[4], dtype=np.int64),
    }


def read_log(folder):
    """Read a log folder written by the testbench."""
    for name in ("params.txt", "in.txt", "ev.txt", "out.txt"):
        if not os.path.isfile(os.path.join(folder, name)):
            raise LogError("%s missing" % os.path.join(folder, name))
    values, measures = read_params(os.path.join(folder, "params.txt"))
    params = Params.from_dict(values)
    samples_until = int(values["SAMPLES_UNTIL"]) if "SAMPLES_UNTIL" in values else None
    valid, data = read_inputs(os.path.join(folder, "in.txt"), params.n_elem, samples_until)
    events = read_events(os.path.join(folder, "ev.txt"))
    outputs = read_outputs(os.path.join(folder, "out.txt"))
    ends = [e.cycle for e in events if e.kind == "END"]
    if not ends:
        raise LogError("%s: no END line" % os.path.join(folder, "ev.txt"))
    log = Log(params, valid, data, events, outputs, max(ends), values)
    log.measures = measures
    log.samples_until = samples_until
    late = outputs["cycle"] >= samples_until if samples_until is not None else []
    if np.any(late):
        raise LogError("%s: output sample at or after SAMPLES_UNTIL" % os.path.join(
            folder, "out.txt"))
    try:
        log.auto = auto_model.AutoLog.read(folder, params.n_beam, params.n_elem)
    except (auto_model.AutoLogError, OSError) as error:
        raise LogError(str(error))
    if values.get("LOG_TX") == "1":
        import tx_model
        log.tx = tx_model.read_tx_log(folder, params)
        log.events.extend(nav_model.read_nav_events(os.path.join(folder, "nav.txt")))
        log.events.sort(key=lambda e: e.cycle)
    return log


def write_log(folder, log):
    """Write a log folder in the testbench's format."""
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "params.txt"), "w") as handle:
        values = dict(log.params.as_dict())
        values.setdefault("SEED", 0)
        values.setdefault("TEST", "model")
        for key, value in log.extra.items():
            values.setdefault(key, value)
        for key, value in values.items():
            handle.write("%s %s\n" % (key, value))
        for words, _ in log.measures:
            handle.write("MEASURE %s\n" % " ".join(str(w) for w in words))
    with open(os.path.join(folder, "in.txt"), "w") as handle:
        for cycle in range(len(log.valid)):
            words = ["%08x" % (v & 0xFFFFFFFF) for v in log.data[cycle]]
            handle.write("%x %x %s\n" % (cycle, log.valid[cycle], " ".join(words)))
    with open(os.path.join(folder, "ev.txt"), "w") as handle:
        for event in sorted(log.events, key=lambda e: e.cycle):
            if event.kind == "W":
                handle.write("%x W %x %x %x %x\n" % (
                    event.cycle, event.addr, event.data, event.strb, event.resp))
            elif event.kind == "R":
                handle.write("%x R %x %x %x\n" % (
                    event.cycle, event.addr, event.data, event.resp))
            elif event.kind == "A":
                handle.write("%x A %x\n" % (event.cycle, event.addr))
            elif event.kind in ("RSTN", "IRQ"):
                handle.write("%x %s %x\n" % (event.cycle, event.kind, event.value))
            else:
                handle.write("%x %s\n" % (event.cycle, event.kind))
    with open(os.path.join(folder, "out.txt"), "w") as handle:
        out = log.outputs
        order = np.lexsort((out["port"], out["cycle"]))
        for i in order:
            handle.write("%x %x %x %x %08x\n" % (
                out["cycle"][i], out["port"][i], int(out["tuser"][i]),
                out["tid"][i], out["data"][i]))


# ---------------------------------------------------------------------------
# Control plane of one reset epoch


class ReadPrediction:
    def __init__(self, event, resp, value=0, mask=0xFFFFFFFF, note=""):
        self.event = event
        self.resp = resp
        self.value = value
        self.mask = mask
        self.note = note


class ControlModel:
    """Cycle-stepped registers, time base, sequencer and beam state."""

    def __init__(self, params, start, stop, events):
        self.params = params
        self.start = start
        self.stop = stop
        n_elem = params.n_elem
        n_beam = params.n_beam
        n_tap = params.n_tap

        # Registers
        self.ctrl = 0
        self.ts_load = 0
        self.frame_len = 0
        self.elem_en = (1 << n_elem) - 1
        self.cmd_ts = 0
        self.cmd_arg0 = 0
        self.cmd_arg1 = 0
        self.cmd_ctrl = 0
        self.beam_cfg = [0] * n_beam
        self.shift = [[SHIFT_RESET, SHIFT_RESET] for _ in range(n_beam)]
        self.dc = [0] * n_elem
        self.gain_i = [0x10000] * n_elem
        self.gain_q = [0] * n_elem
        self.skew = [0] * n_elem
        self.tx_cal_i = [0x10000] * n_elem
        self.tx_cal_q = [0] * n_elem
        self.coef = np.zeros((2, n_beam, n_elem, n_tap, 2), dtype=np.int64)
        self.adapt = adapt_model.AdaptRegs(params)
        self.nav = nav_model.NavRegs(params, start, events)
        self.now_hi_latch = 0

        # Time base
        self.now = 0
        self.epoch = 0
        self.arm = False
        self.load_frame = None
        self.load_cycle = None
        self.load_value = 0
        self.load_frame_len = 0
        self.frame_next = 0

        # Soft resets, with the one that follows rst_n
        self.rx_end = start + RST_LEN
        self.tx_end = start + RST_LEN
        self.ctl_end = start
        self.ctl_start = None
        self.ctl_cancel = None

        # Sequencer and beam state
        self.sequencer = Sequencer(n_beam)
        self.master = [0] * n_beam
        self.shadow = [FREE] * n_beam
        self.guard_end = [None] * n_beam
        self.map_word = mask_map(MAP_RESET, n_beam)
        self.nco_freq = [0] * n_beam
        self.nco_rate = [0] * n_beam

        # Generator runs of re-steer requests, while no training or automatic mode can start one
        self.gen_pending = {}
        self.gen_runs = []
        self.gen_current = None
        self.gen_known = True

        # Registers that hardware changes
        self.seq_count = Timeline(0)
        self.seq_outcome = Timeline(0)
        self.late_ts = Timeline(0)
        self.late_cmd = Timeline(0)
        self.last_ins_now = Timeline(0)
        self.last_ins_t = Timeline(0)
        self.cancel_cnt = Timeline(0)
        self.cancel_total = 0
        self.frame_next_reg = Timeline(0)
        self.arm_reg = Timeline(0)
        self.unknown_cmd_bits = []
        self.unknown_push = []

        # What the datapath and the interrupt pass need
        self.interrupts = InterruptModel(start, stop)
        self.now_trace = np.zeros(stop - start + 1, dtype=np.uint64)
        self.epoch_trace = np.zeros(stop - start + 1, dtype=np.uint8)
        self.stale_refusals = []
        self.rx_resets = [start]
        self.count_clears = [start]
        self.settings = {name: [] for name in
                         ("DC", "GAIN_I", "GAIN_Q", "SKEW", "ELEM_EN", "MAST")}
        self.bank_segments = [[(start, self.coef[0, b].copy(), 0)]
                              for b in range(n_beam)]
        self.bank_shift_words = [[(start, SHIFT_RESET)] for b in range(n_beam)]
        self.nco_loads = [[] for _ in range(n_beam)]
        self.map_changes = []
        self.applies = []
        self.write_resp = {}
        self.reads = []
        self.deferred = []
        self.pending = {}

        # Automatic mode from the monitors' logs, attached before run
        self.auto = None
        self.events = events
        self.intervals = None
        self.load_cycles = []
        self.discards = []
        self.ready_marks = []
        self.boundary_ts = set()
        self.cancel_cycles = []

        # Events of this epoch by cycle
        self.writes_at = {}
        self.reads_at = {}
        self.frames = set()
        self.pushes = {}
        self.write_taken = []
        for event in events:
            if event.kind == "W":
                self.writes_at.setdefault(event.cycle, []).append(event)
                if self._is_push(event):
                    self.pushes[event.cycle - 2] = event
            elif event.kind == "R":
                self.reads_at.setdefault(event.cycle, []).append(event)
            elif event.kind == "F":
                self.frames.add(event.cycle)
            elif event.kind == "A":
                self.write_taken.append((event.cycle, event.addr))
        self.write_taken.sort()
        lags = [event.cycle - 2 - taken for event, taken in
                ((event, self.taken_cycle(event)) for event in self.pushes.values())
                if taken is not None]
        self.push_plan_lag = min(lags) if lags else None

    # Helpers

    @staticmethod
    def _is_push(event):
        return event.addr == 0x064 and event.strb & 1 and event.data & 1

    def taken_cycle(self, event):
        """Cycle in which a write's address and data were both taken, or None."""
        index = bisect.bisect_left(self.write_taken, (event.cycle, -1)) - 1
        if index < 0 or self.write_taken[index][1] != event.addr:
            return None
        return self.write_taken[index][0]

    def push_planned(self, event, cycle):
        """Planning cycle of a push judged in this cycle."""
        taken = self.taken_cycle(event)
        if taken is None or self.push_plan_lag is None:
            return cycle
        return max(self.start, min(cycle, taken + self.push_plan_lag))

    def later(self, cycle, action):
        self.pending.setdefault(cycle, []).append(action)

    def hw_event(self, bit, cycle, sure=True):
        self.interrupts.event(bit, cycle, cycle + STATUS_LAG, cycle + STATUS_LAG, sure)

    def status_set(self, timeline, cycle, value):
        timeline.set(cycle + STATUS_LAG, cycle + STATUS_LAG, value)

    def in_reset(self, end, cycle):
        return cycle < end

    # Address decode

    def decode(self, addr):
        params = self.params
        adapt_where = adapt_model.decode(addr, params)
        if adapt_where is not None:
            return adapt_where
        nav_where = nav_model.decode(addr, params)
        if nav_where is not None:
            return nav_where
        if addr < 0x100:
            name = GLOBAL_REGS.get(addr)
            return ("global", name) if name else ("error",)
        if addr < 0x200:
            beam = (addr - 0x100) >> 6
            name = BEAM_REGS.get(addr & 0x3F)
            if beam >= params.n_beam or name is None:
                return ("error",)
            return ("beam", name, beam)
        if 0x800 <= addr < 0x1000:
            elem = (addr - 0x800) >> 6
            name = ELEM_REGS.get(addr & 0x3F)
            if elem >= params.n_elem or name is None:
                return ("error",)
            return ("elem", name, elem)
        if 0x1000 <= addr < 0x2000:
            if (addr - 0x1000) >> 4 >= params.n_mast:
                return ("error",)
            return ("unchecked", "mast table")
        if 0x4000 <= addr < 0x8000:
            bank = (addr - 0x4000) >> 13
            rel = addr & 0x1FFF
            beam = rel >> 11
            elem = (rel >> 6) & 0x1F
            tap = (rel >> 3) & 7
            part = (rel >> 2) & 1
            if beam >= params.n_beam or elem >= params.n_elem or tap >= params.n_tap:
                return ("error",)
            return ("coef", bank, beam, elem, tap, part)
        return ("error",)

    # Writes

    def judge_write(self, event):
        """Decide a write's response on the state before this cycle's edge."""
        where = self.decode(event.addr)
        if where[0] == "unchecked":
            return None
        if where[0] == "error":
            return SLVERR
        if where[0] == "adapt":
            return self.adapt.judge_write(where, event, self)
        if where[0] == "nav":
            return self.nav.judge_write(where, event, self)
        if where[0] == "coef":
            _, bank, beam = where[:3]
            if bank == self.master[beam] or self.shadow[beam] != FREE:
                return SLVERR
            if self.generator_holds(beam, event.cycle - 1):
                return SLVERR
            return self.generator_judge(event, beam)
        name = where[1]
        if name in ("SHIFT0", "SHIFT1"):
            beam = where[2]
            bank = 0 if name == "SHIFT0" else 1
            if bank == self.master[beam] or self.shadow[beam] != FREE:
                return SLVERR
            if self.generator_holds(beam, event.cycle - 1):
                return SLVERR
            return self.generator_judge(event, beam)
        if name == "SKEW":
            value = merge(self.skew[where[2]], event.data, event.strb, 0xF)
            return SLVERR if value > SKEW_MAX else OKAY
        if name == "SHADOW_CTRL":
            bits = event.data & strobe_mask(event.strb)
            for beam in range(self.params.n_beam):
                if bits >> beam & 1 and self.shadow[beam] != FREE:
                    return SLVERR
                if bits >> beam & 1 and self.generator_holds(beam, event.cycle - 1):
                    return SLVERR
                if bits >> (8 + beam) & 1 and self.shadow[beam] != READY:
                    return SLVERR
            return OKAY
        if name == "CMD_PUSH":
            return self.push_resp.get(event.cycle, OKAY)
        return OKAY

    def generator_judge(self, event, beam):
        """Refuse a shadow write while the generator writes that beam, open at its edges."""
        if self.auto is None or not self.nav.auto(event.cycle):
            return OKAY
        busy = [self.auto.log.busy_at(c) >> beam & 1 for c in range(event.cycle - 2, event.cycle + 1)]
        if all(busy):
            return SLVERR
        return OKAY if not any(busy) else None

    def apply_write(self, event, resp, cycle):
        where = self.decode(event.addr)
        if where[0] in ("unchecked", "error"):
            return
        if where[0] == "adapt":
            self.adapt.apply_write(where, event, resp, cycle, self)
            self.generator_request(where, event, resp, cycle)
            return
        if where[0] == "nav":
            self.nav.apply_write(where, event, resp, cycle, self)
            return
        data = event.data
        strb = event.strb
        bits = data & strobe_mask(strb)
        if where[0] == "coef":
            if resp != OKAY:
                return
            _, bank, beam, elem, tap, part = where
            old = int(self.coef[bank, beam, elem, tap, part])
            self.coef[bank, beam, elem, tap, part] = merge(old, data, strb, COEF_MASK)
            return
        name = where[1]
        if where[0] == "beam":
            beam = where[2]
            if name == "BEAM_CFG":
                old = self.beam_cfg[beam]
                new = merge(old, data, strb, BEAM_CFG_MASK)
                self.beam_cfg[beam] = new
                if (old ^ new) >> 8 & 0xFF:
                    self.settings["MAST"].append((cycle, beam, new >> 8 & 0xFF))
            elif name in ("SHIFT0", "SHIFT1") and resp == OKAY:
                bank = 0 if name == "SHIFT0" else 1
                self.shift[beam][bank] = merge(self.shift[beam][bank], data, strb, SHIFT_MASK)
            return
        if where[0] == "elem":
            elem = where[2]
            table = {
                "DC": (self.dc, 0xFFFFFFFF),
                "GAIN_I": (self.gain_i, GAIN_MASK),
                "GAIN_Q": (self.gain_q, GAIN_MASK),
                "SKEW": (self.skew, 0xF),
                "TX_CAL_I": (self.tx_cal_i, GAIN_MASK),
                "TX_CAL_Q": (self.tx_cal_q, GAIN_MASK),
            }
            if name not in table or resp != OKAY:
                return
            store, field = table[name]
            old = store[elem]
            new = merge(old, data, strb, field)
            store[elem] = new
            if name in self.settings and new != old:
                self.settings[name].append((cycle, elem, new))
            return
        self.apply_global_write(name, data, strb, bits, resp, cycle)

    def apply_global_write(self, name, data, strb, bits, resp, cycle):
        n_beam = self.params.n_beam
        if name == "CTRL":
            self.ctrl = merge(self.ctrl, data, strb, 0x6)
            self.adapt.ctrl_written(cycle, self.ctrl)
            if self.ctrl & 4:
                self.gen_known = False
        elif name == "RESET":
            if bits & 1 and not self.in_reset(self.rx_end, cycle):
                self.rx_end = cycle + RST_LEN
                self.rx_resets.append(cycle)
            if bits & 2 and not self.in_reset(self.tx_end, cycle):
                self.tx_end = cycle + RST_LEN
            if bits & 4 and not self.in_reset(self.ctl_end, cycle):
                self.ctl_end = cycle + RST_LEN
                self.ctl_start = cycle
                self.ctl_cancel = cycle + CTL_QUEUE_LAG
        elif name == "CMD":
            if bits & 1:
                self.arm = True
                self.arm_reg.set(cycle, cycle, 1)
            if bits & 2:
                self.count_clears.append(cycle)
                self.nav.count_clear(cycle)
                self.unknown_cmd_bits.append((cycle, cycle + 1))
        elif name == "INT_STAT":
            self.interrupts.write_clear(cycle, bits & IRQ_ALL)
        elif name == "INT_STAT_EN":
            old = self.interrupts.status_enable.last()
            self.interrupts.set_status_enable(cycle, merge(old, data, strb, IRQ_ALL))
        elif name == "INT_SIG_EN":
            old = self.interrupts.signal_enable.last()
            self.interrupts.set_signal_enable(cycle, merge(old, data, strb, IRQ_ALL))
        elif name == "INT_FORCE":
            enable = self.interrupts.status_enable.get(cycle - 1)
            self.interrupts.write_force(cycle, bits & enable & IRQ_ALL)
        elif name == "TS_LOAD_LO":
            low = merge(self.ts_load & 0xFFFFFFFF, data, strb)
            self.ts_load = (self.ts_load & ~0xFFFFFFFF) | low
        elif name == "TS_LOAD_HI":
            high = merge(self.ts_load >> 32, data, strb)
            self.ts_load = (self.ts_load & 0xFFFFFFFF) | high << 32
        elif name == "FRAME_LEN":
            self.frame_len = merge(self.frame_len, data, strb)
        elif name == "ELEM_EN":
            old = self.elem_en
            self.elem_en = merge(old, data, strb, (1 << self.params.n_elem) - 1)
            if old != self.elem_en:
                self.settings["ELEM_EN"].append((cycle, None, self.elem_en))
        elif name == "CMD_TS_LO":
            low = merge(self.cmd_ts & 0xFFFFFFFF, data, strb)
            self.cmd_ts = (self.cmd_ts & ~0xFFFFFFFF) | low
        elif name == "CMD_TS_HI":
            high = merge(self.cmd_ts >> 32, data, strb)
            self.cmd_ts = (self.cmd_ts & 0xFFFFFFFF) | high << 32
        elif name == "CMD_ARG0":
            self.cmd_arg0 = merge(self.cmd_arg0, data, strb)
        elif name == "CMD_ARG1":
            self.cmd_arg1 = merge(self.cmd_arg1, data, strb)
        elif name == "CMD_CTRL":
            self.cmd_ctrl = merge(self.cmd_ctrl, data, strb, CMD_CTRL_MASK)
        elif name == "SHADOW_CTRL":
            state = list(self.judged_shadow)
            for beam in range(n_beam):
                if bits >> beam & 1 and state[beam] == FREE and not self.generator_holds(
                        beam, cycle - 1):
                    self.shadow[beam] = READY
                    self.ready_marks.append((cycle, beam, "software"))
                if bits >> (8 + beam) & 1 and state[beam] == READY:
                    self.shadow[beam] = FREE

    # Generator runs

    def generator_request(self, where, event, resp, cycle):
        """Re-steer requests, and the settings that let the generator run unseen."""
        if resp != OKAY or where[1] != "beam":
            return
        name, beam = where[2], where[3]
        bits = event.data & strobe_mask(event.strb)
        if name == "TRAIN_CFG" and self.adapt.beams[beam]["TRAIN_CFG"] & adapt_model.TRAIN_CFG_EN:
            self.gen_known = False
        if name != "TRAIN_CTRL" or not bits & 1 or not self.gen_known:
            return
        running = self.gen_current is not None and self.gen_current["beam"] == beam
        if self.shadow[beam] != FREE or running:
            return
        self.gen_pending.setdefault(beam, cycle)

    def generator_holds(self, beam, cycle):
        return any(run["beam"] == beam and run["start"] <= cycle <= run["ready"]
                   for run in self.gen_runs)

    def generator_step(self, cycle):
        """Take the lowest pending re-steer once the generator is idle."""
        current = self.gen_current
        if current is not None and cycle <= current["ready"]:
            return
        self.gen_current = None
        for beam in sorted(self.gen_pending):
            if self.gen_pending[beam] >= cycle:
                continue
            del self.gen_pending[beam]
            if self.shadow[beam] != FREE:
                continue
            params = self.params
            length = 2 * params.n_elem * params.n_tap + params.n_elem + GEN_RUN_EXTRA
            run = {"beam": beam, "start": cycle, "ready": cycle + 1 + length}
            self.gen_runs.append(run)
            self.gen_current = run
            self.later(run["ready"] + 1, self._generator_mark(run))
            return

    def _generator_mark(self, run):
        def action():
            beam = run["beam"]
            if run.get("stopped") or self.shadow[beam] != FREE:
                return
            self.shadow[beam] = READY
            self.adapt.unknown_banks.add((1 - self.master[beam], beam))
            self.adapt.marks.append((run["ready"] + 1, beam))
        return action

    def generator_reset(self, cycle):
        """A control-plane reset drops every request and stops the run."""
        self.gen_pending = {}
        current = self.gen_current
        if current is not None and cycle <= current["ready"]:
            current["stopped"] = True
            current["ready"] = cycle - 1
        self.gen_current = None

    # Reads

    def predict_read(self, event, cycle):
        """Predict a read whose RVALID rose in cycle + READ_LAG."""
        where = self.decode(event.addr)
        if where[0] == "unchecked":
            self.reads.append(ReadPrediction(event, None, note=where[1]))
            return
        if where[0] == "error":
            self.reads.append(ReadPrediction(event, SLVERR, 0))
            return
        if where[0] == "adapt":
            resp, value, mask = self.adapt.read(where, cycle)
            self.reads.append(ReadPrediction(event, resp, value, mask,
                                             note=adapt_model.describe(where)))
            return
        if where[0] == "nav":
            resp, value, mask = self.nav.read(where, event, cycle, self)
            self.reads.append(ReadPrediction(event, resp, value, mask, note=str(where[2])))
            return
        if where[0] == "coef":
            _, bank, beam, elem, tap, part = where
            if not self.generator_logged(cycle) and self.adapt.learn_coef(self, event, where,
                                                                          cycle):
                self.reads.append(ReadPrediction(event, OKAY, 0, 0, note="generated"))
                return
            value = int(self.coef[bank, beam, elem, tap, part])
            self.reads.append(ReadPrediction(event, OKAY, value))
            return
        kind, name, index = (where + (None,))[:3]
        if name == "SHADOW_STATE" and self.gen_known:
            pass
        elif not self.generator_logged(cycle) and self.adapt.learn_register(self, event, name,
                                                                             index, cycle):
            self.reads.append(ReadPrediction(event, OKAY, 0, 0, note="generated"))
            return
        value = self.register_value(kind, name, index, cycle)
        if value == "deferred":
            self.deferred.append((event, kind, name, index, cycle))
            return
        if value is None:
            self.reads.append(ReadPrediction(event, OKAY, 0, 0, note=name))
            return
        value, mask = value if isinstance(value, tuple) else (value, 0xFFFFFFFF)
        self.reads.append(ReadPrediction(event, OKAY, value, mask, note=name))

    def generator_logged(self, cycle):
        """Whether the generator's writes come from its log instead of read-back."""
        return self.auto is not None and self.nav.auto(cycle)

    def register_value(self, kind, name, index, cycle):
        params = self.params
        n_beam = params.n_beam
        if kind == "beam":
            beam = index
            if name == "NCO_FREQ":
                return self.nco_freq_tl[beam].get(cycle)
            if name == "NCO_RATE":
                return self.nco_rate_tl[beam].get(cycle)
            if name == "NCO_PHASE":
                return None
            if name == "BEAM_CFG":
                return self.beam_cfg[beam]
            if name == "SHIFT0":
                return self.shift[beam][0]
            if name == "SHIFT1":
                return self.shift[beam][1]
            return "deferred"
        if kind == "elem":
            elem = index
            values = {
                "DC": self.dc,
                "GAIN_I": self.gain_i,
                "GAIN_Q": self.gain_q,
                "SKEW": self.skew,
                "TX_CAL_I": self.tx_cal_i,
                "TX_CAL_Q": self.tx_cal_q,
            }
            if name in values:
                return values[name][elem]
            return "deferred"
        now = int(self.now)
        if name == "ID":
            return ID_VALUE
        if name == "VERSION":
            return VERSION_VALUE
        if name == "CAP0":
            return (params.n_elem | params.n_beam << 8 | params.n_tap << 12
                    | params.n_mast << 16)
        if name == "CAP1":
            return L_RX | L_TX << 8 | D_MIN << 16 | A << 24
        if name == "CTRL":
            return self.ctrl
        if name == "RESET":
            return (int(cycle < self.rx_end) | int(cycle < self.tx_end) << 1
                    | int(cycle < self.ctl_end) << 2)
        if name == "CMD":
            arm = self.arm_reg.get(cycle)
            mask = 0xFFFFFFFF
            if arm is None:
                mask &= ~1
                arm = 0
            for first, last in self.unknown_cmd_bits:
                if first <= cycle <= last:
                    mask &= ~2
            return (arm, mask)
        if name == "INT_STAT":
            return "deferred"
        if name == "INT_STAT_EN":
            return self.interrupts.status_enable.get(cycle)
        if name == "INT_SIG_EN":
            return self.interrupts.signal_enable.get(cycle)
        if name in ("INT_FORCE", "SHADOW_CTRL"):
            return 0
        if name == "TS_NOW_LO":
            self.now_hi_latch = now >> 32
            return now & 0xFFFFFFFF
        if name == "TS_NOW_HI":
            return self.now_hi_latch
        if name == "TS_LOAD_LO":
            return self.ts_load & 0xFFFFFFFF
        if name == "TS_LOAD_HI":
            return self.ts_load >> 32
        if name == "FRAME_LEN":
            return self.frame_len
        if name in ("FRAME_NEXT_LO", "FRAME_NEXT_HI"):
            value = self.frame_next_reg.get(cycle)
            if value is None:
                return None
            return value & 0xFFFFFFFF if name.endswith("LO") else value >> 32
        if name == "ELEM_EN":
            return self.elem_en
        if name == "CMD_TS_LO":
            return self.cmd_ts & 0xFFFFFFFF
        if name == "CMD_TS_HI":
            return self.cmd_ts >> 32
        if name == "CMD_ARG0":
            return self.cmd_arg0
        if name == "CMD_ARG1":
            return self.cmd_arg1
        if name == "CMD_CTRL":
            return self.cmd_ctrl
        if name == "CMD_PUSH":
            for first, last in self.unknown_push:
                if first <= cycle <= last:
                    return None
            return 0
        if name == "SEQ_STATUS":
            count = self.seq_count.get(cycle)
            outcome = self.seq_outcome.get(cycle)
            value = 0
            mask = 0xFFFFFFFF
            if count is None:
                mask &= ~0x1F
            else:
                value |= count
            if outcome is None:
                mask &= ~0xF00
            else:
                value |= outcome
            return (value, mask)
        pairs = {
            "LATE_TS": self.late_ts,
            "LAST_INS_NOW": self.last_ins_now,
            "LAST_INS_T": self.last_ins_t,
        }
        for stem, timeline in pairs.items():
            if name.startswith(stem):
                value = timeline.get(cycle)
                if value is None:
                    return None
                return value & 0xFFFFFFFF if name.endswith("LO") else value >> 32
        if name == "LATE_CMD":
            return self.late_cmd.get(cycle)
        if name == "CANCEL_CNT":
            return self.cancel_cnt.get(cycle)
        if name == "SHADOW_STATE":
            value = 0
            for beam in range(n_beam):
                value |= self.shadow[beam] << 2 * beam
                value |= self.master[beam] << (16 + beam)
            return value
        if name == "BEAM_MAP":
            return self.map_word
        raise AssertionError(name)

    # Sequencer actions

    def judge_push(self, event, cycle, count):
        ctrl = self.cmd_ctrl
        cmd = Command(
            ts=self.cmd_ts,
            kind=ctrl & 3,
            beam=ctrl >> 4 & 3,
            immediate=bool(ctrl >> 8 & 1),
            arg0=self.cmd_arg0,
            arg1=self.cmd_arg1,
        )
        now = int(self.now)

        # Stale when a load cycle falls after the planning cycle and at or before this one
        planned = self.push_planned(event, cycle)
        stale = int(self.epoch_trace[planned - self.start]) != self.epoch
        reason = self.sequencer.judge(cmd, now, self.shadow, count, stale,
                                      self.swap_placer(cycle))
        self.push_resp[event.cycle] = OKAY if reason == REASON_NONE else SLVERR
        self.unknown_push.append((cycle - 1, event.cycle))
        self.status_set(self.last_ins_now, cycle, now)
        self.status_set(self.last_ins_t, cycle, cmd.ts)
        refused = reason != REASON_NONE
        if self.auto is not None:
            self.auto.check_response(cycle, SRC_SW, reason, cmd.ts)
        self.status_set(self.seq_outcome, cycle, int(refused) << 8 | reason << 9)
        if refused:
            self.refuse(cmd, reason, cycle)
            return None
        self.sequencer.insert(cmd)
        if cmd.kind == KIND_SWAP:
            for beam in range(self.params.n_beam):
                if cmd.arg0 >> beam & 1:
                    self.later(cycle + 1, self._set_shadow(beam, QUEUED))
        return cmd

    def request_epoch(self, take, cycle):
        """Epoch stamped on a hardware request taken in this cycle."""
        if len(take) > 7:
            return take[7] & 1
        source, kind, _, immediate, ts = take[:5]

        # Find the tracker's cycle c from T = c + max(LOAD_OFFSET, 256)
        if source == SRC_TRACKER and kind == KIND_NCO and not immediate:
            offset = max(self.nav.regs.get("TRK_CFG", 0x10000000) >> 16, TRK_LOAD_OFFSET_MIN)
            for planned in range(cycle, max(self.start, cycle - TRK_PLAN_WINDOW) - 1, -1):
                planned_ts = int(self.now_trace[planned - self.start]) + offset
                if self.intervals is not None:
                    moved = self.intervals.moved(take[2], planned_ts,
                                                 planned + auto_model.TRACKER_KNOWN)
                else:
                    moved = planned_ts
                if ts in (planned_ts, moved):
                    return int(self.epoch_trace[planned - self.start])

        # Walk back over the cycles that a source of higher priority won
        first = cycle
        while first - 1 >= self.start and any(
                other[0] < take[0] for other in self.auto.log.takes.get(first - 1, [])):
            first -= 1
        planned = max(self.start, first - REQ_PLAN_LAG)
        return int(self.epoch_trace[planned - self.start])

    def refuse(self, cmd, reason, cycle):
        self.hw_event(REASON_IRQ[reason], cycle)
        if reason == REASON_LATE:
            self.status_set(self.late_ts, cycle, cmd.ts)
            self.status_set(self.late_cmd, cycle, cmd.kind | cmd.beam << 4
                            | int(cmd.immediate) << 8 | cmd.source << 16)
        elif reason == REASON_STALE:
            self.stale_refusals.append((cycle, cmd))
            self.cancel_total = min(COUNT_MAX, self.cancel_total + 1)
            self.status_set(self.cancel_cnt, cycle, self.cancel_total)

    def judge_hw(self, take, cycle, count):
        """Judge a command of the scheduler or tracker taken in this cycle."""
        source, kind, beam, immediate, ts, arg0, arg1 = take[:7]
        cmd = Command(ts=ts, kind=kind, beam=beam, immediate=bool(immediate), arg0=arg0,
                      arg1=arg1, source=source)
        now = int(self.now)
        stale = self.request_epoch(take, cycle) != self.epoch
        reason = self.sequencer.judge(cmd, now, self.shadow, count, stale,
                                      self.swap_placer(cycle))
        self.auto.check_response(cycle, source, reason, cmd.ts)
        self.auto.hw_commands.append((cycle, now, cmd, reason))
        if reason != REASON_NONE:
            self.refuse(cmd, reason, cycle)
            return None
        self.sequencer.insert(cmd)
        if cmd.kind == KIND_SWAP:
            for index in range(self.params.n_beam):
                if cmd.arg0 >> index & 1:
                    self.later(cycle + 1, self._set_shadow(index, QUEUED))
        return cmd

    def generator_events(self, cycle):
        """Coefficients, shifts and ready marks of the generator, and the scheduler's discards."""
        auto = self.auto
        for item in auto.log.gen.get(cycle, []):
            kind, beam = item[0], item[1]
            if kind not in ("R", "B") and beam >= self.params.n_beam:
                auto.fail(cycle, "generator beam", "< N_BEAM", beam)
                continue
            if kind == "B":
                continue
            if kind == "R":
                beam = 0
            bank = 1 - self.master[beam]
            if kind in ("C", "S") and self.shadow[beam] != FREE:
                auto.fail(cycle, "generator write of beam %d" % beam, "free shadow",
                          "state %d" % self.shadow[beam])
            if kind == "C":
                elem, tap, data = item[2:]
                if elem >= self.params.n_elem or tap >= self.params.n_tap:
                    auto.fail(cycle, "generator write", "element and tap in the build", (elem, tap))
                    continue
                self.coef[bank, beam, elem, tap, 0] = data & COEF_MASK
                self.coef[bank, beam, elem, tap, 1] = data >> 18 & COEF_MASK
            elif kind == "S":
                shift, txg = item[2:]
                self.shift[beam][bank] = (shift & RX_SHIFT_MASK | (txg & 0x1F) << 8
                                          | (txg >> 5 & 0xFF) << 16)
            else:
                for index in range(self.params.n_beam):
                    if not item[1] >> index & 1:
                        continue
                    if self.shadow[index] != FREE:
                        auto.fail(cycle, "generator ready mark of beam %d" % index, "free shadow",
                                  "state %d" % self.shadow[index])
                    self.later(cycle + 1, self._set_shadow(index, READY, (FREE,)))
                    auto.gen_marks.append((cycle, index))
                    self.ready_marks.append((cycle + 1, index, "generator"))
        mask = auto.log.discards.get(cycle, 0)
        for beam in range(self.params.n_beam):
            if mask >> beam & 1:
                if self.shadow[beam] != READY:
                    auto.fail(cycle, "scheduler discard of beam %d" % beam, "ready shadow",
                              "state %d" % self.shadow[beam])
                self.later(cycle + 1, self._set_shadow(beam, FREE, (READY,)))

    def now_at(self, cycle):
        return int(self.now_trace[cycle - self.start])

    # Measurement intervals of the training windows

    def swap_placer(self, cycle):
        """The timestamp an immediate swap judged in this cycle gets: the first tag after the
        latest interval known now that holds now + D_MIN, for the beams of its mask."""
        if self.intervals is None:
            return None

        def place(mask, ts):
            ends = [window.i1 + 1 for beam in range(self.params.n_beam) if mask >> beam & 1
                    for window in self.intervals.known(beam, cycle)
                    if window.i0 <= ts <= window.i1]
            return max(ends) if ends else ts
        return place

    def discard_windows(self, cycle, entries):
        """Windows that a swap or NCO load applied in this cycle discards, found on the
        intervals known in the cycle before."""
        if self.intervals is None:
            return
        for entry in entries:
            if entry.kind == KIND_SWAP:
                beams = [b for b in range(self.params.n_beam) if entry.arg0 >> b & 1]
            elif entry.kind == KIND_NCO:
                beams = [entry.beam]
            else:
                continue
            for beam in beams:
                for window in self.intervals.known(beam, cycle - 1):
                    if window.i0 <= entry.ts <= window.i1 and window.discard is None:
                        window.discard = cycle
                        self.discards.append((cycle, beam, window))

    def _set_shadow(self, beam, state, only=None):
        def action():
            if only is None or self.shadow[beam] in only:
                self.shadow[beam] = state
        return action

    def apply_due(self, cycle):
        entries = self.sequencer.due(int(self.now))
        if not entries:
            return
        swap_mask, nco, map_word = combine_entries(entries)
        self.applies.append((cycle, entries))
        self.discard_windows(cycle, entries)
        sample = cycle + A
        for beam in range(self.params.n_beam):
            if not swap_mask >> beam & 1:
                continue
            bank = 1 - self.master[beam]
            self.bank_segments[beam].append(
                (sample, self.coef[bank, beam].copy(), self.shift[beam][bank] & RX_SHIFT_MASK))
            self.bank_shift_words[beam].append((sample, self.shift[beam][bank]))
            self.later(cycle + 1, self._flip(beam, cycle + 1 + GUARD_LEN))
        if swap_mask:
            self.hw_event(IRQ_SWAP_DONE, cycle)
        for beam, (word, rate) in nco.items():
            self.nco_loads[beam].append((sample, word, rate))
            self.nco_freq_tl[beam].set(cycle + 1, cycle + 1,
                                       word if rate == 0 else None)
            self.nco_rate_tl[beam].set(cycle + 1, cycle + 1, rate)
        if map_word is not None:
            word = mask_map(map_word, self.params.n_beam)
            self.map_changes.append((sample, word))
            self.later(cycle + 1, self._set_map(word))

    def _flip(self, beam, free_cycle):
        def action():
            self.master[beam] ^= 1
            self.shadow[beam] = GUARD
            self.guard_end[beam] = free_cycle
        return action

    def _set_map(self, word):
        def action():
            self.map_word = word
        return action

    def cancel_queue(self, cycle, keep, to_state):
        self.cancel_cycles.append(cycle)
        cancelled = self.sequencer.cancel(keep)
        count = len(cancelled)
        self.cancel_total = min(COUNT_MAX, self.cancel_total + count)
        self.status_set(self.cancel_cnt, cycle, self.cancel_total)
        if count:
            self.hw_event(IRQ_CANCEL, cycle)
        keep_beams = 0
        if keep is not None and keep.kind == KIND_SWAP:
            keep_beams = keep.arg0
        for beam in range(self.params.n_beam):
            if keep_beams >> beam & 1:
                continue
            if to_state == READY:
                self.later(cycle + 1, self._set_shadow(beam, READY, (QUEUED,)))
            else:
                self.later(cycle + 1, self._set_shadow(beam, FREE, (QUEUED, READY)))

    # Time base actions

    def timebase(self, cycle, marks):
        """Frame boundaries and the armed load, in cycle order."""
        now = int(self.now)
        frame = cycle in self.frames
        pending = self.load_cycle is not None and self.load_frame < cycle <= self.load_cycle
        if self.load_cycle == cycle:
            first = self.load_frame + 1
            self.arm = False
            self.arm_reg.set(cycle + 1, cycle + 1, 0)
            self.hw_event(IRQ_TS_LOADED, cycle)
            self.load_cycles.append(cycle)
            self.frame_next = self.load_value + self.frame_len
            if self.frame_len != self.load_frame_len:
                self.frame_next_reg.set(first, cycle + 1 + FRAME_NEXT_SLACK,
                                        self.frame_next if self.frame_len else None)
            marks.append("load")
            self.load_cycle = None
            return
        if pending:
            return
        if frame and self.arm:
            self.load_frame = cycle
            self.load_cycle = cycle + D_LOAD
            self.load_value = self.ts_load
            self.load_frame_len = self.frame_len
            value = self.ts_load + self.frame_len if self.frame_len else None
            self.frame_next_reg.set(cycle + 1, self.load_cycle + 1 + FRAME_NEXT_SLACK, value)
            return
        if frame:
            self.boundary_ts.add(now)
            self.frame_next = now + self.frame_len
            self.frame_next_reg.set(cycle + 1, cycle + 1 + FRAME_NEXT_SLACK,
                                    self.frame_next if self.frame_len else None)
        elif self.frame_len and now == self.frame_next:
            self.boundary_ts.add(now)
            self.frame_next = now + self.frame_len
            self.frame_next_reg.set(cycle + 1, cycle + 1 + FRAME_NEXT_SLACK, self.frame_next)

    def applies_blocked(self, cycle):
        return self.load_cycle is not None and self.load_frame < cycle

    # Main loop

    def run(self):
        n_beam = self.params.n_beam
        self.push_resp = {}
        self.nco_freq_tl = [Timeline(0) for _ in range(n_beam)]
        self.nco_rate_tl = [Timeline(0) for _ in range(n_beam)]
        if self.auto is not None and hasattr(self.auto.log, "windows"):
            self.intervals = auto_model.Intervals(self)
        now = 0
        for cycle in range(self.start, self.stop + 1):
            # Time base edge
            if cycle == self.start:
                now = 0
            elif self.load_cycle == cycle:
                now = (self.load_value + D_LOAD) & 0xFFFFFFFFFFFFFFFF
                self.epoch ^= 1
            else:
                now = (now + 1) & 0xFFFFFFFFFFFFFFFF
            self.now = now
            self.now_trace[cycle - self.start] = now
            self.epoch_trace[cycle - self.start] = self.epoch

            # Judge this cycle's write on the state before the edge
            writes = self.writes_at.get(cycle, [])
            self.judged_shadow = list(self.shadow)
            decisions = [self.judge_write(w) for w in writes]

            # Hardware changes of the previous cycle
            for beam in range(n_beam):
                if self.guard_end[beam] == cycle:
                    self.shadow[beam] = FREE
                    self.guard_end[beam] = None
            for action in self.pending.pop(cycle, []):
                action()

            # Write effects, then the generator's, which win over a register write
            for event, resp in zip(writes, decisions):
                self.write_resp[id(event)] = resp
                self.apply_write(event, resp, cycle)
            if self.ctl_start == cycle:
                self.generator_reset(cycle)
            self.generator_step(cycle)
            if self.auto is not None and self.nav.auto(cycle):
                self.generator_events(cycle)

            # Reads that sample this cycle
            for event in self.reads_at.get(cycle + READ_LAG, []):
                self.predict_read(event, cycle)

            # Actions of this cycle
            count = len(self.sequencer.queue)
            marks = []
            self.timebase(cycle, marks)
            load_now = "load" in marks
            if load_now:
                self.cancel_queue(cycle, None, READY)
            inserted = None
            push = self.pushes.get(cycle)
            if self.auto is not None:
                for take in self.auto.takes_at(cycle):
                    if push is not None:
                        self.auto.fail(cycle, "software insertion", "alone in its cycle",
                                       "with source %d" % take[0])
                    inserted = self.judge_hw(take, cycle, count)
            if push is not None:
                inserted = self.judge_push(push, cycle, count)
            if not self.applies_blocked(cycle) and not load_now:
                self.apply_due(cycle)
            if self.ctl_cancel == cycle:
                self.cancel_queue(cycle, inserted, FREE)
            queued = len(self.sequencer.queue)
            if queued != self.seq_count.last():
                self.status_set(self.seq_count, cycle, queued)
            if hasattr(self.auto, "note_shadow"):
                self.auto.note_shadow(cycle, self.shadow)

        # Future boundaries that a queued handover may name
        if self.frame_len:
            for step in range(4):
                self.boundary_ts.add(self.frame_next + step * self.frame_len)


# ---------------------------------------------------------------------------
# Receive datapath of one epoch


def fill_settings(length, start, reset, changes, width=None):
    """Per-cycle value of a setting, from (cycle, index, value) changes."""
    if width is None:
        return fill_one(length, start, reset, [(c, v) for c, _, v in changes])
    values = np.empty((length, width), dtype=np.int64)
    for index in range(width):
        picked = [(c, v) for c, i, v in changes if i == index]
        values[:, index] = fill_one(length, start, reset[index], picked)
    return values


def fill_one(length, start, reset, changes):
    if not changes:
        return np.full(length, reset, dtype=np.int64)
    cycles = np.array([max(c - start, 0) for c, _ in changes], dtype=np.int64)
    values = np.array([reset] + [v for _, v in changes], dtype=np.int64)
    return values[np.searchsorted(cycles, np.arange(length), side="right")]


# Candidate states of one tag that the search over in-flight static settings may hold
STATIC_STATES_MAX = 1 << 16


def change_lists(changes, count):
    """Per index, the cycles and values of its (cycle, index, value) changes."""
    lists = [([], []) for _ in range(count)]
    for cycle, index, value in sorted(changes, key=lambda change: change[0]):
        lists[index][0].append(cycle)
        lists[index][1].append(value)
    return lists


def in_flight_values(changes, cycle, current, window):
    """The value at a sample's cycle, then each value written up to window cycles later."""
    cycles, values = changes
    found = [current]
    first = bisect.bisect_right(cycles, cycle)
    last = bisect.bisect_right(cycles, cycle + window)
    for value in values[first:last]:
        if value not in found:
            found.append(value)
    return found


def window_rows(changes, start, length, window):
    """Rows of the samples presented up to window cycles before each change."""
    rows = set()
    for cycle in changes[0]:
        rows.update(range(max(cycle - window - start, 0), min(cycle - start, length)))
    return rows


def product_rows(sizes):
    """Every combination of candidate indices, the all-first one in row 0."""
    if not sizes:
        return np.zeros((1, 0), dtype=np.int64)
    grids = np.meshgrid(*[np.arange(size) for size in sizes], indexing="ij")
    return np.stack([grid.ravel() for grid in grids], axis=1).astype(np.int64)


def pack_rows(rows, radix):
    key = np.zeros(len(rows), dtype=np.int64)
    scale = 1
    for column, size in enumerate(radix):
        key += rows[:, column] * scale
        scale *= size
    return key


def segment_index(segments, cycle):
    """Index of the (first, ...) segment in force at a cycle."""
    firsts = [segment[0] for segment in segments]
    return max(bisect.bisect_right(firsts, cycle) - 1, 0)


def segment_at(segments, cycle):
    return segments[segment_index(segments, cycle)]


class ChoiceChain:
    """Forward search over the candidates of in-flight samples, one tag after the next.

    A state names one candidate of every variable of a tag. The states kept after a tag fit its
    outputs and agree, on every variable they share, with a state kept after the tag before.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.names = {}
        self.states = None

    def step(self, names, sizes, score):
        """Choose a state for a tag, or None when it has too many.

        score(rows) gives for each row whether the tag's outputs fit and how many of them do.
        Returns the row chosen and whether it agrees with the tags before.
        """
        total = 1
        for size in sizes:
            total *= size
        if total > STATIC_STATES_MAX:
            self.reset()
            return None, False
        rows = product_rows(sizes)
        allowed = np.ones(len(rows), dtype=bool)
        shared = [(i, self.names[name]) for i, name in enumerate(names) if name in self.names]
        if self.states is not None and shared:
            mine = [i for i, _ in shared]
            theirs = [j for _, j in shared]
            radix = [sizes[i] for i in mine]
            allowed = np.isin(pack_rows(rows[:, mine], radix),
                              pack_rows(self.states[:, theirs], radix))
        fits, hits = score(rows)
        good = fits & allowed
        self.names = {name: i for i, name in enumerate(names)}
        if good.any():
            self.states = rows[good]
            return rows[np.argmax(good)], True

        # Report the closest state, then start afresh from the states that fit this tag alone
        pool = np.nonzero(allowed)[0] if allowed.any() else np.arange(len(rows))
        best = pool[np.argmax(hits[pool])]
        self.states = rows[fits] if fits.any() else None
        return rows[best], False


class Datapath:
    """Receive path of one epoch, vectorized over cycles."""

    def __init__(self, params, control, valid, data, stop=None, first=None, base=0,
                 phase0=None, seen=None):
        self.params = params
        self.control = control
        self.seen = seen
        start = control.start if first is None else first
        stop = control.stop if stop is None else stop
        self.start = start
        self.length = stop - start + 1
        self.out_stop = stop
        self.phase0 = phase0
        self.windowed = first is not None
        length = self.length
        n_elem = params.n_elem

        # Inputs of this epoch or window, invalid where the log has none
        inputs = np.zeros((length, n_elem), dtype=np.int64)
        masks = np.zeros(length, dtype=np.int64)
        have = max(0, min(base + len(valid), base + len(data), stop + 1) - start)
        if have:
            inputs[:have] = data[start - base:start - base + have]
            masks[:have] = valid[start - base:start - base + have]
        self.xi, self.xq = unpack_sample(inputs)
        self.in_valid = (masks[:, None] >> np.arange(n_elem)) & 1 == 1

    def settings_at(self):
        c = self.control
        params = self.params
        n_elem = params.n_elem
        length = self.length
        dc = fill_settings(length, self.start, [0] * n_elem, c.settings["DC"], n_elem)
        gain_i = fill_settings(length, self.start, [0x10000] * n_elem,
                               c.settings["GAIN_I"], n_elem)
        gain_q = fill_settings(length, self.start, [0] * n_elem,
                               c.settings["GAIN_Q"], n_elem)
        skew = fill_settings(length, self.start, [0] * n_elem,
                             c.settings["SKEW"], n_elem)
        enable_word = fill_settings(length, self.start, (1 << n_elem) - 1,
                                    c.settings["ELEM_EN"])
        enable = (enable_word[:, None] >> np.arange(n_elem)) & 1 == 1
        return dc, gain_i, gain_q, skew, enable

    def _ingest(self, rows, dc, gain_i, gain_q, enable):
        yi, yq, sat = ingest(
            self.xi[rows], self.xq[rows], signed(dc, 16), signed(dc >> 16, 16),
            signed(gain_i, 18), signed(gain_q, 18))
        valid = self.in_valid[rows] & enable
        fs = valid & full_scale(self.xi[rows], self.xq[rows])
        sat = sat & valid
        yi = np.where(valid, yi, 0)
        yq = np.where(valid, yq, 0)
        return yi, yq, valid, sat, fs

    def run(self):
        c = self.control
        params = self.params
        n_elem = params.n_elem
        n_beam = params.n_beam
        n_tap = params.n_tap
        length = self.length
        start = self.start
        cycles = np.arange(length)

        dc, gain_i, gain_q, skew, enable = self.settings_at()
        self.enable = enable

        # Ingest with the settings of each sample's own cycle
        yi, yq, yv, sat, fs = self._ingest(slice(None), dc, gain_i, gain_q, enable)

        # Receive resets discard samples and flush the lines
        discard = np.zeros(length, dtype=bool)
        suppress = np.zeros(length, dtype=bool)
        inflight = np.zeros(length, dtype=bool)
        for cycle in c.rx_resets:
            at = cycle - start
            discard[max(at, 0):max(at + RST_LEN, 0)] = True
            # The sample in the output register in the reset's first cycle still leaves
            suppress[max(at - L_RX + 1, 0):max(at + RST_LEN, 0)] = True
            if cycle != c.start:
                inflight[max(at - L_RX + 1, 0):max(at, 0)] = True
        yi[discard] = 0
        yq[discard] = 0
        yv[discard] = False
        sat[discard] = False
        fs[discard] = False

        # Samples in flight at a static setting change may use either value
        self.discard = discard
        changes = self.element_changes()
        fills = {"DC": dc, "GAIN_I": gain_i, "GAIN_Q": gain_q, "ELEM_EN": enable}
        y_alt, sat_maybe, fs_maybe = self._ingest_choices(changes, fills, (yi, yq, yv, sat, fs))

        # Skew line
        source = cycles[:, None] - skew
        inside = source >= 0
        source = np.where(inside, source, 0)
        elems = np.arange(n_elem)[None, :]
        xi = np.where(inside, yi[source, elems], 0)
        xq = np.where(inside, yq[source, elems], 0)
        xv = np.where(inside, yv[source, elems], False)
        xi[discard] = 0
        xq[discard] = 0
        xv[discard] = False
        self.x_alt = self._aligned_choices(changes, skew, y_alt, (yi, yq, yv))
        x_amb = np.zeros((length, n_elem), dtype=bool)
        for row, elem in self.x_alt:
            x_amb[row, elem] = True
        self.valid_any = xv.any(axis=1)
        amb_any = x_amb.any(axis=1)

        # An output is open to choice when any of its taps is
        out_amb = amb_any.copy()
        for k in range(1, n_tap):
            out_amb[k:] |= amb_any[:-k]

        # Counters of the ingest
        miss = self.valid_any[:, None] & enable & ~xv
        self.counts = {}
        flight = inflight[:, None]
        self.counts["FS_CNT"] = (fs & ~fs_maybe & ~flight, fs_maybe | (fs & flight))
        self.counts["SAT_CNT"] = (sat & ~sat_maybe & ~flight, sat_maybe | (sat & flight))
        miss_maybe = amb_any[:, None] | (miss & flight)

        # A tag near an enable change may count its element as enabled or not. The skew line can
        # hold a sample presented before the change, so the span reaches SKEW_MAX tags past it.
        for elem in range(n_elem):
            for cycle in changes["ELEM_EN"][elem][0]:
                rows = slice(max(cycle - L_RX - start, 0),
                             max(min(cycle + SKEW_MAX - start, length), 0))
                miss_maybe[rows, elem] |= self.valid_any[rows] & ~xv[rows, elem]
        self.counts["MISS_CNT"] = (miss & ~miss_maybe, miss_maybe)

        # Combiner
        pad = np.zeros((n_tap - 1, n_elem), dtype=np.int64)
        pad_i = np.vstack([pad, xi])
        pad_q = np.vstack([pad, xq])
        zi = np.zeros((length, n_beam), dtype=np.int64)
        zq = np.zeros((length, n_beam), dtype=np.int64)
        zsat = np.zeros((length, n_beam), dtype=bool)
        for beam in range(n_beam):
            segments = c.bank_segments[beam]
            for index, (first, coef, shift) in enumerate(segments):
                last = segments[index + 1][0] if index + 1 < len(segments) else start + length
                lo = max(first - start, 0)
                hi = min(last - start, length)
                if hi <= lo:
                    continue
                coef_i = signed(coef[:, :, 0], 18)
                coef_q = signed(coef[:, :, 1], 18)
                rows = slice(lo, hi + n_tap - 1)
                bi, bq, bs = combine(pad_i[rows], pad_q[rows], coef_i, coef_q, shift)
                zi[lo:hi, beam] = bi
                zq[lo:hi, beam] = bq
                zsat[lo:hi, beam] = bs

        # NCOs and rotator
        phase = np.zeros((length, n_beam), dtype=np.int64)
        for beam in range(n_beam):
            loads = sorted(((s - start, w, r) for s, w, r in c.nco_loads[beam]),
                           key=lambda ld: ld[0])
            phase0 = 0 if self.phase0 is None else int(self.phase0[beam])
            phase[:, beam] = nco_phase(length, loads, phase0)
        self.phase = phase
        cos, sin = cordic_sincos(phase)
        oi, oq, osat = rotate(zi, zq, cos, sin)
        self.zi = zi
        self.zq = zq
        self.aligned_i = xi
        self.aligned_q = xq
        self.aligned_v = xv
        self.cos = cos
        self.sin = sin
        self.out_i = oi
        self.out_q = oq

        # Receive map and sidebands
        map_word = fill_settings(length, start, mask_map(MAP_RESET, n_beam),
                                 [(s, None, w) for s, w in c.map_changes])
        ports = np.arange(n_beam)
        rx_map = (map_word[:, None] >> (2 * ports)) & 3
        rx_en = (map_word[:, None] >> (8 + ports)) & 1 == 1
        mast = fill_settings(length, start, [0] * n_beam, c.settings["MAST"], n_beam)
        tid_amb = np.zeros((length, n_beam), dtype=bool)
        for cycle, beam, _ in c.settings["MAST"]:
            tid_amb[max(cycle - L_RX - start, 0):max(cycle - start, 0), beam] = True
        self.rx_map = rx_map
        self.rx_en = rx_en
        self.mast = mast

        # Output saturation per physical beam
        beam_sat = zsat | osat
        shown = np.zeros((length, n_beam), dtype=bool)
        for port in range(n_beam):
            for beam in range(n_beam):
                shown[:, beam] |= rx_en[:, port] & (rx_map[:, port] == beam)
        shown &= self.valid_any[:, None]
        sure = beam_sat & shown & ~suppress[:, None] & ~out_amb[:, None]
        maybe = (beam_sat & ~sure) | out_amb[:, None] | (inflight[:, None] & beam_sat)
        maybe &= ~sure
        self.counts["OUT_SAT_CNT"] = (sure, maybe)

        # Receive saturation events, uncertain where a receive reset meets them in flight
        ingest_flight = np.zeros(length, dtype=bool)
        output_flight = np.zeros(length, dtype=bool)
        for cycle in c.rx_resets[1:]:
            at = cycle - start
            ingest_flight[max(at - RX_SAT_INGEST, 0):max(at, 0)] = True
            output_flight[max(at - RX_SAT_OUTPUT, 0):max(at, 0)] = True
        any_sat = sat.any(axis=1)
        ingest_sure = (sat & ~sat_maybe).any(axis=1) & ~ingest_flight
        ingest_maybe = (sat_maybe.any(axis=1) | (any_sat & ingest_flight)) & ~ingest_sure
        any_beam_sat = beam_sat.any(axis=1)
        output_sure = any_beam_sat & self.valid_any & ~out_amb & ~output_flight
        output_maybe = (out_amb | any_beam_sat) & ~output_sure

        # Events by their event cycle, and past the end of the sample logs any cycle may hold one
        total = length if self.windowed else max(length, c.stop - start + 1)
        sat_sure = np.zeros(total, dtype=bool)
        sat_maybe_any = np.zeros(total, dtype=bool)
        for lag, sure, maybe in ((RX_SAT_INGEST, ingest_sure, ingest_maybe),
                                 (RX_SAT_OUTPUT, output_sure, output_maybe)):
            count = max(0, min(length, total - lag))
            sat_sure[lag:lag + count] |= sure[:count]
            sat_maybe_any[lag:lag + count] |= maybe[:count]
        sat_maybe_any[length:] = True
        sat_maybe_any &= ~sat_sure
        self.sat_events = (sat_sure, sat_maybe_any)
        if not self.windowed:
            c.interrupts.bulk_events(IRQ_RX_SAT, sat_sure, sat_maybe_any)

        # Output samples, each port with its own copy of the beam it presents
        self.allowed = rx_en & ~suppress[:, None]
        self.allowed &= (cycles + start + L_RX <= self.out_stop)[:, None]
        present = self.allowed & self.valid_any[:, None]
        port_data = pack_sample(oi[cycles[:, None], rx_map], oq[cycles[:, None], rx_map])
        port_tid = mast[cycles[:, None], rx_map] << 8 | rx_map
        unchecked = np.repeat(out_amb[:, None], n_beam, axis=1)
        tid_unchecked = tid_amb[cycles[:, None], rx_map]
        if self.seen is not None:
            unchecked, tid_unchecked = self.resolve(present, port_data, port_tid, out_amb)
        rows, port = np.nonzero(present)
        self.outputs = {
            "cycle": rows + start + L_RX,
            "port": port,
            "tuser": c.now_trace[rows + start - c.start],
            "tid": port_tid[rows, port],
            "data": port_data[rows, port],
            "unchecked": unchecked[rows, port],
            "tid_unchecked": tid_unchecked[rows, port],
        }
        self.out_amb = unchecked.any(axis=1) if self.seen is not None else out_amb
        self.suppress = suppress

    def element_changes(self):
        """Per static setting and element, the cycles and values of its changes."""
        c = self.control
        n_elem = self.params.n_elem
        changes = {name: change_lists(c.settings[name], n_elem)
                   for name in ("DC", "GAIN_I", "GAIN_Q", "SKEW")}
        bits = []
        word = (1 << n_elem) - 1
        for cycle, _, value in c.settings["ELEM_EN"]:
            for elem in range(n_elem):
                if (value ^ word) >> elem & 1:
                    bits.append((cycle, elem, value >> elem & 1 == 1))
            word = value
        changes["ELEM_EN"] = change_lists(bits, n_elem)
        return changes

    def _ingest_choices(self, changes, fills, defaults):
        """Every ingest result that a sample in flight at a change may have, where not one."""
        n_elem = self.params.n_elem
        length = self.length
        start = self.start
        yi, yq, yv, sat, fs = defaults
        sat_maybe = np.zeros((length, n_elem), dtype=bool)
        fs_maybe = np.zeros((length, n_elem), dtype=bool)
        y_alt = {}
        names = ("DC", "GAIN_I", "GAIN_Q", "ELEM_EN")
        for elem in range(n_elem):
            rows = set()
            for name in names:
                rows |= window_rows(changes[name][elem], start, length, L_RX)
            for row in sorted(rows):
                if self.discard[row] or not self.in_valid[row, elem]:
                    continue
                cycle = row + start
                options = [in_flight_values(changes[name][elem], cycle,
                                            fills[name][row, elem].item(), L_RX)
                           for name in names]
                if all(len(values) == 1 for values in options):
                    continue
                found = []
                flags = set()
                xi = int(self.xi[row, elem])
                xq = int(self.xq[row, elem])
                for dc, gi, gq, on in itertools.product(*options):
                    if not on:
                        result = (0, 0, False)
                        flags.add((False, False))
                    else:
                        ri, rq, saturated = ingest(xi, xq, signed_int(dc, 16),
                                                   signed_int(dc >> 16, 16),
                                                   signed_int(gi, 18), signed_int(gq, 18))
                        result = (int(ri), int(rq), True)
                        flags.add((bool(saturated), bool(full_scale(xi, xq))))
                    if result not in found:
                        found.append(result)
                if len(found) > 1:
                    y_alt[row, elem] = found
                sat_maybe[row, elem] = len({flag[0] for flag in flags}) > 1
                fs_maybe[row, elem] = len({flag[1] for flag in flags}) > 1
        return y_alt, sat_maybe, fs_maybe

    def _aligned_choices(self, changes, skew, y_alt, defaults):
        """Every aligned sample x_e[t] that the skew line may give, where not one."""
        n_elem = self.params.n_elem
        length = self.length
        start = self.start
        yi, yq, yv = defaults
        tags = {elem: window_rows(changes["SKEW"][elem], start, length, L_RX)
                for elem in range(n_elem)}
        for row, elem in y_alt:
            tags[elem].update(range(row, min(row + SKEW_MAX + 1, length)))
        x_alt = {}
        for elem in range(n_elem):
            for row in sorted(tags[elem]):
                if self.discard[row]:
                    continue
                found = []
                for delay in in_flight_values(changes["SKEW"][elem], row + start,
                                              skew[row, elem].item(), L_RX):
                    src = row - delay
                    if src < 0:
                        options = [(0, 0, False)]
                    else:
                        options = y_alt.get((src, elem)) or [
                            (int(yi[src, elem]), int(yq[src, elem]), bool(yv[src, elem]))]
                    for option in options:
                        if option not in found:
                            found.append(option)
                if len(found) > 1:
                    x_alt[row, elem] = found
        return x_alt

    def resolve(self, present, port_data, port_tid, out_amb):
        """Choose for every output open to choice the candidates that the logged outputs show.

        Fills present, port_data and port_tid in place and returns the unchecked flags of the
        data and of the tid, set only where a tag has too many states to search.
        """
        c = self.control
        params = self.params
        n_elem = params.n_elem
        n_beam = params.n_beam
        n_tap = params.n_tap
        length = self.length
        start = self.start
        xi, xq, xv = self.aligned_i, self.aligned_q, self.aligned_v
        unchecked = np.zeros((length, n_beam), dtype=bool)
        tid_unchecked = np.zeros((length, n_beam), dtype=bool)

        # Logged outputs by cycle and port
        seen = self.seen
        good = seen["port"].astype(np.int64) < n_beam
        keys = seen["cycle"].astype(np.int64) * n_beam + seen["port"].astype(np.int64)
        index = np.nonzero(good)[0]
        index = index[np.argsort(keys[index], kind="stable")]
        sorted_keys = keys[index]

        def lookup(cycle, port):
            key = cycle * n_beam + port
            at = int(np.searchsorted(sorted_keys, key))
            if at < len(sorted_keys) and sorted_keys[at] == key:
                return int(index[at])
            return None

        by_row = {}
        for row, elem in self.x_alt:
            by_row.setdefault(row, []).append(elem)

        chain = ChoiceChain()
        last = None
        for row in np.nonzero(out_amb)[0].tolist():
            if last != row - 1:
                chain.reset()
            last = row
            names = [(src, elem) for src in range(row - n_tap + 1, row + 1)
                     for elem in sorted(by_row.get(src, ()))]
            options = [self.x_alt[name] for name in names]
            ports = [p for p in range(n_beam) if self.allowed[row, p]]
            beams = sorted({int(self.rx_map[row, p]) for p in ports})

            # Sums of the default taps, and each candidate's change to them
            fixed = np.ones(n_elem, dtype=bool)
            fixed[[elem for src, elem in names if src == row]] = False
            base_valid = bool(xv[row, fixed].any())
            terms = {}
            for beam in beams:
                _, coef, shift = segment_at(c.bank_segments[beam], row + start)
                coef_i = signed(coef[:, :, 0], 18)
                coef_q = signed(coef[:, :, 1], 18)
                acc_i = 0
                acc_q = 0
                for k in range(min(n_tap, row + 1)):
                    acc_i += int(xi[row - k] @ coef_i[:, k] - xq[row - k] @ coef_q[:, k])
                    acc_q += int(xq[row - k] @ coef_i[:, k] + xi[row - k] @ coef_q[:, k])
                deltas = []
                for (src, elem), values in zip(names, options):
                    k = row - src
                    di = np.array([v[0] for v in values], dtype=np.int64) - xi[src, elem]
                    dq = np.array([v[1] for v in values], dtype=np.int64) - xq[src, elem]
                    ci = int(coef_i[elem, k])
                    cq = int(coef_q[elem, k])
                    deltas.append((ci * di - cq * dq, ci * dq + cq * di))
                terms[beam] = (acc_i, acc_q, shift, deltas)
            tap_valid = [(i, np.array([v[2] for v in values]))
                         for i, (name, values) in enumerate(zip(names, options)) if name[0] == row]

            def evaluate(rows):
                valid = np.full(len(rows), base_valid)
                for i, flags in tap_valid:
                    valid |= flags[rows[:, i]]
                outs = {}
                for beam, (acc_i, acc_q, shift, deltas) in terms.items():
                    sum_i = np.full(len(rows), acc_i, dtype=np.int64)
                    sum_q = np.full(len(rows), acc_q, dtype=np.int64)
                    for i, (delta_i, delta_q) in enumerate(deltas):
                        sum_i += delta_i[rows[:, i]]
                        sum_q += delta_q[rows[:, i]]
                    zi = saturate(round_shift(sum_i, shift), 18)
                    zq = saturate(round_shift(sum_q, shift), 18)
                    oi, oq, _ = rotate(zi, zq, self.cos[row, beam], self.sin[row, beam])
                    outs[beam] = pack_sample(oi, oq)
                return valid, outs

            # Logged outputs of the tag
            logged = {p: lookup(row + start + L_RX, p) for p in ports}

            def score(rows):
                valid, outs = evaluate(rows)
                hits = np.zeros(len(rows), dtype=np.int64)
                for p in ports:
                    at = logged[p]
                    if at is None:
                        hits += ~valid
                    else:
                        beam = int(self.rx_map[row, p])
                        hits += valid & (outs[beam] == int(seen["data"][at]))
                return hits == len(ports), hits

            chosen, _ = chain.step(names, [len(values) for values in options], score)
            if chosen is None:
                unchecked[row] = True
                continue
            valid, outs = evaluate(chosen[None, :])
            for p in ports:
                present[row, p] = bool(valid[0])
                port_data[row, p] = int(outs[int(self.rx_map[row, p])][0])

        # MAST_IDX of each beam, old or new for samples in flight at its change
        masts = change_lists(c.settings["MAST"], n_beam)
        for beam in range(n_beam):
            for row in sorted(window_rows(masts[beam], start, length, L_RX)):
                values = in_flight_values(masts[beam], row + start,
                                          self.mast[row, beam].item(), L_RX)
                for p in range(n_beam):
                    if not present[row, p] or self.rx_map[row, p] != beam:
                        continue
                    at = lookup(row + start + L_RX, p)
                    if at is not None and int(seen["tid"][at]) in [v << 8 | beam for v in values]:
                        port_tid[row, p] = int(seen["tid"][at])
        return unchecked, tid_unchecked

    def counter(self, name, index):
        sure, maybe = self.counts[name]
        sure_p = np.nonzero(sure[:, index])[0] + self.start
        maybe_p = np.nonzero(maybe[:, index])[0] + self.start
        return CounterTrack(sure_p, maybe_p, self.control.count_clears)


# ---------------------------------------------------------------------------
# Whole log


class Prediction:
    def __init__(self):
        self.outputs = []
        self.writes = []
        self.reads = []
        self.irq = None
        self.irq_concrete = None
        self.epochs = []
        self.unchecked_regions = []
        self.tx_paths = []
        self.nav_regs = []
        self.auto = []


def epochs_of(log):
    """Split the log into rst_n epochs of (start, stop, events)."""
    bounds = []
    start = 0
    low = False
    for event in log.events:
        if event.kind != "RSTN":
            continue
        if event.value == 0 and not low:
            bounds.append((start, min(event.cycle, log.end)))
            low = True
        elif event.value == 1 and low:
            start = event.cycle
            low = False
        elif event.value == 1 and not low and event.cycle == 0:
            start = 0
    if not low:
        bounds.append((start, log.end))
    epochs = []
    for first, last in bounds:
        if last < first:
            continue
        inside = [e for e in log.events
                  if first <= e.cycle <= last and e.kind in ("W", "R", "A", "F", "NAV")]
        epochs.append((first, last, inside))
    return epochs


def predict(log, resolve=True):
    """Run the model over a log and return what the block must do.

    With resolve set, outputs whose samples met a static setting change in flight are matched
    against the logged outputs, which must show one of the values each sample may take.
    """
    params = log.params
    result = Prediction()
    end = log.end
    irq = np.zeros(end + 1, dtype=np.int8)
    irq_concrete = np.zeros(end + 1, dtype=np.int8)
    for first, last, events in epochs_of(log):
        control = ControlModel(params, first, last, events)
        auto_log = getattr(log, "auto", None)
        if auto_log is not None:
            control.auto = auto_model.AutoState(auto_log, first, last)
        control.run()
        control.nav.advance(control.stop, control)
        if control.auto is not None:
            auto_model.finish(control, params, events)
            result.auto.append(control.auto)
        result.nav_regs.append(control.nav)

        # Samples end at SAMPLES_UNTIL when the bench stopped their logs
        horizon = getattr(log, "samples_until", None)
        stop = None
        if horizon is not None and horizon <= control.stop:
            stop = max(horizon - 1, control.start)
        seen = log.outputs if resolve else None
        datapath = Datapath(params, control, log.valid, log.data, stop, seen=seen)
        datapath.run()
        if getattr(log, "tx", None) is not None:
            import tx_model
            path = tx_model.TxPath(params, control, datapath, events, log.tx, stop,
                                   resolve=resolve)
            path.run()
            result.tx_paths.append(path)
        if control.auto is not None and control.nav.auto_from is not None:
            auto_model.open_irq(control, control.nav.auto_from)
        elif control.auto is not None:
            auto_model.open_correlator_irq(control)
        control.interrupts.run()
        if stop is not None:
            control.interrupts.irq[stop + 1 - control.start:] = -1
        result.epochs.append((control, datapath))

        # Register reads that need the datapath or the interrupt pass
        for event, _, name, index, cycle in control.deferred:
            if name == "INT_STAT":
                value, mask = control.interrupts.status(cycle)
                mask &= ~control.adapt.int_stat_mask(cycle)
                mask &= ~control.nav.int_stat_mask(cycle)
                if stop is not None and cycle > stop:
                    mask &= ~(1 << IRQ_RX_SAT | 1 << IRQ_TX_UNDERFLOW)
                control.reads.append(ReadPrediction(event, OKAY, value, mask, name))
                continue
            if stop is not None and cycle > stop:
                control.reads.append(ReadPrediction(event, OKAY, 0, 0, name))
                continue
            value = datapath.counter(name, index).value(cycle)
            if value is None:
                control.reads.append(ReadPrediction(event, OKAY, 0, 0, name))
            else:
                control.reads.append(ReadPrediction(event, OKAY, value, 0xFFFFFFFF, name))
        nav_model.release_auto(result, control, datapath, events, READ_LAG)
        for event in events:
            if event.kind == "W":
                result.writes.append((event, control.write_resp.get(id(event))))
        result.reads.extend(control.reads)
        result.outputs.append(datapath.outputs)
        irq[first:last + 1] = control.interrupts.irq[:last - first + 1]
        irq_concrete[first:last + 1] = control.interrupts.irq_concrete[:last - first + 1]

    # Accesses while rst_n is low are refused by the block
    inside = set()
    for first, last, events in epochs_of(log):
        inside.update(id(e) for e in events)
    for event in log.events:
        if event.kind == "W" and id(event) not in inside:
            result.writes.append((event, "none"))
        if event.kind == "R" and id(event) not in inside:
            result.reads.append(ReadPrediction(event, "none"))
    result.irq = irq
    result.irq_concrete = irq_concrete
    return result


def concrete_read(control, datapath, prediction):
    """A value the block may return, for logs written from the model."""
    event = prediction.event
    if prediction.resp != OKAY:
        return 0
    name = prediction.note
    cycle = event.cycle - READ_LAG
    if name == "INT_STAT":
        return control.interrupts.status_concrete(cycle)
    if name in ("FS_CNT", "SAT_CNT", "MISS_CNT", "OUT_SAT_CNT"):
        index = control.decode(event.addr)[2]
        return datapath.counter(name, index).concrete(cycle)
    if name == "NCO_PHASE":
        beam = control.decode(event.addr)[2]
        return int(datapath.phase[cycle - datapath.start, beam])
    return prediction.value


def complete_log(log):
    """Fill responses, read data, outputs and irq changes from the model."""
    result = predict(log, resolve=False)
    for event, resp in result.writes:
        event.resp = OKAY if resp in (None, "none") else resp
    readers = {}
    for control, datapath in result.epochs:
        for read in control.reads:
            readers[id(read.event)] = (control, datapath, read)
    for event in log.events:
        if event.kind == "R" and id(event) in readers:
            control, datapath, read = readers[id(event)]
            event.resp = read.resp if read.resp is not None else OKAY
            event.data = concrete_read(control, datapath, read)
    columns = {key: [] for key in ("cycle", "port", "tuser", "tid", "data")}
    for out in result.outputs:
        for key in columns:
            columns[key].append(out[key])
    log.outputs = {
        key: np.concatenate(columns[key]) if columns[key] else empty_outputs()[key]
        for key in columns
    }
    log.outputs["tuser"] = log.outputs["tuser"].astype(np.uint64)
    log.events = [e for e in log.events if e.kind not in ("IRQ", "END")]
    level = 0
    for cycle, value in enumerate(result.irq_concrete):
        if value != level:
            log.events.append(Event("IRQ", cycle, value=int(value)))
            level = value
    log.events.append(Event("END", log.end))
    log.events.sort(key=lambda e: e.cycle)
    return log


class Stimulus:
    """Builds a log's inputs and events for self-tests and examples."""

    def __init__(self, params, cycles):
        self.params = params
        self.cycles = cycles
        self.valid = np.zeros(cycles, dtype=np.int64)
        self.data = np.zeros((cycles, params.n_elem), dtype=np.int64)
        self.events = []

    def samples(self, first, xi, xq, valid=None):
        """Present samples from a cycle on: arrays of shape (n, N_ELEM)."""
        xi = np.asarray(xi, dtype=np.int64)
        xq = np.asarray(xq, dtype=np.int64)
        rows = slice(first, first + xi.shape[0])
        self.data[rows] = pack_sample(xi, xq)
        if valid is None:
            valid = (1 << self.params.n_elem) - 1
        self.valid[rows] = valid

    def write(self, cycle, addr, data, strb=0xF, taken=None):
        """A write whose BVALID rises in cycle, taken (address and data) in cycle taken."""
        self.events.append(Event("W", cycle, addr, data & 0xFFFFFFFF, strb))
        if taken is not None:
            self.events.append(Event("A", taken, addr))

    def read(self, cycle, addr):
        """A read that samples the state of cycle - 1."""
        self.events.append(Event("R", cycle + READ_LAG - 1, addr))

    def frame(self, cycle):
        self.events.append(Event("F", cycle))

    def reset(self, low, high):
        self.events.append(Event("RSTN", low, value=0))
        self.events.append(Event("RSTN", high, value=1))

    def log(self):
        events = sorted(self.events, key=lambda e: e.cycle)
        return Log(self.params, self.valid, self.data, events,
                   end=self.cycles - 1)
