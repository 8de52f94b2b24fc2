#!/usr/bin/env python3
"""Check a coefficient generator bench log against the generator's specification."""

import math
import sys

import numpy as np

PHASE_BOUND = 2.0 ** -16
RESIDUAL_BOUND = 2.0
RX_GAIN_LOW = 2.0
RX_GAIN_HIGH = 4.0
RX_GAIN_TOL = 2.0 ** -8
TX_TOL = 0.01
BUDGET = 1200


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def path(x, y, u, v):
    return x * u + y * v


def phase(p, carrier):
    return ((p * carrier + (1 << 15)) >> 16) % (1 << 24)


def delay(p, fs_ref):
    raw = (p * fs_ref + (1 << 33)) >> 34
    return max(-(1 << 15), min(1 << 15, raw))


def taps(n_tap, d):
    if n_tap == 1:
        return [65536]
    position = d + (n_tap - 1) * (1 << 15)
    out = []
    for k in range(n_tap):
        q = 1
        for m in range(n_tap):
            if m != k:
                q *= k - m
        t = (1 if q > 0 else -1) * ((2 * (1 << 20) + abs(q)) // (2 * abs(q)))
        for m in range(n_tap):
            if m != k:
                t = (t * (position - m * 65536) + (1 << 15)) >> 16
        out.append(max(-(1 << 17), min((1 << 17) - 1, (t + 8) >> 4)))
    return out


class Checker:
    def __init__(self):
        self.failures = []
        self.notes = []
        self.positions = {}
        self.direction = {}
        self.pending = {}
        self.held = {}
        self.weights = {}
        self.channel = {}
        self.runs = {}
        self.current = {}
        self.last_taps = {}
        self.first_result = None
        self.last_ready = None
        self.tx_levels = []
        self.ctl_cycle = None

    def fail(self, text):
        self.failures.append(text)
        print("FAIL", text, flush=True)

    def steering(self, beam, direction):
        u, v, carrier, _ = direction
        phases = np.array([phase(path(*self.positions[e], u, v), carrier)
                           for e in range(self.n_elem)])
        return phases, np.exp(2j * np.pi * phases / 2.0 ** 24)

    def element_taps(self, direction):
        u, v, _, _ = direction
        return np.array([taps(self.n_tap, delay(path(*self.positions[e], u, v), self.fs_ref))
                         for e in range(self.n_elem)], dtype=np.int64)

    def start(self, beam):
        kind = "train" if beam in self.pending else "resteer"
        self.current[beam] = {"kind": kind, "direction": self.direction[beam], "writes": [],
                              "shift": None}

    def finish(self, beam, cycle):
        run = self.current.pop(beam, None)
        if run is None:
            self.fail(f"beam {beam}: ready without a run")
            return
        self.runs[beam] = self.runs.get(beam, 0) + 1
        self.last_ready = cycle
        label = f"beam {beam} run {self.runs[beam]} ({run['kind']})"
        n_item = self.n_elem * self.n_tap
        order = [(e, k) for e in range(self.n_elem) for k in range(self.n_tap)]
        if [(w[0], w[1]) for w in run["writes"]] != order:
            self.fail(f"{label}: {len(run['writes'])} writes, expected {n_item} in order")
            return
        if run["shift"] is None:
            self.fail(f"{label}: no shift write")
            return
        coef = np.array([complex(w[2], w[3]) for w in run["writes"]]).reshape(self.n_elem, self.n_tap)

        direction = run["direction"]
        phases, steer_vec = self.steering(beam, direction)
        lagrange = self.element_taps(direction)
        self.last_taps[beam] = lagrange

        # Weights and rotation of the run
        steer_only = direction[3]
        if run["kind"] == "train":
            result = self.pending.pop(beam)
            use_steer = result["fallback"] or steer_only
            weights = steer_vec / self.n_elem if use_steer else result["w"]
            response = np.vdot(weights, result["h"])
            arg = 0.0 if response == 0 else np.angle(response) / (2 * np.pi)
            rot = result["theta"] / 2.0 ** 32 + result["phi"] / 2.0 ** 16 - arg
            self.held[beam] = {"steer": use_steer, "w": weights, "phases": phases, "rot": rot,
                               "h": result["h"], "ref": result["theta"] / 2.0 ** 32 +
                               result["phi"] / 2.0 ** 16}
        else:
            held = self.held.get(beam)
            if held is None or held["steer"] or steer_only:
                weights = steer_vec / self.n_elem
                rot = 0.0 if held is None else held["rot"]
            else:
                weights = held["w"] * np.exp(2j * np.pi * (phases - held["phases"]) / 2.0 ** 24)
                rot = held["rot"]

        ideal = (np.conj(weights) * np.exp(2j * np.pi * rot))[:, None] * lagrange / 65536.0
        if not np.any(coef):
            if np.any(np.abs(ideal) > 0):
                self.fail(f"{label}: zero bank for nonzero weights")
            return
        scale = np.vdot(ideal.ravel(), coef.ravel()) / np.vdot(ideal.ravel(), ideal.ravel())
        eps = np.angle(scale) / (2 * np.pi)
        residual = coef - scale * ideal
        worst = max(np.max(np.abs(residual.real)), np.max(np.abs(residual.imag)))
        peak = max(np.max(np.abs(coef.real)), np.max(np.abs(coef.imag)))
        print(f"{label}: phase error {eps:+.2e} turns, residual {worst:.2f} LSB, "
              f"largest part {int(peak)}", flush=True)
        if abs(eps) > PHASE_BOUND:
            self.fail(f"{label}: common phase error {eps:.3e} turns over {PHASE_BOUND:.3e}")
        if worst > RESIDUAL_BOUND:
            self.fail(f"{label}: residual {worst:.2f} LSB over {RESIDUAL_BOUND}")
        if not (65536 <= peak <= 131071):
            self.fail(f"{label}: largest part {peak} outside 65536 to 131071")

        # Receive shift
        shift, mant, tx_shift = run["shift"]
        element_gain = coef.sum(axis=1)
        rx_gain = abs(np.sum(element_gain * steer_vec)) / 2.0 ** shift
        print(f"{label}: receive shift {shift}, gain {rx_gain:.4f}", flush=True)
        if not (RX_GAIN_LOW * (1 - RX_GAIN_TOL) <= rx_gain < RX_GAIN_HIGH * (1 + RX_GAIN_TOL)):
            if not (shift == 0 and rx_gain < RX_GAIN_LOW):
                self.fail(f"{label}: receive gain {rx_gain:.4f} outside 2 to 4")

        # Transmit gain
        rho = math.sqrt(np.sum(np.abs(element_gain) ** 2) / self.n_elem)
        level = rho * mant / 2.0 ** tx_shift
        target = self.tx_level / 2.0 ** 14
        self.tx_levels.append(level)
        print(f"{label}: transmit gain {mant}/2^{tx_shift}, level {level:.6f} for {target:.6f}",
              flush=True)
        wanted = target / rho
        if self.tx_level == 0:
            if (mant, tx_shift) != (0, 0):
                self.fail(f"{label}: transmit gain {mant}/2^{tx_shift} for level 0")
        elif wanted >= 255:
            if (mant, tx_shift) != (255, 0):
                self.fail(f"{label}: transmit gain {mant}/2^{tx_shift}, expected 255/2^0")
        elif tx_shift == 31 and mant < 128:
            if wanted * 2.0 ** 31 >= 128 * (1 + TX_TOL) or abs(mant - wanted * 2.0 ** 31) > 1.0:
                self.fail(f"{label}: transmit gain {mant}/2^31 for {wanted:.3e}")
        else:
            if abs(level / target - 1) > TX_TOL:
                self.fail(f"{label}: transmit level {level:.5f}, target {target:.5f}")
            if not 128 <= mant <= 255:
                self.fail(f"{label}: transmit mantissa {mant} outside 128 to 255")

        # Phase continuity against the trained channel, moved with the beam on a re-steer
        held = self.held.get(beam)
        if held is not None and "h" in held and not (run["kind"] == "resteer" and steer_only):
            moved = held["h"] * np.exp(2j * np.pi * (phases - held["phases"]) / 2.0 ** 24)
            response = np.sum(element_gain * moved)
            measured = np.angle(response) / (2 * np.pi)
            expected = held["ref"]
            error = (measured - expected + 0.5) % 1.0 - 0.5
            delta = 3 * self.n_tap * np.sum(np.abs(moved)) / abs(response)
            bound = PHASE_BOUND + delta / (2 * np.pi)
            print(f"{label}: phase continuity {error:+.2e} turns, bound {bound:.2e}", flush=True)
            if abs(error) > bound:
                self.fail(f"{label}: phase step {error:.3e} turns over {bound:.3e}")

    def check_taps(self, lags, expect_zero):
        for beam, table in lags.items():
            if expect_zero:
                expected = np.array([taps(self.n_tap, 0)] * self.n_elem)
            elif beam in self.last_taps:
                expected = self.last_taps[beam]
            else:
                continue
            if not np.array_equal(table, expected):
                self.fail(f"beam {beam}: Lagrange taps differ from the specification")

    def run(self, path_name):
        lags = {}
        ended = False
        with open(path_name) as handle:
            lines = [line.split() for line in handle if line.strip()]
        for number, fields in enumerate(lines, 1):
            kind = fields[0]
            values = [int(item) for item in fields[1:] if item.lstrip("-").isdigit()]
            if kind != "LAG" and lags:
                self.check_taps(lags, kind == "EXPECT" and fields[1:2] == ["zerotaps"])
                lags = {}
            if kind == "CFG":
                self.n_elem, self.n_beam, self.n_tap, self.fs_ref, self.tx_level = values
            elif kind == "TXL":
                self.tx_level = values[0]
            elif kind == "FS":
                self.fs_ref = values[0]
            elif kind == "POS":
                self.positions[values[0]] = (values[1], values[2])
            elif kind == "DIR":
                self.direction[values[1]] = tuple(values[2:6])
            elif kind == "W":
                self.weights.setdefault(values[0], np.zeros(self.n_elem, complex))[values[1]] = \
                    complex(values[2], values[3])
            elif kind == "H":
                self.channel.setdefault(values[0], np.zeros(self.n_elem, complex))[values[1]] = \
                    complex(values[2], values[3])
            elif kind == "RES":
                cycle, beam, fallback, theta, phi = values
                if self.first_result is None:
                    self.first_result = cycle
                self.pending[beam] = {"fallback": fallback, "theta": theta, "phi": phi,
                                      "w": self.weights[beam].copy(),
                                      "h": self.channel[beam].copy()}
            elif kind == "START":
                self.start(values[1])
            elif kind == "STOP":
                self.current.pop(values[1], None)
            elif kind == "WR":
                cycle, beam, elem, tap, real, imag = values
                # A write already on the port in the first cycle of a control reset completes
                if beam not in self.current and self.ctl_cycle == cycle + 1:
                    pass
                elif beam not in self.current:
                    self.fail(f"line {number}: write to beam {beam} outside a run")
                else:
                    self.current[beam]["writes"].append((elem, tap, real, imag))
            elif kind == "SH":
                cycle, beam, shift, mant, tx_shift = values
                if beam in self.current:
                    self.current[beam]["shift"] = (shift, mant, tx_shift)
            elif kind == "RDY":
                self.finish(values[1], values[0])
            elif kind == "LAG":
                _, beam, elem, tap, value = values
                lags.setdefault(beam, np.zeros((self.n_elem, self.n_tap), dtype=np.int64))
                lags[beam][elem, tap] = value
            elif kind == "CTL":
                self.ctl_cycle = values[0]
                self.pending.clear()
                self.held.clear()
                self.current.clear()
                self.last_taps.clear()
            elif kind == "EXPECT":
                if fields[1] == "runs":
                    beam, count = int(fields[2]), int(fields[3])
                    if self.runs.get(beam, 0) != count:
                        self.fail(f"beam {beam}: {self.runs.get(beam, 0)} runs, expected {count}")
            elif kind == "BUDGET":
                cycles = self.last_ready - values[0]
                print(f"four results to the last ready mark: {cycles} cycles, budget {BUDGET}",
                      flush=True)
                if cycles > BUDGET:
                    self.fail(f"{cycles} cycles over the budget of {BUDGET}")
            elif kind in ("RQ", "DISCARD", "MARK", "SAMEW"):
                pass
            elif kind == "END":
                ended = True
                if values[1] != 0:
                    self.fail(f"bench reported {values[1]} errors")
            else:
                self.fail(f"line {number}: cannot parse {' '.join(fields)}")
        if lags:
            self.check_taps(lags, False)
        if not ended:
            self.fail("log has no END line")
        if sum(self.runs.values()) == 0 and not self.failures:
            self.fail("no run completed")
        return 1 if self.failures else 0


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_gen.py LOGDIR")
    checker = Checker()
    status = checker.run(sys.argv[1] + "/gen.log")
    print("check: " + ("passed" if status == 0 else f"{len(checker.failures)} failures"), flush=True)
    sys.exit(status)


if __name__ == "__main__":
    main()
