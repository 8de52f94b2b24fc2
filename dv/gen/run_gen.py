#!/usr/bin/env python3
"""Run the coefficient generator bench: simulate each test, then check its log."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
WALL_LIMIT_S = 600

SIZES = {
    "default": [],
    "small": ["N_ELEM=4", "N_BEAM=1", "N_TAP=1"],
    "large": ["N_ELEM=32", "N_BEAM=4", "N_TAP=5"],
    "two": ["N_ELEM=8", "N_BEAM=2", "N_TAP=2"],
    "odd": ["N_ELEM=12", "N_BEAM=3", "N_TAP=4"],
}

TESTS = [
    ("gen_steer", 11, "default"),
    ("gen_steer", 12, "small"),
    ("gen_steer", 13, "large"),
    ("gen_steer", 14, "two"),
    ("gen_adapt", 21, "default"),
    ("gen_adapt", 22, "small"),
    ("gen_adapt", 23, "large"),
    ("gen_adapt", 24, "two"),
    ("gen_resteer", 31, "default"),
    ("gen_resteer", 32, "large"),
    ("gen_adapt", 25, "odd"),
    ("gen_resteer", 33, "odd"),
    ("gen_wait", 52, "odd"),
    ("gen_priority", 41, "default"),
    ("gen_priority", 42, "small"),
    ("gen_wait", 51, "default"),
    ("gen_abort", 61, "default"),
    ("gen_ctlrst", 71, "default"),
    ("gen_budget", 81, "default"),
    ("gen_clamp", 91, "default"),
    ("gen_clamp", 92, "large"),
    ("gen_txlevel", 101, "default"),
    ("gen_txlevel", 102, "small"),
    ("gen_adapt_rinit", 111, "default"),
    ("gen_steer_rinit", 112, "large"),
]


def run_one(test, seed, size, args):
    tag = f"{test}_s{seed}_{size}"
    logdir = os.path.join(args.build, tag)
    os.makedirs(logdir, exist_ok=True)
    name = test[:-len("_rinit")] if test.endswith("_rinit") else test
    command = shlex.split(args.sim) + ["-f", "dv/gen/gen.f", "--top", "tb_coef_gen", "--seed",
                                       str(seed), f"+TEST={name}", f"+LOGDIR={logdir}"]
    if test.endswith("_rinit"):
        command += shlex.split(args.rinit.replace("{seed}", str(seed)))
    for item in SIZES[size]:
        command += ["-G", item]
    outcome = {}
    for step, step_command in (("sim", command),
                               ("check", [sys.executable, "dv/gen/check_gen.py", logdir])):
        with open(os.path.join(logdir, f"{step}.log"), "w") as log:
            try:
                outcome[step] = subprocess.run(step_command, cwd=ROOT, stdout=log,
                                               stderr=subprocess.STDOUT,
                                               timeout=WALL_LIMIT_S).returncode
            except subprocess.TimeoutExpired:
                outcome[step] = "timeout"
    return tag, outcome, logdir


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--build", required=True, help="output folder")
    parser.add_argument("--rinit", default="", help="random start state options, {seed} replaced")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("tests", nargs="*", help="test names, all when empty")
    args = parser.parse_args()

    selected = [item for item in TESTS if not args.tests or item[0] in args.tests]
    if any(item[0].endswith("_rinit") for item in selected) and not args.rinit:
        sys.exit("random start state tests need --rinit")
    if not selected:
        sys.exit(f"no test matches {args.tests}")
    print(f"gen: running {len(selected)} tests", flush=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, *item, args) for item in selected]
        for future in concurrent.futures.as_completed(futures):
            tag, outcome, logdir = future.result()
            passed = outcome["sim"] == 0 and outcome["check"] == 0
            failed += not passed
            detail = "" if passed else f"  sim={outcome['sim']} check={outcome['check']} in {logdir}"
            print(f"{'PASS' if passed else 'FAIL'} {tag}{detail}", flush=True)
    print(f"gen: {len(selected) - failed} passed, {failed} failed", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
