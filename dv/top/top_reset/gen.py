#!/usr/bin/env python3
# ============================================================================
# gen.py : bursts around a reset in mid-traffic
# ============================================================================

import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

SEED = 505
SLOT_SYMBOLS = 700
PERIOD = 16
SUPERFRAME_SLOTS = 4
RATE_ONE_THIRD = 2

# Plan 0 runs before the reset, which falls inside the slot 1 burst. Plan 1
# is loaded after the reset and runs in superframe 1.
PLANS = ((0, 1, 40), (0, 2, 40), (1, 5, 80))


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
        "slots": 2 * SUPERFRAME_SLOTS,
        "superframe_slots": SUPERFRAME_SLOTS,
        "carriers": [{"carrier": 0, "period": PERIOD, "amplitude": 256.0, "esn0_db": 20.0}],
        "bursts": bursts,
    }
    rbd_burst.write_scenario(scenario, out)


if __name__ == "__main__":
    main()
