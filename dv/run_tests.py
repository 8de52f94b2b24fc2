#!/usr/bin/env python3
"""Run the top-level test lists: simulate each test, then replay its log."""

import argparse
import glob
import os
import shlex
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from runner import ROOT, Case, read_text, run_cases, run_step, summarize  # noqa: E402

WALL_LIMIT_S = 900

# Seconds of the longest tests, to start them first when no earlier run of the build folder has timed
# them; a build with N_ELEM=32 takes about twice as long
LONG_TESTS = {"nav_mast_pass": 200, "nav_auto_pass": 180, "nav_auto_interferer": 180,
              "adapt_train": 90, "rx_counter_saturation": 70, "adapt_phase": 60, "adapt_rst_ctl": 55,
              "nav_handover": 50, "adapt_sinr_0": 45, "adapt_sinr_1": 45, "adapt_sinr_2": 45,
              "nav_handover_swap": 45, "nav_mast_table": 45, "rx_sweep": 45, "rx_swap_timed": 45,
              "ctl_regs": 30, "ctl_reg_errors": 30}


def read_lists(pattern):
    tests = []
    for path in sorted(glob.glob(pattern)):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = line.split()
                if len(fields) != 4:
                    raise SystemExit(f"{path}:{number}: expected 'name seed overrides flags', got {line!r}")
                name, seed, overrides, flags = fields
                if flags not in ("-", "xfail"):
                    raise SystemExit(f"{path}:{number}: unknown flag {flags!r}")
                tests.append({
                    "name": name,
                    "seed": int(seed),
                    "overrides": [] if overrides == "-" else overrides.split(","),
                    "xfail": flags == "xfail",
                    "list": os.path.basename(path),
                })
    return tests


def config_name(overrides):
    return "_".join(item.replace("=", "") for item in overrides) or "default"


def test_tag(test):
    tag = f"{test['name']}_s{test['seed']}"
    if test["overrides"]:
        tag += "_" + config_name(test["overrides"])
    return tag


def run_one(test, args):
    tag = test_tag(test)
    logdir = os.path.join(args.build, tag)
    os.makedirs(logdir, exist_ok=True)

    # Run the prebuilt bench of the test's area and parameters, or compile and run
    if args.verilated:
        area = os.path.splitext(test["list"])[0]
        command = [os.path.join(args.verilated, area, config_name(test["overrides"]), "Vtb"),
                   f"+verilator+seed+{test['seed']}", f"+TEST={test['name']}", f"+LOGDIR={logdir}",
                   f"+verilator+coverage+file+{os.path.join(logdir, 'coverage.dat')}"]
    else:
        command = shlex.split(args.sim) + ["-f", args.rtl, "-f", args.tb, "--top", "tb_lsbf",
                                           "--seed", str(test["seed"]),
                                           f"+TEST={test['name']}", f"+LOGDIR={logdir}"]
        for item in test["overrides"]:
            command += ["-G", item]
    if test["name"].endswith("_rinit"):
        command += shlex.split(args.rinit.replace("{seed}", str(test["seed"])))

    start = time.time()
    result = {"tag": tag, "test": test, "sim": None, "check": None, "detail": ""}
    result["sim"] = run_step(command, os.path.join(logdir, "sim.log"), args.wall_limit)
    if result["sim"] == "not found":
        result["sim"] = "not built"
    result["check"] = run_step([sys.executable, os.path.join(ROOT, "dv/model/check.py"), logdir],
                               os.path.join(logdir, "check.log"), args.wall_limit)
    result["seconds"] = time.time() - start
    result["passed"] = result["sim"] == 0 and result["check"] == 0
    result["timeout"] = "timeout" in (result["sim"], result["check"])
    if not result["passed"]:
        result["detail"] = f"sim={result['sim']} check={result['check']} logs in {logdir}"
    return result


def cases(args, names=()):
    selected = read_lists(args.lists)
    made = []
    for test in selected:
        cost = LONG_TESTS.get(test["name"], 40) * (2 if "N_ELEM=32" in test["overrides"] else 1)
        made.append(Case("top", test["name"], test["seed"], test_tag(test),
                         lambda test=test: run_one(test, args), test["xfail"], cost,
                         build=(["-f", args.rtl, "-f", args.tb], "tb_lsbf", test["overrides"])))
    if names:
        made = [case for case in made if any(case.matches(item) for item in names)]
    return made


def model_case(build):
    """The reference model's own tests, as one case of the pool."""

    def run():
        os.makedirs(build, exist_ok=True)
        log_path = os.path.join(build, "pytest.log")
        code = run_step([sys.executable, "-m", "pytest", "-q", "dv/model"], log_path, WALL_LIMIT_S)
        lines = read_text(log_path).strip().splitlines()
        return {"passed": code == 0, "timeout": code == "timeout", "notes": lines[-1:],
                "detail": f"exit {code}, log {log_path}"}

    return Case("model", "pytest", 0, "pytest", run, cost=30)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--sim", default="")
    parser.add_argument("--verilated", help="folder of Verilator benches, one per area and parameter set")
    parser.add_argument("--rinit", required=True)
    parser.add_argument("--rtl", default="dv/sim.f")
    parser.add_argument("--tb", default="dv/tb.f")
    parser.add_argument("--lists", default=os.path.join(ROOT, "dv/tests/*.list"))
    parser.add_argument("--wall-limit", type=int, default=WALL_LIMIT_S,
                        help="seconds each simulation and each check may take")
    parser.add_argument("--model", action="store_true", help="run the model's own tests in the same pool")
    parser.add_argument("--units", action="store_true", help="run every unit bench case in the same pool")
    parser.add_argument("--unit-rinit", default="", help="random start state of a unit, {seed} and {module}")
    parser.add_argument("--sinr", type=int, default=0, help="run the first SINR scenarios in the same pool")
    parser.add_argument("names", nargs="*", help="run only these tests: name or name:seed")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    if not args.sim and not args.verilated:
        parser.error("either --sim or --verilated is required")
    if args.verilated:
        args.verilated = os.path.abspath(args.verilated)
    if (args.units or args.sinr) and not args.sim:
        parser.error("the unit benches and SINR scenarios need --sim")

    tests = cases(args, args.names)
    if not tests:
        print("test: no test selected")
        return 1

    # Model tests, unit benches and SINR scenarios share the pool and build folder
    extra = [model_case(os.path.join(os.path.dirname(args.build), "model"))] if args.model else []
    plan = None
    if args.units:
        import units
        unit_args = argparse.Namespace(sim=args.sim, rinit=args.unit_rinit, seed=1, cycles=4000, lists=[],
                                       build=os.path.join(os.path.dirname(args.build), "units"))
        units.finish_arguments(unit_args)
        extra += units.cases(unit_args)
    if args.sinr:
        sys.path.insert(0, os.path.join(ROOT, "dv", "sinr"))
        import run_sinr as scenarios
        sinr_args = argparse.Namespace(sim=args.sim, filelist=None, count=args.sinr,
                                       build=os.path.join(os.path.dirname(args.build), "sinr"))
        plan = scenarios.prepare(sinr_args)
        extra += scenarios.cases(sinr_args, plan)

    started = time.time()
    results = run_cases(tests + extra, args.jobs, "test", args.build)
    code = 0
    for bench in sorted({case.bench for case in tests + extra}):
        part = [result for result in results if result["case"].bench == bench]
        expected = sum(1 for case in tests + extra if case.bench == bench)
        print(f"test: {bench} results")
        code |= summarize(part, expected, f"test {bench}")
    if plan:
        code |= scenarios.report(plan, time.time() - started)
    print(f"test: {'passed' if code == 0 else 'FAILED'}")
    return code


if __name__ == "__main__":
    sys.exit(main())
