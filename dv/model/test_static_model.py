# Landshut-BF static settings in flight

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import check  # noqa: E402
import lsbf_model as m  # noqa: E402
import tx_model as tx  # noqa: E402
from test_model import coef_addr, freq_word, push  # noqa: E402

CTRL = 0x010
ELEM_EN = 0x04C
SHADOW_CTRL = 0x08C
DC = 0x00
GAIN_I = 0x04
GAIN_Q = 0x08
SKEW = 0x0C
TX_CAL_I = 0x1C
TX_CAL_Q = 0x20
BEAM_CFG = 0x0C
SHIFT1 = 0x14

# BVALID cycle of the change under test
CHANGE = 400
CYCLES = 700


def beam_reg(beam, offset):
    return 0x100 + 0x40 * beam + offset


def elem_reg(elem, offset):
    return 0x800 + 0x40 * elem + offset


# ---------------------------------------------------------------------------
# Receive


def rx_stimulus(writes, valid=None, seed=5):
    """Three elements, two beams and two taps of random coefficients under random samples."""
    params = m.Params(n_elem=3, n_beam=2, n_tap=2)
    rng = np.random.default_rng(seed)
    stim = m.Stimulus(params, CYCLES)
    cycle = 10
    for beam in range(2):
        for elem in range(3):
            for tap in range(2):
                for part in range(2):
                    value = int(rng.integers(-4096, 4096)) & 0x3FFFF
                    stim.write(cycle, coef_addr(1, beam, elem, tap, part), value)
                    cycle += 1
        stim.write(cycle, beam_reg(beam, SHIFT1), 13, strb=0x1)
        cycle += 1
    stim.write(cycle, SHADOW_CTRL, 3)
    push(stim, cycle + 2, m.KIND_SWAP, arg0=3)
    count = CYCLES - 120
    stim.samples(120, rng.integers(-9000, 9000, (count, 3)),
                 rng.integers(-9000, 9000, (count, 3)),
                 valid=np.full(count, 0b111) if valid is None else valid[120:])
    for write in writes:
        stim.write(*write)
    return stim


def rx_tally(writes, shown_writes, valid=None):
    """Check a log of writes against outputs that a log of other writes gives."""
    shown = m.complete_log(rx_stimulus(shown_writes, valid).log())
    log = rx_stimulus(writes, valid).log()
    log.outputs = shown.outputs
    tally = check.Tally()
    check.compare_outputs(log, m.predict(log), tally)
    print("static: %d passed, %d failed, unchecked %s" % (tally.passed, tally.failed,
                                                          tally.skipped))
    return tally


def failed_tags(tally):
    return sorted({cycle - m.L_RX for cycle, _, _, _ in tally.mismatches})


# One change of each receive setting, old and new values
RX_CHANGES = {
    "DC": (elem_reg(0, DC), 0x00000000, 0xFE0C0190),
    "GAIN_I": (elem_reg(1, GAIN_I), 0x10000, 0x0E000),
    "GAIN_Q": (elem_reg(2, GAIN_Q), 0x00000, 0x3F000),
    "SKEW": (elem_reg(1, SKEW), 0, 5),
    "ELEM_EN": (ELEM_EN, 0b111, 0b101),
}


def mixed_writes(addr, old, new, rng, window=m.L_RX, change=CHANGE):
    """Writes that give each sample in the window the old or the new value at random."""
    writes = [(cycle, addr, new if rng.integers(2) else old)
              for cycle in range(change - window, change)]
    return writes + [(change, addr, new)]


def test_rx_old_or_new_in_the_window_passes():
    rng = np.random.default_rng(11)
    for name, (addr, old, new) in RX_CHANGES.items():
        writes = [(CHANGE, addr, new)]
        for shown in ([(CHANGE, addr, new)], [(CHANGE - m.L_RX, addr, new)],
                      mixed_writes(addr, old, new, rng)):
            tally = rx_tally(writes, shown)
            assert tally.failed == 0, (name, tally.mismatches[:4])
            assert not tally.skipped, (name, tally.skipped)
            assert tally.passed > 1000


def test_rx_changes_that_meet_pass_element_by_element():
    rng = np.random.default_rng(12)
    writes = []
    shown = []
    for i, (addr, old, new) in enumerate(RX_CHANGES.values()):
        writes.append((CHANGE + 3 * i, addr, new))
        shown += mixed_writes(addr, old, new, rng, change=CHANGE + 3 * i)
    tally = rx_tally(writes, sorted(shown, key=lambda write: write[0]))
    assert tally.failed == 0, tally.mismatches[:4]
    assert not tally.skipped


def test_rx_old_value_at_bvalid_fails():
    for name, (addr, _, new) in RX_CHANGES.items():
        tally = rx_tally([(CHANGE, addr, new)], [(CHANGE + 1, addr, new)])
        assert tally.failed, name
        assert failed_tags(tally)[0] == CHANGE, (name, failed_tags(tally))


def test_rx_new_value_before_the_window_fails():
    for name, (addr, _, new) in RX_CHANGES.items():
        tally = rx_tally([(CHANGE, addr, new)], [(CHANGE - m.L_RX - 1, addr, new)])
        assert tally.failed, name
        assert failed_tags(tally)[0] == CHANGE - m.L_RX - 1, (name, failed_tags(tally))


def test_rx_third_value_fails():
    for name, (addr, old, new), third in (("DC", RX_CHANGES["DC"], 0x02000300),
                                          ("GAIN_I", RX_CHANGES["GAIN_I"], 0x12000),
                                          ("SKEW", RX_CHANGES["SKEW"], 8)):
        tally = rx_tally([(CHANGE, addr, new)],
                         [(CHANGE - 10, addr, third), (CHANGE, addr, new)])
        tags = failed_tags(tally)
        assert tally.failed, name
        assert CHANGE - 10 <= tags[0] and tags[-1] < CHANGE + 2, (name, tags)


def test_rx_mix_within_one_setting_fails():
    # DC_I new and DC_Q old on the samples of the window
    addr, _, new = RX_CHANGES["DC"]
    tally = rx_tally([(CHANGE, addr, new)],
                     [(CHANGE - 12, addr, new, 0x3), (CHANGE, addr, new)])
    tags = failed_tags(tally)
    assert tally.failed
    assert CHANGE - 12 <= tags[0] and tags[-1] <= CHANGE


def test_rx_disabled_element_may_leave_no_output():
    # Only element 0 carries samples around the change, so the tags depend on its enable
    valid = np.full(CYCLES, 0b111)
    valid[CHANGE - 40:CHANGE + 40] = 0b001
    writes = [(CHANGE, ELEM_EN, 0b110)]
    tally = rx_tally(writes, [(CHANGE - m.L_RX, ELEM_EN, 0b110)], valid)
    assert tally.failed == 0 and not tally.skipped
    tally = rx_tally(writes, [(CHANGE, ELEM_EN, 0b110)], valid)
    assert tally.failed == 0 and not tally.skipped

    # An output of the tag at BVALID, or a missing one before the window, fails
    tally = rx_tally(writes, [(CHANGE + 1, ELEM_EN, 0b110)], valid)
    assert any(seen != "none" and expected == "none" for _, _, expected, seen in tally.mismatches)
    assert failed_tags(tally)[0] == CHANGE
    tally = rx_tally(writes, [(CHANGE - m.L_RX - 1, ELEM_EN, 0b110)], valid)
    assert failed_tags(tally) == [CHANGE - m.L_RX - 1]


def test_rx_mast_idx_old_or_new():
    addr = beam_reg(1, BEAM_CFG)
    writes = [(CHANGE, addr, 0x2A00)]
    rng = np.random.default_rng(13)
    for shown in ([(CHANGE - m.L_RX, addr, 0x2A00)],
                  mixed_writes(addr, 0, 0x2A00, rng)):
        tally = rx_tally(writes, shown)
        assert tally.failed == 0 and not tally.skipped
    tally = rx_tally(writes, [(CHANGE + 1, addr, 0x2A00)])
    assert tally.failed and all("tid" in what for _, what, _, _ in tally.mismatches)
    tally = rx_tally(writes, [(CHANGE - 5, addr, 0x1500), (CHANGE, addr, 0x2A00)])
    assert failed_tags(tally) == list(range(CHANGE - 5, CHANGE))


def test_rx_settings_on_idle_inputs_stay_exact():
    valid = np.full(CYCLES, 0b111)
    valid[CHANGE - 40:CHANGE + 10] = 0
    stim = rx_stimulus([(CHANGE, addr, new) for addr, _, new in RX_CHANGES.values()], valid)
    log = m.complete_log(stim.log())
    _, datapath = m.predict(log, resolve=False).epochs[0]
    assert not datapath.x_alt and not datapath.out_amb.any()


def test_rx_window_rows_exactly():
    addr, _, new = RX_CHANGES["DC"]
    log = m.complete_log(rx_stimulus([(CHANGE, addr, new)]).log())
    _, datapath = m.predict(log, resolve=False).epochs[0]
    rows = sorted(row + datapath.start for row, _ in datapath.x_alt)
    assert rows == list(range(CHANGE - m.L_RX, CHANGE))


def test_rx_tag_with_too_many_states_stays_unchecked():
    # Every setting of every element in one window
    writes = []
    cycle = CHANGE
    for elem in range(3):
        for offset, value in ((DC, 0x00400040), (GAIN_I, 0x11000), (GAIN_Q, 0x01000),
                              (SKEW, elem + 1)):
            writes.append((cycle, elem_reg(elem, offset), value))
            cycle += 1
    tally = rx_tally(writes, writes)
    assert tally.failed == 0
    assert tally.skipped.get("outputs whose inputs met a static setting change", 0) > 0


# ---------------------------------------------------------------------------
# Transmit


def tx_stimulus(writes, seed=7):
    """Three elements and two beams, each with its own NCO, under random port samples."""
    params = m.Params(n_elem=3, n_beam=2, n_tap=2)
    rng = np.random.default_rng(seed)
    stim = m.Stimulus(params, CYCLES)
    cycle = 10
    for beam in range(2):
        for elem in range(3):
            for tap in range(2):
                for part in range(2):
                    value = int(rng.integers(-2 ** 15, 2 ** 15)) & 0x3FFFF
                    stim.write(cycle, coef_addr(1, beam, elem, tap, part), value)
                    cycle += 1
        stim.write(cycle, beam_reg(beam, SHIFT1), 150 << 16 | 24 << 8)
        cycle += 1
    stim.write(cycle, SHADOW_CTRL, 3)
    push(stim, cycle + 2, m.KIND_SWAP, arg0=3)
    push(stim, cycle + 20, m.KIND_NCO, arg0=freq_word(1.3e6), beam=0)
    push(stim, cycle + 40, m.KIND_NCO, arg0=freq_word(-2.9e6), beam=1)
    stim.write(cycle + 60, CTRL, 2)
    for write in writes:
        stim.write(*write)
    valid = np.full(CYCLES, 3)
    data = m.pack_sample(rng.integers(-8192, 8192, (CYCLES, 2)),
                         rng.integers(-8192, 8192, (CYCLES, 2)))
    return stim, valid, data


def tx_tally(writes, shown_writes):
    """Check a log of writes against m_elem beats that a log of other writes gives."""
    full = (1 << 3) - 1
    stim, valid, data = tx_stimulus(shown_writes)
    shown = m.complete_log(stim.log())
    shown.tx = tx.TxLog(np.zeros(CYCLES, np.int64), valid, data, None, None, None)
    path = m.predict(shown, resolve=False).tx_paths[0]
    out = path.outputs
    ready = np.where(path.ready, 3, 0)

    stim, valid, data = tx_stimulus(writes)
    log = m.complete_log(stim.log())
    log.tx = tx.TxLog(ready, valid, data, out["cycle"], np.full(len(out["cycle"]), full),
                      out["data"])
    prediction = m.predict(log)
    tally = check.Tally()
    tx.compare(log, log.tx, prediction, prediction.tx_paths, tally)
    print("static: %d passed, %d failed, unchecked %s" % (tally.passed, tally.failed,
                                                          tally.skipped))
    return tally


def tx_failed_sources(tally):
    return sorted({cycle - tx.L_TX for cycle, what, _, _ in tally.mismatches
                   if what.startswith("m_elem")})


TX_CHANGES = {
    "TX_CONJ": (beam_reg(1, BEAM_CFG), 0, 1),
    "TX_CAL_I": (elem_reg(2, TX_CAL_I), 0x10000, 0x0C000),
    "TX_CAL_Q": (elem_reg(0, TX_CAL_Q), 0x00000, 0x3C000),
}


def test_tx_old_or_new_in_the_window_passes():
    rng = np.random.default_rng(21)
    for name, (addr, old, new) in TX_CHANGES.items():
        writes = [(CHANGE, addr, new)]
        for shown in ([(CHANGE, addr, new)], [(CHANGE - m.L_TX, addr, new)],
                      mixed_writes(addr, old, new, rng, m.L_TX)):
            tally = tx_tally(writes, shown)
            assert tally.failed == 0, (name, tally.mismatches[:4])
            assert not tally.skipped, (name, tally.skipped)
            assert tally.passed > 300


def test_tx_old_value_at_bvalid_fails():
    for name, (addr, _, new) in TX_CHANGES.items():
        tally = tx_tally([(CHANGE, addr, new)], [(CHANGE + 1, addr, new)])
        assert tally.failed, name
        assert tx_failed_sources(tally)[0] == CHANGE, (name, tx_failed_sources(tally))


def test_tx_new_value_before_the_window_fails():
    for name, (addr, _, new) in TX_CHANGES.items():
        tally = tx_tally([(CHANGE, addr, new)], [(CHANGE - m.L_TX - 1, addr, new)])
        assert tally.failed, name
        assert tx_failed_sources(tally)[0] == CHANGE - m.L_TX - 1, (name, tx_failed_sources(tally))


def test_tx_third_value_fails():
    for name, third in (("TX_CAL_I", 0x14000), ("TX_CAL_Q", 0x02000)):
        addr, _, new = TX_CHANGES[name]
        tally = tx_tally([(CHANGE, addr, new)], [(CHANGE - 10, addr, third), (CHANGE, addr, new)])
        sources = tx_failed_sources(tally)
        assert tally.failed, name
        assert CHANGE - 10 <= sources[0] and sources[-1] < CHANGE, (name, sources)
