#!/usr/bin/env python3
"""Check a transmit unit bench log against the transmit path's arithmetic."""

import sys

import numpy as np

APPLY_LEAD = 16
L_TX = 25
ROT_POS = 6
STATE_LAG = APPLY_LEAD - 1
MAP_RESET = 0x0FE40FE4


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def split_samples(word, count, width=16):
    """Split a packed {Q, I} bus into an array of shape (count, 2)."""
    out = np.zeros((count, 2), dtype=np.int64)
    for index in range(count):
        out[index, 0] = signed(word >> (2 * width * index), width)
        out[index, 1] = signed(word >> (2 * width * index + width), width)
    return out


def split_words(word, count, width):
    return np.array([signed(word >> (width * index), width) for index in range(count)],
                    dtype=np.int64)


def saturate(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def hex_or_none(text):
    """Parse a logged bus, None when it holds unknown bits."""
    try:
        return int(text, 16)
    except ValueError:
        return None


def read_log(path):
    setup = {"coef": {}, "gain": {}, "conj": {}, "cal": {}}
    cycles = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "P":
                setup["size"] = tuple(int(item) for item in fields[1:4])
            elif kind == "C":
                bank, beam, elem, tap, real, imag = (int(item) for item in fields[1:7])
                setup["coef"][bank, beam, elem, tap] = (real, imag)
            elif kind == "G":
                bank, beam, mant, shift = (int(item) for item in fields[1:5])
                setup["gain"][bank, beam] = (mant, shift)
            elif kind == "J":
                setup["conj"][int(fields[1])] = int(fields[2])
            elif kind == "K":
                setup["cal"][int(fields[1])] = (int(fields[2]), int(fields[3]))
            elif kind == "S":
                cycles.append({
                    "cycle": int(fields[1]),
                    "tx_en": int(fields[2]),
                    "tx_rst": int(fields[3]),
                    "ready": int(fields[4]),
                    "tvalid": int(fields[5], 16),
                    "tdata": int(fields[6], 16),
                    "map": int(fields[7], 16),
                    "master": int(fields[8], 16),
                    "cos": int(fields[9], 16),
                    "sin": int(fields[10], 16),
                    "ovalid": int(fields[11], 16),
                    "odata": hex_or_none(fields[12]),
                    "underflow": int(fields[13]),
                })
            else:
                raise SystemExit(f"{path}:{number}: unparsed line {line.strip()!r}")
    return setup, cycles


def check(path):
    setup, cycles = read_log(path)
    if "size" not in setup or not cycles:
        raise SystemExit("tx check: log has no size line or no cycles")
    n_elem, n_beam, n_tap = setup["size"]
    total = len(cycles)
    for index, entry in enumerate(cycles):
        if entry["cycle"] != index:
            raise SystemExit(f"tx check: cycle {entry['cycle']} found at line index {index}")

    coef = np.zeros((2, n_beam, n_elem, n_tap, 2), dtype=np.int64)
    for (bank, beam, elem, tap), value in setup["coef"].items():
        coef[bank, beam, elem, tap] = value
    gain = np.zeros((2, n_beam, 2), dtype=np.int64)
    for (bank, beam), value in setup["gain"].items():
        gain[bank, beam] = value
    conj = np.array([setup["conj"][beam] for beam in range(n_beam)], dtype=np.int64)
    cal = np.array([setup["cal"][elem] for elem in range(n_elem)], dtype=np.int64)

    def state(index, key, reset):
        source = index - STATE_LAG
        return cycles[source][key] if source >= 0 else reset

    # Inputs, inverse map and pre-rotation per presented sample
    u_hist = np.zeros((total, n_beam, 2), dtype=np.int64)
    errors = []
    underflow_want = np.zeros(total + 1, dtype=np.int64)
    for n, entry in enumerate(cycles):
        ready_want = int(entry["tx_en"] and not entry["tx_rst"])
        if entry["ready"] != ready_want:
            errors.append(f"cycle {n}: tready {entry['ready']}, expected {ready_want}")
        ports = split_samples(entry["tdata"], n_beam)
        taken = [bool(entry["ready"] and entry["tvalid"] >> p & 1) for p in range(n_beam)]
        word = state(n, "map", MAP_RESET)
        v = np.zeros((n_beam, 2), dtype=np.int64)
        missing = False
        for port in range(n_beam):
            enabled = word >> (24 + port) & 1
            beam = word >> (16 + 2 * port) & 3
            if enabled and taken[port]:
                v[beam] = ports[port]
            if enabled and entry["ready"] and not entry["tvalid"] >> port & 1:
                missing = True
        underflow_want[n + 1] = int(missing)
        if n + ROT_POS >= total:
            continue
        later = cycles[n + ROT_POS]
        cos = split_words(later["cos"], n_beam, 18)
        sin = split_words(later["sin"], n_beam, 18)
        sin = np.where(conj == 1, -sin, sin)
        ui = (v[:, 0] * cos - v[:, 1] * sin + (1 << 16)) >> 17
        uq = (v[:, 1] * cos + v[:, 0] * sin + (1 << 16)) >> 17
        u_hist[n, :, 0] = ui
        u_hist[n, :, 1] = uq

    # Spreading, gain, calibration
    checked = 0
    saturated = 0
    for n in range(total - L_TX):
        out = cycles[n + L_TX]
        reset_between = any(cycles[m]["tx_rst"] for m in range(n + 1, n + L_TX))
        valid_want = int(cycles[n]["ready"] and not reset_between)
        valid_seen = out["ovalid"]
        if valid_seen not in (0, (1 << n_elem) - 1):
            errors.append(f"cycle {n + L_TX}: element valids disagree {valid_seen:x}")
        if int(valid_seen != 0) != valid_want:
            errors.append(f"sample {n}: m_elem_tvalid {int(valid_seen != 0)}, expected {valid_want}")
        if not valid_want:
            continue
        master = state(n, "master", 0)
        banks = [master >> beam & 1 for beam in range(n_beam)]
        total_z = np.zeros((n_elem, 2), dtype=np.int64)
        for beam in range(n_beam):
            taps = np.zeros((n_tap, 2), dtype=np.int64)
            for tap in range(n_tap):
                if n - tap >= 0:
                    taps[tap] = u_hist[n - tap, beam]
            c = coef[banks[beam], beam]
            p_re = (c[:, :, 0] * taps[None, :, 0] - c[:, :, 1] * taps[None, :, 1]).sum(axis=1)
            p_im = (c[:, :, 0] * taps[None, :, 1] + c[:, :, 1] * taps[None, :, 0]).sum(axis=1)
            mant, shift = gain[banks[beam], beam]
            for part, value in ((0, p_re), (1, p_im)):
                scaled = value * mant
                if shift > 0:
                    scaled = (scaled + (1 << (shift - 1))) >> shift
                total_z[:, part] += scaled
        z = saturate(total_z, 18)
        yi = z[:, 0] * cal[:, 0] - z[:, 1] * cal[:, 1]
        yq = z[:, 0] * cal[:, 1] + z[:, 1] * cal[:, 0]
        want = np.stack([saturate((yi + (1 << 15)) >> 16, 16),
                         saturate((yq + (1 << 15)) >> 16, 16)], axis=1)
        saturated += int(np.count_nonzero(np.any(z != total_z, axis=1)))
        if out["odata"] is None:
            errors.append(f"sample {n}: m_elem_tdata unknown while valid")
            continue
        seen = split_samples(out["odata"], n_elem)
        bad = np.nonzero(np.any(seen != want, axis=1))[0]
        for elem in bad[:4]:
            errors.append(f"sample {n} element {elem}: seen {tuple(seen[elem])}, "
                          f"expected {tuple(want[elem])}")
        checked += 1

    # Underflow events
    events = 0
    for n in range(1, total):
        events += underflow_want[n]
        if cycles[n]["underflow"] != underflow_want[n]:
            errors.append(f"cycle {n}: underflow {cycles[n]['underflow']}, expected {underflow_want[n]}")

    print(f"tx check: {checked} samples on {n_elem} elements, {saturated} saturated "
          f"element sums, {events} underflow events, {len(errors)} mismatches")
    for line in errors[:20]:
        print(f"tx check: {line}")
    if checked == 0:
        print("tx check: no sample was checked")
        return 1
    return 1 if errors else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        raise SystemExit("usage: check_tx.py LOG")
    sys.exit(check(sys.argv[1]))
