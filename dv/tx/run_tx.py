#!/usr/bin/env python3
"""Run the transmit bench, through the common unit bench runner"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import units  # noqa: E402

if __name__ == "__main__":
    sys.exit(units.main(["--bench", "tx"] + sys.argv[1:]))
