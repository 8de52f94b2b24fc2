#!/usr/bin/env python3
"""Run the unit benches of the handover scheduler and the tracker."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
WALL_LIMIT_S = 1200


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 6:
                raise SystemExit(f"{path}:{number}: expected 'files top name seed plusargs flags'")
            files, top, name, seed, plusargs, flags = fields
            items = [] if plusargs == "-" else plusargs.split(",")
            tests.append({"files": files, "top": top, "name": name, "seed": int(seed),
                          "params": [item for item in items if item.startswith("N_")],
                          "plusargs": [item for item in items if not item.startswith("N_")],
                          "xfail": "xfail" in flags.split(","),
                          "rinit": [flag.split(":", 1)[1] for flag in flags.split(",")
                                    if flag.startswith("rinit:")]})
    return tests


def run_one(test, args):
    tag = f"{test['name']}_s{test['seed']}" + "".join(
        "_" + p.replace("=", "") for p in test["params"] + test["plusargs"])
    if test["rinit"]:
        tag += "_rinit"
    logdir = os.path.join(args.build, tag)
    os.makedirs(logdir, exist_ok=True)
    command = shlex.split(args.sim) + ["-f", test["files"], "--top", test["top"],
                                       "--seed", str(test["seed"]), f"+TEST={test['name']}"]
    command += ["+" + item for item in test["plusargs"]]
    for item in test["params"]:
        command += ["-G", item]
    if test["rinit"]:
        rinit = args.rinit.replace("{seed}", str(test["seed"])).replace("{module}", test["rinit"][0])
        command += shlex.split(rinit)
    start = time.time()
    log_path = os.path.join(logdir, "sim.log")
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=WALL_LIMIT_S).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    with open(log_path) as log:
        text = log.read()
    passed = code == 0 and f"PASS {test['name']}" in text and "ERROR" not in text
    summary = [line for line in text.splitlines() if "rms" in line or "handovers" in line]
    return {"tag": tag, "test": test, "passed": passed, "code": code, "log": log_path,
            "seconds": time.time() - start, "summary": summary}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default="build/units")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--rinit", default="", help="options for a random start state, {seed} and {module} replaced")
    parser.add_argument("--list", action="append", default=[])
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    lists = args.list or [os.path.join(ROOT, "dv/ho/ho.list"), os.path.join(ROOT, "dv/trk/trk.list")]
    tests = [test for path in lists for test in read_list(path)]
    if not args.rinit and any(test["rinit"] for test in tests):
        print("bench: tests with a random start state need --rinit")
        return 1
    if args.names:
        tests = [test for test in tests if test["name"] in args.names]
    if not tests:
        print("bench: no test selected")
        return 1

    print(f"bench: running {len(tests)} tests on {args.jobs} jobs", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for future in concurrent.futures.as_completed([pool.submit(run_one, t, args) for t in tests]):
            result = future.result()
            results.append(result)
            if result["passed"]:
                state = "PASS" if not result["test"]["xfail"] else "PASS (listed as known failure)"
            else:
                state = "FAIL" if not result["test"]["xfail"] else "KNOWN FAILURE"
            print(f"bench: {state:8} {result['tag']} ({result['seconds']:.0f} s, exit {result['code']})",
                  flush=True)
            for line in result["summary"]:
                print(f"bench:          {line.strip()}", flush=True)

    failed = [r for r in results if not r["passed"] and not r["test"]["xfail"]]
    known = [r for r in results if not r["passed"] and r["test"]["xfail"]]
    for result in failed:
        print(f"bench: failed {result['tag']}, log {result['log']}")
    print(f"bench: {len(results) - len(failed) - len(known)} passed, {len(failed)} failed, "
          f"{len(known)} known failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
