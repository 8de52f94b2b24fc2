#!/usr/bin/env python3
"""Run every proof job of dv/formal on the job slots. A proof passes only when it is complete."""

import argparse
import glob
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from runner import Case, read_text, run_cases, run_step, summarize  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))


def proof_kind(job):
    """Engine and depth of a job, as its file states them."""
    text = read_text(job)
    mode = re.search(r"^mode\s+(\w+)", text, re.M)
    engine = re.search(r"^\[engines\]\s*\n\s*([^\n]+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    kind = engine.group(1).strip() if engine else "unknown engine"
    if mode and mode.group(1) == "bmc":
        return f"bounded, depth {depth.group(1) if depth else 20}, {kind}"
    if kind.startswith("smtbmc"):
        return f"{depth.group(1) if depth else 20}-induction, {kind.split()[-1]}"
    return kind


def proof_case(job, args):
    name = os.path.splitext(os.path.basename(job))[0]

    def run():
        folder = os.path.join(args.build, name)
        log_path = os.path.join(args.build, f"{name}.log")
        print(f"formal: proving {name} ({proof_kind(job)})", flush=True)
        code = run_step(["sby", "-f", "-d", folder, os.path.basename(job)], log_path, args.limit, cwd=HERE)
        text = read_text(log_path)
        status = re.search(r"DONE \((\w+), rc=\d+\)", text)
        passed = code == 0 and status is not None and status.group(1) == "PASS"
        if passed:
            return {"passed": True, "detail": "", "notes": [f"{name}: proved, {proof_kind(job)}"]}
        verdict = "time-out" if code == "timeout" else status.group(1) if status else f"exit {code}"
        return {"passed": False, "timeout": code == "timeout",
                "detail": f"{verdict}, log {log_path}", "notes": []}

    return Case("formal", name, 0, name, run, cost=60)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--limit", type=int, default=600, help="wall-clock limit of each proof in seconds")
    parser.add_argument("names", nargs="*", help="run only these jobs, for example lsbf_seq")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)

    jobs = sorted(glob.glob(os.path.join(HERE, "lsbf_*.sby")))
    if args.names:
        jobs = [job for job in jobs if os.path.splitext(os.path.basename(job))[0] in args.names]
    if not jobs:
        print("formal: no proof job selected")
        return 1
    results = run_cases([proof_case(job, args) for job in jobs], args.jobs, "formal", args.build)
    return summarize(results, len(jobs), "formal")


if __name__ == "__main__":
    sys.exit(main())
