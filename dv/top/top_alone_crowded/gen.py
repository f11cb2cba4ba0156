#!/usr/bin/env python3
# ============================================================================
# gen.py : one burst alone, then the same samples among 15 others
# ============================================================================

import copy
import json
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_alone_crowded.json")


def main():
    out = sys.argv[1]
    with open(CASE) as handle:
        case = json.load(handle)
    rng = np.random.default_rng(case["seed"])

    # Crowded run: the same burst shape on every carrier, no timing offset
    # except on the watched carrier, so that the bursts end together
    watched = case["watched"]
    bursts = []
    for carrier in case["carriers"]:
        number = carrier["carrier"]
        burst = dict(case["burst"], carrier=number, terminal=case["first_crowded_terminal"] + number)
        if number == watched["carrier"]:
            burst.update(timing=watched["timing"], freq=watched["freq"])
        else:
            burst["freq"] = float(rng.uniform(-case["freq_limit"], case["freq_limit"]))
        bursts.append(burst)
    scenario = {key: case[key] for key in ("seed", "slot_clocks", "slots", "superframe_slots", "carriers")}
    scenario["bursts"] = bursts
    carriers, built, streams = rbd_burst.build_scenario(scenario)
    rbd_burst.write_built(scenario, carriers, built, streams, os.path.join(out, "crowded"))

    # Alone run: the watched carrier's stream and burst only, under its own
    # terminal
    number = watched["carrier"]
    own = [(c, copy.copy(burst)) for c, burst in built if c == number]
    own[0][1].terminal = case["alone_terminal"]
    alone = dict(scenario, carriers=[c for c in case["carriers"] if c["carrier"] == number],
                 bursts=[dict(bursts[number], terminal=case["alone_terminal"])])
    rbd_burst.write_built(alone, {number: carriers[number]}, own, {number: streams[number]},
                          os.path.join(out, "alone"))
    print(f"{len(built)} crowded bursts of {built[0][1].length} symbols, watched carrier {number}")


if __name__ == "__main__":
    main()
