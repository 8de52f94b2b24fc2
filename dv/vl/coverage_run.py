#!/usr/bin/env python3
"""Coverage of CI: Verilator benches, a chosen set of tests, merged coverage and cover points."""

import argparse
import glob
import os
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.dirname(HERE))

import coverage  # noqa: E402
import run_tests  # noqa: E402
import units  # noqa: E402
import verilate  # noqa: E402
from runner import ROOT, Case, read_text, run_cases, run_step, summarize  # noqa: E402

TARGET = 90.0
WALL_LIMIT_S = 900

# Unit benches that run in Verilator: file list, top, cover files bound into it and options.
# The solver's bench unrolls no large loop, because its reference solve unrolled into every
# call of it made one C++ source of 170 MB. Its coverage build holds the fallback case alone.
UNIT_BENCHES = {
    "ho": ("dv/ho/ho.f", "tb_ho", ["dv/cov/lsbf_cover_handover.sv"], []),
    "trk": ("dv/trk/trk.f", "tb_trk", [], []),
    "solver": ("dv/solver/tb_solver.f", "tb_solver", ["dv/cov/lsbf_cover_solver.sv"],
               ["--unroll-stmts", "1000"]),
    "gen": ("dv/gen/gen.f", "tb_coef_gen", [], []),
}
COVERAGE_DEFINES = {"solver": ["+define+SOLVER_FALLBACK_ONLY"]}


def read_selection(path):
    """Entries 'bench name:seed' of the selection, one a line."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 2 or fields[0] not in ["top"] + list(UNIT_BENCHES):
                raise SystemExit(f"{path}:{number}: expected 'bench name:seed' or 'bench *', got {line!r}")
            entries.append((fields[0], fields[1], f"{path}:{number}"))
    return entries


def unit_entries(bench):
    """List entries of a unit bench as dicts with name, seed, params, plusargs, xfail, rinit."""
    if bench in ("ho", "trk"):
        entries = []
        for test in units.read_bench_list(os.path.join(ROOT, f"dv/{bench}/{bench}.list")):
            entries.append(dict(test))
        return entries
    if bench == "gen":
        return [dict(entry, plusargs=[], rinit=["x"] if entry["name"].endswith("_rinit") else [])
                for entry in units.read_plain_list(os.path.join(ROOT, "dv/gen/gen.list"))]
    entries = []
    for _, fields in units.list_lines(os.path.join(ROOT, "dv/solver/solver.list")):
        name, seed, size, flags = fields
        n_elem, _, n_beam = size.partition(":")
        params = [f"N_ELEM={n_elem}"] + ([f"N_BEAM={n_beam}"] if n_beam else [])
        entries.append({"name": name, "seed": int(seed), "params": params, "plusargs": [],
                        "xfail": "xfail" in flags, "rinit": []})
    return entries


def unit_spec(bench, params, every_case=False):
    files, top, cover, options = UNIT_BENCHES[bench]
    defines = [] if every_case else COVERAGE_DEFINES.get(bench, [])
    name = f"{bench}_" + run_tests.config_name(list(params)) + ("_reduced" if defines else "")
    return {"name": name, "top": top, "files": ["-f", files] + cover, "params": list(params),
            "options": options + defines}


def unit_case(bench, entry, binary, build):
    """A unit bench case run on its Verilator bench."""
    name = entry["name"]
    test = name[:-len("_rinit")] if bench == "gen" and name.endswith("_rinit") else name
    tag = f"{name}_s{entry['seed']}" + units.suffix(entry["params"] + entry["plusargs"])

    def run():
        logdir = os.path.join(build, bench, tag)
        os.makedirs(logdir, exist_ok=True)
        log_path = os.path.join(logdir, "sim.log")
        command = [binary, f"+verilator+seed+{entry['seed']}", f"+TEST={test}", f"+LOGDIR={logdir}",
                   f"+verilator+coverage+file+{os.path.join(logdir, 'coverage.dat')}"]
        command += ["+" + item for item in entry["plusargs"]]
        if entry["rinit"]:
            command.append("+verilator+rand+reset+2")
        code = run_step(command, log_path, WALL_LIMIT_S)
        text = read_text(log_path)
        errors = "%Error" in text or "ERROR" in text
        if bench == "gen":
            check = run_step([sys.executable, os.path.join(ROOT, "dv/gen/check_gen.py"), logdir],
                             os.path.join(logdir, "check.log"), WALL_LIMIT_S)
            passed = code == 0 and check == 0 and not errors
        elif bench == "solver":
            passed = code == 0 and any(line.startswith("PASS") for line in text.splitlines()) and not errors
            check = "-"
        else:
            passed = code == 0 and f"PASS {name}" in text and not errors
            check = "-"
        return {"passed": passed, "timeout": code == "timeout",
                "detail": f"sim={code} check={check} logs in {logdir}"}

    return Case(bench, name, entry["seed"], tag, run, entry["xfail"], 30)


def build_all(specs, args):
    """Build every bench, args.parallel at a time. Returns the names that failed."""
    newest = verilate.newest_source()
    failed = []
    lock = threading.Lock()
    pending = list(enumerate(specs, 1))
    print(f"coverage: {len(specs)} builds, {args.parallel} at a time on {args.build_jobs} cores", flush=True)

    def worker():
        while True:
            with lock:
                if not pending:
                    return
                number, spec = pending.pop(0)
            verilate.build_one(number, len(specs), spec, args, newest, lock, failed,
                               folder=os.path.join(args.build, "bench", spec["name"]))

    threads = [threading.Thread(target=worker) for _ in range(args.parallel)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build/coverage"))
    parser.add_argument("--select", default=os.path.join(HERE, "coverage.list"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="simulations at once")
    parser.add_argument("--build-jobs", type=int, default=os.cpu_count(), help="cores for the builds")
    parser.add_argument("--parallel", type=int, default=2, help="builds at once")
    parser.add_argument("--opt", default="-O1", help="optimization of the evaluation code")
    parser.add_argument("--target", type=float, default=TARGET)
    parser.add_argument("--build-only", action="store_true", help="stop after the builds")
    parser.add_argument("--every-case", action="store_true",
                        help="build the unit benches with every case, and check no coverage")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    sim_jobs = args.jobs
    started = time.time()

    # Resolve the selection against the test lists
    tops = run_tests.read_lists(os.path.join(ROOT, "dv/tests/*.list"))
    unit_lists = {bench: unit_entries(bench) for bench in UNIT_BENCHES}
    chosen_tops = []
    chosen_units = []
    for bench, selector, where in read_selection(args.select):
        name, _, seed = selector.partition(":")
        pool = tops if bench == "top" else unit_lists[bench]
        found = [entry for entry in pool if selector == "*" or
                 (entry["name"] == name and (not seed or str(entry["seed"]) == seed))]
        if not found:
            raise SystemExit(f"{where}: no list entry {bench} {selector}")
        (chosen_tops if bench == "top" else chosen_units).extend((bench, entry) for entry in found)

    # One bench per parameter set of the chosen tests
    top_sets = sorted({tuple(entry["overrides"]) for _, entry in chosen_tops}, key=lambda item: (item != (), item))
    unit_sets = sorted({(bench, tuple(entry["params"])) for bench, entry in chosen_units})
    specs = [verilate.top_spec(overrides) for overrides in top_sets]
    specs += [unit_spec(bench, params, args.every_case) for bench, params in unit_sets]
    # The bench builder splits args.jobs cores between its parallel builds
    args.jobs = args.build_jobs
    build_start = time.time()
    failed = build_all(specs, args)
    print(f"coverage: builds done in {time.time() - build_start:.0f} s", flush=True)
    for name in failed:
        print(f"coverage: FAILED build {name}, see {os.path.join(args.build, 'bench', name, 'build.log')}")
    if failed or args.build_only:
        return 1 if failed else 0

    # Top-level benches are found by area and parameter set
    for overrides in top_sets:
        name = run_tests.config_name(list(overrides))
        areas = {os.path.splitext(entry["list"])[0] for _, entry in chosen_tops if tuple(entry["overrides"]) == overrides}
        for area in areas:
            os.makedirs(os.path.join(args.build, "areas", area), exist_ok=True)
            link = os.path.join(args.build, "areas", area, name)
            if not os.path.islink(link):
                os.symlink(os.path.join(args.build, "bench", name), link)

    run_args = argparse.Namespace(verilated=os.path.join(args.build, "areas"), build=os.path.join(args.build, "top"),
                                  rinit="+verilator+rand+reset+2", sim="", rtl="", tb="",
                                  wall_limit=WALL_LIMIT_S)
    cases = []
    for _, entry in chosen_tops:
        cases.append(Case("top", entry["name"], entry["seed"], run_tests.test_tag(entry),
                          lambda entry=entry: run_tests.run_one(entry, run_args), entry["xfail"],
                          run_tests.LONG_TESTS.get(entry["name"], 40)))
    for bench, entry in chosen_units:
        spec = unit_spec(bench, entry["params"], args.every_case)
        binary = os.path.join(args.build, "bench", spec["name"], "Vtb")
        cases.append(unit_case(bench, entry, binary, os.path.join(args.build, "units")))

    # Run every case, then judge each bench
    test_start = time.time()
    results = run_cases(cases, sim_jobs, "coverage", args.build)
    print(f"coverage: tests done in {time.time() - test_start:.0f} s", flush=True)
    code = 0
    for bench in sorted({case.bench for case in cases}):
        part = [result for result in results if result["case"].bench == bench]
        code |= summarize(part, sum(1 for case in cases if case.bench == bench), f"coverage {bench}")

    if args.every_case:
        print(f"coverage: {'passed' if code == 0 else 'FAILED'} in {time.time() - started:.0f} s")
        return code

    # Coverage of the passed runs
    runs = []
    default_runs = []
    for result in results:
        if not result["passed"]:
            continue
        case = result["case"]
        folder = os.path.join(args.build, "top" if case.bench == "top" else os.path.join("units", case.bench), case.tag)
        data = os.path.join(folder, "coverage.dat")
        if not os.path.isfile(data):
            print(f"coverage: FAILED, passed case {case.key} left no {data}")
            code = 1
            continue
        runs.append(data)
        if case.bench == "top" and "_N_" not in case.tag:
            default_runs.append(data)
    code |= coverage.measure(runs, os.path.join(args.build, "report"), default_runs, args.target)
    print(f"coverage: {'passed' if code == 0 else 'FAILED'} in {time.time() - started:.0f} s")
    return code


if __name__ == "__main__":
    sys.exit(main())
