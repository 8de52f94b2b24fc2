#!/usr/bin/env python3
"""Layout sign-off summary"""

import os
import re
import sys

PATTERNS = {
    "design": r"pnr: design (\S+)",
    "cells": r"pnr: cells (\d+) macros (\d+)",
    "routed": r"pnr: routed nets (\d+) of (\d+), unrouted (\d+)",
    "unrouted_net": r"pnr: unrouted net (\S+)",
    "drc": r"pnr: drc violations (\d+)",
    "slack": r"pnr: (WC|BC) (setup|hold) worst_slack (-?[0-9.]+) total_negative_slack (-?[0-9.]+)",
    "setup_path": r"pnr: setup path",
    "hold_path": r"pnr: hold path",
    "done": r"pnr: done",
}
EQUIV = r"equiv: (\S+) exit (\d+), (.+)$"


def read_report(path):
    """The unit's figures, or the reason why they cannot be judged."""
    found = {}
    slacks = {}
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.startswith("pnr:"):
                continue
            for key, pattern in PATTERNS.items():
                match = re.fullmatch(pattern, line)
                if match:
                    if key == "slack":
                        slacks[match.group(1), match.group(2)] = float(match.group(3))
                    found[key] = match.groups()
                    break
            else:
                return None, f"unparsed line '{line}'"
    missing = [key for key in PATTERNS if key not in found and key != "unrouted_net"]
    if len(slacks) != 4:
        missing.append("slack of each corner and check")
    if missing:
        return None, "no " + ", ".join(missing)
    return (found, slacks), None


def main():
    folder = sys.argv[1]
    failed = 0
    print(f"pnr: {'unit':<18}{'size':<32}{'cells':>8}{'macros':>7}{'unrouted':>9}{'DRC':>5}"
          f"{'WC setup':>10}{'WC hold':>9}{'BC setup':>10}{'BC hold':>9}  equivalence")
    for item in sys.argv[2:]:
        unit, _, size = item.partition(":")
        report = os.path.join(folder, unit, "report.log")
        equiv = os.path.join(folder, unit, "equiv.log")
        if not os.path.exists(report):
            print(f"pnr: {unit:<18}{size.replace(',', ' '):<32}no layout report")
            failed += 1
            continue
        figures, problem = read_report(report)
        if problem:
            print(f"pnr: {unit:<18}{size.replace(',', ' '):<32}report cannot be judged: {problem}")
            failed += 1
            continue
        found, slacks = figures
        verdict = "not run"
        proved = False
        if os.path.exists(equiv):
            with open(equiv) as handle:
                lines = [line.rstrip("\n") for line in handle]
            results = [re.fullmatch(EQUIV, line) for line in lines if line.startswith(f"equiv: {unit} exit")]
            if len(results) == 1 and results[0]:
                verdict = f"exit {results[0].group(2)}, {results[0].group(3)}"
                proved = results[0].group(2) == "0"
            else:
                verdict = "log cannot be judged"
        cells, macros = found["cells"]
        _, _, unrouted = found["routed"]
        drc = int(found["drc"][0])
        print(f"pnr: {unit:<18}{size.replace(',', ' '):<32}{cells:>8}{macros:>7}{unrouted:>9}{drc:>5}"
              f"{slacks['WC', 'setup']:>10.1f}{slacks['WC', 'hold']:>9.1f}"
              f"{slacks['BC', 'setup']:>10.1f}{slacks['BC', 'hold']:>9.1f}  {verdict}")
        if int(unrouted) or drc or min(slacks.values()) < 0 or not proved:
            failed += 1
    if failed:
        print(f"pnr: FAILED, {failed} of {len(sys.argv) - 2} units miss sign-off")
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
