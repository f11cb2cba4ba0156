#!/usr/bin/env python3
# ============================================================================
# gen.py : random mixed plan on 16 carriers over two superframes
# ============================================================================

import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402
import rbd_load  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_mixed.json")
MODES = len(rbd_load.MODULATIONS) * len(rbd_burst.RATES)


def main():
    scenario = rbd_load.write_case(CASE, sys.argv[1])
    modes = {(burst["modulation"], burst["rate_index"]) for burst in scenario["bursts"]}
    if len(modes) != MODES:
        sys.exit(f"the plan covers {len(modes)} of {MODES} modes")
    sizes = [burst["payload_bytes"] for burst in scenario["bursts"]]
    print(f"{len(scenario['bursts'])} bursts, {len(modes)} modes, {min(sizes)} to {max(sizes)} bytes")


if __name__ == "__main__":
    main()
