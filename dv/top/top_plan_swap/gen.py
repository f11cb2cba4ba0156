#!/usr/bin/env python3
# ============================================================================
# gen.py : three plans swapped in turn on carrier 0
# ============================================================================

import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

SEED = 404
SLOT_SYMBOLS = 700
PERIOD = 16
SUPERFRAME_SLOTS = 3
RATE_ONE_THIRD = 2

# Plan 0 (two entries) runs in superframe 0 and plan 1 (one entry) in
# superframe 1. Superframe 2 runs an empty plan, so its slots carry no burst.
PLANS = ((0, 1, 60), (0, 2, 90), (1, 4, 60))


def main():
    out = sys.argv[1]
    bursts = []
    for plan, slot, offset in PLANS:
        bursts.append({
            "carrier": 0,
            "slot": slot,
            "offset": offset,
            "payload_bytes": 32,
            "modulation": "qpsk",
            "rate_index": RATE_ONE_THIRD,
            "plan": plan,
        })
    scenario = {
        "seed": SEED,
        "slot_clocks": 2 * PERIOD * SLOT_SYMBOLS,
        "slots": 3 * SUPERFRAME_SLOTS,
        "superframe_slots": SUPERFRAME_SLOTS,
        "carriers": [{"carrier": 0, "period": PERIOD, "amplitude": 256.0, "esn0_db": 20.0}],
        "bursts": bursts,
    }
    rbd_burst.write_scenario(scenario, out)


if __name__ == "__main__":
    main()
