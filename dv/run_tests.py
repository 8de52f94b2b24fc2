#!/usr/bin/env python3
"""Run the top-level test lists: simulate each test, then replay its log."""

import argparse
import concurrent.futures
import glob
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
WALL_LIMIT_S = 900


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


def run_one(test, args):
    tag = f"{test['name']}_s{test['seed']}"
    if test["overrides"]:
        tag += "_" + config_name(test["overrides"])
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
    with open(os.path.join(logdir, "sim.log"), "w") as log:
        try:
            sim = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                 timeout=WALL_LIMIT_S)
            result["sim"] = sim.returncode
        except subprocess.TimeoutExpired:
            result["sim"] = "timeout"
        except FileNotFoundError:
            result["sim"] = "not built"

    with open(os.path.join(logdir, "check.log"), "w") as log:
        try:
            check = subprocess.run([sys.executable, os.path.join(ROOT, "dv/model/check.py"), logdir],
                                   cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=WALL_LIMIT_S)
            result["check"] = check.returncode
        except subprocess.TimeoutExpired:
            result["check"] = "timeout"

    result["seconds"] = time.time() - start
    result["passed"] = result["sim"] == 0 and result["check"] == 0
    if not result["passed"]:
        result["detail"] = f"sim={result['sim']} check={result['check']} logs in {logdir}"
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--sim", default="")
    parser.add_argument("--verilated", help="folder of Verilator benches, one per area and parameter set")
    parser.add_argument("--rinit", required=True)
    parser.add_argument("--rtl", default="rtl/lsbf.f")
    parser.add_argument("--tb", default="dv/tb.f")
    parser.add_argument("--lists", default=os.path.join(ROOT, "dv/tests/*.list"))
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    if not args.sim and not args.verilated:
        parser.error("either --sim or --verilated is required")
    if args.verilated:
        args.verilated = os.path.abspath(args.verilated)

    tests = read_lists(args.lists)
    if args.names:
        tests = [test for test in tests if test["name"] in args.names]
    if not tests:
        print("test: no test selected")
        return 1

    print(f"test: running {len(tests)} tests on {args.jobs} jobs")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, args) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            if result["passed"]:
                state = "PASS" if not result["test"]["xfail"] else "PASS (listed as known failure)"
            else:
                state = "FAIL" if not result["test"]["xfail"] else "KNOWN FAILURE"
            print(f"test: {state:8} {result['tag']} ({result['seconds']:.0f} s) {result['detail']}",
                  flush=True)

    passed = sum(1 for result in results if result["passed"])
    failed = [result for result in results if not result["passed"] and not result["test"]["xfail"]]
    known = [result for result in results if not result["passed"] and result["test"]["xfail"]]
    for result in known:
        print(f"test: known failure {result['tag']}")
    for result in failed:
        print(f"test: failed {result['tag']}")
    print(f"test: {len(known)} known failures, listed in the known issues")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
