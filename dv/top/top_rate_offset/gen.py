#!/usr/bin/env python3
# ============================================================================
# gen.py : long bursts with symbol rate offsets
# ============================================================================

import json
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_load  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_rate_offset.json")


def main():
    out = sys.argv[1]
    scenario = rbd_load.write_case(CASE, out)

    # Rate offset of each terminal, read by the testbench
    with open(os.path.join(out, "bursts.json")) as handle:
        records = json.load(handle)["bursts"]
    with open(os.path.join(out, "rate_ppm.txt"), "w") as handle:
        handle.write(f"{len(records)}\n")
        for record in records:
            handle.write(f"{record['terminal']} {int(round(record['rate_ppm']))}\n")
    print(f"{len(scenario['bursts'])} bursts")


if __name__ == "__main__":
    main()
