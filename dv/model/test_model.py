# Landshut-BF model self-tests

import math
import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import check  # noqa: E402
import lsbf_model as m  # noqa: E402

FS = 400e6
PUSH = 0x064
CMD_CTRL = 0x060
CMD_ARG0 = 0x058
CMD_ARG1 = 0x05C
CMD_TS_LO = 0x050
SHADOW_CTRL = 0x08C
SHADOW_STATE = 0x090
SEQ_STATUS = 0x068


def coef_addr(bank, beam, elem, tap, part=0):
    return 0x4000 + 0x2000 * bank + 0x800 * beam + 0x40 * elem + 8 * tap + 4 * part


def freq_word(hertz):
    return int(round(hertz / FS * 2 ** 32)) & 0xFFFFFFFF


def push(stim, cycle, kind, arg0=0, arg1=0, beam=0, ts=None):
    """Fill the command registers and push; returns the judgement cycle."""
    ctrl = kind | beam << 4 | (0x100 if ts is None else 0)
    stim.write(cycle, CMD_CTRL, ctrl)
    stim.write(cycle + 3, CMD_ARG0, arg0)
    stim.write(cycle + 6, CMD_ARG1, arg1)
    stim.write(cycle + 9, CMD_TS_LO, 0 if ts is None else ts)
    stim.write(cycle + 14, PUSH, 1)
    return cycle + 12


def run(stim):
    log = stim.log()
    m.complete_log(log)
    return log


def writes_at(log, cycle):
    return [e for e in log.events if e.kind == "W" and e.cycle == cycle]


def read_at(log, cycle):
    cycle += m.READ_LAG - 1
    found = [e for e in log.events if e.kind == "R" and e.cycle == cycle]
    assert len(found) == 1, cycle
    return found[0]


# ---------------------------------------------------------------------------
# Scalar reference written straight from the formulas


def ref_sincos(phase):
    angle = (phase & 0xFFFFFFFF) >> 8
    quadrant = angle >> 22
    x, y, z = m.CORDIC_X0, 0, angle % (1 << 22)
    for i, step in enumerate(m.ATAN):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + step
    if quadrant == 1:
        x, y = -y, x
    elif quadrant == 2:
        x, y = -x, -y
    elif quadrant == 3:
        x, y = y, -x

    def clip(v):
        return max(-131071, min(131071, v))

    return clip((x + 32) >> 6), clip((y + 32) >> 6)


def sat(value, bits):
    limit = 1 << (bits - 1)
    return max(-limit, min(limit - 1, value))


def ref_receive(params, cycles, xi, xq, valid, elem_cfg, banks, swap_at, nco, map_at,
                new_map):
    """Per-sample outputs {(output cycle, port): (tag, tid, data)}."""
    n_elem, n_beam, n_tap = params.n_elem, params.n_beam, params.n_tap
    y = [[(0, 0, False)] * n_elem for _ in range(cycles)]
    for p in range(m.RST_LEN, cycles):
        for e in range(n_elem):
            dc_i, dc_q, g_i, g_q, enabled, _ = elem_cfg[e]
            if not (valid[p] >> e & 1) or not enabled:
                continue
            di = int(xi[p][e]) - dc_i
            dq = int(xq[p][e]) - dc_q
            pi = di * g_i - dq * g_q
            pq = di * g_q + dq * g_i
            y[p][e] = (sat((pi + 2 ** 15) >> 16, 16), sat((pq + 2 ** 15) >> 16, 16), True)
    x = [[(0, 0, False)] * n_elem for _ in range(cycles)]
    for p in range(cycles):
        for e in range(n_elem):
            src = p - elem_cfg[e][5]
            if src >= 0:
                x[p][e] = y[src][e]

    # NCO recursion, one step per cycle
    phases = [[0] * cycles for _ in range(n_beam)]
    for b in range(n_beam):
        phase, freq, rate = 0, 0, 0
        for t in range(cycles):
            if b in nco and t == nco[b][0]:
                freq = nco[b][1] << 24
                rate = m.signed_int(nco[b][2], 32)
            phases[b][t] = phase
            phase = (phase + (freq >> 24)) % 2 ** 32
            freq = (freq + rate) % 2 ** 56

    out = {}
    for p in range(m.RST_LEN, cycles - m.L_RX):
        if not any(x[p][e][2] for e in range(n_elem)):
            continue
        word = new_map if p >= map_at else m.MAP_RESET
        for port in range(n_beam):
            if not word >> (8 + port) & 1:
                continue
            b = word >> 2 * port & 3
            coef, shift = banks[b][1 if p >= swap_at.get(b, 1 << 40) else 0]
            acc_i = acc_q = 0
            for e in range(n_elem):
                for k in range(n_tap):
                    if p - k < 0:
                        continue
                    si, sq, _ = x[p - k][e]
                    ci, cq = coef[e][k]
                    acc_i += si * ci - sq * cq
                    acc_q += si * cq + sq * ci
            if shift:
                acc_i = (acc_i + (1 << (shift - 1))) >> shift
                acc_q = (acc_q + (1 << (shift - 1))) >> shift
            zi, zq = sat(acc_i, 18), sat(acc_q, 18)
            cos, sin = ref_sincos(phases[b][p])
            ri = zi * cos + zq * sin
            rq = zq * cos - zi * sin
            oi = sat((ri + 2 ** 18) >> 19, 16)
            oq = sat((rq + 2 ** 18) >> 19, 16)
            out[(p + m.L_RX, port)] = (p, b, (oq & 0xFFFF) << 16 | (oi & 0xFFFF))
    return out


def datapath_case(n_elem, n_beam, n_tap, seed):
    params = m.Params(n_elem=n_elem, n_beam=n_beam, n_tap=n_tap)
    rng = np.random.default_rng(seed)
    swapped = [b for b in range(n_beam) if b % 2 == 0]
    setup = 20 + 8 * n_elem + 4 + len(swapped) * (4 * n_elem * n_tap + 4) + 4
    cycles = setup + 700
    stim = m.Stimulus(params, cycles)

    # Static settings while the path is idle
    elem_cfg = []
    cycle = 20
    for e in range(n_elem):
        dc_i, dc_q = int(rng.integers(-500, 500)), int(rng.integers(-500, 500))
        g_i, g_q = int(rng.integers(40000, 90000)), int(rng.integers(-20000, 20000))
        skew = int(rng.integers(0, 9))
        stim.write(cycle, 0x800 + 0x40 * e, (dc_q & 0xFFFF) << 16 | (dc_i & 0xFFFF))
        stim.write(cycle + 2, 0x804 + 0x40 * e, g_i & 0x3FFFF)
        stim.write(cycle + 4, 0x808 + 0x40 * e, g_q & 0x3FFFF)
        stim.write(cycle + 6, 0x80C + 0x40 * e, skew)
        cycle += 8
        elem_cfg.append([dc_i, dc_q, g_i, g_q, e != 1, skew])
    stim.write(cycle, 0x04C, ((1 << n_elem) - 1) & ~2)
    cycle += 4

    # Coefficients and shifts for bank 1 of the even beams
    zero = ([[(0, 0)] * n_tap for _ in range(n_elem)], 0)
    banks = {b: [zero, zero] for b in range(n_beam)}
    for b in swapped:
        coef = [[(int(rng.integers(-2 ** 17, 2 ** 17)), int(rng.integers(-2 ** 17, 2 ** 17)))
                 for k in range(n_tap)] for e in range(n_elem)]
        for e in range(n_elem):
            for k in range(n_tap):
                stim.write(cycle, coef_addr(1, b, e, k, 0), coef[e][k][0] & 0x3FFFF)
                stim.write(cycle + 2, coef_addr(1, b, e, k, 1), coef[e][k][1] & 0x3FFFF)
                cycle += 4
        shift = int(rng.integers(8, 16))
        stim.write(cycle, 0x114 + 0x40 * b, shift)
        cycle += 4
        banks[b][1] = (coef, shift)
    mask = sum(1 << b for b in swapped)
    stim.write(cycle, SHADOW_CTRL, mask)
    cycle += 4
    assert cycle <= setup

    # Timed commands: swap, NCO loads with and without a rate, map change
    base = setup + 100
    swap_t = base + 140
    push(stim, base, m.KIND_SWAP, arg0=mask, ts=swap_t)
    nco = {0: (swap_t + 10, freq_word(-11e6), 0)}
    if n_beam > 1:
        nco[1] = (swap_t + 40, freq_word(3.1e6), -900000 & 0xFFFFFFFF)
    for i, (beam, (ts, word, rate)) in enumerate(nco.items()):
        push(stim, base + 20 * (i + 1), m.KIND_NCO, arg0=word, arg1=rate, beam=beam, ts=ts)
    map_t = swap_t + 120
    new_map = 0
    for port in range(n_beam):
        new_map |= ((port + 1) % n_beam) << 2 * port | port << (16 + 2 * port)
        new_map |= (port != 1) << (8 + port) | 1 << (24 + port)
    push(stim, base + 80, m.KIND_MAP, arg0=new_map, ts=map_t)

    samples = cycles - base
    xi = rng.integers(-20000, 20000, (samples, n_elem))
    xq = rng.integers(-20000, 20000, (samples, n_elem))
    xi[5, 0] = 32767
    valid = rng.integers(0, 1 << n_elem, samples)
    valid[::7] = 0
    stim.samples(base, xi, xq, valid)
    log = run(stim)

    xi_all, xq_all = m.unpack_sample(stim.data)
    expected = ref_receive(params, cycles, xi_all, xq_all, stim.valid, elem_cfg, banks,
                           {b: swap_t for b in swapped}, nco, map_t, new_map)
    out = log.outputs
    seen = {(int(c), int(p)): (int(t), int(i), int(d)) for c, p, t, i, d in zip(
        out["cycle"], out["port"], out["tuser"], out["tid"], out["data"])}
    assert set(seen) == set(expected)
    for key, (tag, beam, data) in expected.items():
        assert seen[key] == (tag, beam, data), (key, seen[key], (tag, beam, data))
    assert all(e.resp == m.OKAY for e in log.events if e.kind == "W")
    return len(expected)


def test_datapath_against_scalar_reference():
    for build in ((6, 3, 3, 7), (16, 4, 3, 8), (32, 4, 5, 9), (4, 1, 1, 10), (8, 2, 2, 11)):
        count = datapath_case(*build)
        print("N_ELEM %d N_BEAM %d N_TAP %d: %d samples match" % (build[:3] + (count,)))


# ---------------------------------------------------------------------------
# CORDIC, NCO and rotator


def test_cordic_matches_scalar_and_float():
    rng = np.random.default_rng(3)
    phases = np.concatenate([rng.integers(0, 2 ** 32, 20000),
                             np.arange(0, 2 ** 32, 2 ** 24), [0, 2 ** 30, 2 ** 31, 3 * 2 ** 30]])
    cos, sin = m.cordic_sincos(phases)
    for phase in phases[:300]:
        assert ref_sincos(int(phase)) == (int(cos[list(phases).index(phase)]),
                                          int(sin[list(phases).index(phase)]))
    angle = 2 * np.pi * phases / 2 ** 32
    error = max(np.abs(cos - 131071 * np.cos(angle)).max(),
                np.abs(sin - 131071 * np.sin(angle)).max())
    print("cordic max error %.3f LSB" % error)
    assert error < 2.0
    assert np.abs(cos).max() <= 131071 and np.abs(sin).max() <= 131071


def rotator_sfdr(hertz, count=16384, bin_index=1237):
    phase = m.nco_phase(count, [(0, freq_word(hertz), 0)])
    cos, sin = m.cordic_sincos(phase)
    angle = 2 * np.pi * (phase / 2 ** 32 + bin_index * np.arange(count) / count)
    amplitude = 120000
    zi = np.round(amplitude * np.cos(angle)).astype(np.int64)
    zq = np.round(amplitude * np.sin(angle)).astype(np.int64)
    oi, oq, _ = m.rotate(zi, zq, cos, sin)
    figure, carrier = check.sfdr(oi, oq)
    assert carrier == bin_index
    nco_figure, _ = check.sfdr(cos, sin)
    return figure, nco_figure


def test_sfdr_of_nco_and_rotator():
    for hertz in (200e3, -200e3, 1e3, 37e3, 100e3):
        figure, nco_figure = rotator_sfdr(hertz)
        print("%+9.0f Hz: rotator SFDR %.1f dBc, NCO SFDR %.1f dBc" % (
            hertz, figure, nco_figure))
        assert figure >= 90
        assert nco_figure >= 90


def test_nco_phase_continuity_across_loads():
    word_a = freq_word(200e3)
    word_b = freq_word(-37e3)
    rate = -123456
    loads = [(100, word_a, 0), (300, word_b, rate & 0xFFFFFFFF), (500, word_a, 0)]
    phase = m.nco_phase(700, loads)
    step = np.diff(phase) % 2 ** 32

    # A load never moves the phase, and phi[T + 1] = phi[T] + F
    assert (step[:100] == 0).all()
    assert (step[100:300] == word_a).all()
    assert step[300] == word_b
    assert step[500] == word_a

    # The rate bends the frequency from the cycle after the load
    freq = (word_b << 24) + rate * np.arange(200)
    assert (step[300:500] == (freq >> 24) % 2 ** 32).all()

    # Through the register interface
    params = m.Params(n_elem=4, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, 400)
    judged = push(stim, 30, m.KIND_NCO, arg0=word_a, arg1=0, beam=1)
    applied = judged + m.D_MIN - m.A
    stim.read(applied + 1, 0x140)
    stim.read(applied + 2, 0x140)
    log = run(stim)
    _, datapath = m.predict(log).epochs[0]
    t = judged + m.D_MIN
    assert datapath.phase[t, 1] == 0 and datapath.phase[t + 1, 1] == word_a
    assert read_at(log, applied + 1).data == 0
    assert read_at(log, applied + 2).data == word_a


# ---------------------------------------------------------------------------
# Sequencer


def map_test_stim(ts_offset):
    params = m.Params(n_elem=4, n_beam=4, n_tap=1)
    stim = m.Stimulus(params, 300)
    stim.samples(20, np.ones((260, 4)), np.ones((260, 4)))
    judged = 100 + 12
    new_map = m.MAP_RESET & ~(1 << 9)
    push(stim, 100, m.KIND_MAP, arg0=new_map, ts=judged + m.D_MIN + ts_offset)
    stim.read(judged + 6, SEQ_STATUS)
    stim.read(judged + 8, 0x06C)
    return stim, judged


def test_judgement_boundary():
    stim, judged = map_test_stim(0)
    log = run(stim)
    t = judged + m.D_MIN
    assert writes_at(log, judged + 2)[0].resp == m.OKAY
    ports = {}
    for p, tag in zip(log.outputs["port"], log.outputs["tuser"]):
        ports.setdefault(int(tag), set()).add(int(p))
    assert ports[t - 1] == {0, 1, 2, 3}
    assert ports[t] == {0, 2, 3}

    stim, judged = map_test_stim(-1)
    log = run(stim)
    assert writes_at(log, judged + 2)[0].resp == m.SLVERR
    status = read_at(log, judged + 6).data
    assert status >> 8 & 1 and status >> 9 & 7 == m.REASON_LATE
    assert read_at(log, judged + 8).data == judged + m.D_MIN - 1
    ports = {int(p) for p in log.outputs["port"]}
    assert ports == {0, 1, 2, 3}


def test_sequencer_judgement_order():
    seq = m.Sequencer(2)
    shadow = [m.FREE, m.READY]
    now = 1000
    assert seq.judge(m.Command(now + 5, 3), now, shadow) == m.REASON_INVALID
    assert seq.judge(m.Command(now + 5, m.KIND_NCO, beam=2), now, shadow) == m.REASON_INVALID
    assert seq.judge(m.Command(now, m.KIND_SWAP, arg0=0), now, shadow) == m.REASON_INVALID
    assert seq.judge(m.Command(now, m.KIND_SWAP, arg0=4), now, shadow) == m.REASON_INVALID
    bad_map = 0b0000 | 0b11 << 8
    assert seq.judge(m.Command(now, m.KIND_MAP, arg0=bad_map), now, shadow) == m.REASON_INVALID
    assert seq.judge(m.Command(now + 19, m.KIND_SWAP, arg0=1), now, shadow) == m.REASON_LATE
    assert seq.judge(m.Command(now + 20, m.KIND_SWAP, arg0=1), now, shadow) == m.REASON_SWAP
    assert seq.judge(m.Command(now + 20, m.KIND_SWAP, arg0=2), now, shadow) == m.REASON_NONE
    immediate = m.Command(0, m.KIND_NCO, immediate=True)
    assert seq.judge(immediate, now, shadow) == m.REASON_NONE and immediate.ts == now + 20
    for i in range(m.QUEUE_DEPTH):
        seq.insert(m.Command(now + 100 - i, m.KIND_NCO))
    assert seq.judge(m.Command(now + 50, m.KIND_NCO), now, shadow) == m.REASON_FULL
    assert [e.ts for e in seq.queue] == sorted(e.ts for e in seq.queue)


def test_entries_with_one_timestamp_combine():
    first = m.Command(500, m.KIND_NCO, beam=0, arg0=11)
    swap_a = m.Command(500, m.KIND_SWAP, arg0=1)
    second = m.Command(500, m.KIND_NCO, beam=0, arg0=22, arg1=5)
    swap_b = m.Command(500, m.KIND_SWAP, arg0=2)
    map_a = m.Command(500, m.KIND_MAP, arg0=0x111)
    map_b = m.Command(500, m.KIND_MAP, arg0=0x222)
    later = m.Command(501, m.KIND_NCO, beam=1, arg0=33)
    seq = m.Sequencer(4)
    for cmd in (later, first, swap_a, map_a, second, swap_b, map_b):
        seq.insert(cmd)
    assert seq.due(500 - m.A - 1) == []
    due = seq.due(500 - m.A)
    assert due == [first, swap_a, map_a, second, swap_b, map_b]
    mask, nco, word = m.combine_entries(due)
    assert mask == 3 and nco == {0: (22, 5)} and word == 0x222
    assert seq.queue == [later]

    # Through the registers: a swap and a map change land on one sample
    params = m.Params(n_elem=2, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, 400)
    stim.samples(20, np.full((370, 2), 1000), np.zeros((370, 2)))
    stim.write(30, coef_addr(1, 1, 0, 0), 1 << 16)
    stim.write(32, SHADOW_CTRL, 2)
    t = 200
    push(stim, 40, m.KIND_SWAP, arg0=2, ts=t)
    swapped_map = 0b0001 | 0b11 << 8
    push(stim, 60, m.KIND_MAP, arg0=swapped_map, ts=t)
    push(stim, 80, m.KIND_NCO, arg0=5, beam=0, ts=t)
    push(stim, 100, m.KIND_NCO, arg0=7, beam=0, ts=t)
    stim.read(t - m.A + 3, 0x100)
    log = run(stim)
    assert read_at(log, t - m.A + 3).data == 7
    out = log.outputs
    port0 = {int(tag): (int(tid) & 0xFF, int(d)) for tag, p, tid, d in zip(
        out["tuser"], out["port"], out["tid"], out["data"]) if p == 0}
    assert port0[t - 1] == (0, 0)
    assert port0[t][0] == 1 and port0[t][1] != 0


def shadow_state(log, cycle, beam=0):
    return read_at(log, cycle).data >> 2 * beam & 3


def test_shadow_state_table():
    params = m.Params(n_elem=2, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, 1200)
    stim.write(20, SHADOW_CTRL, 1 << 8)
    stim.write(24, SHADOW_CTRL, 1)
    stim.read(26, SHADOW_STATE)
    stim.write(28, SHADOW_CTRL, 1)
    stim.write(32, coef_addr(1, 0, 0, 0), 5)
    stim.write(36, SHADOW_CTRL, 1 << 8)
    stim.read(38, SHADOW_STATE)
    stim.write(40, coef_addr(0, 0, 0, 0), 5)
    stim.write(44, coef_addr(1, 0, 0, 0), 5)
    stim.write(48, 0x110, 3)
    stim.write(52, 0x114, 3)
    stim.write(56, SHADOW_CTRL, 1)

    # Swap: ready, queued, guard, free
    judged = push(stim, 60, m.KIND_SWAP, arg0=1)
    stim.read(judged + 4, SHADOW_STATE)
    applied = judged + m.D_MIN - m.A
    stim.read(applied + 1, SHADOW_STATE)
    stim.read(applied + 1 + 1, SHADOW_STATE)
    stim.read(applied + 1 + m.GUARD_LEN, SHADOW_STATE)
    stim.read(applied + 2 + m.GUARD_LEN, SHADOW_STATE)
    stim.write(applied + 1 + m.GUARD_LEN, coef_addr(0, 0, 0, 0), 9)
    stim.write(applied + 2 + m.GUARD_LEN, coef_addr(0, 0, 0, 0), 9)
    stim.read(applied + 10 + m.GUARD_LEN, coef_addr(0, 0, 0, 0))

    # Queued to ready by a timestamp load
    stim.write(300, SHADOW_CTRL, 1)
    push(stim, 310, m.KIND_SWAP, arg0=1, ts=900)
    stim.write(340, 0x018, 1)
    stim.frame(350)
    stim.read(350 + m.D_LOAD, SHADOW_STATE)
    stim.read(350 + m.D_LOAD + 2, SHADOW_STATE)
    stim.read(350 + m.D_LOAD + 4, 0x088)

    # Ready and queued go free on a control-plane reset
    stim.write(400, SHADOW_CTRL, 2)
    judged_b = push(stim, 410, m.KIND_SWAP, arg0=2, ts=1000)
    stim.write(440, 0x014, 4)
    stim.read(441, 0x014)
    stim.read(443, SHADOW_STATE)
    stim.read(447, 0x088)
    log = run(stim)

    resp = {e.cycle: e.resp for e in log.events if e.kind == "W"}
    assert resp[20] == m.SLVERR
    assert resp[24] == m.OKAY
    assert shadow_state(log, 26) == m.READY
    assert resp[28] == m.SLVERR
    assert resp[32] == m.SLVERR
    assert resp[36] == m.OKAY
    assert shadow_state(log, 38) == m.FREE
    assert resp[40] == m.SLVERR
    assert resp[44] == m.OKAY
    assert resp[48] == m.SLVERR
    assert resp[52] == m.OKAY
    assert shadow_state(log, judged + 4 - 0) in (m.QUEUED, m.GUARD)
    assert shadow_state(log, applied + 1) == m.QUEUED
    assert shadow_state(log, applied + 2) == m.GUARD
    assert read_at(log, applied + 2).data >> 16 & 1 == 1
    assert shadow_state(log, applied + 1 + m.GUARD_LEN) == m.GUARD
    assert shadow_state(log, applied + 2 + m.GUARD_LEN) == m.FREE
    assert resp[applied + 1 + m.GUARD_LEN] == m.SLVERR
    assert resp[applied + 2 + m.GUARD_LEN] == m.OKAY
    assert read_at(log, applied + 10 + m.GUARD_LEN).data == 9
    assert shadow_state(log, 350 + m.D_LOAD) == m.QUEUED
    assert shadow_state(log, 350 + m.D_LOAD + 2) == m.READY
    assert read_at(log, 350 + m.D_LOAD + 4).data == 1
    assert read_at(log, 441).data == 4
    assert read_at(log, 443).data & 0xF == 0
    assert read_at(log, 447).data == 2
    assert judged_b


def test_stale_is_judged_first():
    seq = m.Sequencer(2)
    shadow = [m.FREE, m.FREE]
    now = 1000
    assert seq.judge(m.Command(now + 5, 3), now, shadow, stale=True) == m.REASON_STALE
    assert seq.judge(m.Command(now, m.KIND_SWAP, arg0=1), now, shadow, stale=True) == m.REASON_STALE
    assert seq.judge(m.Command(now + 30, m.KIND_NCO), now, shadow, stale=True) == m.REASON_STALE
    assert m.REASON_IRQ[m.REASON_STALE] == m.IRQ_CANCEL


class HardwareSources:
    """Stands in for the automatic-mode log: sequencer takes by cycle and their outcomes."""

    def __init__(self, takes):
        self.log = type("Takes", (), {"takes": takes})()
        self.responses = {}
        self.hw_commands = []

    def takes_at(self, cycle):
        return self.log.takes.get(cycle, [])

    def check_response(self, cycle, source, reason, ts=None):
        self.responses[cycle] = (source, reason)


def load_stim(frame, cycles=400):
    params = m.Params(n_elem=2, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, cycles)
    stim.write(30, 0x038, 0x2000)
    stim.write(34, 0x018, 1)
    stim.frame(frame)
    return params, stim


def control_with_takes(params, stim, takes):
    log = stim.log()
    control = m.ControlModel(params, 0, log.end, log.events)
    control.auto = HardwareSources(takes)
    control.run()
    return control


def test_epoch_toggles_in_the_load_cycle():
    params, stim = load_stim(100)
    stim.write(200, 0x018, 1)
    stim.frame(250)
    control = control_with_takes(params, stim, {})
    loaded = 100 + m.D_LOAD
    assert control.epoch_trace[0] == 0
    assert control.epoch_trace[loaded - 1] == 0
    assert control.epoch_trace[loaded] == 1
    assert control.now_trace[loaded] == 0x2000 + m.D_LOAD
    assert control.epoch_trace[250 + m.D_LOAD - 1] == 1
    assert control.epoch_trace[250 + m.D_LOAD] == 0


def test_stale_hardware_commands_are_cancelled():
    params, stim = load_stim(100)
    loaded = 100 + m.D_LOAD
    tracker = 2
    handover = 1
    far = 0x2000 + 900

    # Raised before the load and taken in it, taken after it, raised behind the scheduler
    takes = {
        loaded: [(tracker, m.KIND_NCO, 0, 0, far, 5, 0)],
        loaded + 4: [(tracker, m.KIND_NCO, 1, 0, far, 6, 0)],
        loaded + 10: [(tracker, m.KIND_NCO, 0, 0, far + 1, 7, 0, 0)],
        loaded + 20: [(handover, m.KIND_MAP, 0, 1, 0, m.MAP_RESET, 0)],
        loaded + 21: [(handover, m.KIND_MAP, 0, 1, 0, m.MAP_RESET, 0)],
        loaded + 22: [(tracker, m.KIND_NCO, 1, 0, far + 2, 8, 0)],
    }
    stim.read(loaded + 40, 0x088)
    stim.read(loaded + 42, 0x020)
    control = control_with_takes(params, stim, takes)
    outcome = control.auto.responses
    assert outcome[loaded] == (tracker, m.REASON_STALE)
    assert outcome[loaded + 4] == (tracker, m.REASON_NONE)
    assert outcome[loaded + 10] == (tracker, m.REASON_STALE)
    assert outcome[loaded + 20] == (handover, m.REASON_NONE)
    assert outcome[loaded + 22] == (tracker, m.REASON_NONE)
    assert [cycle for cycle, _ in control.stale_refusals] == [loaded, loaded + 10]
    assert control.cancel_cnt.get(loaded + m.STATUS_LAG) == 1
    assert control.cancel_cnt.get(loaded + 10 + m.STATUS_LAG) == 2
    assert [e.arg0 for e in control.sequencer.queue] == [6, 8]
    control.interrupts.run()
    assert control.interrupts.status_concrete(loaded + 40) >> m.IRQ_CANCEL & 1
    assert not control.interrupts.status_concrete(loaded + 40) >> m.IRQ_LATE & 1


def test_tracker_load_carries_the_epoch_of_its_cycle():
    params, stim = load_stim(100)
    loaded = 100 + m.D_LOAD
    offset = 256

    # Planned at c = loaded - 5 on the old base, posted after the load
    takes = {loaded + 3: [(2, m.KIND_NCO, 0, 0, loaded - 5 + offset, 5, 0)],
             loaded + 9: [(2, m.KIND_NCO, 1, 0, 0x2000 + m.D_LOAD + 2 + offset, 6, 0)]}
    stim.write(20, 0x0F0, offset << 16)
    control = control_with_takes(params, stim, takes)
    assert control.auto.responses[loaded + 3] == (2, m.REASON_STALE)
    assert control.auto.responses[loaded + 9] == (2, m.REASON_NONE)


def test_stale_request_waits_behind_the_scheduler():
    params, stim = load_stim(100)
    loaded = 100 + m.D_LOAD
    takes = {
        loaded - 1: [(1, m.KIND_MAP, 0, 1, 0, m.MAP_RESET, 0)],
        loaded: [(1, m.KIND_MAP, 0, 1, 0, m.MAP_RESET, 0)],
        loaded + 1: [(2, m.KIND_NCO, 0, 0, 0x2000 + 900, 5, 0)],
    }
    control = control_with_takes(params, stim, takes)
    assert control.auto.responses[loaded - 1] == (1, m.REASON_NONE)
    assert control.auto.responses[loaded] == (1, m.REASON_STALE)
    assert control.auto.responses[loaded + 1] == (2, m.REASON_STALE)


# A control-plane reset from cycle 150 holds a push written in cycle 152 to its judgement at its
# end, and an earlier push written in 56 with BVALID in 60 gives the lag to the planning cycle
HELD_WRITTEN = 152
HELD_JUDGED = 150 + m.RST_LEN
HELD_PLANNED = HELD_WRITTEN + 60 - 2 - 56


def held_push_stim(load_cycle, taken=True):
    """An NCO push held by a control-plane reset, and a timestamp load in a given cycle."""
    params = m.Params(n_elem=2, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, 500)
    stim.write(20, 0x038, 0x2000 - m.D_LOAD)
    stim.write(24, 0x018, 1)
    stim.frame(load_cycle - m.D_LOAD)

    # The earlier push is refused as invalid, so nothing is queued
    stim.write(40, CMD_CTRL, 3)
    stim.write(60, PUSH, 1, taken=56 if taken else None)
    stim.write(70, CMD_CTRL, m.KIND_NCO | 1 << 4)
    stim.write(74, CMD_ARG0, 0x0100_0000)
    stim.write(78, CMD_TS_LO, 0x2000 + 600)
    stim.write(150, 0x014, 4)
    stim.write(HELD_JUDGED + 2, PUSH, 1, taken=HELD_WRITTEN if taken else None)
    stim.read(HELD_JUDGED + 10, SEQ_STATUS)
    stim.read(HELD_JUDGED + 12, 0x088)
    stim.read(HELD_JUDGED + 14, 0x020)
    return stim


def test_held_push_planned_when_written():
    for load_cycle in range(HELD_PLANNED - 2, HELD_JUDGED + 3):
        log = run(held_push_stim(load_cycle))
        stale = HELD_PLANNED < load_cycle <= HELD_JUDGED
        cancelled = load_cycle > HELD_JUDGED
        status = read_at(log, HELD_JUDGED + 10).data
        irq = read_at(log, HELD_JUDGED + 14).data
        assert writes_at(log, HELD_JUDGED + 2)[0].resp == (m.SLVERR if stale else m.OKAY)
        assert status >> 9 & 7 == (m.REASON_STALE if stale else m.REASON_NONE), load_cycle
        assert status & 0x1F == (0 if stale or cancelled else 1), load_cycle
        assert read_at(log, HELD_JUDGED + 12).data == int(stale or cancelled), load_cycle
        assert irq >> m.IRQ_CANCEL & 1 == int(stale or cancelled), load_cycle
        assert not irq >> m.IRQ_LATE & 1


def test_push_without_taken_cycle_is_planned_at_its_judgement():
    log = run(held_push_stim(HELD_JUDGED, taken=False))
    assert writes_at(log, HELD_JUDGED + 2)[0].resp == m.OKAY
    assert read_at(log, HELD_JUDGED + 10).data & 0x1F == 1


def ctl_reset_stim(offset):
    """A swap and a map change of one timestamp, and a control-plane reset near their apply."""
    params = m.Params(n_elem=2, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, 600)
    stim.samples(20, np.full((570, 2), 1000), np.zeros((570, 2)))
    stim.write(30, coef_addr(1, 0, 0, 0), 1 << 16)
    stim.write(32, SHADOW_CTRL, 1)
    t = 300
    push(stim, 40, m.KIND_SWAP, arg0=1, ts=t)
    push(stim, 60, m.KIND_MAP, arg0=0b0001 | 0b11 << 8, ts=t)
    applied = t - m.A
    stim.write(applied + offset, 0x014, 4)
    stim.read(applied + 30, SHADOW_STATE)
    stim.read(applied + m.GUARD_LEN + 10, SHADOW_STATE)
    stim.read(applied + m.GUARD_LEN + 12, 0x088)
    return stim, t, applied


def test_control_reset_meets_the_apply_stage():
    for offset in range(-3, 3):
        stim, t, applied = ctl_reset_stim(offset)
        log = run(stim)
        lands = offset + m.CTL_QUEUE_LAG >= 0
        port0 = {int(tag): int(tid) & 0xFF for tag, p, tid in zip(
            log.outputs["tuser"], log.outputs["port"], log.outputs["tid"]) if p == 0}
        state = read_at(log, applied + 30).data
        assert port0[t - 1] == 0
        assert port0[t] == (1 if lands else 0), offset
        assert state >> 16 & 1 == int(lands), offset
        assert state & 3 == (m.GUARD if lands else m.FREE), offset
        assert read_at(log, applied + m.GUARD_LEN + 10).data & 3 == m.FREE
        assert read_at(log, applied + m.GUARD_LEN + 12).data == (0 if lands else 2), offset


def test_timestamp_load():
    params = m.Params(n_elem=2, n_beam=1, n_tap=1)
    stim = m.Stimulus(params, 400)
    stim.samples(20, np.ones((370, 2)), np.ones((370, 2)))
    stim.write(30, 0x038, 0x5000)
    stim.write(32, 0x03C, 0x1)
    stim.write(34, 0x040, 100)
    stim.write(36, 0x018, 1)
    stim.frame(100)
    stim.frame(110)
    stim.read(100 + m.D_LOAD + 3, 0x044)
    stim.read(100 + m.D_LOAD + 5, 0x018)
    stim.read(200, 0x030)
    stim.read(202, 0x034)
    log = run(stim)
    control, _ = m.predict(log).epochs[0]
    assert control.now_trace[100 + m.D_LOAD - 1] == 100 + m.D_LOAD - 1
    assert control.now_trace[100 + m.D_LOAD] == 0x100005000 + m.D_LOAD
    assert read_at(log, 100 + m.D_LOAD + 3).data == 0x5000 + 100
    assert read_at(log, 100 + m.D_LOAD + 5).data == 0
    assert read_at(log, 200).data == (0x5000 + m.D_LOAD + 199 - 100 - m.D_LOAD) & 0xFFFFFFFF
    assert read_at(log, 202).data == 1
    tags = {int(c): int(t) for c, t in zip(log.outputs["cycle"], log.outputs["tuser"])}
    assert tags[100 + m.D_LOAD + m.L_RX] == 0x100005000 + m.D_LOAD
    assert tags[100 + m.D_LOAD - 1 + m.L_RX] == 100 + m.D_LOAD - 1


def test_receive_reset_and_counters():
    params = m.Params(n_elem=2, n_beam=1, n_tap=2)
    stim = m.Stimulus(params, 600)
    xi = np.full((430, 2), 32767)
    stim.samples(20, xi, np.zeros((430, 2)), valid=1)
    stim.write(8, coef_addr(1, 0, 0, 0), 1)
    stim.write(10, coef_addr(1, 0, 0, 1), 1)
    stim.write(12, SHADOW_CTRL, 1)
    push(stim, 14, m.KIND_SWAP, arg0=1)
    reset = 200
    stim.write(reset, 0x014, 1)
    stim.read(reset + 2, 0x014)
    stim.read(reset + 20, 0x014)
    stim.read(150, 0x810)
    stim.read(150 + 3, 0x818)
    stim.read(150 + 6, 0x850)
    stim.read(150 + 9, 0x858)
    stim.read(reset + 10, 0x810)
    stim.read(470, 0x810)
    stim.write(500, 0x018, 2)
    stim.read(501, 0x810)
    stim.read(502, 0x018)
    stim.read(505, 0x018)
    log = run(stim)
    cycles = set(int(c) for c in log.outputs["cycle"])
    assert not cycles & set(range(reset + 1, reset + m.RST_LEN + m.L_RX))
    assert reset in cycles and reset + m.RST_LEN + m.L_RX in cycles
    first = reset + m.RST_LEN + m.L_RX
    data = {int(c): int(d) for c, d in zip(log.outputs["cycle"], log.outputs["data"])}

    # One tap of history is zero after the reset
    assert data[first] != data[first + 1]
    assert data[first + 1] == data[first + 2]
    assert read_at(log, reset + 2).data == 1
    assert read_at(log, reset + 20).data == 0
    result = m.predict(log)
    reads = {r.event.cycle - m.READ_LAG + 1: r for r in result.reads}

    # Counters are fixed only for samples that surely landed
    assert reads[150].mask == 0
    assert reads[153].value == 0 and reads[153].mask == 0xFFFFFFFF
    assert reads[156].value == 0 and reads[156].mask == 0xFFFFFFFF
    assert reads[159].mask == 0
    assert reads[470].mask == 0
    assert reads[501].value == 0 and reads[501].mask == 0xFFFFFFFF
    assert reads[502].mask == 0xFFFFFFFD
    assert reads[505].value == 0 and reads[505].mask == 0xFFFFFFFF


def test_counters_exact_when_idle():
    params = m.Params(n_elem=2, n_beam=1, n_tap=1)
    stim = m.Stimulus(params, 400)
    xi = np.zeros((100, 2), dtype=np.int64)
    xi[::10, 0] = -32768
    stim.samples(50, xi, np.zeros((100, 2)), valid=0b11)
    valid = np.full(100, 0b01)
    stim.samples(200, np.zeros((100, 2)), np.zeros((100, 2)), valid=valid)
    stim.read(190, 0x810)
    stim.read(350, 0x858)
    stim.read(352, 0x818)
    log = run(stim)
    assert read_at(log, 190).data == 10
    assert read_at(log, 350).data == 100
    assert read_at(log, 352).data == 0


def test_static_setting_in_flight_is_checked():
    params = m.Params(n_elem=2, n_beam=1, n_tap=2)
    rng = np.random.default_rng(2)
    stim = m.Stimulus(params, 400)
    stim.write(10, coef_addr(1, 0, 0, 0), 1 << 14)
    stim.write(12, coef_addr(1, 0, 1, 1), 1 << 14)
    stim.write(14, SHADOW_CTRL, 1)
    push(stim, 16, m.KIND_SWAP, arg0=1)
    stim.samples(40, rng.integers(-9000, 9000, (340, 2)), rng.integers(-9000, 9000, (340, 2)))
    change = 200
    stim.write(change, 0x800, 0x00400040)
    stim.write(change + 2, 0x10C, 0x0500)
    log = run(stim)
    _, datapath = m.predict(log, resolve=False).epochs[0]

    # Samples up to L_RX cycles old may use either value, later ones are fixed
    cycles = np.arange(datapath.length)
    window = (cycles >= change - m.L_RX) & (cycles < change + params.n_tap - 1)
    assert datapath.out_amb[window].all()
    assert not datapath.out_amb[~window].any()
    tid_free = datapath.outputs["tid_unchecked"]
    assert tid_free.sum() == m.L_RX

    # Against the logged outputs every one of them is checked
    with tempfile.TemporaryDirectory() as folder:
        m.write_log(folder, log)
        code, text = run_check(folder)
    assert code == 0 and "unchecked" not in text and " 0 failed" in text, text


# ---------------------------------------------------------------------------
# Interrupts


def test_w1c_against_hardware_set():
    irq = m.InterruptModel(0, 100)
    irq.set_signal_enable(1, m.IRQ_ALL)
    irq.event(m.IRQ_LATE, 9, 10, 10)
    irq.write_clear(10, 1 << m.IRQ_LATE)
    irq.event(m.IRQ_QFULL, 30, 31, 32)
    irq.write_clear(32, 1 << m.IRQ_QFULL)
    irq.event(m.IRQ_CANCEL, 40, 41, 42)
    irq.write_clear(41, 1 << m.IRQ_CANCEL)
    irq.write_force(50, 1 << m.IRQ_SWAP_DONE)
    irq.write_clear(60, m.IRQ_ALL)
    irq.run()

    # Set and clear in one cycle leave the bit set
    value, known = irq.status(10)
    assert known & 1 and value & 1
    assert irq.irq[10] == 0 and irq.irq[11] == 1

    # A set that may land before or with a later clear is not fixed
    value, known = irq.status(32)
    assert not known >> m.IRQ_QFULL & 1
    value, known = irq.status(42)
    assert known >> m.IRQ_CANCEL & 1 and value >> m.IRQ_CANCEL & 1

    # Force sets at once and irq follows one cycle later
    value, known = irq.status(50)
    assert value >> m.IRQ_SWAP_DONE & 1
    value, known = irq.status(60)
    assert known == 0xFFFFFFFF and value == 0
    assert irq.irq[60] == 1 and irq.irq[61] == 0

    # Status enable gates the event, signal enable gates irq
    irq = m.InterruptModel(0, 50)
    irq.set_status_enable(5, 0)
    irq.event(m.IRQ_LATE, 10, 11, 11)
    irq.run()
    assert irq.status(20) == (0, 0xFFFFFFFF)
    irq = m.InterruptModel(0, 50)
    irq.event(m.IRQ_LATE, 10, 11, 11)
    irq.set_signal_enable(30, 1)
    irq.run()
    assert irq.status(20)[0] == 1 and irq.irq[30] == 0 and irq.irq[31] == 1


def test_irq_through_registers():
    params = m.Params(n_elem=2, n_beam=1, n_tap=1)
    stim = m.Stimulus(params, 200)
    stim.write(20, 0x028, 1 << m.IRQ_LATE)
    judged = push(stim, 30, m.KIND_NCO, ts=5)
    stim.read(judged + m.STATUS_LAG + 1, 0x020)
    stim.write(100, 0x020, 1)
    stim.write(120, 0x02C, 1)
    stim.write(140, 0x024, 0)
    stim.write(150, 0x020, 1)
    stim.write(160, 0x02C, 1)
    log = run(stim)
    edges = [(e.cycle, e.value) for e in log.events if e.kind == "IRQ"]
    assert edges == [(judged + m.STATUS_LAG + 1, 1), (101, 0), (121, 1), (151, 0)]
    assert read_at(log, judged + m.STATUS_LAG + 1).data == 1


def test_status_exact_cycles():
    params = m.Params(n_elem=2, n_beam=1, n_tap=1)
    lag = m.STATUS_LAG
    reads = {}

    # A late push, its status bit and registers one cycle before and at E + 2
    stim = m.Stimulus(params, 300)
    judged = push(stim, 30, m.KIND_NCO, ts=5)
    for offset in (lag - 1, lag):
        stim.read(judged + offset + 1, 0x020)
        stim.read(judged + offset + 1, 0x06C)
        stim.read(judged + offset + 1, SEQ_STATUS)

    # A saturating element sample and the receive saturation bit
    sample = 150
    stim.samples(sample, np.full((1, 2), 32767), np.zeros((1, 2)))
    stim.write(sample - 40, 0x804, 0x1FFFF)
    for offset in (m.RX_SAT_INGEST + lag - 1, m.RX_SAT_INGEST + lag):
        stim.read(sample + offset + 1, 0x020)
    log = run(stim)
    result = m.predict(log)
    for read in result.reads:
        reads[(read.event.addr, read.event.cycle - m.READ_LAG + 1)] = read

    def status(addr, cycle):
        read = reads[(addr, cycle + 1)]
        assert read.mask == 0xFFFFFFFF, (addr, cycle)
        return read.value

    assert status(0x020, judged + lag - 1) & 1 == 0
    assert status(0x020, judged + lag) & 1 == 1
    assert status(0x06C, judged + lag - 1) == 0
    assert status(0x06C, judged + lag) == 5
    assert status(SEQ_STATUS, judged + lag - 1) >> 8 & 1 == 0
    assert status(SEQ_STATUS, judged + lag) >> 8 & 1 == 1
    bit = 1 << m.IRQ_RX_SAT
    assert status(0x020, sample + m.RX_SAT_INGEST + lag - 1) & bit == 0
    assert status(0x020, sample + m.RX_SAT_INGEST + lag) & bit == bit


def test_status_enable_of_the_cycle_after_the_event():
    for enable_off, expected in ((1, 0), (2, 1)):
        irq = m.InterruptModel(0, 50)
        irq.set_status_enable(10 + enable_off, 0)
        irq.event(m.IRQ_LATE, 10, 10 + m.STATUS_LAG, 10 + m.STATUS_LAG)
        irq.run()
        value, known = irq.status(20)
        assert known & 1 and value & 1 == expected


# ---------------------------------------------------------------------------
# Log round trip through the checker


def round_trip_log():
    params = m.Params(n_elem=4, n_beam=2, n_tap=2)
    rng = np.random.default_rng(11)
    stim = m.Stimulus(params, 700)
    for e in range(4):
        for k in range(2):
            stim.write(10 + 4 * (2 * e + k), coef_addr(1, 0, e, k),
                       int(rng.integers(-2 ** 17, 2 ** 17)) & 0x3FFFF)
    stim.write(50, SHADOW_CTRL, 1)
    push(stim, 60, m.KIND_SWAP, arg0=1)
    push(stim, 90, m.KIND_NCO, arg0=freq_word(200e3), beam=0)
    stim.write(120, 0x028, m.IRQ_ALL)
    stim.samples(30, rng.integers(-30000, 30000, (600, 4)),
                 rng.integers(-30000, 30000, (600, 4)))
    stim.write(300, 0x020, m.IRQ_ALL)
    stim.read(310, 0x020)
    stim.read(320, 0x030)
    stim.read(330, 0x810)
    stim.reset(400, 410)
    stim.read(500, 0x090)
    stim.write(520, 0x8C, 3)
    log = run(stim)
    log.measures = [(["LATENCY", str(m.L_RX)], "params"),
                    (["SFDR", "1", "100", "64", "-200"], "params")]
    return log


def run_check(folder):
    result = subprocess.run([sys.executable, os.path.join(HERE, "check.py"), folder],
                            capture_output=True, text=True)
    return result.returncode, result.stdout


def test_round_trip_through_checker():
    with tempfile.TemporaryDirectory() as folder:
        log = round_trip_log()
        m.write_log(folder, log)
        code, text = run_check(folder)
        assert code == 0, text
        assert "check: " in text and " 0 failed" in text
        assert "measure: LATENCY" in text and "measure: SFDR" in text

        # One corrupted sample fails
        path = os.path.join(folder, "out.txt")
        lines = open(path).read().splitlines()
        words = lines[len(lines) // 2].split()
        words[4] = "%08x" % (int(words[4], 16) ^ 1)
        lines[len(lines) // 2] = " ".join(words)
        open(path, "w").write("\n".join(lines) + "\n")
        code, text = run_check(folder)
        assert code == 1 and "tdata" in text, text

        # A missing sample fails
        del lines[len(lines) // 3]
        open(path, "w").write("\n".join(lines) + "\n")
        code, text = run_check(folder)
        assert code == 1

        # A broken line fails
        m.write_log(folder, log)
        with open(os.path.join(folder, "ev.txt"), "a") as handle:
            handle.write("12 W zz\n")
        code, text = run_check(folder)
        assert code == 1 and "error" in text

        # Wrong read data fails, and so does a missing file
        m.write_log(folder, log)
        path = os.path.join(folder, "ev.txt")
        text = open(path).read().replace(" R 30 ", " R 30 ", 1)
        events = text.splitlines()
        for i, line in enumerate(events):
            if line.split()[1:3] == ["R", "30"]:
                words = line.split()
                words[3] = "%x" % (int(words[3], 16) + 1)
                events[i] = " ".join(words)
        open(path, "w").write("\n".join(events) + "\n")
        code, text = run_check(folder)
        assert code == 1 and "TS_NOW_LO" in text, text
        # A missing irq edge fails
        m.write_log(folder, log)
        path = os.path.join(folder, "ev.txt")
        events = [line for line in open(path).read().splitlines()
                  if line.split()[1] != "IRQ"]
        open(path, "w").write("\n".join(events) + "\n")
        code, text = run_check(folder)
        assert code == 1 and "irq" in text, text
        os.remove(os.path.join(folder, "in.txt"))
        code, text = run_check(folder)
        assert code == 1


def test_checker_speed():
    import resource
    params = m.Params()
    cycles = 40000
    rng = np.random.default_rng(5)
    stim = m.Stimulus(params, cycles)
    stim.samples(20, rng.integers(-2000, 2000, (cycles - 20, 16)),
                 rng.integers(-2000, 2000, (cycles - 20, 16)))
    for i in range(50):
        push(stim, 100 + 300 * i, m.KIND_NCO, arg0=freq_word(1e3 * i), beam=i % 4)
    log = run(stim)
    with tempfile.TemporaryDirectory() as folder:
        m.write_log(folder, log)
        # Time the checker's own CPU seconds, because wall-clock time depends on the machine's load
        before = resource.getrusage(resource.RUSAGE_CHILDREN)
        code, text = run_check(folder)
        after = resource.getrusage(resource.RUSAGE_CHILDREN)
        spent = (after.ru_utime + after.ru_stime) - (before.ru_utime + before.ru_stime)
    print("checker on %d cycles x 16 elements: %.1f s of CPU time" % (cycles, spent))
    assert code == 0, text
    assert spent < 60


if __name__ == "__main__":
    tests = [(name, fn) for name, fn in sorted(globals().items())
             if name.startswith("test_") and callable(fn)]
    passed = failed = 0
    for name, fn in tests:
        try:
            fn()
        except Exception as error:  # noqa: BLE001
            failed += 1
            print("FAIL %s: %r" % (name, error))
        else:
            passed += 1
            print("ok   %s" % name)
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)
