#!/usr/bin/env python3
"""Run the solver bench (tests) or the reciprocal bench (recip), through the common unit bench runner"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import units  # noqa: E402

if __name__ == "__main__":
    argv = sys.argv[1:]
    modes = [item for item in argv if item in ("tests", "recip")]
    if len(modes) != 1:
        sys.exit("run_solver: give exactly one of 'tests [names]' or 'recip'")
    argv.remove(modes[0])
    sys.exit(units.main(["--bench", "solver" if modes[0] == "tests" else "recip"] + argv))
