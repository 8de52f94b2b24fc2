#!/usr/bin/env python3
"""Summarize a synthesis log: worst setup slack, total negative slack, area and critical path."""

import re
import sys


def main():
    path = sys.argv[1]
    with open(path) as handle:
        text = handle.read()

    slack = re.search(r"^worst slack (-?[0-9.]+)", text, re.M)
    tns = re.search(r"^tns (-?[0-9.]+)", text, re.M)
    area = re.search(r"^area ([0-9.]+)", text, re.M)
    estimate = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
                         r"the clock of (\d+) ps is (met|missed) (?:with|by) (-?[0-9.]+) ps", text)
    start = re.search(r"^Startpoint (\S+)", text, re.M)
    end = re.search(r"^Endpoint (\S+)", text, re.M)
    if not (slack and tns and area and start and end and estimate):
        print("synth: the log lacks a timing or area report, so the run cannot be judged")
        return 1

    cells_est, registers, _, period, verdict, margin = estimate.groups()
    estimate_slack = float(margin) if verdict == "met" else -abs(float(margin))
    print(f"synth: {cells_est} cells, {registers} registers")
    print(f"synth: layout estimate at {period} ps: slack {estimate_slack:+.1f} ps")
    print(f"synth: netlist with ideal clocks and no buffering: worst setup slack {slack.group(1)} ps, "
          f"total negative slack {tns.group(1)} ps")
    print(f"synth: area {area.group(1)} um2")
    print(f"synth: critical path with ideal clocks {start.group(1)} -> {end.group(1)}")
    if estimate_slack < 0:
        print("synth: FAILED, the layout estimate misses 400 MHz")
        return 1
    print("synth: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
