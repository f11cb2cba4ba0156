#!/usr/bin/env python3
# ============================================================================
# gen.py : one short accuracy run on 16 carriers
# ============================================================================

import json
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_targets  # noqa: E402


def main():
    with open(os.path.join(ROOT, "dv", "tests", "cases", "accuracy_top.json")) as handle:
        case = json.load(handle)
    rbd_targets.write_case(case, sys.argv[1])


if __name__ == "__main__":
    main()
