# Landshut-BF transmit model self-tests

import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import lsbf_model as m  # noqa: E402
import tx_model as tx  # noqa: E402
from test_model import coef_addr, freq_word, push, ref_sincos, sat  # noqa: E402

CTRL = 0x010
RESET = 0x014
INT_STAT = 0x020
SHADOW_CTRL = 0x08C


def beam_reg(beam, offset):
    return 0x100 + 0x40 * beam + offset


def elem_reg(elem, offset):
    return 0x800 + 0x40 * elem + offset


# ---------------------------------------------------------------------------
# Scalar reference written straight from the transmit formulas


def ref_transmit(params, cycles, ready, valid, data, banks, swap_at, gains, map_at, new_map,
                 nco, conj, cal):
    """{output cycle: [word per element]} for one epoch starting at cycle 0."""
    n_elem, n_beam, n_tap = params.n_elem, params.n_beam, params.n_tap

    # NCO recursion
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

    # Port samples, inverse map, pre-rotation
    u = [[(0, 0)] * n_beam for _ in range(cycles)]
    for n in range(cycles):
        word = new_map if n >= map_at else m.MAP_RESET
        for p in range(n_beam):
            if not word >> (24 + p) & 1:
                continue
            b = word >> (16 + 2 * p) & 3
            if ready[n] and valid[n] >> p & 1:
                vi = m.signed_int(int(data[n][p]) & 0xFFFF, 16)
                vq = m.signed_int(int(data[n][p]) >> 16 & 0xFFFF, 16)
            else:
                vi = vq = 0
            cos, sin = ref_sincos(phases[b][n - 15]) if n >= 15 else ref_sincos(0)
            if conj[b]:
                sin = -sin
            u[n][b] = ((vi * cos - vq * sin + 2 ** 16) >> 17, (vq * cos + vi * sin + 2 ** 16) >> 17)

    out = {}
    for n in range(cycles - tx.L_TX):
        if not ready[n]:
            continue
        words = []
        for e in range(n_elem):
            zi = zq = 0
            for b in range(n_beam):
                bank = 1 if n >= swap_at.get(b, 1 << 40) else 0
                coef = banks[b][bank]
                mant, shift = gains[b][bank]
                pi = pq = 0
                for k in range(n_tap):
                    if n - k < 0:
                        continue
                    ui, uq = u[n - k][b]
                    ci, cq = coef[e][k]
                    pi += ui * ci - uq * cq
                    pq += ui * cq + uq * ci
                if shift:
                    zi += (pi * mant + 2 ** (shift - 1)) >> shift
                    zq += (pq * mant + 2 ** (shift - 1)) >> shift
                else:
                    zi += pi * mant
                    zq += pq * mant
            zi = sat(zi, 18)
            zq = sat(zq, 18)
            gi, gq = cal[e]
            yi = zi * gi - zq * gq
            yq = zi * gq + zq * gi
            oi = sat((yi + 2 ** 15) >> 16, 16)
            oq = sat((yq + 2 ** 15) >> 16, 16)
            words.append((oq & 0xFFFF) << 16 | (oi & 0xFFFF))
        out[n + tx.L_TX] = words
    return out


def scenario(seed, n_elem=4, n_beam=2, n_tap=3, cycles=900):
    """A log with coefficients, a swap, a map change, an NCO load, TX_CONJ and TX_CAL."""
    params = m.Params(n_elem=n_elem, n_beam=n_beam, n_tap=n_tap)
    rng = np.random.default_rng(seed)
    stim = m.Stimulus(params, cycles)
    banks = [[None, None] for _ in range(n_beam)]
    gains = [[(128, 7), (128, 7)] for _ in range(n_beam)]
    cycle = 10
    for b in range(n_beam):
        banks[b][0] = [[(0, 0)] * n_tap for _ in range(n_elem)]
        coef = [[(int(rng.integers(-2 ** 17, 2 ** 17)), int(rng.integers(-2 ** 17, 2 ** 17)))
                 for _ in range(n_tap)] for _ in range(n_elem)]
        banks[b][1] = coef
        for e in range(n_elem):
            for k in range(n_tap):
                stim.write(cycle, coef_addr(1, b, e, k), coef[e][k][0] & 0x3FFFF)
                stim.write(cycle + 1, coef_addr(1, b, e, k) + 4, coef[e][k][1] & 0x3FFFF)
                cycle += 2
        mant = int(rng.integers(1, 256))
        shift = int(rng.integers(18, 28))
        gains[b][1] = (mant, shift)
        stim.write(cycle, beam_reg(b, 0x14), mant << 16 | shift << 8 | 3)
        cycle += 2
    stim.write(cycle, SHADOW_CTRL, (1 << n_beam) - 1)
    cycle += 2

    # Swap both beams, map change at another timestamp, NCO load on beam 0
    swap_t = 420
    map_t = 500
    # Port 0 feeds beam 1, port 1 is disabled on transmit and beam 0 gets nothing
    new_map = 0x01010301 if n_beam == 2 else None
    push(stim, cycle, m.KIND_SWAP, arg0=(1 << n_beam) - 1, ts=swap_t)
    push(stim, cycle + 20, m.KIND_NCO, arg0=freq_word(123e3), arg1=0x1234, beam=0, ts=450)
    if new_map is not None:
        push(stim, cycle + 40, m.KIND_MAP, arg0=new_map, ts=map_t)

    # Transmit settings
    stim.write(cycle + 60, beam_reg(n_beam - 1, 0x0C), 1)
    cal = []
    for e in range(n_elem):
        gi = int(rng.integers(-2 ** 17, 2 ** 17))
        gq = int(rng.integers(-2 ** 17, 2 ** 17))
        cal.append((gi, gq))
        stim.write(cycle + 62 + 2 * e, elem_reg(e, 0x1C), gi & 0x3FFFF)
        stim.write(cycle + 63 + 2 * e, elem_reg(e, 0x20), gq & 0x3FFFF)
    enable_at = cycle + 70 + 2 * n_elem
    stim.write(enable_at, CTRL, 2)
    stim.write(700, CTRL, 0)
    stim.write(720, CTRL, 2)

    # Port samples with underflow
    ready = np.zeros(cycles, dtype=np.int64)
    ready[enable_at:700] = 1
    ready[720:] = 1
    ready[:m.RST_LEN] = 0
    valid = rng.integers(0, 1 << n_beam, cycles)
    data = rng.integers(0, 2 ** 32, (cycles, n_beam))
    txlog = tx.TxLog(ready * ((1 << n_beam) - 1), valid, data, np.zeros(0, np.int64),
                     np.zeros(0, np.int64), np.zeros((0, n_elem), np.int64))
    conj = [0] * n_beam
    conj[n_beam - 1] = 1
    swap_at = {b: swap_t for b in range(n_beam)}
    ref = ref_transmit(params, cycles, ready, valid, data, banks, swap_at, gains,
                       map_t if new_map is not None else 1 << 40, new_map or 0,
                       {0: (450, freq_word(123e3), 0x1234)}, conj, cal)
    return params, stim, txlog, ref


def model_outputs(stim, txlog):
    log = stim.log()
    m.complete_log(log)
    log.tx = txlog
    prediction = m.predict(log)
    outs = prediction.tx_paths[0].outputs
    return log, prediction, outs


def test_transmit_matches_scalar_reference():
    for seed, sizes in ((1, {}), (2, {"n_tap": 5}), (3, {"n_tap": 1, "n_elem": 8})):
        params, stim, txlog, ref = scenario(seed, **sizes)
        log, prediction, outs = model_outputs(stim, txlog)
        assert prediction.tx_paths[0].settings.tx_conj[params.n_beam - 1][1][1] == 1
        got = {int(c): [int(w) for w in d] for c, d, u in zip(outs["cycle"], outs["data"],
                                                               outs["unchecked"]) if not u}
        common = set(got) & set(ref)
        assert len(common) > 400
        assert set(got) <= set(ref)
        for cycle in sorted(common):
            assert got[cycle] == ref[cycle], (seed, cycle)


def test_underflow_interrupt_two_cycles_after():
    params = m.Params(n_elem=4, n_beam=2, n_tap=1)
    stim = m.Stimulus(params, 200)
    stim.write(20, CTRL, 2)
    stim.read(100, INT_STAT)
    stim.write(110, INT_STAT, 1 << tx.IRQ_TX_UNDERFLOW)
    stim.read(112, INT_STAT)
    stim.read(122, INT_STAT)
    stim.read(123, INT_STAT)
    ready = np.zeros(200, dtype=np.int64)
    ready[20:] = 3
    valid = np.full(200, 3, dtype=np.int64)
    valid[120] = 1
    txlog = tx.TxLog(ready, valid, np.zeros((200, 2), np.int64), np.zeros(0, np.int64),
                     np.zeros(0, np.int64), np.zeros((0, 4), np.int64))
    log, prediction, _ = model_outputs(stim, txlog)
    reads = {r.event.cycle - m.READ_LAG + 1: r for r in prediction.reads
             if r.event.addr == INT_STAT}
    bit = 1 << tx.IRQ_TX_UNDERFLOW
    assert reads[100].value & bit == 0 and reads[100].mask & bit
    assert reads[112].value & bit == 0 and reads[112].mask & bit
    # Status in cycle 121 is 0, in 122 it is 1, and a read at c samples c - 1
    assert reads[122].value & bit == 0 and reads[122].mask & bit
    assert reads[123].value & bit and reads[123].mask & bit


def test_round_trip_through_checker():
    params, stim, txlog, ref = scenario(4)
    log, prediction, outs = model_outputs(stim, txlog)
    cycles = sorted(ref)
    txlog.out_cycle = np.array(cycles, dtype=np.int64)
    txlog.out_valid = np.full(len(cycles), (1 << params.n_elem) - 1, dtype=np.int64)
    txlog.out_data = np.array([ref[c] for c in cycles], dtype=np.int64)
    log.extra["LOG_TX"] = "1"
    log.measures = [(["TX_LATENCY", str(tx.L_TX)], "params")]
    with tempfile.TemporaryDirectory() as folder:
        m.write_log(folder, log)
        tx.write_tx_log(folder, txlog, params.n_beam, params.n_elem)
        open(os.path.join(folder, "nav.txt"), "w").close()
        result = subprocess.run([sys.executable, os.path.join(HERE, "check.py"), folder],
                                capture_output=True, text=True)
        assert result.returncode == 0, result.stdout
        assert "measure: TX_LATENCY" in result.stdout

        # One flipped bit fails
        path = os.path.join(folder, "elem.txt")
        lines = open(path).read().splitlines()
        words = lines[len(lines) // 2].split()
        words[3] = "%08x" % (int(words[3], 16) ^ 0x10000)
        lines[len(lines) // 2] = " ".join(words)
        open(path, "w").write("\n".join(lines) + "\n")
        result = subprocess.run([sys.executable, os.path.join(HERE, "check.py"), folder],
                                capture_output=True, text=True)
        assert result.returncode == 1 and "m_elem 1" in result.stdout, result.stdout

        # A missing sample and a missing file fail
        del lines[10]
        open(path, "w").write("\n".join(lines) + "\n")
        result = subprocess.run([sys.executable, os.path.join(HERE, "check.py"), folder],
                                capture_output=True, text=True)
        assert result.returncode == 1
        os.remove(path)
        result = subprocess.run([sys.executable, os.path.join(HERE, "check.py"), folder],
                                capture_output=True, text=True)
        assert result.returncode == 1 and "missing" in result.stdout
