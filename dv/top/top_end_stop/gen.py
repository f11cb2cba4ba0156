#!/usr/bin/env python3
# ============================================================================
# gen.py : carriers that stop a few samples after their burst
# ============================================================================

import json
import math
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "gen"))

import rbd_burst  # noqa: E402
import rbd_recovery  # noqa: E402


def scenario_of(case):
    """Carrier and burst levels from the noise power and each burst's Es/N0,
    and each carrier's stream cut `stop_after_burst` samples after the last
    sample of its one burst."""
    scenario = json.loads(json.dumps(case))
    for carrier in scenario["carriers"]:
        # Reference amplitude at 0 dB, whose noise has the given power
        carrier["amplitude"] = math.sqrt(carrier["noise_power"]) * rbd_burst.shaped_rms()
        carrier["esn0_db"] = 0.0
    carriers = {carrier["carrier"]: carrier for carrier in scenario["carriers"]}

    for burst in scenario["bursts"]:
        carrier = carriers[burst["carrier"]]
        burst["amplitude"] = carrier["amplitude"] * 10 ** (burst["esn0_db"] / 20)
        slot_symbols = scenario["slot_clocks"] // (rbd_burst.SAMPLES_PER_SYMBOL * carrier["period"])
        start = rbd_burst.SAMPLES_PER_SYMBOL * (burst["slot"] * slot_symbols + burst["offset"] + burst["timing"])
        if start != int(start):
            raise ValueError(f"burst of carrier {burst['carrier']} starts between samples")
        last = int(start) + rbd_burst.SAMPLES_PER_SYMBOL * rbd_burst.burst_length(burst["data_symbols"]) - 1
        if "samples" in carrier:
            raise ValueError(f"carrier {burst['carrier']} has more than one burst")
        carrier["samples"] = last + 1 + carrier["stop_after_burst"]
    return scenario


if __name__ == "__main__":
    with open(os.path.join(ROOT, "tests", "cases", os.path.basename(HERE) + ".json")) as handle:
        rbd_recovery.write_scenario(scenario_of(json.load(handle)), sys.argv[1])
