#!/usr/bin/env python3
# Landshut-BF top-level SINR scenarios

import argparse
import os
import re
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.dirname(HERE))

import runner  # noqa: E402
import scene  # noqa: E402
from scene import am, base  # noqa: E402

ROOT = scene.ROOT
FILE_LIST = os.path.join("dv", "sinr", "sinr.f")
KNOWN_LIST = os.path.join(HERE, "known.txt")
SINR_TOL_DB = base.SINR_TOL_DB
PASS_FRACTION = base.PASS_FRACTION
RUN_LIMIT_S = 1800
SOLVE_LIMIT = 60000
FREE_LIMIT = 4000
STEER_LIMIT = 20000
MAX_CYCLES = 400000

# CI subset, two of every kind, in the order that --count takes them. The groups share the
# element positions and global settings, so that each fills one run.
CI_ORDER = [
    0, 20, 72, 83,
    1, 21, 84, 92,
    10, 25, 88, 94,
    11, 29, 30, 33,
    104, 105,
    41, 44,
    49, 51,
    64, 65,
]

# Registers
TS_NOW_LO = 0x030
INT_STAT = 0x020
CMD_TS_LO = 0x050
CMD_TS_HI = 0x054
CMD_ARG0 = 0x058
CMD_ARG1 = 0x05C
CMD_CTRL = 0x060
CMD_PUSH = 0x064
SHADOW_STATE = 0x090
TRAIN_SPACING = 0x098
LOAD = 0x09C
Q_THRESH = 0x0A0
BEAM_CFG = 0x0C
TRAIN_OFFSET = 0x1C
TRAIN_CFG = 0x20
DIR = 0x24
CARRIER = 0x28
TRAIN_CTRL = 0x2C
TRAIN_STAT = 0x30
RESID_FREQ = 0x34
PHI_MEAS = 0x38
THETA_REF = 0x3C
POS = 0x24
CMD_IMMEDIATE = 1 << 8
KIND_SWAP = 0
KIND_NCO = 1
TRAIN_CFG_EN = 1 << 24
IRQ_TRAIN_SKIP = 1 << 8
IRQ_SLOT_CONFLICT = 1 << 9
# Read returns the value of the cycle three cycles before RVALID
READ_LAG = 3


def beam_reg(beam, offset):
    return 0x100 + 0x40 * beam + offset


def elem_reg(elem, offset):
    return 0x800 + 0x40 * elem + offset


def slot_addr(slot, k):
    return 0x2000 + 0x400 * slot + 4 * k


def h_addr(beam, elem):
    return 0x3000 + 0x100 * beam + 8 * elem


def w_addr(beam, elem):
    return 0x3400 + 0x100 * beam + 8 * elem


def snap_addr(beam, row, elem):
    return 0x8000 + 0x2000 * beam + 0x80 * row + 4 * elem


# ---------------------------------------------------------------------------
# Selection and runs


def read_known(path=KNOWN_LIST):
    """Scenario indices expected to miss, one a line."""
    known = set()
    if not os.path.isfile(path):
        raise SystemExit("sinr: no list of known failures %s" % path)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            if not line.isdigit() or int(line) >= scene.N_SCENARIO:
                raise SystemExit("%s:%d: expected a scenario index below %d, got %r" % (
                    path, number, scene.N_SCENARIO, line))
            known.add(int(line))
    return known


def select(count):
    """The first 'count' scenarios of the CI order, then the rest by index."""
    order = CI_ORDER + [index for index in range(scene.N_SCENARIO) if index not in CI_ORDER]
    return sorted(order[:max(1, min(count, scene.N_SCENARIO))])


def plan_batches(scenarios):
    """Runs of up to four scenarios of one key, one beam each."""
    batches = []
    keys = []
    for scn in scenarios:
        if scene.run_key(scn) not in keys:
            keys.append(scene.run_key(scn))
    for key in keys:
        same = [scn for scn in scenarios if scene.run_key(scn) == key]
        batches += [same[k:k + 4] for k in range(0, len(same), 4)]
    return batches


def element_words(samples):
    """One hex line a tag, element 0 in the low 32 bits."""
    words = am.pack_words(samples)
    return ["".join("%08x" % int(w) for w in row[::-1]) for row in words]


def write_script(path, batch, built):
    n = batch[0]["n_elem"]
    lines = ["# scenarios %s" % " ".join(str(scn["index"]) for scn in batch)]

    def write(addr, data):
        lines.append("write %04x %08x" % (addr, data & 0xFFFFFFFF))

    def read(addr, count=1):
        lines.append("read %04x %x 4" % (addr, count))

    def command(kind, beam, arg0):
        write(CMD_TS_LO, 0)
        write(CMD_TS_HI, 0)
        write(CMD_ARG0, arg0)
        write(CMD_ARG1, 0)
        write(CMD_CTRL, CMD_IMMEDIATE | beam << 4 | kind)
        write(CMD_PUSH, 1)

    # Check the bench's copy of the time base
    read(TS_NOW_LO)

    # Global settings and element positions
    first = batch[0]
    regs = built[first["index"]]["regs"]
    write(TRAIN_SPACING, scene.SPACING)
    write(LOAD, first["load"])
    write(Q_THRESH, first["q_thresh"])
    for e in range(n):
        pos = (int(regs["pos_y"][e]) & 0xFFFF) << 16 | int(regs["pos_x"][e]) & 0xFFFF
        write(elem_reg(e, POS), pos)

    # Beams: slot, window, direction and carrier
    train_cfg = scene.TRAIN_LEN | scene.LAG << 12 | scene.STRIDE << 16 | TRAIN_CFG_EN
    mask = 0
    states = 0
    for beam, scn in enumerate(batch):
        data = built[scn["index"]]
        for k, word in enumerate(am.pack_words(data["slot"])):
            write(slot_addr(beam, k), int(word))
        write(beam_reg(beam, BEAM_CFG), beam << 4)
        write(beam_reg(beam, TRAIN_OFFSET), beam * scene.BLOCK + scene.LEAD)
        write(beam_reg(beam, DIR), data["regs"]["dir"])
        write(beam_reg(beam, CARRIER), data["regs"]["carrier"])
        write(beam_reg(beam, TRAIN_CFG), train_cfg)
        mask |= 1 << beam
        states |= 3 << 2 * beam

    # Steer every beam, which also gives the correlator the beam's taps, and swap it in
    for beam in range(len(batch)):
        write(beam_reg(beam, TRAIN_CTRL), 1)
    ready = sum(1 << 2 * beam for beam in range(len(batch)))
    lines.append("poll %04x %08x %08x %x" % (SHADOW_STATE, states, ready, STEER_LIMIT))
    command(KIND_SWAP, 0, mask)
    lines.append("poll %04x %08x %08x %x" % (SHADOW_STATE, states, 0, FREE_LIMIT))

    # NCO on the mast's carrier offset
    for beam, scn in enumerate(batch):
        nco = built[scn["index"]]["regs"]["nco"]
        if nco:
            command(KIND_NCO, beam, nco)
    write(INT_STAT, 0xFFFFFFFF)

    # One frame, then the solved results
    lines.append("frame")
    lines.append("until %x" % (len(batch) * scene.BLOCK))
    lines.append("poll %04x %08x %08x %x" % (SHADOW_STATE, states, ready, SOLVE_LIMIT))
    read(INT_STAT)
    for beam in range(len(batch)):
        for offset in (TRAIN_STAT, RESID_FREQ, PHI_MEAS, THETA_REF):
            read(beam_reg(beam, offset))
        read(h_addr(beam, 0), 2 * n)
        read(w_addr(beam, 0), 2 * n)
        for row in range(am.N_SNAP):
            read(snap_addr(beam, row, 0), n)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_elements(path, batch, built):
    lines = []
    for scn in batch:
        lines += element_words(built[scn["index"]]["elements"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


READ_RE = re.compile(r"^RD ([0-9a-f]{4}) ([0-9a-f]{8}) (\d) (-?\d+)$")
POLL_RE = re.compile(r"^POLL ([0-9a-f]{4}) ([0-9a-f]{8}) (-?\d+)$")
FRAME_RE = re.compile(r"^FRAME (\d+)$")
END_RE = re.compile(r"^END (\d+)$")


def read_output(path):
    """Words read by address, the first read's tag check, the boundary and the end tag.
    Raises ValueError on any unparsed line or an error response."""
    words = {}
    first = None
    boundary = None
    end = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            match = READ_RE.match(line)
            if match:
                addr, data, resp, tag = (int(match.group(1), 16), int(match.group(2), 16),
                                         int(match.group(3)), int(match.group(4)))
                if resp != 0:
                    raise ValueError("%s:%d: read %04x got response %d" % (
                        path, number, addr, resp))
                words[addr] = data
                if first is None:
                    first = (addr, data, tag)
                continue
            if POLL_RE.match(line):
                continue
            match = FRAME_RE.match(line)
            if match:
                boundary = int(match.group(1))
                continue
            match = END_RE.match(line)
            if match:
                end = int(match.group(1))
                continue
            raise ValueError("%s:%d: unparsed line %r" % (path, number, line))
    if end is None or boundary is None or first is None:
        raise ValueError("%s: no END, FRAME or first read" % path)
    addr, data, tag = first
    if addr != TS_NOW_LO or data != tag - READ_LAG:
        raise ValueError("%s: TS_NOW_LO read %d in the read that rose at tag %d, expected %d" % (
            path, data, tag, tag - READ_LAG))
    return words, boundary, end


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def beam_results(words, beam, n):
    """The beam's read-back: statuses, exponents, h, weights and raw rows."""
    try:
        stat = words[beam_reg(beam, TRAIN_STAT)]
        h = [(words[h_addr(beam, e)], words[h_addr(beam, e) + 4]) for e in range(n)]
        w = [(words[w_addr(beam, e)], words[w_addr(beam, e) + 4]) for e in range(n)]
        rows = [[words[snap_addr(beam, row, e)] for e in range(n)] for row in range(am.N_SNAP)]
    except KeyError as error:
        raise ValueError("beam %d: word %04x not read" % (beam, error.args[0]))
    h = np.array(h, dtype=np.int64)
    w = np.array(w, dtype=np.int64)
    return {
        "stat": stat,
        "detect": bool(stat >> 8 & 1),
        "peak": stat >> 4 & 0xF,
        "weak": bool(stat >> 9 & 1),
        "fallback": bool(stat >> 10 & 1),
        "h_exp": signed(stat >> 16, 8),
        "w_exp": signed(stat >> 24, 8),
        "h_i": h[:, 0],
        "h_q": h[:, 1],
        "w_i": w[:, 0],
        "w_q": w[:, 1],
        "rows": am.unpack_words(np.array(rows, dtype=np.int64)),
    }


# ---------------------------------------------------------------------------
# Judgement


def sinr_db(w, data):
    return am.output_sinr_db(w, data["r_signal"], data["r_rest"])


def evaluate(scn, data, seen):
    """Judge one beam's read-back. Returns a dict with state, within and the figures."""
    n = scn["n_elem"]
    taps = data["regs"]["taps"]
    tag = "scenario %3d %-21s N=%-2d" % (scn["index"], scn["kind"], n)
    result = {"index": scn["index"], "kind": scn["kind"], "tag": tag, "broken": None,
              "within": False, "fallback": seen["fallback"], "error": None}

    # Check rows and h bit for bit, because the reference subtracts the mast at this capture's tags
    xi = data["elements"].real.astype(np.int64)
    xq = data["elements"].imag.astype(np.int64)
    rows_i, rows_q, _ = am.snapshot_rows(xi, xq, scene.LEAD, scene.STRIDE, taps)
    rows = seen["rows"]
    if not (np.array_equal(rows.real, rows_i) and np.array_equal(rows.imag, rows_q)):
        bad = int(np.sum((rows.real != rows_i) | (rows.imag != rows_q)))
        result["broken"] = "%d snapshot elements differ from the capture at T0 + n D" % bad
        return result
    slot_words = am.pack_words(data["slot"])
    si, sq = am.slot_sequence(slot_words, scene.TRAIN_LEN)
    v_re, v_im = am.channel_vector(xi, xq, scene.LEAD, scene.LAG, si, sq, scene.TRAIN_LEN, taps)
    h_i, h_q, h_exp = am.h_mantissas(v_re, v_im)
    if (h_exp != seen["h_exp"] or list(np.array(h_i) & 0xFFFFFF) != list(seen["h_i"] & 0xFFFFFF)
            or list(np.array(h_q) & 0xFFFFFF) != list(seen["h_q"] & 0xFFFFFF)):
        result["broken"] = "channel vector differs from the correlation at the tracked lag"
        return result

    # The solver's own inputs: the weak test and the float64 weights of the same rows
    energy = int(np.sum(rows.real.astype(np.int64) ** 2 + rows.imag.astype(np.int64) ** 2))
    h_read = am.from_mantissas(seen["h_i"], seen["h_q"], seen["h_exp"])
    spec = am.solve_scenario(n, scn["load"], scn["q_thresh"], am.e_ref(slot_words, scene.TRAIN_LEN),
                             energy, h_read, rows)

    # Reference: the solver's inputs with the mast taken out of the rows
    free = rows - scene.filtered(data["mast"], taps, scene.snapshot_tags())
    w_ref, _ = am.mvdr(am.covariance(free), h_read, am.loading(scn["load"], energy, n))

    # Clairvoyant optimum over the live elements
    alive = scn["alive"] > 0
    w_opt = np.zeros(n, dtype=complex)
    w_opt[alive] = np.linalg.solve(data["r_rest"][np.ix_(alive, alive)], data["channel"][alive])

    if seen["fallback"]:
        w_hw = data["regs"]["steering"] / n
    else:
        w_hw = am.from_mantissas(seen["w_i"], seen["w_q"], seen["w_exp"])
    result["sinr_hw"] = sinr_db(w_hw, data)
    result["sinr_ref"] = sinr_db(w_ref, data)
    result["sinr_opt"] = sinr_db(w_opt, data)
    result["loss_hw"] = result["sinr_opt"] - result["sinr_hw"]
    result["loss_ref"] = result["sinr_opt"] - result["sinr_ref"]
    result["diff"] = result["sinr_hw"] - result["sinr_ref"]
    figures = ("SINR %6.2f dB, reference %6.2f dB, difference %+6.2f dB, loss against the optimum "
               "%5.2f dB, reference %5.2f dB" % (
                   result["sinr_hw"], result["sinr_ref"], result["diff"], result["loss_hw"],
                   result["loss_ref"]))

    # Fallbacks and weak results as the solver scenarios judge them
    border = abs(spec["margin"]) < base.WEAK_BORDER
    if seen["fallback"]:
        if not seen["weak"] and spec["unrepresentable"] is not False:
            result["within"], why = True, "fallback as allowed (%s)" % spec["cause"]
        elif not spec["weak"] and not border:
            why = "fallback (weak %d), float64 h^H u is %.3g above the threshold" % (
                seen["weak"], spec["margin"])
        elif not seen["weak"]:
            why = "fallback without WEAK, the float64 weak test says weak"
        else:
            result["within"], why = True, "fallback as expected (margin %.3g)" % spec["margin"]
    elif spec["weak"] and not border:
        why = "adaptive weights where the float64 weak test says weak (margin %.3g)" % (
            spec["margin"])
    elif spec["unrepresentable"] is True:
        why = "adaptive weights where the solver must fall back (%s)" % spec["cause"]
    else:
        result["error"] = float(np.linalg.norm(w_hw - spec["w"]) / np.linalg.norm(spec["w"]))
        result["within"] = abs(result["diff"]) <= SINR_TOL_DB
        why = "adaptive, weight error %.2e against the same rows" % result["error"]
    result["line"] = "%s %s, %s" % (tag, figures, why)
    return result


def run_batch(batch, args, built, command):
    folder = os.path.join(args.build, "run%03d" % batch[0]["index"])
    os.makedirs(folder, exist_ok=True)
    out = os.path.join(folder, "results.txt")
    if os.path.exists(out):
        os.remove(out)
    script = os.path.join(folder, "script.txt")
    elements = os.path.join(folder, "elements.hex")
    write_script(script, batch, built)
    count = write_elements(elements, batch, built)
    cmd = command + ["-f", FILE_LIST, "--top", "tb_sinr", "--seed", str(batch[0]["seed"]),
                     "-G", "N_ELEM=%d" % batch[0]["n_elem"], "+SCRIPT=%s" % script,
                     "+ELEM=%s" % elements, "+SAMPLES=%d" % count, "+OUT=%s" % out,
                     "+MAX_CYCLES=%d" % MAX_CYCLES]
    started = time.time()
    with open(os.path.join(folder, "sim.log"), "w") as log:
        log.write(" ".join(cmd) + "\n")
        log.flush()
        try:
            code = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=RUN_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return folder, out, code, time.time() - started


def prepare(args):
    """Build the selected scenarios and group them into runs."""
    os.makedirs(args.build, exist_ok=True)
    only = getattr(args, "only", None)
    indices = sorted(set(only)) if only else select(args.count)
    print("sinr: building %d scenarios in %s" % (len(indices), args.build), flush=True)
    scenarios = []
    built = {}
    for done, index in enumerate(indices, 1):
        scn = scene.describe(index)
        built[index] = scene.build(scn)
        scenarios.append(scn)
        if done % 25 == 0 or done == len(indices):
            print("sinr: %d of %d built" % (done, len(indices)), flush=True)
    return {"scenarios": scenarios, "built": built, "batches": plan_batches(scenarios),
            "results": {}, "broken": {}, "known": read_known()}


def cases(args, plan):
    """One pool case per run. Each judges its own beams and records them for the report."""
    command = base.sim_command(args)
    made = []
    for batch in plan["batches"]:
        names = ",".join(str(scn["index"]) for scn in batch)

        def run(batch=batch, names=names):
            folder, out, code, seconds = run_batch(batch, args, plan["built"], command)
            notes = ["scenarios %s exit %s in %.0f s, logs in %s" % (names, code, seconds, folder)]
            try:
                words, boundary, end = read_output(out)
                if words.get(INT_STAT, 0) & (IRQ_TRAIN_SKIP | IRQ_SLOT_CONFLICT):
                    raise ValueError("INT_STAT %08x: a window was skipped or refused" % (
                        words[INT_STAT]))
                notes[0] += ", %d tags" % end
            except (OSError, ValueError) as error:
                words = None
                notes.append("run %s: %s" % (names, error))
            missing = 0
            for beam, scn in enumerate(batch):
                index = scn["index"]
                try:
                    if code != 0 or words is None:
                        raise ValueError("exit %s" % code)
                    seen = beam_results(words, beam, scn["n_elem"])
                    result = evaluate(scn, plan["built"][index], seen)
                except Exception as error:
                    result = {"index": index, "kind": scn["kind"],
                              "broken": "%s: %s" % (type(error).__name__, error)}
                if result["broken"]:
                    missing += 1
                    plan["broken"][index] = "%s, logs in %s" % (result["broken"], folder)
                    notes.append("scenario %d did not give a result: %s" % (
                        index, result["broken"]))
                    continue
                plan["results"][index] = result
                notes.append("%s %s" % (state_of(result, plan["known"]), result["line"]))
            return {"passed": missing == 0, "timeout": code == "timeout", "notes": notes,
                    "detail": "%d of %d scenarios without a result, logs in %s" % (
                        missing, len(batch), folder)}

        # Seconds, measured on a loaded machine: the reads of the rows dominate
        n = batch[0]["n_elem"]
        cost = 5 + 0.3 * n * len(batch) * np.sqrt(n / 16)
        made.append(runner.Case("sinr", "run%03d" % batch[0]["index"], batch[0]["seed"],
                                "run%03d" % batch[0]["index"], run, cost=cost))
    return made


def state_of(result, known):
    listed = result["index"] in known
    if result["within"]:
        return "PASS (listed as known failure)" if listed else "PASS"
    return "KNOWN FAILURE" if listed else "FAIL"


def losses(part, key, label):
    if not part:
        return "%s none" % label
    values = [r[key] for r in part]
    return "%s worst %.2f dB mean %.2f dB" % (label, max(values), float(np.mean(values)))


def report(plan, wall):
    """Summary of every judged scenario. Returns the exit code."""
    results, broken, known = plan["results"], plan["broken"], plan["known"]
    count = len(plan["scenarios"])
    for scn in plan["scenarios"]:
        if scn["index"] not in results and scn["index"] not in broken:
            broken[scn["index"]] = "its run gave no result"
    ordered = [results[index] for index in sorted(results)]
    for result in ordered:
        print("sinr: %-30s %s" % (state_of(result, known), result["line"]))
    for index, why in sorted(broken.items()):
        print("sinr: NO RESULT scenario %d: %s" % (index, why))

    # Per kind
    kinds = []
    for scn in plan["scenarios"]:
        if scn["kind"] not in kinds:
            kinds.append(scn["kind"])
    for kind in kinds + ["all"]:
        part = [r for r in ordered if kind in ("all", r["kind"])]
        total = sum(1 for scn in plan["scenarios"] if kind in ("all", scn["kind"]))
        within = sum(1 for r in part if r["within"])
        print("sinr: %-21s %3d of %3d within %.1f dB, loss against the optimum: %s, %s" % (
            kind, within, total, SINR_TOL_DB, losses(part, "loss_hw", "design"),
            losses(part, "loss_ref", "reference")))
    errors = [r["error"] for r in ordered if r["error"] is not None]
    over = sum(1 for e in errors if e > 2.0 ** -10)
    if errors:
        print("sinr: weight error against float64 on the same rows: largest %.2e, %d over 2^-10" % (
            max(errors), over))

    within = sum(1 for r in ordered if r["within"])
    misses = [r for r in ordered if not r["within"]]
    unlisted = [r for r in misses if r["index"] not in known]
    listed_misses = [r for r in misses if r["index"] in known]
    listed_passes = [r for r in ordered if r["within"] and r["index"] in known]
    fraction = within / count if count else 0.0
    met = fraction >= PASS_FRACTION and not broken
    print("sinr: %d of %d within %.1f dB (%.1f %%), target %.0f %%: %s, %.0f s" % (
        within, count, SINR_TOL_DB, 100.0 * fraction, 100.0 * PASS_FRACTION,
        "met" if met else "NOT MET", wall))
    if listed_misses:
        print("sinr: %d known failures, listed in dv/sinr/known.txt: %s" % (
            len(listed_misses), " ".join(str(r["index"]) for r in listed_misses)))
    if listed_passes:
        print("sinr: listed as known failures but within %.1f dB: %s" % (
            SINR_TOL_DB, " ".join(str(r["index"]) for r in listed_passes)))
    if unlisted:
        print("sinr: misses not listed as known failures: %s" % " ".join(
            str(r["index"]) for r in unlisted))
    print("%d passed, %d failed" % (within, len(unlisted) + len(broken)), flush=True)
    return 1 if unlisted or broken else 0


def main():
    parser = argparse.ArgumentParser(description="Top-level SINR against the signal-free reference")
    parser.add_argument("--count", type=int, default=scene.N_SCENARIO,
                        help="run COUNT scenarios, the CI subset first (default all %d)" % (
                            scene.N_SCENARIO))
    parser.add_argument("--sim", help="simulator command (default SIM_RUN of the tools include)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "sinr"))
    parser.add_argument("--only", type=int, nargs="*", help="run only these scenario indices")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    plan = prepare(args)
    started = time.time()
    runner.run_cases(cases(args, plan), args.jobs, "sinr", args.build)
    return report(plan, time.time() - started)


if __name__ == "__main__":
    sys.exit(main())
