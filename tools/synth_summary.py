#!/usr/bin/env python3
"""Synthesis summary of the stitched top level or of one unit"""

import os
import re
import sys

MEMORY_LIMIT = 4096
SHOWN_ENDPOINTS = 200

RESULTS = re.compile(r"^synth: results\ncells (\d+)\nregisters (\d+)\narea ([0-9.]+)\nworst slack (\S+)\n"
                     r"total negative slack (\S+)\ncpu ([0-9.]+) s\npeak memory (\d+) MB$", re.M)
ESTIMATE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
                      r"the clock of (\d+) ps is (met|missed) (?:with|by) (-?[0-9.]+) ps")
UNIT = re.compile(r"synth: unit (\S+) module (\S+) endpoints (\d+)")
UNIT_PATH = re.compile(r"^synth: unit (\S+) setup path\n(?:(?:Note|Warning): .*\n)*Endpoint \S+, slack (-?[0-9.]+)$", re.M)
ENDPOINT = re.compile(r"Endpoint (\S+), slack (-?[0-9.]+), from (\S+)")
OWN_LINES = (
    r"synth: reading \d+ cell libraries and \d+ macro libraries",
    r"synth: reading \d+ sources, top \S+ .*",
    r"synth: linking \S+ from \d+ netlists",
    r"synth: synthesizing",
    r"synth: results",
    r"synth: unit \S+ setup path",
    r"synth: failing endpoints",
    r"synth: critical paths",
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
    units = [UNIT.fullmatch(line) for line in text.splitlines() if line.startswith("synth: unit ")
             and "setup path" not in line]
    if None in units:
        raise ValueError(f"{timing_path}: unparsed unit line")
    failing = text.split("synth: failing endpoints", 1)
    if not (results and units and len(failing) == 2):
        raise ValueError(f"{timing_path}: no results, unit slacks or failing endpoints")
    failing = failing[1].split("synth: critical paths", 1)[0]
    endpoints = [ENDPOINT.fullmatch(line.strip()) for line in failing.splitlines() if line.startswith("Endpoint")]
    cells, registers, area, worst, total, cpu, memory = results.groups()

    # Gather the unit runs
    figures = {}
    for match in units:
        instance, module = match.group(1), match.group(2)
        if instance != "top":
            figures[module] = unit_figures(os.path.join(folder, module, "synth.log"))
    top = unit_figures(os.path.join(folder, "lsbf_top", "synth.log"))
    runs = list(figures.values()) + [top]
    print(f"synth: stitched netlist {int(cells):,} cells, {int(registers):,} registers, "
          f"area {float(area):.0f} um2")
    print(f"synth: ideal clocks at the slow corner against the clock itself: worst setup slack "
          f"{float(worst):+.1f} ps, total negative slack {float(total):.1f} ps, "
          f"{len(endpoints)} failing endpoints")
    print(f"synth: largest unit run {max(run['memory'] for run in runs)} MB, "
          f"{sum(run['cpu'] for run in runs):.0f} s of CPU in all; stitched timing {memory} MB, {cpu} s")

    # Sum the failing endpoints by unit, with the paths between units apart from those inside one
    if None in endpoints:
        raise ValueError(f"{timing_path}: unparsed failing endpoint")
    worst_by_unit = dict(UNIT_PATH.findall(text))
    instances = {match.group(1) for match in units}
    failing_by_unit = {}
    for match in endpoints:
        end, slack, start = match.groups()
        end_unit = end.split("/")[0] if "/" in end else "top"
        start_unit = start.split("/")[0] if "/" in start else "top"
        if end_unit not in instances:
            end_unit = "top"
        if start_unit not in instances:
            start_unit = "top"
        count, total, crossing = failing_by_unit.get(end_unit, (0, 0.0, 0))
        failing_by_unit[end_unit] = (count + 1, total + float(slack), crossing + (start_unit != end_unit))
    print(f"synth: {'unit':<16}{'cells':>10}{'registers':>11}{'area um2':>11}{'alone est':>10}"
          f"{'alone WNS':>10}{'WNS ps':>10}{'TNS ps':>12}{'failing':>9}{'crossing':>9}")
    for match in units:
        instance, module, count = match.groups()
        run = top if instance == "top" else figures[module]
        if int(count) and instance not in worst_by_unit:
            raise ValueError(f"{timing_path}: no setup path of {instance}")
        shown = f"{float(worst_by_unit[instance]):+.1f}" if instance in worst_by_unit else "none"
        failed, total, crossing = failing_by_unit.get(instance, (0, 0.0, 0))
        print(f"synth: {instance:<16}{run['cells']:>10}{run['registers']:>11}{run['area']:>11.0f}"
              f"{run['estimate']:>+10.0f}{float(run['worst']):>+10.1f}{shown:>10}{total:>12.1f}"
              f"{failed:>9}{crossing:>9}")

    # Name every failing endpoint
    for match in endpoints[:SHOWN_ENDPOINTS]:
        end, slack, start = match.groups()
        print(f"synth: failing {slack:>8} ps  {start} -> {end}")
    if len(endpoints) > SHOWN_ENDPOINTS:
        print(f"synth: {len(endpoints) - SHOWN_ENDPOINTS} more failing endpoints in {timing_path}")
    for run in runs:
        show_arrays(run)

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
