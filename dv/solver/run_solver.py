#!/usr/bin/env python3
"""Run the weight solver bench: scenario files or the named tests of solver.list."""

import argparse
import os
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FILES = "dv/solver/tb_solver.f"
WALL_LIMIT_S = 1800


def simulate(args, size, seed, plusargs, log_path):
    """size is N_ELEM, or N_ELEM:N_BEAM"""
    n_elem, _, n_beam = str(size).partition(":")
    command = shlex.split(args.sim) + ["-f", FILES, "--top", "tb_solver", "--seed", str(seed),
                                       "-G", f"N_ELEM={n_elem}"]
    if n_beam:
        command += ["-G", f"N_BEAM={n_beam}"]
    command += plusargs
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=WALL_LIMIT_S)
        except subprocess.TimeoutExpired:
            return "timeout", []
    with open(log_path) as log:
        lines = log.read().splitlines()
    return result.returncode, lines


def run_scenarios(args):
    os.makedirs(args.build, exist_ok=True)
    plusargs = [f"+SCN{beam}={os.path.abspath(path)}" for beam, path in enumerate(args.scn) if path != "-"]
    plusargs.append(f"+OUT={os.path.abspath(args.out)}")
    log_path = os.path.join(args.build, "scenario.log")
    print(f"solver: N_ELEM {args.n_elem}, {len(plusargs) - 1} beams, log {log_path}", flush=True)
    code, lines = simulate(args, args.n_elem, args.seed, plusargs, log_path)
    passed = code == 0 and any(line.startswith("PASS") for line in lines) and os.path.exists(args.out)
    for line in lines:
        if line.startswith("MEASURE"):
            print(line)
    print(f"solver scenario: {'passed' if passed else f'FAILED (exit {code})'}", flush=True)
    return 0 if passed else 1


def run_tests(args):
    tests = []
    with open(os.path.join(ROOT, "dv/solver/solver.list")) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 4:
                raise SystemExit(f"solver.list:{number}: expected 'name seed size flags', got {line!r}")
            tests.append(fields)
    if args.names:
        tests = [test for test in tests if test[0] in args.names]
        if not tests:
            raise SystemExit(f"no test named {args.names}")
    failures = 0
    for index, (name, seed, size, flags) in enumerate(tests, 1):
        tag = f"{name}_n{size.replace(':', 'b')}_s{seed}"
        logdir = os.path.join(args.build, tag)
        os.makedirs(logdir, exist_ok=True)
        print(f"[{index}/{len(tests)}] {tag} ...", flush=True)
        code, lines = simulate(args, size, int(seed), [f"+TEST={name}"],
                               os.path.join(logdir, "sim.log"))
        passed = code == 0 and any(line.startswith("PASS") for line in lines)
        for line in lines:
            if line.startswith("MEASURE"):
                print(f"    {line}")
        if passed:
            status = "passed"
        elif flags == "xfail":
            status = "failed (known issue)"
        else:
            status = f"FAILED (exit {code}, log {logdir}/sim.log)"
            failures += 1
        print(f"    {status}", flush=True)
    print(f"solver tests: {len(tests) - failures} of {len(tests)} passed or known", flush=True)
    return 1 if failures else 0


def run_recip(args):
    failures = 0
    os.makedirs(args.build, exist_ok=True)
    for width in (24, 8, 32):
        log_path = os.path.join(args.build, f"recip_w{width}.log")
        print(f"recip W={width} ...", flush=True)
        command = shlex.split(args.sim) + ["rtl/lsbf_recip.v", "dv/solver/tb_recip.sv", "--top", "tb_recip",
                                           "--seed", str(args.seed), "-G", f"W={width}"]
        with open(log_path, "w") as log:
            try:
                code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=WALL_LIMIT_S).returncode
            except subprocess.TimeoutExpired:
                code = "timeout"
        with open(log_path) as log:
            summary = [line for line in log.read().splitlines() if line.startswith("recip W=")]
        passed = code == 0 and len(summary) == 1 and summary[0].endswith(" 0 errors")
        print(f"    {summary[0] if summary else 'no summary'}: {'passed' if passed else 'FAILED'}", flush=True)
        failures += 0 if passed else 1
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator command that compiles and runs")
    parser.add_argument("--build", required=True, help="folder for logs")
    parser.add_argument("--seed", type=int, default=1)
    sub = parser.add_subparsers(dest="mode", required=True)
    scenario = sub.add_parser("scenario", help="solve up to four scenario files, one per beam")
    scenario.add_argument("--n-elem", type=int, required=True)
    scenario.add_argument("--out", required=True)
    scenario.add_argument("scn", nargs="+", help="scenario file per beam in order, '-' to skip a beam")
    tests = sub.add_parser("tests", help="named tests of solver.list")
    tests.add_argument("names", nargs="*")
    sub.add_parser("recip", help="reciprocal unit at W = 24, 8 and 32")
    args = parser.parse_args()
    if args.mode == "recip":
        return run_recip(args)
    return run_scenarios(args) if args.mode == "scenario" else run_tests(args)


if __name__ == "__main__":
    sys.exit(main())
