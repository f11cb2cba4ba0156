#!/usr/bin/env python3
# ============================================================================
# gen.py : burst windows for the receive chain model
# ============================================================================

import os
import shutil
import sys

import numpy as np
import py3gpp.codes

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

SEED = 4242
SLOT_SYMBOLS = 4400
OFFSET = 40
AMPLITUDE = 256.0
MARGIN = 24
WINDOW_EARLY = 2 * 8 + MARGIN
MODULATION_CODE = {"qpsk": 0, "8psk": 1, "16apsk": 2}
OUTCOME = {"decoded": 0, "no_burst": 3}

# ============================================================================
# Cases: modulation, rate index, payload bytes, Es/N0 dB, expected outcome
# ============================================================================
# Timing offsets are drawn within +-7.75 symbols and frequency offsets
# within +-5% of the symbol rate.

CASES = [
    ("qpsk", 2, 32, 20.0, "decoded"),
    ("qpsk", 2, 192, 20.0, "decoded"),
    ("qpsk", 2, 192, 3.0, "decoded"),
    ("qpsk", 2, 32, 3.0, "decoded"),
    ("qpsk", 0, 100, 1.0, "decoded"),
    ("8psk", 4, 100, 14.0, "decoded"),
    ("8psk", 8, 60, 20.0, "decoded"),
    ("16apsk", 6, 32, 16.0, "decoded"),
    ("16apsk", 6, 192, 16.0, "decoded"),
    ("16apsk", 8, 150, 20.0, "decoded"),
    ("qpsk", 2, 32, 3.0, "no_burst"),
    ("qpsk", 2, 192, 3.0, "no_burst"),
]


def write_case(handle, rng, modulation, rate_index, payload_bytes, esn0_db, expect):
    timing = float(rng.uniform(-7.75, 7.75))
    freq = float(rng.uniform(-0.05, 0.05))
    burst = rbd_burst.Burst(rng, 0, OFFSET, payload_bytes, modulation, rate_index, amplitude=AMPLITUDE,
                            timing=timing, freq=freq, present=(expect != "no_burst"))
    i, q = rbd_burst.carrier_stream(rng, [burst], SLOT_SYMBOLS, 1, esn0_db, AMPLITUDE)

    # Noise floor from the idle tail, as the ingress measures it
    idle = slice(len(i) - 400, len(i))
    noise = int(np.mean(i[idle].astype(float) ** 2 + q[idle].astype(float) ** 2))

    nominal = 2 * OFFSET
    start = nominal - WINDOW_EARLY
    count = 2 * burst.length + 2 * WINDOW_EARLY
    samples = [rbd_burst.pack_sample(a, b) for a, b in zip(i[start : start + count], q[start : start + count])]

    handle.write(
        f"{nominal - start} {count} {burst.data_symbols} {MODULATION_CODE[modulation]} {rate_index} "
        f"{payload_bytes} {max(1, noise)} {OUTCOME[expect]} {int(round(2 * timing * 256))} "
        f"{int(round(freq * 65536))} {int(esn0_db >= 10)}\n"
    )
    handle.write(" ".join(f"{s:06x}" for s in samples) + "\n")
    handle.write(" ".join(f"{byte:02x}" for byte in burst.payload) + "\n")


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    table = os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv")
    shutil.copyfile(table, os.path.join(out, "bg2.csv"))

    rng = np.random.default_rng(SEED)
    with open(os.path.join(out, "windows.txt"), "w") as handle:
        handle.write(f"{len(CASES)}\n")
        for case in CASES:
            write_case(handle, rng, *case)


if __name__ == "__main__":
    main()
