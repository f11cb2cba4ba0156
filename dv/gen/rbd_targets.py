#!/usr/bin/env python3
# ============================================================================
# rbd_targets.py : long runs for the accuracy and load targets
# ============================================================================

import argparse
import ctypes
import json
import os
import subprocess
import sys

import numpy as np
import py3gpp.codes

import rbd_burst

# ============================================================================
# Settings
# ============================================================================

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODEL_SOURCES = ("dv/model/rbd_model.c", "dv/model/rbd_ldpc_model.c")
CARRIERS = 16
PERIOD = 16  # clocks per sample at 3 Msym/s
AMPLITUDE = 256.0
OFFSET_SYMBOLS = 40
WINDOW_MARGIN = 24
DETECT_FACTOR_UQ44 = 192
NORM_EIGHTHS = 6
ITERATION_MAX = 20
TIMING_LIMIT = 7.5
FREQ_LIMIT = 0.05
MODES = {
    "qpsk13": ("qpsk", 2),
    "apsk23": ("16apsk", 6),
}

# ============================================================================
# Model library
# ============================================================================


def load_model(build):
    os.makedirs(build, exist_ok=True)
    library = os.path.join(build, "librbd_model.so")
    sources = [os.path.join(ROOT, source) for source in MODEL_SOURCES]
    subprocess.run(["gcc", "-std=c99", "-O2", "-shared", "-fPIC", "-o", library, *sources, "-lm"], check=True)
    model = ctypes.CDLL(library)
    table = os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv")
    if model.rbd_model_ldpc_load_table(table.encode()) != 0:
        raise RuntimeError("shift table not loaded")
    return model


def run_burst(model, twin, burst, i, q, noise):
    nominal = 2 * OFFSET_SYMBOLS
    start = nominal - 2 * 8 - WINDOW_MARGIN
    count = 2 * burst.length + 2 * (2 * 8 + WINDOW_MARGIN)
    window = np.array([rbd_burst.pack_sample(a, b) for a, b in zip(i[start : start + count], q[start : start + count])],
                      dtype=np.int32)
    payload = (ctypes.c_ubyte * 192)()
    outcome = ctypes.c_int()
    iterations = ctypes.c_int()
    metrics = (ctypes.c_double * 8)()
    status = model.rbd_model_rx_burst(
        twin, window.ctypes.data_as(ctypes.POINTER(ctypes.c_int)), len(window), nominal - start, -1,
        burst.data_symbols, rbd_burst.MODULATION_CODE[burst.modulation], burst.rate_index, burst.payload_bytes,
        max(1, int(noise)), DETECT_FACTOR_UQ44, NORM_EIGHTHS, ITERATION_MAX, payload, ctypes.byref(outcome),
        ctypes.byref(iterations), metrics)
    if status != 0:
        raise RuntimeError("model rejected a burst")
    return outcome.value == 0 and list(payload[: burst.payload_bytes]) == burst.payload, outcome.value


# ============================================================================
# Packet error rate of both twins (targets 2 and 3)
# ============================================================================


def per_sweep(model, mode, payload_bytes, points, trials, seed):
    modulation, rate_index = MODES[mode]
    rng = np.random.default_rng(seed)
    slot_symbols = rbd_burst.burst_length(rbd_burst.data_symbols_for(payload_bytes, rate_index,
                                                                     rbd_burst.QM[modulation])) + 2 * OFFSET_SYMBOLS
    rows = []
    for esn0_db in points:
        errors = [0, 0]
        missed = 0
        for _ in range(trials):
            burst = rbd_burst.Burst(rng, 0, OFFSET_SYMBOLS, payload_bytes, modulation, rate_index, amplitude=AMPLITUDE,
                                    timing=float(rng.uniform(-TIMING_LIMIT, TIMING_LIMIT)),
                                    freq=float(rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)))
            i, q = rbd_burst.carrier_stream(rng, [burst], slot_symbols, 1, esn0_db, AMPLITUDE)
            noise = AMPLITUDE**2 * 10 ** (-esn0_db / 10)
            for twin in (0, 1):
                good, outcome = run_burst(model, twin, burst, i, q, noise)
                errors[twin] += not good
                missed += twin == 0 and outcome == 3
        rows.append({"esn0_db": esn0_db, "per_fixed": errors[0] / trials, "per_double": errors[1] / trials,
                     "missed": missed / trials, "trials": trials})
        print(json.dumps(rows[-1]), flush=True)
    return rows


def false_detection(model, trials, seed):
    """Empty windows at the carrier's noise floor (target 3)."""
    rng = np.random.default_rng(seed)
    hits = 0
    for _ in range(trials):
        burst = rbd_burst.Burst(rng, 0, OFFSET_SYMBOLS, 32, "qpsk", 2, amplitude=AMPLITUDE, present=False)
        i, q = rbd_burst.carrier_stream(rng, [burst], burst.length + 2 * OFFSET_SYMBOLS, 1, 0.0, AMPLITUDE)
        _, outcome = run_burst(model, 0, burst, i, q, np.mean(i.astype(float) ** 2 + q.astype(float) ** 2))
        hits += outcome != 3
    return hits / trials


# ============================================================================
# Full load scenario (targets 1 and 4)
# ============================================================================


def full_load_scenario(esn0_db, slots, seed):
    """All 16 carriers at 3 Msym/s, back-to-back minimum 16APSK 2/3 bursts
    with a one-symbol guard, for the top-level long run."""
    modulation, rate_index = MODES["apsk23"]
    data_symbols = rbd_burst.data_symbols_for(32, rate_index, rbd_burst.QM[modulation])
    length = rbd_burst.burst_length(data_symbols)
    per_slot = 4
    slot_symbols = per_slot * (length + 1) + 2 * 8
    rng = np.random.default_rng(seed)
    bursts = []
    for carrier in range(CARRIERS):
        for slot in range(1, slots):
            for index in range(per_slot):
                bursts.append({
                    "carrier": carrier,
                    "slot": slot,
                    "offset": index * (length + 1),
                    "payload_bytes": 32,
                    "modulation": modulation,
                    "rate_index": rate_index,
                    "freq": float(rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)),
                })
    # Clocks per slot must hold whole symbols of every carrier
    return {
        "seed": seed,
        "slot_clocks": 2 * PERIOD * slot_symbols,
        "slots": slots + 1,
        "superframe_slots": slots + 1,
        "carriers": [{"carrier": c, "period": PERIOD, "amplitude": AMPLITUDE, "esn0_db": esn0_db}
                     for c in range(CARRIERS)],
        "bursts": bursts,
    }


# ============================================================================
# Command line
# ============================================================================


def main(argv):
    parser = argparse.ArgumentParser(description="Long runs for the accuracy and load targets.")
    parser.add_argument("command", choices=("per", "false", "load"))
    parser.add_argument("out", help="build folder")
    parser.add_argument("--mode", choices=sorted(MODES), default="qpsk13")
    parser.add_argument("--bytes", type=int, default=192)
    parser.add_argument("--points", type=float, nargs="+", default=[-1.0, -0.5, 0.0, 0.5, 1.0])
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--esn0", type=float, default=10.0)
    parser.add_argument("--slots", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    if args.command == "load":
        rbd_burst.write_scenario(full_load_scenario(args.esn0, args.slots, args.seed), args.out)
        return 0
    model = load_model(args.out)
    if args.command == "per":
        rows = per_sweep(model, args.mode, args.bytes, args.points, args.trials, args.seed)
        with open(os.path.join(args.out, f"per_{args.mode}.json"), "w") as handle:
            json.dump(rows, handle, indent=1)
    else:
        print(json.dumps({"false_detection": false_detection(model, args.trials, args.seed), "trials": args.trials}))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
