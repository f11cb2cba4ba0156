#!/usr/bin/env python3
# ============================================================================
# gen.py : longest QPSK 1/3 bursts near 1 dB with random offsets
# ============================================================================

import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_load  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_qpsk_long.json")


def main():
    scenario = rbd_load.write_case(CASE, sys.argv[1])
    for burst in scenario["bursts"]:
        print(f"terminal {burst['terminal']}: timing {burst['timing']:+.2f} symbols, "
              f"frequency {burst['freq']:+.4f} turns per symbol")


if __name__ == "__main__":
    main()
