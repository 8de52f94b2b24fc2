#!/usr/bin/env python3
"""Synthesis log summary"""

import re
import sys

MEMORY_LIMIT = 4096


def module_stats(text):
    """Cells, registers, macros and area of each module in the cell report."""
    stats = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name, _, body = block.partition(" ===")
        total = re.search(r"^\s*(\d+)\s+([0-9.]+) cells$", body, re.M)
        if not total:
            continue
        registers = sum(int(count) for count, cell in
                        re.findall(r"^\s*(\d+)\s+[0-9.]+\s+(\S*DFF\S*)$", body, re.M))
        macros = sum(int(count) for count, cell in
                     re.findall(r"^\s*(\d+)\s+[0-9.]+\s+(fake\S+)$", body, re.M))
        stats[name.strip()] = (int(total.group(1)), registers, macros, float(total.group(2)))
    return stats


def main():
    path = sys.argv[1]
    with open(path) as handle:
        text = handle.read()

    # Find the whole-design figures
    results = re.search(r"^cells (\d+)\nregisters (\d+)\narea ([0-9.]+)\nworst slack (\S+)\n"
                        r"total negative slack (\S+)", text, re.M)
    estimate = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
                         r"the clock of (\d+) ps is (met|missed) (?:with|by) (-?[0-9.]+) ps", text)
    hold = re.search(r"^synth: hold slack\n(.+)$", text, re.M)
    units = re.findall(r"^synth: unit (\S+) module (\S+) endpoints (\d+) setup_wns (\S+) "
                       r"setup_tns (\S+)$", text, re.M)
    worst_paths = text.split("synth: critical paths", 1)[-1]
    start = re.search(r"^Startpoint ([^\s,]+)", worst_paths, re.M)
    end = re.search(r"^Endpoint (\S+), slack", worst_paths, re.M)
    stats = module_stats(text)
    if not (results and estimate and hold and units and start and end and stats and "synth: critical paths" in text
            and "synth: done" in text):
        print("synth: the log lacks a timing, area or unit report, so the run cannot be judged")
        return 1

    cells, registers, area, worst, total = results.groups()
    _, _, _, period, verdict, margin = estimate.groups()
    estimate_slack = float(margin) if verdict == "met" else -abs(float(margin))
    print(f"synth: {cells} cells, {registers} registers, area {float(area):.0f} um2")
    print(f"synth: layout estimate at {period} ps: slack {estimate_slack:+.1f} ps")
    print(f"synth: ideal clocks, no buffering: worst setup slack {float(worst):+.1f} ps, "
          f"total negative slack {float(total):.1f} ps")
    print(f"synth: hold: {hold.group(1)}")
    print(f"synth: critical path {start.group(1)} -> {end.group(1)}")

    # Tabulate the units
    print(f"synth: {'unit':<16}{'cells':>10}{'registers':>11}{'macros':>8}{'area um2':>11}"
          f"{'setup WNS ps':>14}{'setup TNS ps':>14}")
    missing = []
    for instance, module, count, unit_worst, unit_total in units:
        if module not in stats:
            missing.append(module)
            continue
        unit_cells, unit_registers, unit_macros, unit_area = stats[module]
        shown = "none" if unit_worst == "none" else f"{float(unit_worst):+.1f}"
        print(f"synth: {instance:<16}{unit_cells:>10}{unit_registers:>11}{unit_macros:>8}"
              f"{unit_area:>11.0f}{shown:>14}{float(unit_total):>14.1f}")
    if missing:
        print(f"synth: no cell report for {' '.join(missing)}, so the run cannot be judged")
        return 1

    # Name the arrays built from registers past the wrapper's limit
    for module, array, bits in re.findall(r"^(lsbf_\w+) (\S+): .*= (\d+) bits", text, re.M):
        if int(bits) > MEMORY_LIMIT:
            print(f"synth: {module} {array} holds {bits} bits in registers, past the "
                  f"{MEMORY_LIMIT}-bit limit of the RAM wrappers")

    if estimate_slack < 0:
        print("synth: FAILED, the layout estimate misses 400 MHz")
        return 1
    print("synth: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
