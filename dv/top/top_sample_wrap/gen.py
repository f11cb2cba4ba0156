#!/usr/bin/env python3
# ============================================================================
# gen.py : stimulus and sample counts that wrap within the run
# ============================================================================

import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "gen"))

import rbd_recovery  # noqa: E402

COUNT_MODULUS = 1 << 32

# The ring word (4 samples) and the floor checkpoint (64 samples) must fall
# on the same samples as in the model
COUNT_ALIGNMENT = 64

if __name__ == "__main__":
    name = os.path.basename(HERE)
    out = sys.argv[1]
    rbd_recovery.run_case(name, out)

    # Count of each carrier's first sample, so that sample wrap_sample
    # has count 0
    with open(os.path.join(ROOT, "tests", "cases", name + ".json")) as handle:
        scenario = json.load(handle)
    with open(os.path.join(out, "counts.txt"), "w") as handle:
        handle.write(f"{len(scenario['carriers'])}\n")
        for carrier in scenario["carriers"]:
            if carrier["wrap_sample"] % COUNT_ALIGNMENT != 0:
                raise ValueError(f"carrier {carrier['carrier']}: wrap sample not a multiple of {COUNT_ALIGNMENT}")
            handle.write(f"{carrier['carrier']} {(COUNT_MODULUS - carrier['wrap_sample']) % COUNT_MODULUS:08x}\n")
