#!/usr/bin/env python3
"""Run the geometry predictor bench: simulate each case, then check its log."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
WALL_LIMIT_S = 900

# name, seed, parameter overrides; a name ending in _rinit starts from random register state
CASES = [
    ("geo_pass", 11, []),
    ("geo_pass", 12, ["N_BEAM=1", "N_MAST=16"]),
    ("geo_pass", 13, ["N_BEAM=3", "N_MAST=256"]),
    ("geo_rules", 21, []),
    ("geo_rules", 22, ["N_BEAM=2", "N_MAST=32"]),
    ("geo_window", 31, []),
    ("geo_window", 32, ["N_BEAM=1", "N_MAST=16"]),
    ("geo_window", 33, ["N_BEAM=4", "N_MAST=256"]),
    ("geo_rate", 41, []),
    ("geo_rules_rinit", 51, []),
    ("geo_window_rinit", 52, ["N_BEAM=2", "N_MAST=32"]),
]


def run_case(case, args):
    name, seed, overrides = case
    tag = f"{name}_s{seed}" + "".join("_" + item.replace("=", "") for item in overrides)
    logdir = os.path.join(args.build, tag)
    os.makedirs(logdir, exist_ok=True)
    test = name[:-len("_rinit")] if name.endswith("_rinit") else name
    command = shlex.split(args.sim) + ["-f", "dv/geo/geo.f", "--top", "tb_geo", "--seed", str(seed),
                                       f"+TEST={test}", f"+LOGDIR={logdir}"]
    for item in overrides:
        command += ["-G", item]
    if name.endswith("_rinit"):
        command += shlex.split(args.rinit.replace("{seed}", str(seed)))
    start = time.time()
    outcome = {"tag": tag, "sim": None, "check": None}
    with open(os.path.join(logdir, "sim.log"), "w") as log:
        try:
            outcome["sim"] = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                            timeout=WALL_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            outcome["sim"] = "timeout"
    with open(os.path.join(logdir, "check.log"), "w") as log:
        try:
            outcome["check"] = subprocess.run(
                [sys.executable, os.path.join(ROOT, "dv/geo/check_geo.py"), logdir], cwd=ROOT,
                stdout=log, stderr=subprocess.STDOUT, timeout=WALL_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            outcome["check"] = "timeout"
    outcome["seconds"] = time.time() - start
    outcome["passed"] = outcome["sim"] == 0 and outcome["check"] == 0
    outcome["logdir"] = logdir
    return outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--rinit", required=True, help="random start state options, {seed} substituted")
    parser.add_argument("--build", default="build/geo")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    cases = [case for case in CASES if not args.names or case[0] in args.names]
    if not cases:
        print("geo: no case selected")
        return 1
    print(f"geo: running {len(cases)} cases on {args.jobs} jobs", flush=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_case, case, args) for case in cases]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            state = "PASS" if outcome["passed"] else "FAIL"
            detail = "" if outcome["passed"] else \
                f" sim={outcome['sim']} check={outcome['check']} logs in {outcome['logdir']}"
            print(f"geo: {state} {outcome['tag']} ({outcome['seconds']:.0f} s){detail}", flush=True)
            failed += not outcome["passed"]
    print(f"geo: {len(cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
