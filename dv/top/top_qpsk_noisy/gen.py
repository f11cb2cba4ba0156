#!/usr/bin/env python3
# ============================================================================
# gen.py : QPSK rate 1/3 bursts at 3 dB with offsets
# ============================================================================

import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

SEED = 202
SLOT_SYMBOLS = 2700
PERIOD = 16
RATE_ONE_THIRD = 2
ESN0_DB = 3.0
TIMING_LIMIT = 7.5  # symbols, inside the 8-symbol search window
FREQ_LIMIT = 0.05  # of the symbol rate


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(SEED)

    bursts = []
    for slot, payload_bytes in ((1, 32), (2, 192), (3, 32), (4, 192)):
        bursts.append({
            "carrier": 0,
            "slot": slot,
            "offset": int(rng.integers(16, 120)),
            "payload_bytes": payload_bytes,
            "modulation": "qpsk",
            "rate_index": RATE_ONE_THIRD,
            "timing": float(rng.uniform(-TIMING_LIMIT, TIMING_LIMIT)),
            "freq": float(rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)),
        })

    scenario = {
        "seed": SEED,
        "slot_clocks": 2 * PERIOD * SLOT_SYMBOLS,
        "slots": 5,
        "superframe_slots": 8,
        "carriers": [{"carrier": 0, "period": PERIOD, "amplitude": 256.0, "esn0_db": ESN0_DB}],
        "bursts": bursts,
    }
    rbd_burst.write_scenario(scenario, out)


if __name__ == "__main__":
    main()
