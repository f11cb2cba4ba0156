#!/usr/bin/env python3
# ============================================================================
# rbd_load.py : random plans and full-load scenarios
# ============================================================================

import argparse
import ctypes
import json
import math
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
MODEL_SOURCES = "dv/model/rbd_model.f"

CLOCK_MHZ = 96.0
CARRIERS = 16
WINDOW_SYMBOLS = 8
MIN_PAYLOAD_BYTES = 32
MAX_PAYLOAD_BYTES = 192
MODULATIONS = ("qpsk", "8psk", "16apsk")
RATE_COUNT = len(rbd_burst.RATES)
RATE_LIMITS = (1 / 5, 4 / 5)

# Clocks per sample at each symbol rate in Msym/s
PERIODS = {0.25: 192, 0.5: 96, 1.0: 48, 2.0: 24, 3.0: 16}

# Model run settings, the register reset values
DETECT_FACTOR_UQ44 = 73
NORM_EIGHTHS = 7
ITERATION_MAX = 20
MODEL_MARGIN = 40
MODEL_WINDOW = 8704
MODEL_DOUBLE = 1
OFFSET_SYMBOLS = 40
IDLE_SYMBOLS = 4096

# ============================================================================
# Burst choice
# ============================================================================


def period_of(rate_msym):
    return PERIODS[float(rate_msym)]


def effective_rate(payload_bytes, data_symbols, modulation):
    return (8 * payload_bytes + rbd_burst.CRC_BITS) / (rbd_burst.QM[modulation] * data_symbols)


def valid_burst(payload_bytes, modulation, rate_index):
    """Data symbols of a burst at its nominal rate, or None when the plan
    validation would refuse it."""
    data_symbols = rbd_burst.data_symbols_for(payload_bytes, rate_index, rbd_burst.QM[modulation])
    if rbd_burst.burst_length(data_symbols) > rbd_burst.MAX_BURST_SYMBOLS:
        return None
    rate = effective_rate(payload_bytes, data_symbols, modulation)
    if not RATE_LIMITS[0] <= rate <= RATE_LIMITS[1]:
        return None
    return data_symbols


def draw_burst(rng, modulation, rate_index, room_symbols):
    """Random payload for one mode that fits in room_symbols, largest first
    if the draw does not fit. Returns (bytes, data symbols) or None."""
    payload_bytes = int(rng.integers(MIN_PAYLOAD_BYTES, MAX_PAYLOAD_BYTES + 1))
    while payload_bytes >= MIN_PAYLOAD_BYTES:
        data_symbols = valid_burst(payload_bytes, modulation, rate_index)
        if data_symbols is not None and rbd_burst.burst_length(data_symbols) <= room_symbols:
            return payload_bytes, data_symbols
        payload_bytes = payload_bytes * 3 // 4 if payload_bytes > MIN_PAYLOAD_BYTES + 8 else payload_bytes - 8
    return None


# ============================================================================
# Random mixed plan
# ============================================================================


def mixed_scenario(case):
    """Scenario of a case with random bursts on every carrier, one plan per
    superframe. Every modulation and code rate is drawn in turn over all
    carriers, so a plan of 27 bursts or more covers each mode."""
    rng = np.random.default_rng(case["seed"])
    slot_clocks = case["slot_clocks"]
    superframe_slots = case["superframe_slots"]
    superframes = case["superframes"]
    timing_limit = case.get("timing_limit", 7.5)
    freq_limit = case.get("freq_limit", 0.05)
    guard = int(math.ceil(2 * timing_limit)) + 2
    idle_slots = case.get("idle_slots", 1)

    modes = [(m, r) for m in MODULATIONS for r in range(RATE_COUNT)]
    order = list(rng.permutation(len(modes)))
    drawn = 0

    carriers = []
    for number, rate in enumerate(case["rates"]):
        carriers.append({
            "carrier": number,
            "period": period_of(rate),
            "amplitude": case.get("amplitude", 256.0),
            "esn0_db": case["esn0_db"],
            "phase_noise": case.get("phase_noise", 0.0),
        })

    bursts = []
    for superframe in range(superframes):
        first_slot = superframe * superframe_slots
        for carrier in carriers:
            slot_symbols = slot_clocks // (rbd_burst.SAMPLES_PER_SYMBOL * carrier["period"])
            start = (idle_slots if superframe == 0 else 0) * slot_symbols
            end = superframe_slots * slot_symbols - guard
            cursor = start + int(rng.integers(guard, 2 * guard))
            misses = 0
            while cursor < end and misses < len(modes):
                modulation, rate_index = modes[order[drawn % len(modes)]]
                choice = draw_burst(rng, modulation, rate_index, end - cursor)
                if choice is None:
                    misses += 1
                    drawn += 1
                    continue
                misses = 0
                drawn += 1
                payload_bytes, data_symbols = choice
                bursts.append({
                    "carrier": carrier["carrier"],
                    "slot": first_slot + cursor // slot_symbols,
                    "offset": cursor % slot_symbols,
                    "payload_bytes": payload_bytes,
                    "modulation": modulation,
                    "rate_index": rate_index,
                    "data_symbols": data_symbols,
                    "timing": float(rng.uniform(-timing_limit, timing_limit)),
                    "freq": float(rng.uniform(-freq_limit, freq_limit)),
                    "plan": superframe,
                })
                cursor += rbd_burst.burst_length(data_symbols) + guard + int(rng.integers(0, guard))

    return finish_scenario(case, carriers, bursts, superframe_slots * superframes)


def finish_scenario(case, carriers, bursts, slots):
    """Orders the plan by nominal start and numbers the terminals."""
    period = {c["carrier"]: c["period"] for c in carriers}
    slot_clocks = case["slot_clocks"]

    def start_clock(burst):
        symbols = slot_clocks // (rbd_burst.SAMPLES_PER_SYMBOL * period[burst["carrier"]])
        return (burst["plan"], burst["slot"], burst["offset"] * rbd_burst.SAMPLES_PER_SYMBOL * period[burst["carrier"]]
                + burst["carrier"], symbols)

    bursts.sort(key=start_clock)
    for terminal, burst in enumerate(bursts):
        burst["terminal"] = case.get("first_terminal", 1) + terminal
    return {
        "seed": case["seed"],
        "slot_clocks": slot_clocks,
        "slots": slots + case.get("tail_slots", 0),
        "superframe_slots": case["superframe_slots"],
        "carriers": carriers,
        "bursts": bursts,
    }


# ============================================================================
# Aligned back-to-back bursts
# ============================================================================


def aligned_scenario(case):
    """Every carrier at one rate with the same bursts back to back, a guard
    of case["guard"] symbols and the first slot idle."""
    rng = np.random.default_rng(case["seed"])
    modulation = case["modulation"]
    rate_index = case["rate_index"]
    payload_bytes = case["payload_bytes"]
    data_symbols = valid_burst(payload_bytes, modulation, rate_index)
    if data_symbols is None:
        raise ValueError("the plan validation refuses this burst")
    length = rbd_burst.burst_length(data_symbols)
    spacing = length + case["guard"]
    per_slot = case["bursts_per_slot"]
    slot_symbols = per_slot * spacing + case.get("slot_spare", 0)
    period = period_of(case["rate"])
    freq_limit = case.get("freq_limit", 0.0)
    carriers = []
    bursts = []
    for number in range(case.get("carriers", CARRIERS)):
        carriers.append({
            "carrier": number,
            "period": period,
            "amplitude": case.get("amplitude", 256.0),
            "esn0_db": case["esn0_db"],
            "phase_noise": case.get("phase_noise", 0.0),
        })
        for slot in range(1, case["slots"]):
            for index in range(per_slot):
                bursts.append({
                    "carrier": number,
                    "slot": slot,
                    "offset": case.get("first_offset", 0) + index * spacing,
                    "payload_bytes": payload_bytes,
                    "modulation": modulation,
                    "rate_index": rate_index,
                    "data_symbols": data_symbols,
                    "freq": float(rng.uniform(-freq_limit, freq_limit)),
                    "plan": 0,
                })
    case = dict(case, slot_clocks=rbd_burst.SAMPLES_PER_SYMBOL * period * slot_symbols,
                superframe_slots=case.get("superframe_slots", case["slots"] + case.get("tail_slots", 0)))
    return finish_scenario(case, carriers, bursts, case["slots"])


def scenario_of(case):
    builders = {"mixed": mixed_scenario, "aligned": aligned_scenario, "fixed": fixed_scenario}
    return builders[case["kind"]](case)


def fixed_scenario(case):
    """Bursts listed in the case itself. A burst with a list of carriers is
    placed on each of them, offset by its stagger in symbols times the
    carrier's place in the list. With timing_limit or freq_limit in the case, a
    burst that gives no timing or frequency of its own draws one uniformly
    within the limit."""
    rng = np.random.default_rng(case["seed"])
    carriers = []
    for number, rate in case["rates"].items():
        carriers.append({
            "carrier": int(number),
            "period": period_of(rate),
            "amplitude": case.get("amplitude", 256.0),
            "esn0_db": case.get("carrier_esn0_db", {}).get(number, case["esn0_db"]),
            "phase_noise": case.get("phase_noise", 0.0),
        })
    bursts = []
    for burst in case["bursts"]:
        for place, carrier in enumerate(burst.get("carriers", [burst.get("carrier")])):
            entry = {key: value for key, value in burst.items() if key not in ("carriers", "stagger")}
            entry["offset"] = burst["offset"] + place * burst.get("stagger", 0)
            if "timing_limit" in case and "timing" not in entry:
                entry["timing"] = float(rng.uniform(-case["timing_limit"], case["timing_limit"]))
            if "freq_limit" in case and "freq" not in entry:
                entry["freq"] = float(rng.uniform(-case["freq_limit"], case["freq_limit"]))
            bursts.append(dict(entry, carrier=carrier, plan=burst.get("plan", 0)))
    return finish_scenario(case, carriers, bursts, case["slots"])


def write_case(case_path, out):
    """Writes the stimulus of a case file and a summary of its bursts."""
    with open(case_path) as handle:
        case = json.load(handle)
    scenario = scenario_of(case)
    rbd_burst.write_scenario(scenario, out)
    modes = sorted({(b["modulation"], b["rate_index"]) for b in scenario["bursts"]})
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write(f"bursts {len(scenario['bursts'])}\n")
        handle.write(f"modes {len(modes)}\n")
        handle.write(f"clocks {scenario['slot_clocks'] * scenario['slots']}\n")
    return scenario


# ============================================================================
# Packet error point of the double-precision model
# ============================================================================


def load_model(build):
    os.makedirs(build, exist_ok=True)
    library = os.path.join(build, "librbd_model.so")
    with open(os.path.join(ROOT, MODEL_SOURCES)) as handle:
        sources = [os.path.join(ROOT, line.strip()) for line in handle if line.strip()]
    subprocess.run(["gcc", "-std=c99", "-O2", "-shared", "-fPIC", "-o", library, *sources, "-lm"], check=True)
    model = ctypes.CDLL(library)
    table = os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv")
    if model.rbd_model_ldpc_load_table(table.encode()) != 0:
        raise RuntimeError("shift table not loaded")
    return model


def model_burst(model, twin, burst, i, q, noise_power):
    nominal = rbd_burst.SAMPLES_PER_SYMBOL * OFFSET_SYMBOLS
    start = nominal - 2 * WINDOW_SYMBOLS - MODEL_MARGIN
    count = min(MODEL_WINDOW, 2 * (burst.length + 2 * WINDOW_SYMBOLS) + 2 * MODEL_MARGIN)
    window = np.zeros(count, dtype=np.int32)
    for n in range(count):
        if 0 <= start + n < len(i):
            window[n] = rbd_burst.pack_sample(i[start + n], q[start + n])
    payload = (ctypes.c_ubyte * MAX_PAYLOAD_BYTES)()
    outcome = ctypes.c_int()
    iterations = ctypes.c_int()
    metrics = (ctypes.c_double * 8)()
    status = model.rbd_model_rx_burst(
        twin, window.ctypes.data_as(ctypes.POINTER(ctypes.c_int)), count, nominal - start, -1,
        burst.data_symbols, rbd_burst.MODULATION_CODE[burst.modulation], burst.rate_index, burst.payload_bytes,
        max(1, int(round(noise_power))), DETECT_FACTOR_UQ44, NORM_EIGHTHS, ITERATION_MAX, payload,
        ctypes.byref(outcome), ctypes.byref(iterations), metrics)
    if status != 0:
        raise RuntimeError("model rejected a burst")
    return outcome.value == 0 and list(payload[: burst.payload_bytes]) == burst.payload


def per_curve(model, modulation, rate_index, payload_bytes, points, trials, seed, freq_limit=0.05, rate_ppm=0.0):
    """Packet error rate of the double-precision model, with random frequency
    offsets and phases, detection included. The noise reference is the
    sample power of an idle stream at the same noise level."""
    rng = np.random.default_rng(seed)
    data_symbols = valid_burst(payload_bytes, modulation, rate_index)
    length = rbd_burst.burst_length(data_symbols)
    slot_symbols = length + 2 * OFFSET_SYMBOLS
    amplitude = 256.0
    rows = []
    for esn0_db in points:
        errors = 0
        idle = rbd_burst.Burst(rng, 0, OFFSET_SYMBOLS, payload_bytes, modulation, rate_index,
                               data_symbols=data_symbols, amplitude=amplitude, present=False)
        ni, nq = rbd_burst.carrier_stream(rng, [idle], IDLE_SYMBOLS, 1, esn0_db, amplitude)
        noise_power = float(np.mean(ni.astype(float) ** 2 + nq.astype(float) ** 2))
        for _ in range(trials):
            burst = rbd_burst.Burst(rng, 0, OFFSET_SYMBOLS, payload_bytes, modulation, rate_index,
                                    data_symbols=data_symbols, amplitude=amplitude,
                                    freq=float(rng.uniform(-freq_limit, freq_limit)), rate_ppm=rate_ppm)
            i, q = rbd_burst.carrier_stream(rng, [burst], slot_symbols, 1, esn0_db, amplitude)
            errors += not model_burst(model, MODEL_DOUBLE, burst, i, q, noise_power)
        rows.append({"esn0_db": esn0_db, "per": errors / trials, "errors": errors, "trials": trials})
        print(json.dumps(rows[-1]), flush=True)
    return rows


def one_percent_point(rows):
    """Es/N0 where the packet error rate crosses 1%, interpolated in log PER."""
    rows = sorted(rows, key=lambda row: row["esn0_db"])
    for low, high in zip(rows, rows[1:]):
        if low["per"] >= 0.01 > high["per"]:
            if high["per"] == 0:
                return high["esn0_db"]
            fraction = (math.log10(low["per"]) + 2) / (math.log10(low["per"]) - math.log10(high["per"]))
            return low["esn0_db"] + fraction * (high["esn0_db"] - low["esn0_db"])
    return None


# ============================================================================
# Command line
# ============================================================================


def main(argv):
    parser = argparse.ArgumentParser(description="Random plans, full-load scenarios and the 1% PER point.")
    parser.add_argument("command", choices=("case", "per"))
    parser.add_argument("source", help="case JSON file (case) or build folder (per)")
    parser.add_argument("out", nargs="?", help="output folder of a case")
    parser.add_argument("--modulation", default="16apsk", choices=MODULATIONS)
    parser.add_argument("--rate", type=int, default=6)
    parser.add_argument("--bytes", type=int, default=32)
    parser.add_argument("--points", type=float, nargs="+", default=[7.0, 7.5, 8.0, 8.5, 9.0])
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--rate-ppm", type=float, default=0.0, help="symbol rate offset of every burst")
    args = parser.parse_args(argv)

    if args.command == "case":
        write_case(args.source, args.out)
        return 0
    model = load_model(args.source)
    rows = per_curve(model, args.modulation, args.rate, args.bytes, args.points, args.trials, args.seed,
                     rate_ppm=args.rate_ppm)
    point = one_percent_point(rows)
    result = {"modulation": args.modulation, "rate_index": args.rate, "payload_bytes": args.bytes,
              "rate_ppm": args.rate_ppm, "rows": rows, "one_percent_db": point}
    with open(os.path.join(args.source, "per.json"), "w") as handle:
        json.dump(result, handle, indent=1)
    print(json.dumps({"one_percent_db": point}))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
