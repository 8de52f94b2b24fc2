#!/usr/bin/env python3
"""Merged Verilator coverage."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def totals(merged, folder):
    # Read the line and branch figures of the summary report
    result = subprocess.run(["verilator_coverage", "--report", "summary", "--annotate",
                             os.path.join(folder, "annotated"), merged],
                            cwd=ROOT, capture_output=True, text=True)
    text = result.stdout + result.stderr
    found = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)", text, re.M)
        if match:
            found[kind] = (int(match.group(1)), int(match.group(2)))
    if result.returncode != 0 or len(found) != 2 or not all(total for _, total in found.values()):
        print(f"coverage: no line and branch totals from verilator_coverage:\n{text}")
        return None
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True, help="folder of the test runs")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    args.tests = os.path.abspath(args.tests)
    args.out = os.path.abspath(args.out)

    runs = sorted(glob.glob(os.path.join(args.tests, "*", "coverage.dat")))
    if not runs:
        print(f"coverage: no coverage.dat under {args.tests}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")

    # Merge every run into one file
    print(f"coverage: merging {len(runs)} runs")
    result = subprocess.run(["verilator_coverage", "--write", merged] + runs)
    if result.returncode != 0:
        print("coverage: merge failed")
        return 1

    found = totals(merged, args.out)
    if not found:
        return 1
    for kind, (covered, total) in found.items():
        print(f"coverage: {kind} {covered}/{total} ({100.0 * covered / total:.1f}%)")
    print(f"coverage: annotated sources in {os.path.join(args.out, 'annotated')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
