#!/usr/bin/env python3
# ============================================================================
# gen.py : one clean burst on each of 16 carriers
# ============================================================================

import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_load  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_norm_one.json")

if __name__ == "__main__":
    rbd_load.write_case(CASE, sys.argv[1])
