#!/usr/bin/env python3
"""Draw, apply and run one-line RTL faults against the top-level tests.

The faults are deliberate test bugs. Each is applied to a copy of rtl/ in the
build folder, never to the product.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv/mutants.tsv")
MACRO_LIST = "dv/macros/macros.f"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "result"]

CONTROL_FILES = ["lsbf_sequencer.v", "lsbf_beam_state.v", "lsbf_timebase.v", "lsbf_regs.v",
                 "lsbf_regs_glb.v", "lsbf_regs_beam.v", "lsbf_regs_elem.v", "lsbf_regs_coef.v",
                 "lsbf_axil_slave.v", "lsbf_irq.v"]
DATA_FILES = ["lsbf_ingest.v", "lsbf_ingest_lane.v", "lsbf_coef_bank.v", "lsbf_combiner.v",
              "lsbf_csa_tree.v", "lsbf_cmul.v", "lsbf_nco.v", "lsbf_rotator.v", "lsbf_beam_out.v",
              "lsbf_cordic.v"]

# Units added after the first draw: control files, then data files
UNITS = {
    "ram": (["lsbf_ram_1r1w.v"], ["lsbf_ram_sp.v"]),
    "correlator": (["lsbf_train_manual.v", "lsbf_corr_lane.v", "lsbf_correlator.v"],
                   ["lsbf_corr_beam.v", "lsbf_corr_elem.v", "lsbf_corr_snap.v"]),
    "solver": (["lsbf_solver.v", "lsbf_solver_beam_seq.v", "lsbf_solver_qr.v"],
               ["lsbf_solver_engine.v", "lsbf_solver_solve.v", "lsbf_solver_setup.v",
                "lsbf_solver_scale.v", "lsbf_solver_final.v", "lsbf_solver_gain.v", "lsbf_recip.v",
                "lsbf_cordic_replay.v"]),
    "generator": (["lsbf_coef_gen_req.v", "lsbf_coef_gen.v"],
                  ["lsbf_coef_gen_scale.v", "lsbf_coef_gen_txg.v", "lsbf_coef_gen_geom.v",
                   "lsbf_lagrange.v", "lsbf_coef_gen_mul.v"]),
    "transmit": (["lsbf_tx_input.v"], ["lsbf_tx_rotator.v", "lsbf_tx_element.v", "lsbf_spreader.v"]),
    "geometry": (["lsbf_nav_input.v", "lsbf_regs_nav.v"],
                 ["lsbf_geometry.v", "lsbf_geo_extrap.v", "lsbf_geo_range.v", "lsbf_geo_beam.v",
                  "lsbf_geo_mul.v", "lsbf_geo_mul_share.v", "lsbf_geo_round.v"]),
    "handover": (["lsbf_handover.v", "lsbf_ho_roles.v", "lsbf_regs_ho.v"],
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
    next_id = len(rows) + 1
    if args.unit:
        control_files, data_files = UNITS[args.unit]
        groups = (("control", control_files, 1), ("data", data_files, 1))
    else:
        groups = (("control", CONTROL_FILES, args.per_kind), ("data", DATA_FILES, args.per_kind))
    for kind, files, count in groups:
        pool = [item for item in candidates(files) if tuple(item.split(":")) not in taken]
        for item in shuf(pool, count):
            name, number = item.split(":")
            with open(os.path.join(ROOT, "rtl", name)) as handle:
                text = handle.readlines()[int(number) - 1].rstrip("\n")
            old, new = first_operator(text.split("//", 1)[0])
            rows.append({"id": f"m{next_id:02d}", "file": name, "line": number, "kind": kind,
                         "old": text.strip(), "new": text.replace(old, new, 1).strip(),
                         "test": "-", "result": "not run"})
            taken.add((name, number))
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


def run_row(row, args):
    file_list = apply_copy(row, args.build)
    if file_list is None:
        return row["id"], "line gone", row["test"]
    build = subprocess.run(args.sim.split() + ["--lint-only", "-f", file_list, "-f", "dv/tb.f",
                                               "--top", "tb_lsbf"],
                           cwd=ROOT, capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "build error", "-"
    tests = [row["test"]] if row["test"] not in ("-", "") else args.tests
    for test in tests:
        command = [sys.executable, os.path.join(ROOT, "dv/run_tests.py"), "--jobs", "1",
                   "--build", os.path.join(args.build, row["id"], "tests"), "--sim", args.sim,
                   "--rinit", args.rinit, "--rtl", file_list, test]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        # A wall-clock time-out is no kill; the bench's cycle watchdog is one
        if result.returncode != 0 and "=timeout" not in result.stdout:
            return row["id"], "killed", test
    return row["id"], "survived", "-"


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.only or row["id"] in args.only]
    if args.recorded:
        selected = [row for row in selected if row["result"] == "killed" and row["test"] not in ("-", "")]
    else:
        selected = [row for row in selected if row["result"] in ("killed", "survived", "not run")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, args), selected))
    by_id = {row["id"]: row for row in rows}
    for row_id, outcome, test in results:
        by_id[row_id]["result"] = outcome
        by_id[row_id]["test"] = test
        print(f"mutants: {row_id} {outcome} {test}")
    if args.update:
        write_table(rows)
    survived = [row_id for row_id, outcome, _ in results if outcome != "killed"]
    print(f"{len(results) - len(survived)} passed, {len(survived)} failed")
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--per-kind", type=int, default=15)
    draw_parser.add_argument("--unit", choices=sorted(UNITS), help="draw one control and one data fault")
    apply_parser = sub.add_parser("apply")
    apply_parser.add_argument("row")
    apply_parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    run_parser.add_argument("--sim", required=True)
    run_parser.add_argument("--rinit", required=True)
    run_parser.add_argument("--tests", nargs="*", default=[])
    run_parser.add_argument("--only", nargs="*", default=[])
    run_parser.add_argument("--update", action="store_true")
    run_parser.add_argument("--recorded", action="store_true")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "apply":
        rows = {row["id"]: row for row in read_table()}
        print(apply_copy(rows[args.row], os.path.abspath(args.build)))
        return 0
    args.build = os.path.abspath(args.build)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
