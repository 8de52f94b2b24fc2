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
COVER_PREFIX = "dv/cov/"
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


def read_records(path):
    """Fields and count of every point of a coverage data file. An unreadable line stops the run."""
    records = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise SystemExit(f"coverage: {path}:{number}: unparsed line {line[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            records.append((fields, int(match.group(2))))
    return records


def cover_points(path):
    """Hits of each cover point of the cover files, summed over instances: module.label -> count."""
    hits = {}
    for fields, count in read_records(path):
        page = fields.get("page", "")
        if not page.startswith("v_user/") or not fields.get("f", "").startswith(COVER_PREFIX):
            continue
        # Drop the suffix of a module elaborated with other parameters (lsbf_solver_cover__N4)
        module = page.split("/", 1)[1].split("__", 1)[0]
        name = f"{module}.{fields.get('o', '?')}"
        hits[name] = hits.get(name, 0) + count
    return hits


# A cover point of a cover file: its label and the module it stands in
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property", re.M)
MODULE = re.compile(r"^module\s+(\w+)", re.M)


def declared_cover_points():
    """module.label of every cover point in the cover files, in file order."""
    names = []
    for path in sorted(glob.glob(os.path.join(ROOT, COVER_PREFIX, "*.sv"))):
        text = open(path).read()
        modules = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
        for match in COVER_LABEL.finditer(text):
            module = [name for start, name in modules if start < match.start()][-1]
            names.append(f"{module}.{match.group(1)}")
    return names


def read_points(path, per_instance, excluded, hierarchy=None):
    """Line and branch points per source file, once in each instance or once in the source.
    With hierarchy, only the instances under it count."""
    points = {}
    for fields, count in read_records(path):
        kind = fields.get("page", "").split("/")[0]
        if kind not in ("v_line", "v_branch"):
            continue
        if int(fields.get("l", 0)) in excluded.get(fields["f"], ()):
            continue
        if hierarchy and not fields.get("h", "").startswith(hierarchy):
            continue
        if not per_instance:
            fields.pop("h", None)
            fields["page"] = kind
        key = tuple(sorted(fields.items()))
        points[key] = max(points.get(key, 0), count)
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


def merge(runs, out, label):
    """Merge coverage data files into out/label.dat. Returns its path or None."""
    merged = os.path.join(out, f"{label}.dat")
    print(f"coverage: merging {len(runs)} runs into {label}.dat", flush=True)
    result = run(["verilator_coverage", "--write", merged] + runs, os.path.join(out, f"{label}_merge.log"))
    if result.returncode != 0 or not os.path.isfile(merged):
        print(f"coverage: merge failed, see {label}_merge.log")
        return None
    return merged


def listed_design_files():
    """Design files of the RTL file list, each of which must show coverage points."""
    with open(os.path.join(ROOT, DESIGN_PREFIX, "lsbf.f")) as handle:
        return [line.strip() for line in handle if line.strip().startswith(DESIGN_PREFIX)]


def file_table(merged, per_instance, excluded, out, view):
    """Rows (file, lines hit, lines, branches hit, branches) of the design, written to a table."""
    files = {name: data for name, data in read_points(merged, per_instance, excluded).items()
             if name.startswith(DESIGN_PREFIX)}
    rows = [(name, *data["v_line"], *data["v_branch"]) for name, data in sorted(files.items())]
    with open(os.path.join(out, f"files_{view}.txt"), "w") as table:
        table.write("file lines_hit lines branches_hit branches\n")
        for row in rows:
            table.write(" ".join(str(item) for item in row) + "\n")
    return rows


def print_rows(rows, view):
    """Print the lowest files and the totals. Returns the line and branch percentages."""
    ranked = sorted(rows, key=lambda row: (percent(row[1], row[2]), percent(row[3], row[4])))
    print(f"coverage: {view}, {LOWEST} lowest of {len(rows)} design files")
    for name, hit, total, branch_hit, branch_total in ranked[:LOWEST]:
        print(f"coverage:   {name}: lines {hit}/{total} ({percent(hit, total):.1f}%), "
              f"branches {branch_hit}/{branch_total} ({percent(branch_hit, branch_total):.1f}%)")
    figures = []
    for column, label in ((1, "lines"), (3, "branches")):
        hit = sum(row[column] for row in rows)
        total = sum(row[column + 1] for row in rows)
        figures.append(percent(hit, total) if total else 0.0)
        print(f"coverage: {view}, design {label} {hit}/{total} ({percent(hit, total):.1f}%)")
    return figures


def measure(runs, out, default_runs=(), target=None):
    """Merge the runs, print the figures and check the cover points. Returns the exit code.
    With a target, a figure below it or a cover point not hit fails."""
    os.makedirs(out, exist_ok=True)
    if not runs:
        print("coverage: no passed test to measure")
        return 1
    merged = merge(runs, out, "merged")
    if not merged:
        return 1

    # The tool's own summary over every file and instance
    result = run(["verilator_coverage", "--report", "summary", "--annotate",
                  os.path.join(out, "annotated"), merged], os.path.join(out, "report.log"))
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

    code = 0

    # Each point once in the source, over every build that ran: the figure the target applies to
    rows = file_table(merged, False, excluded, out, "source")
    # A file without points holds no statement in the parameter sets built, or only structure
    missing = sorted(set(listed_design_files()) - {row[0] for row in rows})
    for name in missing:
        print(f"coverage: {name} has no line or branch in the builds that ran")
    if not rows:
        print(f"coverage: no file under {DESIGN_PREFIX} in {merged}")
        return 1
    line_figure, branch_figure = print_rows(rows, "by source point over every build")
    file_table(merged, True, excluded, out, "instance")

    # Each point in each instance of the default build alone
    if default_runs:
        default = merge(list(default_runs), out, "default")
        if not default:
            return 1
        print_rows(file_table(default, True, excluded, out, "default_instance"),
                   "by instance of the default build")

    # Cover points
    hits = cover_points(merged)
    declared = declared_cover_points()
    with open(os.path.join(out, "cover_points.txt"), "w") as table:
        for name in declared:
            table.write(f"{name} {hits.get(name, 'absent')}\n")
    unhit = [name for name in declared if hits.get(name, 0) == 0]
    for name in declared:
        state = "absent from the data" if name not in hits else f"{hits[name]} hits"
        print(f"coverage: cover {name}: {state}")
    print(f"coverage: {len(declared) - len(unhit)} of {len(declared)} cover points hit")

    if target is not None:
        for label, figure in (("lines", line_figure), ("branches", branch_figure)):
            if figure < target:
                print(f"coverage: FAILED, design {label} {figure:.1f}% below {target}%")
                code = 1
        if unhit:
            print(f"coverage: FAILED, {len(unhit)} cover points not hit: {' '.join(unhit)}")
            code = 1
    print(f"coverage: per-file tables files_*.txt and cover_points.txt in {out}, "
          f"annotated sources in {os.path.join(out, 'annotated')}")
    return code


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
    default_runs = []
    for folder, log in zip(args.tests, args.passed):
        with open(log) as handle:
            passed = [match.group(1) for match in map(PASSED.match, handle) if match]
        for tag in passed:
            data = os.path.join(os.path.abspath(folder), tag, "coverage.dat")
            if not os.path.isfile(data):
                print(f"coverage: passed test {tag} left no {data}")
                return 1
            runs.append(data)
            if "_N_" not in tag:
                default_runs.append(data)
        print(f"coverage: {len(passed)} passed tests in {log}", flush=True)
    return measure(runs, args.out, default_runs)


if __name__ == "__main__":
    sys.exit(main())
