#!/usr/bin/env python3
"""Synthesis summary of the stitched top level or of one unit"""

import os
import re
import sys

MEMORY_LIMIT = 4096

RESULTS = re.compile(r"^synth: results\n(?:Note: .*\n)*cells (\d+)\nregisters (\d+)\narea ([0-9.]+)\nworst slack (\S+)\n"
                     r"total negative slack (\S+)\n(?:slacks are by ideal clocks .*\n)?"
                     r"cpu ([0-9.]+) s\npeak memory (\d+) MB$", re.M)
ESTIMATE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
                      r"the clock of (\d+) ps is (met|missed) (?:with|by) (-?[0-9.]+) ps")
UNIT = re.compile(r"synth: unit (\S+) module (\S+)")
ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?[0-9.]+), from (\S+)")
NO_RESET = re.compile(r"^synth: paths not from rst_n\nworst slack (-?[0-9.]+)\ntns (-?[0-9.]+)\n", re.M)
OWN_LINES = (
    r"synth: reading \d+ cell libraries and \d+ macro libraries",
    r"synth: reading \d+ sources, top \S+ .*",
    r"synth: linking \S+ from \d+ netlists",
    r"synth: synthesizing",
    r"synth: results",
    r"synth: endpoints",
    r"synth: critical paths",
    r"synth: paths not from rst_n",
    r"synth: done",
    UNIT.pattern,
)


def read(path):
    if not os.path.exists(path):
        raise ValueError(f"{path} is missing")
    with open(path) as handle:
        return handle.read()


def check_lines(path, text):
    """Every line of the scripts' own must be understood."""
    for line in text.splitlines():
        if line.startswith("synth:") and not any(re.fullmatch(p, line) for p in OWN_LINES):
            raise ValueError(f"{path}: unparsed line '{line}'")
    for section in ("synth: results", "synth: critical paths", "synth: done"):
        if section not in text:
            raise ValueError(f"{path}: no '{section}' section")


def unit_figures(path):
    """Cells, registers, area, own ideal-clock slack and layout estimate of one synthesis run."""
    text = read(path)
    check_lines(path, text)
    results = RESULTS.search(text)
    estimate = ESTIMATE.search(text)
    if not (results and estimate):
        raise ValueError(f"{path}: no results or no layout estimate")
    cells, registers, area, worst, total, cpu, memory = results.groups()
    _, _, _, period, verdict, margin = estimate.groups()
    estimate_slack = float(margin) if verdict == "met" else -abs(float(margin))
    arrays = [(module, array, int(bits)) for module, array, bits in
              re.findall(r"^(lsbf_\w+) (\S+): .*= (\d+) bits", text, re.M) if int(bits) > MEMORY_LIMIT]
    return {"cells": int(cells), "registers": int(registers), "area": float(area),
            "worst": worst, "estimate": estimate_slack, "period": period, "cpu": float(cpu),
            "memory": int(memory), "arrays": arrays}


def show_arrays(figures):
    for module, array, bits in figures["arrays"]:
        print(f"synth: {module} {array} holds {bits} bits in registers, past the "
              f"{MEMORY_LIMIT}-bit limit of the RAM wrappers")


def one_unit(path):
    figures = unit_figures(path)
    text = read(path)
    paths = text.split("synth: critical paths", 1)[1]
    start = re.search(r"^Startpoint ([^\s,]+)", paths, re.M)
    end = re.search(r"^Endpoint (\S+), slack", paths, re.M)
    if not (start and end):
        raise ValueError(f"{path}: no critical path")
    print(f"synth: {figures['cells']} cells, {figures['registers']} registers, area {figures['area']:.0f} um2")
    print(f"synth: layout estimate at {figures['period']} ps with the setup margin: "
          f"slack {figures['estimate']:+.1f} ps")
    print(f"synth: ideal clocks, no buffering, against the clock itself: worst setup slack "
          f"{float(figures['worst']):+.1f} ps")
    print(f"synth: critical path {start.group(1)} -> {end.group(1)}")
    show_arrays(figures)
    return 0


def stitched(folder):
    timing_path = os.path.join(folder, "timing.log")
    text = read(timing_path)
    check_lines(timing_path, text)
    results = RESULTS.search(text)
    units = [UNIT.fullmatch(line) for line in text.splitlines() if line.startswith("synth: unit ")]
    listing = text.split("synth: endpoints", 1)
    if None in units:
        raise ValueError(f"{timing_path}: unparsed unit line")
    if not (results and units and len(listing) == 2 and "synth: critical paths" in listing[1]):
        raise ValueError(f"{timing_path}: no results, units or endpoint list")
    listing = listing[1].split("synth: critical paths", 1)[0]
    endpoints = [ENDPOINT.fullmatch(line.strip()) for line in listing.splitlines() if line.startswith("Endpoint")]
    if not endpoints or None in endpoints:
        raise ValueError(f"{timing_path}: unparsed or empty endpoint list")
    cells, registers, area, worst, total, cpu, memory = results.groups()

    # Gather the unit runs
    figures = {}
    for match in units:
        instance, module = match.groups()
        figures[instance] = unit_figures(os.path.join(folder, module, "synth.log"))
    figures["top"] = unit_figures(os.path.join(folder, "lsbf_top", "synth.log"))
    print(f"synth: stitched netlist {int(cells):,} cells, {int(registers):,} registers, "
          f"area {float(area):.0f} um2")

    # Sort the endpoints by unit, with the paths between units apart from those inside one
    def unit_of(name):
        prefix = name.split("/", 1)[0]
        return prefix if "/" in name and prefix in figures else "top"

    by_unit = {instance: {"count": 0, "worst": None, "path": "", "total": 0.0, "failing": 0, "crossing": 0}
               for instance in figures}
    failing = []
    for match in endpoints:
        end, slack, start = match.groups()
        slack = float(slack)
        unit = by_unit[unit_of(end)]
        unit["count"] += 1
        if unit["worst"] is None or slack < unit["worst"]:
            unit["worst"] = slack
            unit["path"] = f"{start} -> {end}"
        if slack < 0:
            unit["total"] += slack
            unit["failing"] += 1
            unit["crossing"] += unit_of(start) != unit_of(end)
            failing.append((slack, start, end))
    print(f"synth: ideal clocks at the slow corner against the clock itself: worst setup slack "
          f"{float(worst):+.1f} ps, total negative slack {float(total):.1f} ps, "
          f"{len(failing)} of {len(endpoints)} endpoints failing")
    print(f"synth: largest unit run {max(run['memory'] for run in figures.values())} MB, "
          f"{sum(run['cpu'] for run in figures.values()):.0f} s of CPU in all; "
          f"stitched timing {memory} MB, {cpu} s")

    # Tabulate the units
    print(f"synth: {'unit':<16}{'cells':>10}{'registers':>11}{'area um2':>11}{'alone est':>10}"
          f"{'alone WNS':>10}{'WNS ps':>10}{'TNS ps':>12}{'failing':>9}{'crossing':>9}  worst path")
    for instance, unit in by_unit.items():
        run = figures[instance]
        shown = "none" if unit["worst"] is None else f"{unit['worst']:+.1f}"
        print(f"synth: {instance:<16}{run['cells']:>10}{run['registers']:>11}{run['area']:>11.0f}"
              f"{run['estimate']:>+10.0f}{float(run['worst']):>+10.1f}{shown:>10}{unit['total']:>12.1f}"
              f"{unit['failing']:>9}{unit['crossing']:>9}  {unit['path']}")

    # Name every failing path, grouped by register words, worst first
    def word(name):
        return re.sub(r"\[\d+\]", "[*]", re.sub(r"\$_\w+_/", "/", name))

    groups = {}
    for slack, start, end in sorted(failing):
        key = (word(start), word(end))
        count, worst_slack = groups.get(key, (0, slack))
        groups[key] = (count + 1, worst_slack)
    for (start, end), (count, worst_slack) in groups.items():
        print(f"synth: failing {worst_slack:>8.1f} ps {count:>4} endpoints  {start} -> {end}")
    for run in figures.values():
        show_arrays(run)

    # Give the paths that do not start at the reset port apart
    no_reset = NO_RESET.search(text)
    if not no_reset:
        raise ValueError(f"{timing_path}: no timing of the paths not from rst_n")
    no_reset_path = re.search(r"^Startpoint ([^\s,]+).*?^\s+\S+\s+arrival at (\S+)",
                              text.split("synth: paths not from rst_n", 1)[1], re.M | re.S)
    if not no_reset_path:
        raise ValueError(f"{timing_path}: no critical path of the paths not from rst_n")
    print(f"synth: paths not from rst_n: worst setup slack {float(no_reset.group(1)):+.1f} ps, "
          f"total negative slack {float(no_reset.group(2)):.1f} ps, "
          f"{no_reset_path.group(1)} -> {no_reset_path.group(2)}")

    if float(worst) < 0:
        print("synth: FAILED, the stitched netlist misses the clock with ideal clocks")
        return 1
    print("synth: passed")
    return 0


def main():
    try:
        if sys.argv[1] == "--unit":
            return one_unit(sys.argv[2])
        return stitched(sys.argv[1])
    except ValueError as error:
        print(f"synth: {error}, so the run cannot be judged")
        return 1


if __name__ == "__main__":
    sys.exit(main())
