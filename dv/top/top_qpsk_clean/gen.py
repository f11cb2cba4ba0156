#!/usr/bin/env python3
# ============================================================================
# gen.py : clean QPSK rate 1/3 bursts on carrier 0
# ============================================================================

import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

SEED = 101
SLOT_SYMBOLS = 2700
PERIOD = 16  # clocks per sample at 3 Msym/s
RATE_ONE_THIRD = 2


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)

    # Slot 0 stays idle so the noise floor settles before the first window
    bursts = []
    for slot, payload_bytes in ((1, 32), (2, 192), (3, 32)):
        bursts.append({
            "carrier": 0,
            "slot": slot,
            "offset": int(rng.integers(16, 120)),
            "payload_bytes": payload_bytes,
            "modulation": "qpsk",
            "rate_index": RATE_ONE_THIRD,
            "timing": float(rng.uniform(-1.0, 1.0)),
            "freq": 0.0,
        })

    scenario = {
        "seed": SEED,
        "slot_clocks": 2 * PERIOD * SLOT_SYMBOLS,
        "slots": 4,
        "superframe_slots": 8,
        "carriers": [{"carrier": 0, "period": PERIOD, "amplitude": 256.0, "esn0_db": 30.0}],
        "bursts": bursts,
    }
    rbd_burst.write_scenario(scenario, out)


if __name__ == "__main__":
    main()
