#!/usr/bin/env python3
"""Draw, apply and run one-line RTL faults against the unit and top-level tests.

The faults are deliberate test bugs. Each is applied to a copy of rtl/ in the
build folder, never to the product.
"""

import argparse
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402
import units  # noqa: E402
from runner import Case, read_text, retarget, run_cases, run_step, summarize  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv/mutants.tsv")
MACRO_LIST = "dv/macros/macros.f"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "result"]
BUILD_LIMIT_S = 900
MAX_WAIVED = 2
KNOWN_ISSUES = "doc/known_issues.rst"

CONTROL_FILES = ["lsbf_sequencer.v", "lsbf_beam_state.v", "lsbf_timebase.v", "lsbf_regs.v",
                 "lsbf_regs_glb.v", "lsbf_regs_beam.v", "lsbf_regs_elem.v", "lsbf_regs_coef.v",
                 "lsbf_axil_slave.v", "lsbf_irq.v"]
DATA_FILES = ["lsbf_ingest.v", "lsbf_ingest_lane.v", "lsbf_coef_bank.v", "lsbf_combiner.v",
              "lsbf_csa_tree.v", "lsbf_cmul.v", "lsbf_nco.v", "lsbf_rotator.v", "lsbf_beam_out.v",
              "lsbf_cordic.v", "lsbf_cmul_parts.v"]

# Units added after the first draw: control files, then data files
UNITS = {
    "ram": (["lsbf_ram_1r1w.v"], ["lsbf_ram_sp.v"]),
    "correlator": (["lsbf_train_manual.v", "lsbf_corr_lane.v", "lsbf_correlator.v"],
                   ["lsbf_corr_beam.v", "lsbf_corr_elem.v", "lsbf_corr_snap.v", "lsbf_corr_mac.v"]),
    "solver": (["lsbf_solver.v", "lsbf_solver_beam_seq.v", "lsbf_solver_qr.v", "lsbf_solver_arb.v"],
               ["lsbf_solver_engine.v", "lsbf_solver_solve.v", "lsbf_solver_setup.v",
                "lsbf_solver_scale.v", "lsbf_solver_final.v", "lsbf_solver_gain.v", "lsbf_recip.v",
                "lsbf_cordic_replay.v", "lsbf_solver_lane.v", "lsbf_solver_divide.v"]),
    "generator": (["lsbf_coef_gen_req.v", "lsbf_coef_gen.v"],
                  ["lsbf_coef_gen_scale.v", "lsbf_coef_gen_txg.v", "lsbf_coef_gen_geom.v",
                   "lsbf_lagrange.v", "lsbf_coef_gen_mul.v", "lsbf_coef_gen_chan.v"]),
    "transmit": (["lsbf_tx_input.v"], ["lsbf_tx_rotator.v", "lsbf_tx_element.v", "lsbf_spreader.v",
                                       "lsbf_cmul_copies.v"]),
    "geometry": (["lsbf_nav_input.v", "lsbf_regs_nav.v"],
                 ["lsbf_geometry.v", "lsbf_geo_extrap.v", "lsbf_geo_range.v", "lsbf_geo_beam.v",
                  "lsbf_geo_mul.v", "lsbf_geo_mul_share.v", "lsbf_geo_round.v"]),
    "handover": (["lsbf_handover.v", "lsbf_ho_roles.v", "lsbf_regs_ho.v", "lsbf_ho_progress.v",
                  "lsbf_ho_resteer.v"],
                 ["lsbf_ho_decide.v", "lsbf_ho_window.v"]),
    "tracker": (["lsbf_tracker.v"], ["lsbf_trk_mul.v"]),
    "registers": (["lsbf_regs_adapt.v"], ["lsbf_regs_adapt.v"]),
}

# Operators in the order they are tried on a drawn line
OPERATORS = [
    ("&&", "||"),
    ("||", "&&"),
    ("==", "!="),
    ("!=", "=="),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    ("(!", "("),
    ("~", ""),
]

SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|integer|localparam|parameter|genvar|module|"
                  r"endmodule|end|begin|else\s*$|\)|\(|assert|cover)")
SEED_TEXT = b"landshut-bf mutant draw\n"


def first_operator(text):
    for old, new in OPERATORS:
        if old in text:
            return old, new
    return None


CONTROL_OPERATORS = {"&&", "||", "==", "!=", " >= ", " > ", " < ", "1'b1", "1'b0", "(!", "~"}


def operator_kind(item):
    name, number = item.split(":")
    with open(os.path.join(ROOT, "rtl", name)) as handle:
        code = handle.readlines()[int(number) - 1].split("//", 1)[0]
    return "control" if first_operator(code)[0] in CONTROL_OPERATORS else "data"


def candidates(files):
    rows = []
    for name in files:
        path = os.path.join(ROOT, "rtl", name)
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//", 1)[0]
                if not code.strip() or SKIP.match(code):
                    continue
                if first_operator(code):
                    rows.append(f"{name}:{number}")
    return rows


def line_text(item):
    name, number = item.split(":")
    with open(os.path.join(ROOT, "rtl", name)) as handle:
        return name, handle.readlines()[int(number) - 1].strip()


def shuf(items, count):
    seed_path = os.path.join(ROOT, "build", "mutant_seed.bin")
    os.makedirs(os.path.dirname(seed_path), exist_ok=True)
    with open(seed_path, "wb") as handle:
        handle.write(SEED_TEXT * 65536)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_path}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Written by dv/mutants.py. Deliberate test bugs: one-line faults applied to a copy "
                     "of the RTL, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    # Lines move as files change, so a line that already has a row is also known by its text
    taken_text = {(row["file"], row["old"]) for row in rows}
    next_id = len(rows) + 1
    if args.files:
        groups = [(kind, [name], 1) for name in args.files for kind in ("control", "data")]
    elif args.unit:
        control_files, data_files = UNITS[args.unit]
        groups = (("control", control_files, 1), ("data", data_files, 1))
    else:
        groups = (("control", CONTROL_FILES, args.per_kind), ("data", DATA_FILES, args.per_kind))
    for kind, files, count in groups:
        pool = [item for item in candidates(files)
                if tuple(item.split(":")) not in taken and line_text(item) not in taken_text]
        # Split a changed file's lines by their first operator: conditions and flags, or values
        if args.files:
            pool = [item for item in pool if operator_kind(item) == kind] or pool
        for item in shuf(pool, count):
            name, number = item.split(":")
            with open(os.path.join(ROOT, "rtl", name)) as handle:
                text = handle.readlines()[int(number) - 1].rstrip("\n")
            old, new = first_operator(text.split("//", 1)[0])
            rows.append({"id": f"m{next_id:02d}", "file": name, "line": number,
                         "kind": operator_kind(item) if args.files else kind,
                         "old": text.strip(), "new": text.replace(old, new, 1).strip(),
                         "test": "-", "result": "not run"})
            taken.add((name, number))
            taken_text.add((name, text.strip()))
            next_id += 1
    write_table(rows)
    print(f"mutants: {len(rows)} rows in the table")


def find_line(lines, index, text):
    """Index of the line holding text, nearest to where the table saw it."""
    matches = [number for number, line in enumerate(lines) if line.strip() == text]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def apply_copy(row, build):
    folder = os.path.join(build, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    path = os.path.join(folder, "rtl", row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = find_line(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    file_list = os.path.join(folder, "lsbf.f")
    with open(os.path.join(ROOT, "rtl/lsbf.f")) as source, open(file_list, "w") as target:
        for line in source:
            line = line.strip()
            if line.startswith("+incdir+"):
                target.write(f"+incdir+{folder}/{line[8:]}\n")
            elif line:
                target.write(f"{folder}/{line}\n")
        target.write(f"-f {os.path.join(ROOT, MACRO_LIST)}\n")
    return file_list


# Note a simulation or check that a signal ended, in the thread of its case
signalled = threading.local()


def watch_steps(step):
    def run(command, log_path, limit, **options):
        code = step(command, log_path, limit, **options)
        if isinstance(code, int) and code < 0:
            signalled.code = code
        return code

    return run


# A case whose simulator was killed from outside (out of memory, a terminate) has failed without
# the fault showing, so it must not count as a kill
run_tests.run_step = watch_steps(run_tests.run_step)
units.run_step = watch_steps(units.run_step)


def top_cases(args, folder, file_list):
    options = argparse.Namespace(sim=args.sim, rinit=args.rinit, rtl=file_list, tb="dv/tb.f", verilated=None,
                                 lists=os.path.join(ROOT, "dv/tests/*.list"),
                                 build=os.path.join(folder, "tests"), wall_limit=run_tests.WALL_LIMIT_S)
    return run_tests.cases(options)


def unit_cases(args, folder):
    options = argparse.Namespace(sim=args.sim, rinit=args.unit_rinit, seed=1, cycles=4000, lists=[],
                                 build=os.path.join(folder, "units"), rtl_dir=os.path.join(folder, "rtl"))
    units.finish_arguments(options)
    return units.cases(options)


def tries(row, args, folder, file_list):
    """Cases to try on a row in order: its recorded test, or the unit cases of its file and the quick list."""
    # A case listed as a known failure fails without the fault, so it catches nothing
    top = [case for case in top_cases(args, folder, file_list) if not case.xfail]
    unit = [case for case in unit_cases(args, folder) if not case.xfail]
    if row["test"] not in ("-", ""):
        chosen = [case for case in top + unit if case.matches(row["test"])]
        if not chosen:
            raise RuntimeError(f"{row['id']}: no case matches the recorded test {row['test']}")
        return chosen, f"the recorded test {row['test']}"
    chosen = [case for case in unit if case.compiles(row["file"])]
    benches = sorted({case.bench for case in chosen})
    if args.tests == ["all"]:
        quick = top
    else:
        quick = [case for name in args.tests for case in top if case.name == name]
        missing = sorted(set(args.tests) - {case.name for case in quick})
        if missing:
            raise RuntimeError(f"quick tests not in the lists: {' '.join(missing)}")
    where = f"{len(chosen)} cases of the {', '.join(benches)} bench" if chosen else "no unit bench case"
    kind = "top-level tests of every list" if args.tests == ["all"] else "quick top-level tests"
    return chosen + quick, f"{where} and {len(quick)} {kind}"


def builds(args, case, folder):
    """Whether the faulty copy compiles for the case."""
    files, top, params = case.build
    rtl_dir = os.path.join(folder, "rtl")
    command = shlex.split(args.sim_build)
    command += retarget(list(files), rtl_dir, os.path.join(folder, "lists")) + ["--top", top]
    for item in params:
        command += ["-G", item]
    log_path = os.path.join(folder, f"build_{case.bench}.log")
    return run_step(command, log_path, BUILD_LIMIT_S) == 0


def run_row(row, args):
    """Outcome of one row: killed, survived, build error or line gone, with the catching test."""
    file_list = apply_copy(row, args.build)
    folder = os.path.join(args.build, row["id"])
    if file_list is None:
        return {"outcome": "line gone", "test": row["test"], "passed": False, "detail": "line gone"}
    chosen, what = tries(row, args, folder, file_list)
    timeouts = []
    for case in chosen:
        signalled.code = None
        result = case.run()
        if result.get("passed") is True:
            continue
        if signalled.code is not None:
            detail = f"{case.selector} ended by signal {-signalled.code}, no verdict"
            return {"outcome": "not run", "test": row["test"], "passed": False, "detail": detail}
        if not builds(args, case, folder):
            return {"outcome": "build error", "test": "-", "passed": False,
                    "detail": f"build error, see {folder}/build_{case.bench}.log"}
        # A wall-clock time-out is no kill; the bench's cycle watchdog is one
        if result.get("timeout"):
            timeouts.append(case.selector)
            continue
        return {"outcome": "killed", "test": row["test"] if row["test"] not in ("-", "") else case.selector,
                "passed": True, "detail": ""}
    outcome = f"survived: {what} pass"
    if timeouts:
        outcome += f", {' '.join(timeouts)} timed out"
    return {"outcome": outcome, "test": "-", "passed": False, "detail": outcome}


def drop_large_logs(folder, limit=20 << 20):
    """Remove the large sample logs of a row whose verdict stands, so the table's run fits the disk."""
    for base, _, names in os.walk(folder):
        for name in names:
            path = os.path.join(base, name)
            if os.path.getsize(path) > limit:
                os.remove(path)


def mutant_case(row, args):
    """Case that applies a row and tries its recorded test, or the search list."""
    def run_case():
        result = run_row(row, args)
        if result["passed"]:
            drop_large_logs(os.path.join(args.build, row["id"]))
        result["notes"] = [f"{row['file']}:{row['line']} {result['outcome']} {result['test']}"]
        return result

    test = row["test"].split(":")[-2] if row["test"].count(":") == 2 else row["test"]
    return Case("mutant", row["id"], 0, row["id"], run_case, cost=run_tests.LONG_TESTS.get(test, 40))


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.only or row["id"] in args.only]
    selected = [row for row in selected
                if row["result"] in ("killed", "not run") or row["result"].startswith("survived")]
    by_id = {row["id"]: row for row in rows}
    cases = [mutant_case(row, args) for row in selected]
    results = run_cases(cases, args.jobs, "mutants", args.build)
    for result in results:
        row = by_id[result["case"].name]
        if "outcome" not in result:
            continue
        row["result"] = result["outcome"]
        row["test"] = result["test"]
    for row in selected:
        print(f"mutants: {row['id']} {row['result']} {row['test']}")
    if args.update:
        write_table(rows)
    return summarize(results, len(cases), "mutants")


def prove_row(row, args):
    """Equivalence proof of one row with its job in dv/formal: a pass is complete, anything else fails."""
    row_id = row["id"]
    jobs = [os.path.join(ROOT, "dv", "formal", f"mutant_{row_id}.{kind}") for kind in ("eqy", "ys")]
    jobs = [job for job in jobs if os.path.exists(job)]
    if len(jobs) != 1:
        return {"passed": False, "detail": f"{len(jobs)} proof jobs dv/formal/mutant_{row_id}.*, one needed"}
    job = os.path.relpath(jobs[0], ROOT)

    # Lay out the faulty copy as rtl/ beside the unchanged RTL as gold/
    if apply_copy(row, args.build) is None:
        return {"passed": False, "detail": "line gone"}
    folder = os.path.join(args.build, row_id)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "gold"))
    for part in ("macros", "formal"):
        shutil.copytree(os.path.join(ROOT, "dv", part), os.path.join(folder, "dv", part))
    print(f"mutants: proving {row_id} ({row['file']}:{row['line']}) in {folder}", flush=True)
    log_path = os.path.join(folder, "proof.log")

    # An equivalence job, or a script that pairs the registers and proves every pair by induction
    if job.endswith(".eqy"):
        command = ["eqy", "-f", "-j", str(args.proof_jobs), "-d", "proof", job]
    else:
        command = ["yosys", "-q", "-l", log_path + ".yosys", "-s", job]
    code = run_step(command, log_path, args.limit, cwd=folder)
    text = read_text(log_path) + read_text(log_path + ".yosys")
    if job.endswith(".eqy"):
        proved = code == 0 and "Successfully proved designs equivalent" in text and "DONE (PASS" in text
        count = f"{text.count('Successfully proved equivalence of partition')} partitions proved"
    else:
        proved = code == 0 and "Equivalence successfully proven!" in text
        match = re.search(r"Of those cells (\d+) are proven and 0 are unproven", text)
        count = f"{match.group(1) if match else 'no'} matched signals proved"
    if proved:
        return {"passed": True, "detail": f"equivalent, {count}"}
    reason = "time-out" if code == "timeout" else f"exit {code}"
    return {"passed": False, "detail": f"not proved ({reason}), log {log_path}"}


def proof_case(row, args):
    def run_case():
        result = prove_row(row, args)
        result["notes"] = [f"{row['file']}:{row['line']} {result['detail']}"]
        return result

    return Case("proof", row["id"], 0, row["id"], run_case, cost=120)


def gone_case(row, args):
    """A row whose line is gone stays gone: the line must not be back in its file."""
    def run_case():
        if apply_copy(row, args.build) is None:
            return {"passed": True, "detail": "line still gone", "notes": [f"{row['file']}: line still gone"]}
        return {"passed": False, "detail": f"the line is back in {row['file']}, run the row again"}

    return Case("gone", row["id"], 0, row["id"], run_case, cost=1)


def listed_survivor(row_id):
    """Whether the known issues name a surviving row, as ``mNN``."""
    with open(os.path.join(ROOT, KNOWN_ISSUES)) as handle:
        return f"``{row_id}``" in handle.read()


def check(args):
    """Recheck every row: caught rows against their test, equivalent rows by their proof."""
    rows = [row for row in read_table() if not args.only or row["id"] in args.only]
    cases = []
    waived = []
    survivors = []
    open_rows = []
    for row in rows:
        result = row["result"]
        if result == "killed" and row["test"] not in ("-", ""):
            cases.append(mutant_case(row, args))
        elif result.startswith("equivalent"):
            cases.append(proof_case(row, args))
        elif result.startswith("line gone"):
            cases.append(gone_case(row, args))
        elif result.startswith("waived"):
            waived.append(row)
        elif result.startswith("survived") and listed_survivor(row["id"]):
            survivors.append(row)
        else:
            open_rows.append(row)
    print(f"mutants: {len(rows)} rows, {len(cases)} to recheck, {len(waived)} waived", flush=True)
    results = run_cases(cases, args.jobs, "mutants", args.build)

    # A caught row must be caught again by its own test
    for result in results:
        if result["case"].bench == "mutant" and result.get("outcome") not in (None, "killed"):
            result["passed"] = False
            result["detail"] = result.get("detail") or result["outcome"]
    code = summarize(results, len(cases), "mutants")
    for row in waived:
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['result']}")
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} may be")
        code = 1
    # A survivor without a test or a proof stands in the known issues, and fails nothing else
    for row in survivors:
        print(f"mutants: {row['id']} {row['file']}:{row['line']} known survivor, listed in the known issues")
    for row in open_rows:
        print(f"mutants: {row['id']} has no verdict ({row['result']}), run make mutants-find")
        code = 1

    # Count the verdicts that this run confirmed
    confirmed = {"killed": 0, "proof": 0, "gone": 0}
    for result in results:
        if result.get("passed") is True:
            kind = {"mutant": "killed", "proof": "proof"}.get(result["case"].bench, "gone")
            confirmed[kind] += 1
    print(f"mutants: {len(rows)} rows: {confirmed['killed']} caught again, {confirmed['proof']} proved "
          f"equivalent again, {confirmed['gone']} lines still gone, {len(waived)} waived, "
          f"{len(survivors)} known survivors, {len(cases) - sum(confirmed.values())} rechecks failed, "
          f"{len(open_rows)} without a verdict", flush=True)
    return code


def prove(args):
    """Equivalence proofs of the rows named, one after another."""
    failed = 0
    rows = {row["id"]: row for row in read_table()}
    for row_id in args.rows:
        if row_id not in rows:
            print(f"mutants: {row_id} has no row")
            failed += 1
            continue
        result = prove_row(rows[row_id], args)
        print(f"mutants: {row_id} {result['detail']}", flush=True)
        failed += not result["passed"]
    print(f"{len(args.rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


def sim_arguments(parser):
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--sim", required=True)
    parser.add_argument("--sim-build", required=True, help="simulator command that only compiles")
    parser.add_argument("--rinit", required=True)
    parser.add_argument("--unit-rinit", required=True,
                        help="random start state of a unit, {seed} and {module} replaced")


def proof_arguments(parser):
    parser.add_argument("--proof-jobs", type=int, default=1, help="jobs of each equivalence proof")
    parser.add_argument("--limit", type=int, default=1800, help="wall-clock limit of each proof in seconds")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--per-kind", type=int, default=15)
    draw_parser.add_argument("--unit", choices=sorted(UNITS), help="draw one control and one data fault")
    draw_parser.add_argument("--files", nargs="*", default=[],
                             help="draw a control and a data fault in each file named")
    apply_parser = sub.add_parser("apply")
    apply_parser.add_argument("row")
    apply_parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    run_parser = sub.add_parser("run", help="search a catching test for the rows without a verdict")
    sim_arguments(run_parser)
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants-find"))
    run_parser.add_argument("--tests", nargs="*", default=[], help="quick top-level tests, or 'all'")
    run_parser.add_argument("--only", nargs="*", default=[])
    run_parser.add_argument("--update", action="store_true")
    check_parser = sub.add_parser("check", help="recheck every row of the table")
    sim_arguments(check_parser)
    proof_arguments(check_parser)
    check_parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    check_parser.add_argument("--only", nargs="*", default=[], help="recheck only these rows")
    prove_parser = sub.add_parser("prove", help="prove rows equivalent with their jobs in dv/formal")
    prove_parser.add_argument("rows", nargs="+")
    prove_parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants-eqy"))
    proof_arguments(prove_parser)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "apply":
        rows = {row["id"]: row for row in read_table()}
        print(apply_copy(rows[args.row], os.path.abspath(args.build)))
        return 0
    args.build = os.path.abspath(args.build)
    if args.command == "prove":
        return prove(args)
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
