#!/usr/bin/env python3
"""Run the transmit unit bench on several builds and check each log."""

import argparse
import os
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
WALL_LIMIT_S = 900

# name, seed, parameters, random start state
RUNS = [
    ("default", 1, {}, False),
    ("default", 2, {}, False),
    ("default", 3, {}, True),
    ("smallest", 4, {"N_ELEM": 4, "N_BEAM": 1, "N_TAP": 1}, False),
    ("small", 5, {"N_ELEM": 8, "N_BEAM": 2, "N_TAP": 2}, False),
    ("odd", 6, {"N_ELEM": 16, "N_BEAM": 3, "N_TAP": 4}, False),
    ("largest", 7, {"N_ELEM": 32, "N_BEAM": 4, "N_TAP": 5}, False),
]


def run_one(name, seed, params, rinit, args):
    tag = f"{name}_s{seed}"
    logdir = os.path.join(args.build, tag)
    os.makedirs(logdir, exist_ok=True)
    log = os.path.join(logdir, "tx_unit.log")
    command = shlex.split(args.sim) + ["-f", "dv/tx/tx.f", "--top", "tb_tx", "--seed", str(seed),
                                       f"+LOG={log}", "-G", f"CYCLES={args.cycles}"]
    for key, value in params.items():
        command += ["-G", f"{key}={value}"]
    if rinit:
        command += shlex.split(args.rinit.replace("{seed}", str(seed)))

    with open(os.path.join(logdir, "sim.log"), "w") as handle:
        try:
            sim = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                 timeout=WALL_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            sim = "timeout"
    if sim != 0:
        return False, f"simulation exit {sim}, see {logdir}/sim.log"

    check = subprocess.run([sys.executable, os.path.join(ROOT, "dv/tx/check_tx.py"), log],
                           capture_output=True, text=True, timeout=WALL_LIMIT_S)
    summary = check.stdout.strip().splitlines()
    detail = summary[0] if summary else check.stderr.strip()[-200:]
    with open(os.path.join(logdir, "check.log"), "w") as handle:
        handle.write(check.stdout + check.stderr)
    return check.returncode == 0, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--rinit", required=True, help="random start options, {seed} substituted")
    parser.add_argument("--build", default="build/tx")
    parser.add_argument("--cycles", type=int, default=4000)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    failed = 0
    for name, seed, params, rinit in RUNS:
        label = f"{name} seed {seed}" + (" from random state" if rinit else "")
        print(f"tx unit: running {label}", flush=True)
        passed, detail = run_one(name, seed, params, rinit, args)
        print(f"tx unit: {'PASS' if passed else 'FAIL'} {label}: {detail}", flush=True)
        failed += not passed
    print(f"tx unit: {len(RUNS) - failed} of {len(RUNS)} runs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
