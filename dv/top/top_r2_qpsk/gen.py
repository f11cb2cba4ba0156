#!/usr/bin/env python3
# ============================================================================
# gen.py : 16 long QPSK 1/3 bursts ending together
# ============================================================================

import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_load  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_r2_qpsk.json")


def main():
    scenario = rbd_load.write_case(CASE, sys.argv[1])
    print(f"{len(scenario['bursts'])} bursts")


if __name__ == "__main__":
    main()
