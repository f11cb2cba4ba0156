#!/usr/bin/env python3
# ============================================================================
# gen.py : bursts on every carrier around a reset
# ============================================================================

import json
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_output_stream.json")
MODULATIONS = ("qpsk", "8psk", "16apsk")


def shortest_rate(payload_bytes, modulation, longest):
    """Lowest code rate whose burst fits, or None."""
    for rate_index in range(len(rbd_burst.RATES)):
        symbols = rbd_burst.data_symbols_for(payload_bytes, rate_index, rbd_burst.QM[modulation])
        if rbd_burst.burst_length(symbols) <= longest:
            return rate_index
    return None


def main():
    out = sys.argv[1]
    with open(CASE) as handle:
        case = json.load(handle)
    rng = np.random.default_rng(case["seed"])
    low, high = case["payload_bytes"]

    # Payload sizes mostly off a multiple of 8, so most last beats are partial
    bursts = []
    for slot, plan in case["burst_slots"]:
        for carrier in range(case["carriers"]):
            modulation = MODULATIONS[(carrier + slot) % len(MODULATIONS)]
            payload_bytes = int(rng.integers(low, high + 1))
            rate_index = shortest_rate(payload_bytes, modulation, case["longest_burst"])
            while rate_index is None:
                payload_bytes -= 8
                rate_index = shortest_rate(payload_bytes, modulation, case["longest_burst"])
            bursts.append({
                "carrier": carrier,
                "slot": slot,
                "offset": case["first_offset"] + case["offset_step"] * carrier,
                "payload_bytes": payload_bytes,
                "modulation": modulation,
                "rate_index": rate_index,
                "plan": plan,
            })

    scenario = {
        "seed": case["seed"],
        "slot_clocks": 2 * case["period"] * case["slot_symbols"],
        "slots": case["slots"],
        "superframe_slots": case["superframe_slots"],
        "carriers": [{"carrier": carrier, "period": case["period"], "amplitude": case["amplitude"],
                      "esn0_db": case["esn0_db"]} for carrier in range(case["carriers"])],
        "bursts": bursts,
    }
    rbd_burst.write_scenario(scenario, out)


if __name__ == "__main__":
    main()
