#!/usr/bin/env python3
# ============================================================================
# gen.py : empty slots between bursts on carrier 0
# ============================================================================

import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

SEED = 303
SLOT_SYMBOLS = 700
PERIOD = 16
RATE_ONE_THIRD = 2
ESN0_DB = 6.0
AMPLITUDE = 256.0
STRONG_AMPLITUDE = 512.0  # 6 dB above the others
BURST_SYMBOLS = 498  # 32 bytes at rate 1/3


def entry(slot, offset, present, amplitude=AMPLITUDE, timing=0.0):
    return {
        "carrier": 0,
        "slot": slot,
        "offset": offset,
        "payload_bytes": 32,
        "modulation": "qpsk",
        "rate_index": RATE_ONE_THIRD,
        "amplitude": amplitude,
        "timing": timing,
        "present": present,
    }


def main():
    out = sys.argv[1]

    # Slot 3 ends with a strong burst one symbol before the empty slot 4
    # entry, whose window then spans the burst's data tail.
    tail_offset = SLOT_SYMBOLS - BURST_SYMBOLS - 1
    bursts = [
        entry(1, 60, True, timing=0.4),
        entry(2, 60, False),
        entry(3, tail_offset, True, amplitude=STRONG_AMPLITUDE),
        entry(4, 0, False),
        entry(5, 100, False),
    ]
    scenario = {
        "seed": SEED,
        "slot_clocks": 2 * PERIOD * SLOT_SYMBOLS,
        "slots": 6,
        "superframe_slots": 8,
        "carriers": [{"carrier": 0, "period": PERIOD, "amplitude": AMPLITUDE, "esn0_db": ESN0_DB}],
        "bursts": bursts,
    }
    rbd_burst.write_scenario(scenario, out)


if __name__ == "__main__":
    main()
