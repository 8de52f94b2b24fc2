#!/usr/bin/env python3
"""Merged Verilator coverage of the RTL."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Only files under rtl/ count. The testbench, checkers and macro models are switched off
# in coverage.vlt, and a few of their points still reach the data file.
DESIGN_PREFIX = "rtl/"
LOWEST = 5

# Functions that only size or fill constants run while the design is elaborated, never in a
# test, so their lines are left out. A function counts as such when every call to it sits in
# a parameter declaration or in another such function.
FUNCTION = re.compile(r"\bfunction\b[^;]*?(\w+)\s*(?:\([^;]*\))?\s*;(.*?)\bendfunction\b", re.S)


def elaboration_lines(path):
    """Lines of the functions of a source file that run only during elaboration."""
    text = re.sub(r"//[^\n]*", lambda match: " " * len(match.group(0)), open(path).read())
    bodies = {match.group(1): (match.start(), match.end()) for match in FUNCTION.finditer(text)}
    constant = set()
    changed = True
    while changed:
        changed = False
        for name in bodies:
            if name in constant:
                continue
            calls = [match.start() for match in re.finditer(rf"\b{name}\s*\(", text)
                     if not bodies[name][0] <= match.start() < bodies[name][1]]
            inside = [any(start <= call < end for other, (start, end) in bodies.items()
                          if other in constant) for call in calls]
            declared = [re.search(r"\b(localparam|parameter)\b", text[text.rfind(";", 0, call) + 1:call])
                        is not None for call in calls]
            if calls and all(a or b for a, b in zip(inside, declared)):
                constant.add(name)
                changed = True
    lines = set()
    for name in constant:
        start, end = bodies[name]
        lines.update(range(text.count("\n", 0, start) + 1, text.count("\n", 0, end) + 2))
    return lines, sorted(constant)


# A passed test in the runner's output, with or without its bench name
PASSED = re.compile(r"^\w+: PASS(?: \(listed as known failure\))?\s+(?:top\s+)?(\S+) \(")


def run(command, log):
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    return result


def tool_summary(text):
    # Read the line and branch figures of the tool's own summary
    found = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)", text, re.M)
        if match:
            found[kind] = (int(match.group(1)), int(match.group(2)))
    return found


def read_points(path, per_instance, excluded):
    """Line and branch points per source file, once in each instance or once in the source."""
    points = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise SystemExit(f"coverage: {path}:{number}: unparsed line {line[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            kind = fields.get("page", "").split("/")[0]
            if kind not in ("v_line", "v_branch"):
                continue
            if int(fields.get("l", 0)) in excluded.get(fields["f"], ()):
                continue
            if not per_instance:
                fields.pop("h", None)
                fields["page"] = kind
            key = tuple(sorted(fields.items()))
            points[key] = max(points.get(key, 0), int(match.group(2)))
    files = {}
    for key, count in points.items():
        fields = dict(key)
        kind = fields["page"].split("/")[0]
        entry = files.setdefault(fields["f"], {"v_line": [0, 0], "v_branch": [0, 0]})
        entry[kind][1] += 1
        if count > 0:
            entry[kind][0] += 1
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True, action="append", help="folder of the test runs")
    parser.add_argument("--passed", required=True, action="append",
                        help="runner output that names the passed tests of each folder")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    if len(args.passed) != len(args.tests):
        parser.error("give one --passed log for each --tests folder")

    # Take the runs of the passed tests only
    runs = []
    for folder, log in zip(args.tests, args.passed):
        with open(log) as handle:
            passed = [match.group(1) for match in map(PASSED.match, handle) if match]
        for tag in passed:
            data = os.path.join(os.path.abspath(folder), tag, "coverage.dat")
            if not os.path.isfile(data):
                print(f"coverage: passed test {tag} left no {data}")
                return 1
            runs.append(data)
        print(f"coverage: {len(passed)} passed tests in {log}", flush=True)
    if not runs:
        print("coverage: no passed test to measure")
        return 1
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")

    # Merge every run into one file
    print(f"coverage: merging {len(runs)} runs", flush=True)
    result = run(["verilator_coverage", "--write", merged] + runs, os.path.join(args.out, "merge.log"))
    if result.returncode != 0 or not os.path.isfile(merged):
        print("coverage: merge failed, see merge.log")
        return 1

    # Summarize and annotate
    result = run(["verilator_coverage", "--report", "summary", "--annotate",
                  os.path.join(args.out, "annotated"), merged],
                 os.path.join(args.out, "report.log"))
    summary = tool_summary(result.stdout + result.stderr)
    if result.returncode != 0 or len(summary) != 2:
        print("coverage: no summary from verilator_coverage, see report.log")
        return 1
    for kind, (hit, total) in summary.items():
        print(f"coverage: every file and instance, {kind} {hit}/{total} ({percent(hit, total):.1f}%)")

    # Leave out the functions that run only during elaboration
    excluded = {}
    for path in sorted(glob.glob(os.path.join(ROOT, DESIGN_PREFIX, "*.v*"))):
        lines, names = elaboration_lines(path)
        if names:
            excluded[os.path.relpath(path, ROOT)] = lines
            print(f"coverage: left out {os.path.relpath(path, ROOT)}: {', '.join(names)}")

    # Total and rank the design files, each point once in each instance, then once in the source
    for per_instance, view in ((True, "instance"), (False, "source")):
        files = {name: data for name, data in read_points(merged, per_instance, excluded).items()
                 if name.startswith(DESIGN_PREFIX)}
        if not files:
            print(f"coverage: no file under {DESIGN_PREFIX} in {merged}")
            return 1
        rows = [(name, *data["v_line"], *data["v_branch"]) for name, data in sorted(files.items())]
        with open(os.path.join(args.out, f"files_{view}.txt"), "w") as table:
            table.write("file lines_hit lines branches_hit branches\n")
            for row in rows:
                table.write(" ".join(str(item) for item in row) + "\n")

        ranked = sorted(rows, key=lambda row: (percent(row[1], row[2]), percent(row[3], row[4])))
        print(f"coverage: by {view}, {LOWEST} lowest of {len(rows)} design files")
        for name, hit, total, branch_hit, branch_total in ranked[:LOWEST]:
            print(f"coverage:   {name}: lines {hit}/{total} ({percent(hit, total):.1f}%), "
                  f"branches {branch_hit}/{branch_total} ({percent(branch_hit, branch_total):.1f}%)")
        for column, label in ((1, "lines"), (3, "branches")):
            hit = sum(row[column] for row in rows)
            total = sum(row[column + 1] for row in rows)
            print(f"coverage: by {view}, design {label} {hit}/{total} ({percent(hit, total):.1f}%)")
    print(f"coverage: per-file tables files_instance.txt and files_source.txt in {args.out}, "
          f"annotated sources in {os.path.join(args.out, 'annotated')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
