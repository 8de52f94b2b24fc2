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
    cells = re.search(r"Number of cells:\s+([0-9]+)", text)
    start = re.search(r"^Startpoint (\S+)", text, re.M)
    end = re.search(r"^Endpoint (\S+)", text, re.M)
    if not (slack and tns and area and start and end):
        print("synth: the log lacks a timing or area report, so the run cannot be judged")
        return 1

    print(f"synth: worst setup slack {slack.group(1)} ps, total negative slack {tns.group(1)} ps")
    print(f"synth: area {area.group(1)} um2" + (f", {cells.group(1)} cells" if cells else ""))
    print(f"synth: critical path {start.group(1)} -> {end.group(1)}")
    if float(slack.group(1)) < 0:
        print("synth: FAILED, negative setup slack at 400 MHz")
        return 1
    print("synth: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
