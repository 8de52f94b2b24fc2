#!/usr/bin/env python3
"""Correlator unit bench: stimulus, reference results from the specification, and the check."""

import argparse
import json
import math
import os
import sys

import numpy as np

TMAX = 16384
N_LAG = 16
START = 6400          # first command cycle, after the training slots are loaded
X_POS = 7             # tag of x_data is now - 7
R_POS = 26            # tag of r_data is now - 26


# Fixed-point helpers

def ones(v):
    return v if v >= 0 else -v - 1


def sat(v, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, v))


def cplx_word(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def word_cplx(w):
    i = w & 0xFFFF
    q = (w >> 16) & 0xFFFF
    return (i - 0x10000 if i & 0x8000 else i), (q - 0x10000 if q & 0x8000 else q)


# Stimulus

class Scenario:
    def __init__(self, n_elem, n_beam, n_tap, seed):
        self.n_elem, self.n_beam, self.n_tap = n_elem, n_beam, n_tap
        self.rng = np.random.default_rng(seed)
        self.xi = self.rng.integers(-300, 300, (TMAX, n_elem))
        self.xq = self.rng.integers(-300, 300, (TMAX, n_elem))
        self.xv = np.ones((TMAX, n_elem), dtype=int)
        self.ri = self.rng.integers(-300, 300, (TMAX, n_beam))
        self.rq = self.rng.integers(-300, 300, (TMAX, n_beam))
        self.rv = np.ones(TMAX, dtype=int)
        freq = self.rng.integers(-2**28, 2**28, n_beam)
        start = self.rng.integers(0, 2**32, n_beam)
        t = np.arange(TMAX, dtype=np.int64)
        self.ph = (start[None, :] + freq[None, :] * t[:, None]) % 2**32
        self.trn = [self.train_sequence() for _ in range(4)]
        self.taps = np.zeros((n_beam, n_elem, n_tap), dtype=int)
        self.delay = np.zeros((n_beam, n_elem))
        self.gain = np.ones((n_beam, n_elem), dtype=complex)
        for b in range(n_beam):
            for e in range(n_elem):
                self.delay[b, e] = self.rng.uniform(0.0, 1.0) if n_tap > 1 else 0.0
                self.taps[b, e] = lagrange(self.delay[b, e], n_tap)
                self.gain[b, e] = self.rng.uniform(0.5, 1.0) * np.exp(2j * np.pi * self.rng.uniform())
        self.cmds = []
        self.windows = []
        self.events = []

    def train_sequence(self):
        # Band-limited so that the three-tap Lagrange filter is accurate
        white = self.rng.normal(size=320) + 1j * self.rng.normal(size=320)
        taps = np.sinc(0.4 * np.arange(-16, 17)) * np.hanning(33)
        smooth = np.convolve(white, taps, mode="same")[32:288]
        smooth *= 9000 / np.max(np.abs(np.concatenate([smooth.real, smooth.imag])))
        return np.round(smooth.real).astype(int), np.round(smooth.imag).astype(int)

    def continuous(self, slot, length, tau):
        si, sq = self.trn[slot]
        k = np.arange(length)
        offset = tau[:, None] - k[None, :]
        kernel = np.sinc(offset) * (np.abs(offset) < 24) * (0.5 + 0.5 * np.cos(np.pi * offset / 24))
        return kernel @ (si[:length] + 1j * sq[:length])

    def place(self, beam, slot, length, arrival, spacing, freq_turns, amplitude=0.8):
        """Put both sequences into the elements and the beam output, arriving at tag arrival."""
        d0 = (self.n_tap - 1) // 2
        for seq_start in (arrival, arrival + spacing):
            t = np.arange(seq_start - 30, seq_start + length + 30)
            t = t[(t >= 0) & (t < TMAX)]
            for e in range(self.n_elem):
                # The element leads by its delay, which its taps take back out
                wave = amplitude * self.gain[beam, e] * self.continuous(slot, length, t - seq_start + self.delay[beam, e])
                self.xi[t, e] += np.round(wave.real).astype(int)
                self.xq[t, e] += np.round(wave.imag).astype(int)
            wave = amplitude * self.continuous(slot, length, t - seq_start - d0) * np.exp(2j * np.pi * freq_turns * t)
            self.ri[t, beam] += np.round(wave.real).astype(int)
            self.rq[t, beam] += np.round(wave.imag).astype(int)

    def drop_samples(self, fraction):
        mask = self.rng.uniform(size=self.xv.shape) < fraction
        self.xv[mask] = 0
        self.xi[mask] = self.rng.integers(-30000, 30000, mask.sum())
        self.rv[self.rng.uniform(size=TMAX) < fraction] = 0
        bad = self.rv == 0
        self.ri[bad] = self.rng.integers(-30000, 30000, (bad.sum(), self.n_beam))

    def cmd(self, kind, at, *args):
        args = list(args) + [0] * (5 - len(args))
        self.cmds.append((at, len(self.cmds), kind, args))

    def write(self, outdir, meta):
        os.makedirs(outdir, exist_ok=True)
        np.clip(self.xi, -32768, 32767, out=self.xi)
        np.clip(self.xq, -32768, 32767, out=self.xq)
        np.clip(self.ri, -32768, 32767, out=self.ri)
        np.clip(self.rq, -32768, 32767, out=self.rq)
        with open(os.path.join(outdir, "x.hex"), "w") as f:
            for t in range(TMAX):
                f.write("\n".join(f"{cplx_word(int(self.xi[t, e]), int(self.xq[t, e])):08x}" for e in range(self.n_elem)) + "\n")
        with open(os.path.join(outdir, "xv.hex"), "w") as f:
            for t in range(TMAX):
                f.write(f"{int(sum(int(self.xv[t, e]) << e for e in range(self.n_elem))):x}\n")
        with open(os.path.join(outdir, "r.hex"), "w") as f:
            for t in range(TMAX):
                f.write("\n".join(f"{cplx_word(int(self.ri[t, b]), int(self.rq[t, b])):08x}" for b in range(self.n_beam)) + "\n")
        with open(os.path.join(outdir, "rv.hex"), "w") as f:
            f.write("\n".join(str(int(v)) for v in self.rv) + "\n")
        with open(os.path.join(outdir, "ph.hex"), "w") as f:
            for t in range(TMAX):
                f.write("\n".join(f"{int(self.ph[t, b]):08x}" for b in range(self.n_beam)) + "\n")
        with open(os.path.join(outdir, "trn.hex"), "w") as f:
            for s in range(4):
                si, sq = self.trn[s]
                f.write("\n".join(f"{cplx_word(int(si[k]), int(sq[k])):08x}" for k in range(256)) + "\n")
        with open(os.path.join(outdir, "taps.hex"), "w") as f:
            for b in range(self.n_beam):
                for e in range(self.n_elem):
                    for j in range(self.n_tap):
                        f.write(f"{int(self.taps[b, e, j]) & 0x3FFFF:05x}\n")
        with open(os.path.join(outdir, "cmd.txt"), "w") as f:
            for at, _, kind, args in sorted(self.cmds):
                f.write(f"{kind} {at} " + " ".join(str(int(a)) for a in args) + "\n")
        np.savez_compressed(os.path.join(outdir, "stim.npz"), xi=self.xi, xq=self.xq, xv=self.xv, ri=self.ri,
                            rq=self.rq, rv=self.rv, ph=self.ph, taps=self.taps, delay=self.delay,
                            gain=self.gain, trn=np.array([np.stack(s) for s in self.trn]))
        meta.update(n_elem=self.n_elem, n_beam=self.n_beam, n_tap=self.n_tap, windows=self.windows,
                    events=self.events, resets=[at for at, _, kind, _ in self.cmds if kind == "ctlrst"])
        with open(os.path.join(outdir, "meta.json"), "w") as f:
            json.dump(meta, f, indent=1)


def zero_delay_taps(n_tap):
    """Taps of zero element delay by the interface specification's bit-exact Lagrange formula."""
    if n_tap == 1:
        return np.array([65536])
    position = (n_tap - 1) * 2**15
    taps = []
    for k in range(n_tap):
        q = 1
        for m in range(n_tap):
            if m != k:
                q *= k - m
        t = (2**21 + abs(q)) // (2 * abs(q))
        if q < 0:
            t = -t
        for m in range(n_tap):
            if m != k:
                t = (t * (position - m * 2**16) + 2**15) >> 16
        taps.append((t + 2**3) >> 4)
    return np.array(taps)


def lagrange(d, n_tap):
    if n_tap == 1:
        return np.array([65536])
    delay = (n_tap - 1) // 2 + d
    taps = []
    for k in range(n_tap):
        value = 1.0
        for m in range(n_tap):
            if m != k:
                value *= (delay - m) / (k - m)
        taps.append(int(round(value * 65536)))
    return np.array(taps)


# Scenarios

def scenario_basic(sc, meta):
    """Every beam trains once on its own slot, with dropped samples and two lanes finishing together."""
    sc.drop_samples(0.01)
    spacing = 600
    sc.cmd("glb", START, spacing, 0x40)
    plans = [(256, 4, 3, 0), (200, 5, 9, 1), (128, 7, 15, 2), (128, 7, 15, 3)]
    for b in range(sc.n_beam):
        length, stride, lag, slot = plans[b]
        t0 = START + 200 + 40 * b if b < 3 else START + 200 + 40 * 2
        arrival = t0 + lag - (sc.n_tap - 1) // 2
        sc.place(b, slot, length, arrival, max(spacing, length + 64), 1.5e-6 * (b + 1))
        sc.cmd("cfg", START + 1 + b, b, length, stride, 0, 0)
        sc.cmd("req", t0 - 60 + b, b, t0, slot, 1, lag)
        sc.windows.append(dict(beam=b, t0=t0, slot=slot, length=length, stride=stride, lag=lag,
                               spacing=spacing, thresh=0x40, request=t0 - 60 + b))
    # A register read of slot 0 while beam 0 reads it waits for the lane
    sc.cmd("trnread", START + 300, 0x2000 + 4 * 5)
    meta["slot_wait"] = dict(at=START + 300, length=plans[0][0])
    end = START + 200 + 80 + 63 * 7 + 700 + 200
    read_back(sc, end, meta)


def read_back(sc, at, meta):
    rng = sc.rng
    for b in range(sc.n_beam):
        for row in range(64):
            sc.cmd("solver", at, b, row)
            at += 3
    # Register reads of the same beam while the solver reads it back to back
    sc.cmd("solverbg", at, 0, 200, 0)
    for k in range(12):
        sc.cmd("snpread", at + 2 + k, 0x8000 + 0x80 * ((5 * k) % 64) + 4 * (k % sc.n_elem), 0)
    at += 260
    # And between sparse solver reads, as its prefetch issues them
    for gap in (1, 2, 3):
        sc.cmd("solverbg", at, 0, 60, gap)
        for k in range(30):
            sc.cmd("snpread", at + 1 + k, 0x8000 + 0x80 * ((3 * k + gap) % 64) + 4 * ((k + gap) % sc.n_elem), 0)
        at += 60 * (gap + 1) + 120
    for _ in range(24):
        b = int(rng.integers(sc.n_beam))
        row = int(rng.integers(64))
        e = int(rng.integers(sc.n_elem))
        sc.cmd("snpread", at, 0x8000 + 0x2000 * b + 0x80 * row + 4 * e, 0)
        at += 8
    sc.cmd("snpread", at, 0x8000, 1)
    at += 8
    if sc.n_elem < 32:
        sc.cmd("snpread", at, 0x8000 + 4 * sc.n_elem, 0)
        at += 8
    if sc.n_beam < 4:
        sc.cmd("snpread", at, 0x8000 + 0x2000 * sc.n_beam, 0)
        at += 8
    # Read back slots, then merge two bytes into one word and read it
    for k in (0, 77, 255, 256 + 3, 1023):
        sc.cmd("trnread", at, 0x2000 + 4 * k)
        at += 10
    sc.cmd("trnwrite", at, 0x2000 + 4 * 300, 0x12345678, 0b0110)
    at += 10
    sc.cmd("trnread", at, 0x2000 + 4 * 300)
    at += 10
    sc.cmd("end", at + 20)
    meta["end"] = at + 20


def scenario_lags(sc, meta):
    """One beam trains at tracked lags 0, 7 and 15; a detected peak moves the lag."""
    meta["physics"] = True
    spacing = 400
    sc.cmd("glb", START, spacing, 0x40)
    length = 96
    at = START + 100
    # Load the tracked lag from the register, then let the peak move it
    plans = [(0, 0, "strobe"), (7, 11, "request"), (11, 11, "track"), (15, 15, "request")]
    for index, (lag, true_lag, how) in enumerate(plans):
        t0 = at + 100
        arrival = t0 + true_lag - (sc.n_tap - 1) // 2
        sc.place(0, index % 4, length, arrival, spacing, 2e-6)
        if how == "strobe":
            sc.cmd("cfg", at, 0, length, 4, lag, 1)
            sc.cmd("lagstrobe", at + 1)
        else:
            sc.cmd("cfg", at, 0, length, 4, lag, 0)
        sc.cmd("req", at + 10, 0, t0, index % 4, 1 if how == "request" else 0, lag)
        sc.windows.append(dict(beam=0, t0=t0, slot=index % 4, length=length, stride=4, lag=lag,
                               spacing=spacing, thresh=0x40, request=at + 10, true_lag=true_lag))
        done = t0 + spacing + length + 200
        sc.cmd("swap", done, 0)
        at = done + 20
    # A window on an empty beam: every lag ties at zero, so the peak is lag 0,
    # it fails detection, the phases are 0 and the tracked lag stays
    t0 = at + 100
    sc.rv[t0 - 5:t0 + spacing + length + 40] = 0
    sc.cmd("cfg", at, 0, length, 4, 0, 0)
    sc.cmd("req", at + 10, 0, t0, 0, 0, 0)
    sc.windows.append(dict(beam=0, t0=t0, slot=0, length=length, stride=4, lag=15, spacing=spacing,
                           thresh=0x40, request=at + 10, true_lag=-1))
    at = t0 + spacing + length + 220
    read_back(sc, at + 50, meta)


def scenario_rules(sc, meta):
    """Busy skips, slot conflicts, late windows, discard, and a control-plane reset mid-window."""
    spacing = 400
    sc.cmd("glb", START, spacing, 0x40)
    length = 64
    for b in range(sc.n_beam):
        sc.cmd("cfg", START + 1 + b, b, length, 4, 5, 0)
    t0 = START + 200
    sc.place(0, 0, length, t0 + 5 - (sc.n_tap - 1) // 2, spacing, 1e-6)
    sc.cmd("req", t0 - 50, 0, t0, 0, 1, 5)
    sc.windows.append(dict(beam=0, t0=t0, slot=0, length=length, stride=4, lag=5, spacing=spacing,
                           thresh=0x40, request=t0 - 50))
    expect = []
    if sc.n_beam > 1:
        # Another lane asks for the held slot
        sc.cmd("req", t0 - 40, 1, t0 + 10, 0, 0, 0)
        expect.append(("conflict", t0 - 40 + 1))
    # The same beam again while its window is open
    sc.cmd("req", t0 - 30, 0, t0 + 500, 1, 0, 0)
    expect.append(("skip", t0 - 30 + 1))
    # Still busy after the result until the ready shadow is discarded
    after = t0 + spacing + length + 200
    sc.cmd("req", after, 0, after + 300, 1, 0, 0)
    expect.append(("skip", after + 1))
    sc.cmd("shadow", after + 10, 0, 1)
    sc.cmd("shadow", after + 20, 0, 0)
    # A window whose start has passed is dropped
    sc.cmd("req", after + 40, 0, after + 42, 1, 0, 0)
    expect.append(("skip", after + 43))
    if sc.n_beam > 1:
        # A control-plane reset closes an open window without a report
        t1 = after + 200
        sc.cmd("req", t1 - 50, 1, t1, 2, 1, 3)
        sc.cmd("ctlrst", t1 + 30, 16)
        sc.cmd("req", t1 + 60, 1, t1 + 150, 2, 0, 0)
        t1b = t1 + 150
        sc.place(1, 2, length, t1b + 5 - (sc.n_tap - 1) // 2, spacing, -1e-6)
        sc.windows.append(dict(beam=1, t0=t1b, slot=2, length=length, stride=4, lag=5,
                               spacing=spacing, thresh=0x40, request=t1 + 60, lag_from_cfg=True))
        end = t1b + spacing + length + 200
    else:
        end = after + 300
    sc.events = expect
    read_back(sc, end, meta)


def scenario_jump(sc, meta):
    """A timestamp jump inside an open window, over an armed window, and a window after it."""
    spacing = 400
    length = 64
    jump_at, jump_by = START + 300, 1000
    sc.cmd("glb", START, spacing, 0x40)
    sc.cmd("tsjump", START, jump_at, jump_by)
    for b in range(sc.n_beam):
        sc.cmd("cfg", START + 1 + b, b, length, 4, 0, 0)
    # Open across the jump, counted in samples
    s0 = START + 200
    sc.place(0, 0, length, s0 + 6 - (sc.n_tap - 1) // 2, spacing, 1e-6)
    sc.cmd("req", s0 - 50, 0, s0, 0, 1, 6)
    sc.windows.append(dict(beam=0, t0=s0, s0=s0, slot=0, length=length, stride=4, lag=6,
                           spacing=spacing, thresh=0x40, request=s0 - 50))
    if sc.n_beam > 1:
        # Armed for a tag that the jump passes over: dropped
        sc.cmd("req", START + 160, 1, START + 350, 1, 1, 2)
        sc.events = [("skip", jump_at + 9)]
        # Requested in the new time base after the jump
        s1 = START + 800
        sc.place(1, 1, length, s1 + 2 - (sc.n_tap - 1) // 2, spacing, -2e-6)
        sc.cmd("req", START + 700, 1, s1 + jump_by, 1, 0, 0)
        sc.windows.append(dict(beam=1, t0=s1 + jump_by, s0=s1, slot=1, length=length, stride=4, lag=2,
                               spacing=spacing, thresh=0x40, request=START + 700))
    read_back(sc, START + 800 + spacing + length + 200, meta)


def scenario_back(sc, meta):
    """A window requested in the new time base while a backward load is pending."""
    spacing = 400
    length = 64
    jump_at, jump_by = START + 300, -2000
    sc.cmd("glb", START, spacing, 0x40)
    sc.cmd("tsjump", START, jump_at, jump_by)
    sc.cmd("cfg", START + 1, 0, length, 4, 0, 0)
    sc.cmd("loadpend", jump_at - 17, 1)
    sc.cmd("req", jump_at - 10, 0, jump_at + 100 + jump_by, 0, 1, 3)
    sc.cmd("loadpend", jump_at, 0)
    s0 = jump_at + 100
    sc.place(0, 0, length, s0 + 3 - (sc.n_tap - 1) // 2, spacing, 1e-6)
    sc.windows.append(dict(beam=0, t0=s0 + jump_by, s0=s0, slot=0, length=length, stride=4, lag=3,
                           spacing=spacing, thresh=0x40, request=jump_at - 10))
    read_back(sc, s0 + spacing + length + 200, meta)


def scenario_recip(sc, meta):
    """Windows one after another with a different spacing each, so each needs its own reciprocal."""
    length = 64
    other = 1 if sc.n_beam > 1 else 0
    # Beams 0, 1, 0, 0: each window's reciprocal must reach its own lane
    plans = [(0, 400), (other, 700), (0, 500), (0, 900), (other, 600)]
    at = START + 20
    for index, (beam, spacing) in enumerate(plans):
        slot = index % 4
        t0 = at + 100
        lag = 4
        sc.place(beam, slot, length, t0 + lag - (sc.n_tap - 1) // 2, spacing, 3e-6 * (index + 1))
        sc.cmd("glb", at, spacing, 0x40)
        sc.cmd("cfg", at + 1, beam, length, 4, lag, 0)
        sc.cmd("req", at + 10, beam, t0, slot, 1, lag)
        sc.windows.append(dict(beam=beam, t0=t0, slot=slot, length=length, stride=4, lag=lag,
                               spacing=spacing, thresh=0x40, request=at + 10))
        done = t0 + spacing + length + 150
        sc.cmd("swap", done, beam)
        at = done + 10
    read_back(sc, at + 50, meta)


def scenario_ctlsnap(sc, meta):
    """A control-plane reset while the snapshots are taken leaves every row old or new."""
    length = 64
    stride = 8
    spacing = 400
    sc.cmd("glb", START, spacing, 0x40)
    sc.cmd("cfg", START + 1, 0, length, stride, 2, 0)

    # Fill every row of beam 0 first
    t0 = START + 200
    sc.cmd("req", t0 - 50, 0, t0, 0, 1, 2)
    sc.windows.append(dict(beam=0, t0=t0, slot=0, length=length, stride=stride, lag=2,
                           spacing=spacing, thresh=0x40, request=t0 - 50))
    at = t0 + spacing + length + 150
    sc.cmd("swap", at, 0)

    # Close four windows in the middle of their snapshots, one cycle apart in
    # the stride, then read every row through the solver port
    closed = []
    for offset in range(4):
        at += 20
        t1 = at + 100
        clear_at = t1 + 101 + offset
        sc.cmd("req", at, 0, t1, 1, 1, 2)
        sc.cmd("ctlrst", clear_at, 16)
        first = clear_at + 40
        for row in range(64):
            sc.cmd("solver", first + 3 * row, 0, row)
        last = first + 3 * 64
        closed.append(dict(beam=0, t0=t1, slot=1, length=length, stride=stride, lag=2, spacing=spacing,
                           thresh=0x40, clear_at=clear_at, first=first, last=last))
        at = last + 10

    # Fill every row again and read them back
    t2 = at + 100
    sc.cmd("req", at, 0, t2, 2, 1, 2)
    sc.windows.append(dict(beam=0, t0=t2, slot=2, length=length, stride=stride, lag=2,
                           spacing=spacing, thresh=0x40, request=at))
    meta["closed"] = closed
    read_back(sc, t2 + spacing + length + 200, meta)


def scenario_tiny(sc, meta):
    """Channel vectors below 2^23, so h is shifted left, and one of all zeros."""
    length = 16
    spacing = 400
    sc.trn[3] = (sc.rng.integers(-2, 3, 256), sc.rng.integers(-2, 3, 256))
    sc.cmd("glb", START, spacing, 0x40)
    sc.cmd("cfg", START + 1, 0, length, 4, 2, 0)
    at = START + 20
    for index, level in enumerate((1, 0, 3)):
        t0 = at + 100
        span = slice(t0 - 40, t0 + 63 * 4 + 40)
        sc.xi[span] = sc.rng.integers(-level, level + 1, sc.xi[span].shape)
        sc.xq[span] = sc.rng.integers(-level, level + 1, sc.xq[span].shape)
        sc.xv[span] = 1
        sc.cmd("req", at + 10, 0, t0, 3, 1, 2)
        sc.windows.append(dict(beam=0, t0=t0, slot=3, length=length, stride=4, lag=2, spacing=spacing,
                               thresh=0x40, request=at + 10))
        done = t0 + spacing + length + 150
        sc.cmd("swap", done, 0)
        at = done + 10
    read_back(sc, at + 50, meta)


SCENARIOS = {"basic": scenario_basic, "tiny": scenario_tiny, "lags": scenario_lags, "rules": scenario_rules, "jump": scenario_jump,
             "back": scenario_back, "recip": scenario_recip, "ctlsnap": scenario_ctlsnap}


# Reference results, from the specification

def reference(meta, stim):
    n_elem, n_tap = meta["n_elem"], meta["n_tap"]
    xi = np.where(stim["xv"] == 1, stim["xi"], 0).astype(np.int64)
    xq = np.where(stim["xv"] == 1, stim["xq"], 0).astype(np.int64)
    rv = stim["rv"][:, None]
    ri = np.where(rv == 1, stim["ri"], 0).astype(np.int64)
    rq = np.where(rv == 1, stim["rq"], 0).astype(np.int64)
    results = []
    track = {}
    for w in meta["windows"]:
        b, t0, length, lag = w["beam"], w.get("s0", w["t0"]), w["length"], w["lag"]
        stride = max(w["stride"], 4)
        spacing = max(w["spacing"], length + 64)
        si, sq = (np.array(v[:length], dtype=np.int64) for v in stim["trn"][w["slot"]])
        taps = stim["taps"][b].astype(np.int64)
        # A control-plane reset before the request leaves the correlator's taps at zero delay
        if any(at < w.get("request", w["t0"]) for at in meta.get("resets", [])):
            taps = np.tile(zero_delay_taps(n_tap), (n_elem, 1)).astype(np.int64)
        out = dict(beam=b)

        def correlate(start, ci_src, cq_src):
            ci, cq = [], []
            for lag_index in range(N_LAG):
                a = ci_src[start + lag_index:start + lag_index + length]
                c = cq_src[start + lag_index:start + lag_index + length]
                ci.append(int(np.sum(a * si + c * sq)))
                cq.append(int(np.sum(c * si - a * sq)))
            return ci, cq

        def scan(ci, cq):
            m = 0
            for v in ci + cq:
                m |= ones(v)
            shift = max(m.bit_length() - 17, 0)
            a = [v >> shift for v in ci]
            bb = [v >> shift for v in cq]
            power = [a[i] ** 2 + bb[i] ** 2 for i in range(N_LAG)]
            return a, bb, power

        c1i, c1q = correlate(t0, ri[:, b], rq[:, b])
        a1, b1, p1 = scan(c1i, c1q)
        peak = int(np.argmax(p1))
        detect = p1[peak] > 0 and 256 * p1[peak] >= w["thresh"] * sum(p1)
        c2i, c2q = correlate(t0 + spacing, ri[:, b], rq[:, b])
        a2, b2, _ = scan(c2i, c2q)
        out.update(peak=peak, detect=int(detect), vec1=(a1[peak], b1[peak]), vec2=(a2[peak], b2[peak]),
                   theta=int(stim["ph"][t0 + peak, b]), spacing=spacing)

        # Channel vector through the taps
        v_all = []
        for e in range(n_elem):
            vi, vq = 0, 0
            for j in range(n_tap):
                m = lag - j
                a = xi[t0 + m:t0 + m + length, e]
                c = xq[t0 + m:t0 + m + length, e]
                vi += int(taps[e, j]) * int(np.sum(a * si + c * sq))
                vq += int(taps[e, j]) * int(np.sum(c * si - a * sq))
            v_all.append((vi, vq))
        m = 0
        for vi, vq in v_all:
            m |= ones(vi) | ones(vq)
        shift = m.bit_length() - 23

        def scale(v):
            if shift <= 0:
                return sat(v << -shift, 24)
            return sat((v + (1 << (shift - 1))) >> shift, 24)

        out["h"] = [(scale(vi), scale(vq)) for vi, vq in v_all]
        out["h_exp"] = shift - 16
        out["v"] = v_all

        # Snapshots and energies
        rows = []
        energy = 0
        for n in range(64):
            t = t0 + n * stride
            row = []
            for e in range(n_elem):
                acc_i = sum(int(taps[e, j]) * int(xi[t - j, e]) for j in range(n_tap))
                acc_q = sum(int(taps[e, j]) * int(xq[t - j, e]) for j in range(n_tap))
                yi = sat((acc_i + 2**15) >> 16, 16)
                yq = sat((acc_q + 2**15) >> 16, 16)
                energy += yi * yi + yq * yq
                row.append((yi, yq))
            rows.append(row)
        out["rows"] = rows
        out["snap_energy"] = energy
        out["e_ref"] = length * int(np.sum(si * si + sq * sq))
        out["res_cycle"] = max(t0 + lag + length + 2 * n_elem + 23, t0 + 63 * stride + 21, t0 + length + 89)
        out["meas_cycle"] = t0 + spacing + length + 92
        results.append(out)
        track[b] = peak if detect else lag
    return results


def angle16(a, b):
    if a == 0 and b == 0:
        return 0
    return int(round(math.atan2(b, a) / (2 * math.pi) * 65536)) % 65536


def resid(phi1, phi2, spacing):
    delta = ((phi2 - phi1 + 2**15) % 2**16) - 2**15
    bits = spacing.bit_length()
    norm = spacing << (24 - bits) if bits <= 24 else spacing >> (bits - 24)
    recip = (1 << 47) // norm
    value = (delta * recip + (1 << (bits + 6))) >> (bits + 7)
    return ((value + 2**31) % 2**32) - 2**31


# Check

def hex_or_none(text):
    """Unknown bits read from a RAM never written give None."""
    try:
        return int(text, 16)
    except ValueError:
        return None


def check(outdir):
    with open(os.path.join(outdir, "meta.json")) as f:
        meta = json.load(f)
    stim = np.load(os.path.join(outdir, "stim.npz"))
    sim_path = os.path.join(outdir, "sim.txt")
    if not os.path.exists(sim_path):
        print("check: no simulation log")
        return 1
    res, meas, h_log, skips, conflicts, solver, snp, trn = [], [], {}, [], [], [], [], []
    ended = False
    tb_errors = None
    with open(sim_path) as f:
        for line in f:
            p = line.split()
            if not p:
                continue
            if p[0] == "res":
                res.append(dict(cycle=int(p[1]), beam=int(p[2]), h_exp=int(p[3]), e_ref=int(p[4], 16),
                                snap_energy=int(p[5], 16), theta=int(p[6], 16), peak=int(p[7]),
                                detect=int(p[8]), track=int(p[9])))
                h_log[len(res) - 1] = []
            elif p[0] == "h":
                # The channel vector is read after its event, so it belongs to the beam's latest one
                owner = max((i for i, r in enumerate(res) if r["beam"] == int(p[1])), default=None)
                if owner is None:
                    print(f"check: channel vector before any event of its beam: {line.strip()!r}")
                    return 1
                h_log[owner].append((int(p[3]), int(p[4])))
            elif p[0] == "meas":
                # An unknown residual frequency is kept as None and fails below
                meas.append(dict(cycle=int(p[1]), beam=int(p[2]), phi1=int(p[3]), phi2=int(p[4]),
                                 resid=int(p[5]) if p[5].lstrip("-").isdigit() else None,
                                 theta=int(p[6], 16)))
            elif p[0] == "skip":
                skips.append(int(p[1]))
            elif p[0] == "conflict":
                conflicts.append(int(p[1]))
            elif p[0] == "solver":
                solver.append((int(p[1]), int(p[2]), hex_or_none(p[3]), int(p[4])))
            elif p[0] == "snpread":
                snp.append((int(p[1]), hex_or_none(p[2]), int(p[3])))
            elif p[0] in ("trnread", "trnwrite"):
                trn.append(p)
            elif p[0] == "end":
                ended = True
            elif p[0] == "errors":
                tb_errors = int(p[1])
            else:
                print(f"check: unparsed line {line.strip()!r}")
                return 1
    failures = []
    if not ended or tb_errors is None:
        failures.append("simulation log incomplete")
    elif tb_errors:
        failures.append(f"{tb_errors} testbench errors")

    expected = reference(meta, stim)
    n_elem = meta["n_elem"]
    print(f"check: {len(expected)} windows, {len(res)} res events, {len(meas)} meas events")
    if len(res) != len(expected) or len(meas) != len(expected):
        failures.append(f"expected {len(expected)} res and meas events")
    # Match events to windows in order per beam
    last_rows = {}
    for w, exp in zip(meta["windows"], expected):
        b = w["beam"]
        got = next((r for r in res if r["beam"] == b and not r.get("used")), None)
        gm = next((m for m in meas if m["beam"] == b and not m.get("used")), None)
        tag = f"beam {b} window T0={w['t0']} lag={w['lag']}"
        if got is None or gm is None:
            failures.append(f"{tag}: missing event")
            continue
        got["used"] = True
        gm["used"] = True
        index = res.index(got)
        tol = meta["n_beam"] - 1
        if not exp["res_cycle"] <= got["cycle"] <= exp["res_cycle"] + tol:
            failures.append(f"{tag}: res_valid at {got['cycle']}, specified {exp['res_cycle']}")
        if not exp["meas_cycle"] <= gm["cycle"] <= exp["meas_cycle"] + tol:
            failures.append(f"{tag}: meas_valid at {gm['cycle']}, specified {exp['meas_cycle']}")
        for key in ("h_exp", "e_ref", "snap_energy", "theta", "peak", "detect"):
            if got[key] != exp[key]:
                failures.append(f"{tag}: {key} {got[key]}, expected {exp[key]}")
        if h_log[index] != exp["h"]:
            bad = [e for e in range(n_elem) if h_log[index][e] != exp["h"][e]]
            failures.append(f"{tag}: h differs at elements {bad[:6]}: {h_log[index][bad[0]]} vs {exp['h'][bad[0]]}")
        for key, vec in (("phi1", exp["vec1"]), ("phi2", exp["vec2"])):
            want = angle16(*vec)
            diff = (gm[key] - want + 2**15) % 2**16 - 2**15
            if abs(diff) > 1:
                failures.append(f"{tag}: {key} {gm[key]}, expected {want} within 1")
        want = resid(gm["phi1"], gm["phi2"], exp["spacing"])
        if gm["resid"] is None:
            failures.append(f"{tag}: resid_freq unknown, expected {want}")
            continue
        if gm["resid"] != want:
            failures.append(f"{tag}: resid_freq {gm['resid']}, expected {want}")
        exact = (((gm["phi2"] - gm["phi1"] + 2**15) % 2**16) - 2**15) * 65536 / exp["spacing"]
        if abs(gm["resid"] - exact) > 3:
            failures.append(f"{tag}: resid_freq {gm['resid']} more than 3 from {exact:.2f}")
        last_rows[b] = exp["rows"]
        print(f"check: {tag}: peak {got['peak']} detect {got['detect']} h_exp {got['h_exp']} "
              f"res at T0+{got['cycle'] - w.get('s0', w['t0'])} meas at T0+{gm['cycle'] - w.get('s0', w['t0'])}")
        physics(w, exp, stim, meta, failures, tag)

    # Rows after a control-plane reset in the middle of the snapshots
    closed_reads = closed_rows(meta, stim, expected, solver, failures)

    # Snapshots through the solver port and the window
    for b, row, value, cycle in solver:
        if b not in last_rows or cycle in closed_reads:
            continue
        want = 0
        for e, (yi, yq) in enumerate(last_rows[b][row]):
            want |= cplx_word(yi, yq) << (32 * e)
        if value != want:
            failures.append(f"solver read beam {b} row {row} differs")
    for addr, value, err in snp:
        b, row, e = (addr >> 13) & 3, (addr >> 7) & 63, (addr >> 2) & 31
        should_err = b >= meta["n_beam"] or e >= n_elem
        if should_err != bool(err) and not (err and addr == 0x8000):
            failures.append(f"snapshot read {addr:#x}: err {err}")
        if not err and b in last_rows and value != cplx_word(*last_rows[b][row][e]):
            failures.append(f"snapshot read {addr:#x}: {value:#x}")
    writes = [p for p in trn if p[0] == "trnwrite"]
    seen_write_err = [s for s in snp if s[0] == 0x8000 and s[2] == 1]
    if not seen_write_err:
        failures.append("snapshot window write did not return SLVERR")
    for p in trn:
        if p[0] != "trnread":
            continue
        k = (int(p[2]) - 0x2000) // 4
        si, sq = stim["trn"][k // 256]
        want = cplx_word(int(si[k % 256]), int(sq[k % 256]))
        if k == 300 and writes:
            want = (want & ~0x00FFFF00) | (0x12345678 & 0x00FFFF00)
        if int(p[3], 16) != want:
            failures.append(f"training read {k}: {p[3]}, expected {want:08x}")

    wait = meta.get("slot_wait")
    if wait:
        cycles = [int(p[4]) for p in trn if p[0] == "trnread" and int(p[1]) == wait["at"]]
        print(f"check: register read during a lane's slot reads took {cycles} cycles")
        if not cycles or not 20 < cycles[0] <= wait["length"] + 7:
            failures.append(f"slot read during lane reads took {cycles}, limit {wait['length'] + 7}")

    # Rule events
    for kind, cycle in meta.get("events", []):
        seen = skips if kind == "skip" else conflicts
        if cycle not in seen:
            failures.append(f"expected {kind} event at {cycle}, seen {seen}")
    extra = len(skips) + len(conflicts) - len(meta.get("events", []))
    if extra:
        failures.append(f"{extra} unexpected skip or conflict events: {skips} {conflicts}")

    for item in failures:
        print(f"check: FAIL {item}")
    print(f"check: {'PASS' if not failures else 'FAIL'} ({len(failures)} failures)")
    return 0 if not failures else 1


def row_word(row):
    word = 0
    for e, (yi, yq) in enumerate(row):
        word |= cplx_word(yi, yq) << (32 * e)
    return word


def closed_rows(meta, stim, expected, solver, failures):
    """Each row read after a closed window holds its old value or the window's new one."""
    closed = meta.get("closed", [])
    if not closed:
        return set()
    seen = set()
    fresh = reference(dict(meta, windows=closed), stim)
    state = {}
    for w, exp in zip(meta["windows"], expected):
        if w["t0"] < closed[0]["t0"]:
            state[w["beam"]] = [row_word(row) for row in exp["rows"]]
    for c, new in zip(closed, fresh):
        b = c["beam"]
        reads = [(row, value, cycle) for rb, row, value, cycle in solver
                 if rb == b and c["first"] <= cycle <= c["last"] + 5]
        seen.update(cycle for _, _, cycle in reads)
        rows = sorted(row for row, _, _ in reads)
        if rows != list(range(64)):
            failures.append(f"closed window T0={c['t0']}: {len(reads)} row reads, expected rows 0 to 63")
            continue
        old = state.get(b, [None] * 64)
        kept = written = 0
        for row, value, _ in reads:
            new_word = row_word(new["rows"][row])
            if value is not None and value == old[row]:
                kept += 1
            elif value == new_word:
                written += 1
                old[row] = new_word
            else:
                failures.append(f"closed window T0={c['t0']} cleared at {c['clear_at']}: row {row} is "
                                f"neither its old nor its new value")
                old[row] = value
        state[b] = old
        print(f"check: closed window T0={c['t0']} cleared at {c['clear_at']}: {written} rows new, "
              f"{kept} old")
    return seen


def physics(w, exp, stim, meta, failures, tag):
    """The filtered channel vector and snapshots see the channel the taps align (review findings 9, 17)."""
    b, length = w["beam"], w["length"]
    if meta["n_tap"] < 3 or not meta.get("physics") or w.get("true_lag") != w["lag"]:
        return
    gain = stim["gain"][b]
    h = np.array([complex(i, q) for i, q in exp["h"]]) * 2.0 ** exp["h_exp"]
    si, sq = (np.array(v[:length], dtype=float) for v in stim["trn"][w["slot"]])
    energy = np.sum(si * si + sq * sq)
    truth = 0.8 * gain * energy
    error = np.linalg.norm(h - truth) / np.linalg.norm(truth)
    # The same correlation without the taps, at the nearest whole lag
    si_c = si + 1j * sq
    raw = []
    xi, xq = stim["xi"].astype(float), stim["xq"].astype(float)
    d0 = (meta["n_tap"] - 1) // 2
    for e in range(meta["n_elem"]):
        seg = xi[w["t0"] + w["lag"] - d0:w["t0"] + w["lag"] - d0 + length, e] + 1j * xq[w["t0"] + w["lag"] - d0:w["t0"] + w["lag"] - d0 + length, e]
        raw.append(np.sum(seg * np.conj(si_c)))
    raw_error = np.linalg.norm(np.array(raw) - truth) / np.linalg.norm(truth)
    print(f"check: {tag}: filtered h error {error:.4f}, unfiltered {raw_error:.4f}")
    if error > 0.05:
        failures.append(f"{tag}: filtered h is {error:.3f} from the aligned channel")
    if not error < raw_error:
        failures.append(f"{tag}: filtered h no closer than the unfiltered correlation")
    # The snapshots' principal direction matches h
    rows = np.array([[complex(i, q) for i, q in row] for row in exp["rows"]])
    if np.abs(rows).sum() == 0:
        return
    cov = rows.T @ rows.conj()
    values, vectors = np.linalg.eigh(cov)
    principal = vectors[:, -1]
    match = abs(np.vdot(principal, h)) / np.linalg.norm(h)
    print(f"check: {tag}: snapshot direction against h {match:.4f}")
    if match < 0.98:
        failures.append(f"{tag}: snapshots' principal direction {match:.3f} from h")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="what", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("scenario", choices=sorted(SCENARIOS))
    gen.add_argument("outdir")
    gen.add_argument("--elem", type=int, default=16)
    gen.add_argument("--beam", type=int, default=4)
    gen.add_argument("--tap", type=int, default=3)
    gen.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("outdir")
    args = parser.parse_args()
    if args.what == "gen":
        sc = Scenario(args.elem, args.beam, args.tap, args.seed)
        meta = dict(scenario=args.scenario, seed=args.seed)
        SCENARIOS[args.scenario](sc, meta)
        sc.write(args.outdir, meta)
        print(f"gen: {args.scenario} in {args.outdir}, {len(sc.cmds)} commands")
        return 0
    return check(args.outdir)


if __name__ == "__main__":
    sys.exit(main())
