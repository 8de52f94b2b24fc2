#!/usr/bin/env python3
# Landshut-BF solver SINR scenarios

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import adapt_model as am  # noqa: E402
import runner  # noqa: E402

N_SCENARIO = 200
SEED_BASE = 7100
SINR_TOL_DB = 0.5
PASS_FRACTION = 0.95
# Either outcome is accepted when h^H u lies within twice the solver's error bound of the
# weak threshold
WEIGHT_BOUND = 2.0 ** -10
WEAK_BORDER = 2 * WEIGHT_BOUND
TRAIN_LEN = 256
STRIDE = 4
WINDOW_START = 16
N_TAP = 3
N_FFT = 1024
BAND_HZ = 320.0e6
N_FREQ = 65
NOISE_DBFS = -50.0
FULL_SCALE = 32767.0
TRAIN_RMS = 8000.0
LOAD_DEFAULT = am.LOAD_RESET
Q_THRESH_DEFAULT = 0x1000
RUN_LIMIT_S = 900


# ---------------------------------------------------------------------------
# Scenario description


def array_positions(n_elem, layout):
    """Element positions in reference wavelengths, half a wavelength apart."""
    if layout == "line":
        x = 0.5 * np.arange(n_elem)
        return x - x.mean(), np.zeros(n_elem)
    columns = {4: 2, 8: 4, 16: 4, 32: 8}[n_elem]
    rows = n_elem // columns
    index = np.arange(n_elem)
    x = 0.5 * (index % columns)
    y = 0.5 * (index // columns)
    return x - x.mean(), y - y.mean()


def random_direction(rng, limit=0.8):
    while True:
        u, v = rng.uniform(-limit, limit, 2)
        if u * u + v * v <= limit * limit:
            return float(u), float(v)


def separated_direction(rng, taken, layout, limit=0.8, gap=0.25):
    for _ in range(1000):
        u, v = random_direction(rng, limit)
        if layout == "line":
            v = 0.0
        if all(np.hypot(u - a, v - b) >= gap for a, b in taken):
            return u, v
    raise RuntimeError("no free direction")


def describe(index):
    """Fixed plan of scenario index: kind, N_ELEM and the random draws."""
    rng = np.random.default_rng(SEED_BASE + index)
    scn = {
        "index": index,
        "seed": SEED_BASE + index,
        "kind": "random",
        "n_elem": 16,
        "layout": "grid" if rng.random() < 0.6 else "line",
        "carrier": float(rng.uniform(26.0e9, 30.0e9)),
        "snr_db": float(rng.uniform(-5.0, 20.0)),
        "frac_delay": float(rng.uniform(-0.5, 0.5)),
        "dead": None,
        "load": LOAD_DEFAULT,
        "q_thresh": Q_THRESH_DEFAULT,
        "interferers": [],
    }
    n_intf = int(rng.integers(0, 4))
    inr = [float(rng.uniform(0.0, 30.0)) for _ in range(3)]

    if index < 10:
        scn["kind"] = "endfire_26ghz"
        scn["layout"] = "line"
        scn["carrier"] = 26.0e9
        n_intf = 1 + index % 3
        inr = [30.0, 30.0, 30.0]
    elif index < 20:
        scn["kind"] = "three_30db_at_minus5"
        scn["snr_db"] = -5.0
        n_intf = 3
        inr = [30.0, 30.0, 30.0]
    elif index < 25:
        scn["kind"] = "dead_element"
        scn["dead"] = int(rng.integers(0, scn["n_elem"]))
        n_intf = max(1, n_intf)
    elif index < 30:
        scn["kind"] = "saturating_40db"
        n_intf = max(1, n_intf)
        inr[0] = 40.0
    elif index < 40:
        scn["kind"] = "fractional_delay"
        scn["frac_delay"] = float(rng.choice([-1.0, 1.0]) * rng.uniform(0.3, 0.5))
    elif index < 48:
        scn["kind"] = "weak_threshold"
        scn["q_thresh"] = 0xC000
        scn["snr_db"] = float(rng.uniform(-5.0, 5.0))
    elif index < 64:
        scn["kind"] = "n32"
        scn["n_elem"] = 32
    elif index < 72:
        scn["kind"] = "n4"
        scn["n_elem"] = 4
        scn["layout"] = "grid"
        n_intf = min(n_intf, 2)

    if scn["kind"] == "endfire_26ghz":
        scn["look"] = (1.0 if index % 2 == 0 else -1.0, 0.0)
        taken = [scn["look"]]
        for k in range(n_intf):
            u = float(rng.uniform(-0.15, 0.15))
            scn["interferers"].append({"u": u, "v": 0.0, "inr_db": inr[k]})
            taken.append((u, 0.0))
    else:
        look = random_direction(rng)
        if scn["layout"] == "line":
            look = (look[0], 0.0)
        scn["look"] = look
        taken = [look]
        for k in range(n_intf):
            u, v = separated_direction(rng, taken, scn["layout"])
            taken.append((u, v))
            scn["interferers"].append({"u": u, "v": v, "inr_db": inr[k]})
    return scn


# ---------------------------------------------------------------------------
# Signals at the elements


def band_bins():
    k = np.fft.fftfreq(N_FFT) * N_FFT
    return np.abs(k * am.FS / N_FFT) <= BAND_HZ / 2


def source_spectrum(rng, power, constant_modulus):
    """Spectrum of a source flat over the occupied band with rms power 'power'."""
    inside = band_bins()
    count = int(inside.sum())
    if constant_modulus:
        bins = np.exp(2j * np.pi * rng.random(N_FFT))
    else:
        bins = (rng.normal(size=N_FFT) + 1j * rng.normal(size=N_FFT)) / np.sqrt(2.0)
    bins = np.where(inside, bins, 0.0)
    # Mean power of the time series is sum |X|^2 / N^2
    bins *= np.sqrt(power * N_FFT * N_FFT / count)
    return bins


def element_series(spectrum, tau, delay_samples, carrier):
    """s(t + tau_e - D) exp(j 2 pi f_c tau_e) for every element, shape (N_FFT, N)."""
    freqs = np.fft.fftfreq(N_FFT) * am.FS
    shift = tau[None, :] - delay_samples / am.FS
    series = np.fft.ifft(spectrum[:, None] * np.exp(2j * np.pi * freqs[:, None] * shift), axis=0)
    return series * np.exp(2j * np.pi * carrier * tau)[None, :]


def quantize16(values):
    re_part = np.clip(np.round(values.real), -32768, 32767)
    im_part = np.clip(np.round(values.imag), -32768, 32767)
    return re_part + 1j * im_part


def filter_taps(scn, x, y):
    """The generator's Lagrange taps of every element for the look direction, shape (N, N_TAP),
    from the register values of positions, direction and FS_REF."""
    pos_x = np.round(np.asarray(x) * 2 ** am.POS_FRAC).astype(np.int64)
    pos_y = np.round(np.asarray(y) * 2 ** am.POS_FRAC).astype(np.int64)
    u, v = (int(round(c * 2 ** am.DIR_FRAC)) for c in scn["look"])
    return am.beam_taps(pos_x, pos_y, u, v, am.FS_REF_RESET, N_TAP)


def response(scn, x, y, taps, u, v):
    """Filtered response of the elements over the band, shape (N_FREQ, N)."""
    freqs = np.linspace(-BAND_HZ / 2, BAND_HZ / 2, N_FREQ)
    tau = am.plane_delays(x, y, u, v)
    k = np.arange(N_TAP)
    filt = np.exp(-2j * np.pi * freqs[:, None, None] * k[None, None, :] / am.FS)
    gain = np.sum(taps[None, :, :] * filt, axis=2)
    phase = np.exp(2j * np.pi * (scn["carrier"] + freqs[:, None]) * tau[None, :])
    return gain * phase * scn["alive"][None, :]


def band_covariance(g, power):
    return power * np.einsum("fi,fj->ij", g, g.conj()) / g.shape[0]


def build(scn):
    """Snapshots, h, energies and true covariances of one scenario."""
    rng = np.random.default_rng(scn["seed"] + 1_000_003)
    n = scn["n_elem"]
    x, y = array_positions(n, scn["layout"])
    alive = np.ones(n)
    if scn["dead"] is not None:
        alive[scn["dead"]] = 0.0
    scn["alive"] = alive
    taps_int = filter_taps(scn, x, y)
    taps = taps_int / 2.0 ** am.LTAP_FRAC

    noise_power = (FULL_SCALE * 10.0 ** (NOISE_DBFS / 20.0)) ** 2
    if scn["kind"] == "saturating_40db":
        noise_power *= 10.0 ** 0.5
    signal_power = noise_power * 10.0 ** (scn["snr_db"] / 10.0)

    # Training sequence as stored in the slot, and the mast's waveform
    train_spec = source_spectrum(rng, 1.0, True)
    train_wave = np.fft.ifft(train_spec)
    train_wave *= TRAIN_RMS / np.sqrt(np.mean(np.abs(train_wave) ** 2))
    slot = quantize16(train_wave[:TRAIN_LEN])
    scale = np.sqrt(signal_power) / TRAIN_RMS
    delay = WINDOW_START + scn["frac_delay"]
    tau_look = am.plane_delays(x, y, *scn["look"])
    total = element_series(np.fft.fft(train_wave) * scale, tau_look, delay, scn["carrier"])

    # Interferers and noise
    for intf in scn["interferers"]:
        power = noise_power * 10.0 ** (intf["inr_db"] / 10.0)
        spec = source_spectrum(rng, power, False)
        tau = am.plane_delays(x, y, intf["u"], intf["v"])
        total += element_series(spec, tau, 0.0, scn["carrier"])
    sigma = np.sqrt(noise_power / 2.0)
    total += sigma * (rng.normal(size=total.shape) + 1j * rng.normal(size=total.shape))
    total *= alive[None, :]
    elements = quantize16(total)
    clipped = int(np.sum((np.abs(elements.real) >= 32767) | (np.abs(elements.imag) >= 32767)))

    # Snapshots, channel vector and energies as the correlator forms them
    xi = elements.real.astype(np.int64)
    xq = elements.imag.astype(np.int64)
    rows_i, rows_q, snap_energy = am.snapshot_rows(xi, xq, WINDOW_START, STRIDE, taps_int)
    snapshots = rows_i + 1j * rows_q
    words = am.pack_words(slot)
    si, sq = am.slot_sequence(words, TRAIN_LEN)
    lag = (N_TAP - 1) // 2
    v_re, v_im = am.channel_vector(xi, xq, WINDOW_START, lag, si, sq, TRAIN_LEN, taps_int)
    h_i, h_q, h_exp = am.h_mantissas(v_re, v_im)
    h_i = np.array(h_i, dtype=np.int64)
    h_q = np.array(h_q, dtype=np.int64)
    e_ref = am.e_ref(words, TRAIN_LEN)

    # True covariances across the band
    r_signal = band_covariance(response(scn, x, y, taps, *scn["look"]), signal_power)
    r_rest = np.diag(noise_power * alive * np.sum(taps ** 2, axis=1)).astype(complex)
    for intf in scn["interferers"]:
        power = noise_power * 10.0 ** (intf["inr_db"] / 10.0)
        r_rest += band_covariance(response(scn, x, y, taps, intf["u"], intf["v"]), power)

    return {
        "snapshots": snapshots,
        "h_i": h_i,
        "h_q": h_q,
        "h_exp": h_exp,
        "e_ref": e_ref,
        "snap_energy": snap_energy,
        "r_signal": r_signal,
        "r_rest": r_rest,
        "clipped": clipped,
    }


# ---------------------------------------------------------------------------
# Files


def write_scenario(path, scn, data):
    n = scn["n_elem"]
    with open(path, "w") as handle:
        handle.write("# scenario %d seed %d %s\n" % (scn["index"], scn["seed"], scn["kind"]))
        handle.write("N_ELEM %d\n" % n)
        handle.write("LOAD %04x\n" % scn["load"])
        handle.write("Q_THRESH %04x\n" % scn["q_thresh"])
        handle.write("E_REF %012x\n" % data["e_ref"])
        handle.write("SNAP_ENERGY %012x\n" % data["snap_energy"])
        handle.write("H_EXP %d\n" % data["h_exp"])
        for e in range(n):
            handle.write("H %d %06x %06x\n" % (
                e, int(data["h_i"][e]) & 0xFFFFFF, int(data["h_q"][e]) & 0xFFFFFF))
        words = am.pack_words(data["snapshots"])
        for row in range(am.N_SNAP):
            handle.write("SNAP %d %s\n" % (row, " ".join("%08x" % w for w in words[row])))


def read_scenario(path):
    """Read a scenario file back, as the bench sees it."""
    values = {"H": {}, "SNAP": {}}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            key = line[0]
            if key in ("N_ELEM", "H_EXP"):
                values[key] = int(line[1], 10)
            elif key in ("LOAD", "Q_THRESH", "E_REF", "SNAP_ENERGY"):
                values[key] = int(line[1], 16)
            elif key == "H":
                values["H"][int(line[1])] = (int(line[2], 16), int(line[3], 16))
            elif key == "SNAP":
                values["SNAP"][int(line[1])] = [int(w, 16) for w in line[2:]]
            else:
                raise ValueError("%s:%d: unknown item %s" % (path, number, key))
    n = values["N_ELEM"]
    mant = np.array([values["H"][e] for e in range(n)], dtype=np.int64)
    h = am.from_mantissas(mant[:, 0], mant[:, 1], values["H_EXP"])
    snaps = am.unpack_words(np.array([values["SNAP"][r] for r in range(am.N_SNAP)]))
    return values, h, snaps


RESULT_RE = re.compile(
    r"^RESULT (\d+) START (\d+) DONE (\d+) FALLBACK ([01]) WEAK ([01]) W_EXP (-?\d+)$")
W_RE = re.compile(r"^W (\d+) ([0-9a-fA-F]{6}) ([0-9a-fA-F]{6})$")
END_RE = re.compile(r"^END (\d+)$")


def read_results(path, n_elem):
    """Results by beam, and the END cycle. Raises ValueError on any unparsed line."""
    results = {}
    end = None
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = RESULT_RE.match(line)
            if match:
                beam = int(match.group(1))
                current = {
                    "start": int(match.group(2)),
                    "done": int(match.group(3)),
                    "fallback": match.group(4) == "1",
                    "weak": match.group(5) == "1",
                    "w_exp": int(match.group(6)),
                    "w": {},
                }
                if beam in results:
                    raise ValueError("%s:%d: second result for beam %d" % (path, number, beam))
                results[beam] = current
                continue
            match = W_RE.match(line)
            if match and current is not None:
                current["w"][int(match.group(1))] = (int(match.group(2), 16),
                                                     int(match.group(3), 16))
                continue
            match = END_RE.match(line)
            if match:
                end = int(match.group(1))
                continue
            raise ValueError("%s:%d: unparsed line %r" % (path, number, line))
    if end is None:
        raise ValueError("%s: no END line" % path)
    for beam, result in results.items():
        if sorted(result["w"]) != list(range(n_elem)):
            raise ValueError("%s: beam %d has %d weights, expected %d" % (
                path, beam, len(result["w"]), n_elem))
        mant = np.array([result["w"][e] for e in range(n_elem)], dtype=np.int64)
        result["vector"] = am.from_mantissas(mant[:, 0], mant[:, 1], result["w_exp"])
    return results, end


# ---------------------------------------------------------------------------
# Judgement


def judge(scn, data, result):
    """Compare one hardware result with the float64 MVDR. Returns (passed, line)."""
    n = scn["n_elem"]
    h = am.from_mantissas(data["h_i"], data["h_q"], data["h_exp"])
    ref = am.solve_scenario(n, scn["load"], scn["q_thresh"], data["e_ref"],
                            data["snap_energy"], h, data["snapshots"])
    tag = "scenario %3d %-21s N=%-2d" % (scn["index"], scn["kind"], n)
    border = abs(ref["margin"]) < WEAK_BORDER
    if result["fallback"]:
        if not result["weak"] and ref["unrepresentable"] is not False:
            return True, "%s fallback as allowed (%s)" % (tag, ref["cause"]), None
        if not ref["weak"] and not border:
            return False, "%s fallback (weak %d), float64 h^H u is %.3g above the threshold" % (
                tag, result["weak"], ref["margin"]), None
        if not result["weak"]:
            return False, "%s fallback without WEAK, float64 weak test says weak" % tag, None
        return True, "%s fallback as expected (margin %.3g)" % (tag, ref["margin"]), None
    if ref["weak"] and not border:
        return False, "%s adaptive weights where the float64 weak test says weak (margin %.3g)" % (
            tag, ref["margin"]), None
    if ref["unrepresentable"] is True:
        return False, "%s adaptive weights where the solver must fall back (%s)" % (
            tag, ref["cause"]), None
    sinr_ref = am.output_sinr_db(ref["w"], data["r_signal"], data["r_rest"])
    sinr_hw = am.output_sinr_db(result["vector"], data["r_signal"], data["r_rest"])
    diff = sinr_hw - sinr_ref
    error = np.linalg.norm(result["vector"] - ref["w"]) / np.linalg.norm(ref["w"])
    line = "%s SINR %.2f dB, float64 %.2f dB, difference %+.2f dB, weight error %.2e" % (
        tag, sinr_hw, sinr_ref, diff, error)
    judge.worst = max(getattr(judge, "worst", 0.0), abs(diff))
    return abs(diff) <= SINR_TOL_DB, line, error


# ---------------------------------------------------------------------------
# Runs


def sim_command(args):
    if args.sim:
        return shlex.split(args.sim)
    with open(os.path.join(ROOT, "tools", "tools.mk")) as handle:
        for line in handle:
            match = re.match(r"^\s*SIM_RUN\s*\??=\s*(.+?)\s*$", line)
            if match:
                return shlex.split(match.group(1))
    raise SystemExit("scenarios: no SIM_RUN in the tools make include")


def file_list(args):
    if args.filelist:
        return args.filelist
    path = os.path.join(ROOT, "dv", "solver", "tb_solver.f")
    if not os.path.isfile(path):
        raise SystemExit("scenarios: no solver bench file list %s" % path)
    return path


def run_batch(batch, args, command, flist):
    """Run the solver bench on up to four scenarios, one per beam."""
    folder = os.path.join(args.build, "run%03d" % batch[0]["index"])
    os.makedirs(folder, exist_ok=True)
    out = os.path.join(folder, "results.txt")
    if os.path.exists(out):
        os.remove(out)
    cmd = command + ["-f", flist, "--top", "tb_solver", "--seed", str(batch[0]["seed"]),
                     "-G", "N_ELEM=%d" % batch[0]["n_elem"]]
    for beam, scn in enumerate(batch):
        cmd.append("+SCN%d=%s" % (beam, scn["file"]))
    cmd.append("+OUT=%s" % out)
    started = time.time()
    with open(os.path.join(folder, "sim.log"), "w") as log:
        log.write(" ".join(cmd) + "\n")
        log.flush()
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=RUN_LIMIT_S)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return folder, out, code, time.time() - started


def self_result(scn, data):
    """Float64 weights rounded to 24-bit mantissas, for a dry run of the judgement."""
    h = am.from_mantissas(data["h_i"], data["h_q"], data["h_exp"])
    ref = am.solve_scenario(scn["n_elem"], scn["load"], scn["q_thresh"], data["e_ref"],
                            data["snap_energy"], h, data["snapshots"])
    if ref["weak"] or ref["unrepresentable"] is True:
        return {"fallback": True, "weak": ref["weak"], "start": 0, "done": 0, "vector": None}
    w_i, w_q, w_exp = am.to_mantissas(ref["w"])
    return {"fallback": False, "weak": False, "start": 0, "done": 0,
            "vector": am.from_mantissas(w_i, w_q, w_exp)}


def prepare(args):
    """Write the scenario files and group them into runs of four of one size."""
    os.makedirs(args.build, exist_ok=True)
    count = max(1, min(args.count, N_SCENARIO))
    print("scenarios: building %d scenarios in %s" % (count, args.build), flush=True)
    scenarios = []
    built = {}
    for index in range(count):
        scn = describe(index)
        data = build(scn)
        scn["file"] = os.path.join(args.build, "scn%03d.txt" % index)
        write_scenario(scn["file"], scn, data)
        scenarios.append(scn)
        built[index] = data
        if (index + 1) % 25 == 0 or index + 1 == count:
            print("scenarios: %d of %d written" % (index + 1, count), flush=True)
    batches = []
    for n_elem in sorted({s["n_elem"] for s in scenarios}):
        same = [s for s in scenarios if s["n_elem"] == n_elem]
        batches += [same[k:k + 4] for k in range(0, len(same), 4)]
    return {"count": count, "scenarios": scenarios, "built": built, "batches": batches,
            "outcomes": {}, "broken": []}


def cases(args, plan):
    """One pool case per run; each records its results in the plan for the judgement."""
    command = sim_command(args)
    flist = file_list(args)
    made = []
    for batch in plan["batches"]:
        names = ",".join(str(s["index"]) for s in batch)

        def run(batch=batch, names=names):
            folder, out, code, seconds = run_batch(batch, args, command, flist)
            notes = []
            try:
                results, end = read_results(out, batch[0]["n_elem"])
            except (OSError, ValueError) as error:
                results, end = {}, None
                notes.append("run %s: %s" % (names, error))
            rate = (end / seconds) if end else 0.0
            notes.append("scenarios %s exit %s, %s cycles (%.0f cycles/s)" % (names, code, end, rate))
            missing = 0
            for beam, scn in enumerate(batch):
                if code != 0 or beam not in results:
                    missing += 1
                    plan["broken"].append((scn["index"], "exit %s, result %s, logs in %s" % (
                        code, "present" if beam in results else "missing", folder)))
                    continue
                plan["outcomes"][scn["index"]] = results[beam]
            return {"passed": missing == 0, "timeout": code == "timeout", "notes": notes,
                    "detail": "%d of %d results missing, logs in %s" % (missing, len(batch), folder)}

        made.append(runner.Case("sinr", "run%03d" % batch[0]["index"], batch[0]["seed"],
                                "run%03d" % batch[0]["index"], run, cost=20 + 3 * batch[0]["n_elem"]))
    return made


def report(plan, wall):
    """Judge every result against float64. Returns the exit code."""
    scenarios, built, outcomes, broken = plan["scenarios"], plan["built"], plan["outcomes"], plan["broken"]
    count = plan["count"]
    passed = 0
    misses = []
    over_bound = []
    fallbacks = 0
    cycles = {}
    for scn in scenarios:
        result = outcomes.get(scn["index"])
        if result is None:
            continue
        ok, line, error = judge(scn, built[scn["index"]], result)
        fallbacks += int(result["fallback"])
        cycles.setdefault(scn["n_elem"], []).append(result["done"] - result["start"])
        if ok:
            passed += 1
        else:
            misses.append(line)
        if error is not None and error > WEIGHT_BOUND:
            over_bound.append(line)
    for index, why in sorted(broken):
        print("scenarios: did not run: scenario %d: %s" % (index, why))
    for line in misses:
        print("scenarios: miss: %s" % line)
    for line in over_bound:
        print("scenarios: weight error over 2^-10: %s" % line)
    for n_elem, values in sorted(cycles.items()):
        print("scenarios: N_ELEM %d solve cycles per beam, start to done: max %d, mean %.0f" % (
            n_elem, max(values), float(np.mean(values))))
    print("scenarios: %d fallbacks, largest SINR difference of adaptive results %.3f dB" % (
        fallbacks, getattr(judge, "worst", 0.0)))
    failed = count - passed
    fraction = passed / count
    print("scenarios: pass fraction %.3f (target %.2f), %d did not run, %d over the weight "
          "error bound, %.0f s for %d scenarios"
          % (fraction, PASS_FRACTION, len(broken), len(over_bound), wall, count))
    print("%d passed, %d failed" % (passed, failed), flush=True)
    return 0 if fraction >= PASS_FRACTION and not broken else 1


def add_arguments(parser):
    parser.add_argument("--count", type=int, default=N_SCENARIO,
                        help="run the first COUNT scenarios (default all %d)" % N_SCENARIO)
    parser.add_argument("--sim", help="simulator command (default SIM_RUN of the tools include)")
    parser.add_argument("--filelist", help="file list of the solver bench")


def main():
    parser = argparse.ArgumentParser(description="Solver output SINR against float64 MVDR")
    add_arguments(parser)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "scenarios"))
    parser.add_argument("--write-only", action="store_true", help="write scenario files and stop")
    parser.add_argument("--dry-run", action="store_true",
                        help="judge float64 weights rounded to 24 bits instead of the bench")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    plan = prepare(args)
    if args.write_only:
        return 0

    started = time.time()
    if args.dry_run:
        for scn in plan["scenarios"]:
            plan["outcomes"][scn["index"]] = self_result(scn, plan["built"][scn["index"]])
    else:
        runner.run_cases(cases(args, plan), args.jobs, "scenarios", args.build)
    return report(plan, time.time() - started)


if __name__ == "__main__":
    sys.exit(main())
