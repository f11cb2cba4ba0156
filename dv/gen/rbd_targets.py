#!/usr/bin/env python3
# ============================================================================
# rbd_targets.py : long runs for the accuracy and load targets
# ============================================================================

import argparse
import ctypes
import json
import math
import multiprocessing
import os
import subprocess
import sys
import time

import numpy as np
import py3gpp.codes
from scipy.optimize import minimize
from scipy.special import expit, logit
from scipy.stats import beta

import rbd_burst

# ============================================================================
# Settings
# ============================================================================

ROOT              = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODEL_SOURCES     = "dv/model/rbd_model.f"
CARRIERS          = 16
PERIOD            = 16  # clocks per sample at 3 Msym/s
AMPLITUDE         = 256.0
OFFSET_SYMBOLS    = 40
WINDOW_MARGIN     = 24
DETECT_RESET_UQ44 = 73  # 4.5625, the DETECT reset value
NORM_EIGHTHS      = 7
ITERATION_MAX     = 20
TIMING_LIMIT      = 7.5
FREQ_LIMIT        = 0.05
REFERENCE_BYTES   = 192
GUARD_SYMBOLS     = 24
MODES = {
    "qpsk13": ("qpsk", 2),
    "apsk23": ("16apsk", 6),
}

# Detection runs
SHORT_BYTES         = 32
EMPTY_DATA_SYMBOLS  = 170  # shortest QPSK entry that passes the rate rule
DETECT_GAP_SYMBOLS  = 40
DETECT_SLOT_SYMBOLS = 2048

# Target figures of the requirements
TARGET_PER          = 0.01
TARGET_LOSS_DB      = 0.5
TARGET_MISSED       = 0.01
TARGET_FALSE        = 0.001

PLAN_ENTRIES        = 512
SIM_TEST            = "accuracy_top"
BOOTSTRAP_DRAWS     = 400
FIT_LOW             = 0.001
FIT_HIGH            = 0.25
CODEWORD_POOL       = 64

# Sweep programs of the model
TRACK_SOURCES = ("dv/model/rbd_track_sweep.c", "dv/model/rbd_model_be.c")
WIDTH_SOURCES = ("dv/model/rbd_width_sweep.c", "dv/model/rbd_ldpc_model.c")
TARGET_FALSE_SLIPS = 1e-5

# Outcome codes
OUT_DECODED  = 0
OUT_NO_BURST = 3

# ============================================================================
# Stimulus speed-up
# ============================================================================


exact_transmit = rbd_burst.transmit


def fast_transmit(symbols, first_sample, total_samples, rate_ppm=0.0):
    """Same waveform as rbd_burst.transmit, as one convolution, because
    every symbol of a burst shares the fractional sample position. A burst
    with a symbol rate offset has no common position, and its taps are
    summed as one array, over the samples that the exact sum uses."""
    if rate_ppm:
        return offset_transmit(symbols, first_sample, total_samples, rate_ppm)
    span = rbd_burst.RRC_SPAN_SYMBOLS * rbd_burst.SAMPLES_PER_SYMBOL
    base = int(math.floor(first_sample))
    fraction = first_sample - base
    last = span + (1 if fraction > 1e-12 else 0)
    taps = rbd_burst.rrc((np.arange(-span, last + 1) - fraction) / rbd_burst.SAMPLES_PER_SYMBOL) * rbd_burst.rrc_gain()
    stuffed = np.zeros(rbd_burst.SAMPLES_PER_SYMBOL * (len(symbols) - 1) + 1, dtype=complex)
    stuffed[:: rbd_burst.SAMPLES_PER_SYMBOL] = symbols
    wave = np.convolve(stuffed, taps)
    out = np.zeros(total_samples, dtype=complex)
    start = base - span
    low = max(0, start)
    high = min(total_samples, start + len(wave))
    if low < high:
        out[low:high] = wave[low - start : high - start]
    return out


def offset_transmit(symbols, first_sample, total_samples, rate_ppm):
    spacing = rbd_burst.symbol_spacing(rate_ppm)
    span = rbd_burst.RRC_SPAN_SYMBOLS * rbd_burst.SAMPLES_PER_SYMBOL
    centres = first_sample + spacing * np.arange(len(symbols))
    n = (np.floor(centres).astype(np.int64) - span)[:, None] + np.arange(2 * span + 2)[None, :]
    inside = (n >= 0) & (n < total_samples) & (n <= np.ceil(centres)[:, None] + span)
    taps = rbd_burst.rrc((n - centres[:, None]) / spacing) * rbd_burst.rrc_gain()
    out = np.zeros(total_samples, dtype=complex)
    np.add.at(out, n[inside], (np.asarray(symbols)[:, None] * taps)[inside])
    return out


rbd_burst.transmit = fast_transmit

# ============================================================================
# Model library
# ============================================================================


def load_model(build):
    os.makedirs(build, exist_ok=True)
    library = os.path.join(build, f"librbd_model_{os.getpid()}.so")
    with open(os.path.join(ROOT, MODEL_SOURCES)) as handle:
        sources = [os.path.join(ROOT, line.strip()) for line in handle if line.strip()]
    subprocess.run(["gcc", "-std=c99", "-O2", "-shared", "-fPIC", "-o", library, *sources, "-lm"], check=True)
    model = ctypes.CDLL(library)
    table = os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv")
    if model.rbd_model_ldpc_load_table(table.encode()) != 0:
        raise RuntimeError("shift table not loaded")
    return model


def run_burst(model, twin, burst, i, q, noise, detect_factor, norm=NORM_EIGHTHS):
    nominal = 2 * OFFSET_SYMBOLS
    start = nominal - 2 * 8 - WINDOW_MARGIN
    count = 2 * burst.length + 2 * (2 * 8 + WINDOW_MARGIN)
    packed = ((q[start : start + count].astype(np.int64) & 0xFFF) << 12) | (i[start : start + count].astype(np.int64)
                                                                             & 0xFFF)
    window = np.ascontiguousarray(packed, dtype=np.int32)
    payload = (ctypes.c_ubyte * 192)()
    outcome = ctypes.c_int()
    iterations = ctypes.c_int()
    metrics = (ctypes.c_double * 8)()
    status = model.rbd_model_rx_burst(
        twin, window.ctypes.data_as(ctypes.POINTER(ctypes.c_int)), len(window), nominal - start, -1,
        burst.data_symbols, rbd_burst.MODULATION_CODE[burst.modulation], burst.rate_index, burst.payload_bytes,
        max(1, int(noise)), detect_factor, norm, ITERATION_MAX, payload, ctypes.byref(outcome),
        ctypes.byref(iterations), metrics)
    if status != 0:
        raise RuntimeError("model rejected a burst")
    return outcome.value == OUT_DECODED and list(payload[: burst.payload_bytes]) == burst.payload, outcome.value


# ============================================================================
# Packet error rate of both model twins
# ============================================================================


def _model_point(job):
    """Trials at one Es/N0. A pool of encoded bursts is reused with fresh
    offsets, phase and noise, because the encoder costs more than the model."""
    build, mode, payload_bytes, esn0_db, trials, seed, norm, w_drift = job
    suffix = ("" if norm == NORM_EIGHTHS else f"_norm{norm}") + ("" if w_drift is None else f"_w{w_drift}")
    saved = os.path.join(build, f"{mode}_{esn0_db:+.2f}_{trials}_{seed}{suffix}.json")
    if os.path.exists(saved):
        with open(saved) as handle:
            return json.load(handle)
    model = load_model(build)
    if w_drift is not None:
        model.rbd_model_set_tracker(w_drift, ctypes.c_double(5.0), ctypes.c_double(2.33), ctypes.c_double(0.106))
    modulation, rate_index = MODES[mode]
    rng = np.random.default_rng(seed)
    pool = [rbd_burst.Burst(rng, 0, OFFSET_SYMBOLS, payload_bytes, modulation, rate_index, amplitude=AMPLITUDE)
            for _ in range(min(CODEWORD_POOL, trials))]
    slot_symbols = pool[0].length + 2 * OFFSET_SYMBOLS
    noise = AMPLITUDE**2 * 10 ** (-esn0_db / 10)
    errors = [0, 0]
    missed = 0
    for trial in range(trials):
        burst = pool[trial % len(pool)]
        burst.timing = float(rng.uniform(-TIMING_LIMIT, TIMING_LIMIT))
        burst.freq = float(rng.uniform(-FREQ_LIMIT, FREQ_LIMIT))
        burst.phase = float(rng.uniform(0, 2 * math.pi))
        i, q = rbd_burst.carrier_stream(rng, [burst], slot_symbols, 1, esn0_db, AMPLITUDE)
        good, outcome = run_burst(model, 0, burst, i, q, noise, DETECT_RESET_UQ44, norm)
        errors[0] += not good
        missed += outcome == OUT_NO_BURST
        # The double twin has no threshold, so its errors are decoding and estimation only
        good, _ = run_burst(model, 1, burst, i, q, noise, 0)
        errors[1] += not good
    os.remove(model._name)
    row = {"esn0_db": esn0_db, "trials": trials, "errors_fixed": errors[0], "errors_double": errors[1],
           "missed_fixed": missed}
    with open(saved, "w") as handle:
        json.dump(row, handle)
    return row


def model_sweep(build, mode, points, trials, seed, workers, norm=NORM_EIGHTHS, w_drift=None):
    os.makedirs(build, exist_ok=True)
    jobs = [(build, mode, REFERENCE_BYTES, float(x), trials, seed * 100_000 + int(round((x + 50) * 100)), norm, w_drift)
            for x in points]
    with multiprocessing.Pool(workers) as pool:
        rows = pool.map(_model_point, jobs)
    for row in rows:
        print(json.dumps(row), flush=True)
    return rows


# ============================================================================
# Symbol rate offsets of the fixed twin at LOOP values
# ============================================================================


def _rate_point(job):
    """Trials of one modulation at one Es/N0, rate offset and LOOP value.
    The sign of the offset is drawn per burst."""
    build, modulation, spec, esn0_db, ppm, loop, trials, seed = job
    saved = os.path.join(build, f"{modulation}_{esn0_db:+.2f}_{ppm}_{loop:02x}_{trials}_{seed}.json")
    if os.path.exists(saved):
        with open(saved) as handle:
            return json.load(handle)
    model = load_model(build)
    model.rbd_model_set_burst_config(int(round(AMPLITUDE * 16)), loop & 0xF, loop >> 4, -1)
    rng = np.random.default_rng(seed)
    pool = [rbd_burst.Burst(rng, 0, OFFSET_SYMBOLS, spec["payload_bytes"], modulation, spec["rate_index"],
                            data_symbols=spec["data_symbols"], amplitude=AMPLITUDE)
            for _ in range(min(CODEWORD_POOL, trials))]
    noise = AMPLITUDE**2 * 10 ** (-esn0_db / 10)
    errors = 0
    outcomes = {}
    for trial in range(trials):
        burst = pool[trial % len(pool)]
        burst.timing = float(rng.uniform(-TIMING_LIMIT, TIMING_LIMIT))
        burst.freq = float(rng.uniform(-FREQ_LIMIT, FREQ_LIMIT))
        burst.phase = float(rng.uniform(0, 2 * math.pi))
        burst.rate_ppm = float(ppm if rng.random() < 0.5 else -ppm)
        i, q = rbd_burst.carrier_stream(rng, [burst], burst.length + 2 * OFFSET_SYMBOLS, 1, esn0_db, AMPLITUDE)
        good, outcome = run_burst(model, 0, burst, i, q, noise, DETECT_RESET_UQ44)
        errors += not good
        outcomes[str(outcome)] = outcomes.get(str(outcome), 0) + 1
    os.remove(model._name)
    row = {"modulation": modulation, "esn0_db": esn0_db, "ppm": ppm, "loop": loop, "trials": trials,
           "errors": errors, "outcomes": outcomes}
    with open(saved, "w") as handle:
        json.dump(row, handle)
    return row


def rate_offsets(args):
    """The 1% point of each modulation at zero offset and the reset LOOP
    value, then the packet error rate at each offset and LOOP value, a
    margin above that point and at each higher Es/N0 of the plan. A LOOP
    value holds an offset where, for every modulation and Es/N0, neither
    that offset nor a smaller one adds more than the target rate of packet
    errors to those at zero offset with the same value."""
    plan = load_cases(args.case)
    build = os.path.join(args.out, "rates")
    os.makedirs(build, exist_ok=True)
    loops = [int(value, 16) for value in plan["loops"]]
    reset, trials, seed = loops[0], plan["trials"], plan["seed"]
    report = {"case": args.case, "points": {}, "rows": [], "held": {}}
    with multiprocessing.Pool(args.processes) as pool:
        jobs = [(build, m, spec, float(x), 0, reset, trials, seed + k)
                for m, spec in plan["modes"].items() for k, x in enumerate(spec["points"])]
        rows = pool.map(_rate_point, jobs)
        levels = {}
        for m in plan["modes"]:
            counts = [(r["esn0_db"], r["errors"], r["trials"]) for r in rows if r["modulation"] == m]
            point, _ = fit_point(counts)
            if not np.isfinite(point):
                raise RuntimeError(f"{m}: no 1% point in " + " ".join(f"{x:+.2f} dB {e}/{n}" for x, e, n in counts))
            report["points"][m] = {"counts": counts, "point": point}
            levels[m] = [round(point + plan["margin_db"], 1)] + plan["esn0_db"]
            print(f"{m}: 1% point at zero offset {point:+.2f} dB, "
                  + "  ".join(f"{x:+.2f} dB {e}/{n}" for x, e, n in counts), flush=True)
        jobs = [(build, m, spec, float(x), ppm, loop, trials, seed + 1000 * (j + 1) + k)
                for m, spec in plan["modes"].items() for j, x in enumerate(levels[m])
                for loop in loops for k, ppm in enumerate(plan["offsets_ppm"])]
        report["rows"] = pool.map(_rate_point, jobs)
    limit = TARGET_PER * trials
    for loop in loops:
        print(f"LOOP 0x{loop:02X}, failed bursts of {trials} at " + " ".join(f"{p:>4d}" for p in plan["offsets_ppm"])
              + " ppm")
        for m in plan["modes"]:
            for x in levels[m]:
                cells = {r["ppm"]: r["errors"] for r in report["rows"]
                         if r["loop"] == loop and r["modulation"] == m and r["esn0_db"] == x}
                print(f"  {m:7s} {x:+5.1f} dB " + " ".join(f"{cells[p]:4d}" for p in plan["offsets_ppm"]))
        base = {(r["modulation"], r["esn0_db"]): r["errors"] for r in report["rows"] if r["loop"] == loop
                and r["ppm"] == 0}
        held = None
        for ppm in plan["offsets_ppm"]:
            if any(r["errors"] - base[(r["modulation"], r["esn0_db"])] > limit for r in report["rows"]
                   if r["loop"] == loop and r["ppm"] == ppm):
                break
            held = ppm
        report["held"][f"0x{loop:02X}"] = held
        print(f"  holds {'no offset' if held is None else f'±{held} ppm'}")
    with open(os.path.join(args.out, "rates.json"), "w") as handle:
        json.dump(report, handle, indent=1)
    return 0


def model_false_detection(build, trials, seed):
    """Empty windows at the noise floor, fixed twin at the reset factor."""
    model = load_model(build)
    rng = np.random.default_rng(seed)
    burst = rbd_burst.Burst(rng, 0, OFFSET_SYMBOLS, SHORT_BYTES, "qpsk", 2, amplitude=AMPLITUDE, present=False)
    hits = 0
    for _ in range(trials):
        i, q = rbd_burst.carrier_stream(rng, [burst], burst.length + 2 * OFFSET_SYMBOLS, 1, 0.0, AMPLITUDE)
        _, outcome = run_burst(model, 0, burst, i, q, np.mean(i.astype(float) ** 2 + q.astype(float) ** 2),
                               DETECT_RESET_UQ44)
        hits += outcome != OUT_NO_BURST
    return hits


# ============================================================================
# Tracker and width sweeps
# ============================================================================


def build_program(build, name, sources):
    os.makedirs(build, exist_ok=True)
    program = os.path.join(build, name)
    subprocess.run(["gcc", "-std=c99", "-O2", "-Wall", "-Wextra", "-Werror", "-o", program,
                    *[os.path.join(ROOT, source) for source in sources], "-lm"], check=True)
    return program


def _run_program(command):
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    return result.stdout.strip()


def parse_fields(line, names):
    """Values that follow each of `names` in a sweep program's line."""
    words = line.replace(":", " ").split()
    values = {}
    for name in names:
        if name not in words:
            raise RuntimeError(f"no {name} in: {line}")
        values[name] = float(words[words.index(name) + 1])
    return values


def cached(build, name, plan, run):
    """Rows of a sweep, read back when the same plan has already run."""
    saved = os.path.join(build, f"{name}.json")
    if os.path.exists(saved):
        with open(saved) as handle:
            result = json.load(handle)
        if result["plan"] == plan:
            return result["rows"]
    rows = run()
    with open(saved, "w") as handle:
        json.dump({"plan": plan, "rows": rows}, handle, indent=1)
    return rows


def tracker_sweep(build, plan, workers):
    return cached(build, "tracker", plan, lambda: _tracker_sweep(build, plan, workers))


def width_sweep(build, plan, workers):
    return cached(build, "widths", plan, lambda: _width_sweep(build, plan, workers))


def _tracker_sweep(build, plan, workers):
    """False slips per boundary of the tracker model on slip-free bursts of
    synthetic timing engine words, each point split over seeds. A point's
    fourth value is the phase noise step per sample."""
    program = build_program(build, "track_sweep", TRACK_SOURCES)
    chunks = plan.get("chunks", 4)
    jobs = []
    for point in plan["points"]:
        modulation, esn0_db = point[:2]
        data_symbols = point[2] if len(point) > 2 else plan["data_symbols"]
        phase_noise = point[3] if len(point) > 3 else 0.0
        for chunk in range(chunks):
            jobs.append([program, modulation, str(esn0_db), str(data_symbols),
                         str(plan["bursts"] // chunks), str(plan["seed"] + chunk), "-1",
                         f"phase_noise={phase_noise}"])
    with multiprocessing.Pool(workers) as pool:
        lines = pool.map(_run_program, jobs)
    rows = []
    for index, point in enumerate(plan["points"]):
        modulation, esn0_db = point[:2]
        data_symbols = point[2] if len(point) > 2 else plan["data_symbols"]
        boundaries = slips = 0
        tested = 0.0
        for line in lines[index * chunks:(index + 1) * chunks]:
            values = parse_fields(line, ("boundaries", "tested", "slips"))
            boundaries += int(values["boundaries"])
            slips += int(values["slips"])
            tested += values["tested"] * values["boundaries"]
        rows.append({"modulation": modulation, "esn0_db": esn0_db, "data_symbols": data_symbols,
                     "phase_noise": point[3] if len(point) > 3 else 0.0,
                     "bursts": plan["bursts"] // chunks * chunks,
                     "boundaries": boundaries, "tested": int(round(tested)), "false_slips": slips,
                     "upper95": clopper_upper(slips, boundaries)})
    return rows


def print_tracker(rows):
    print("tracker model, slip-free bursts of synthetic words, false slips per boundary:")
    for row in rows:
        print(f"  {row['modulation']:6s} {row['esn0_db']:5.1f} dB {row.get('data_symbols', 0):5d} data symbols  "
              f"phase noise {row.get('phase_noise', 0.0):.3f}  "
              f"{row['false_slips']:4d} in {row['boundaries']:9d} "
              f"boundaries ({row['bursts']} bursts), test on at {row['tested']} of them, rate "
              f"{row['false_slips'] / row['boundaries']:.2e}, 95% upper bound {row['upper95']:.2e}")


def _width_sweep(build, plan, workers):
    """Frame errors of the fixed decoder against the double twin on an ideal
    channel, for each width set, on the same noise."""
    program = build_program(build, "width_sweep", WIDTH_SOURCES)
    table = os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv")
    jobs = []
    for mode, esn0_db in plan["points"].items():
        for index, config in enumerate(plan["configs"]):
            command = [program, table, mode, str(esn0_db), str(plan["trials"]), str(plan["seed"]),
                       *[str(value) for value in config]]
            if index == 0:
                command.append("double")
            jobs.append(command)
    with multiprocessing.Pool(workers) as pool:
        lines = pool.map(_run_program, jobs)
    rows = []
    for line, command in zip(lines, jobs):
        fixed = line.split("fixed ")[1].split()[0].split("/")
        row = {"mode": command[2], "esn0_db": float(command[3]), "config": [float(v) for v in command[6:11]],
               "errors_fixed": int(fixed[0]), "trials": int(fixed[1])}
        if "double " in line:
            row["errors_double"] = int(line.split("double ")[1].split("/")[0])
        rows.append(row)
    return rows


def print_widths(rows):
    print("fixed decoder widths on an ideal channel (unit LSB/nat, LLR_W, Q_W, R_W, NORM eighths, +8 rounds):")
    for row in rows:
        double = f", double twin {row['errors_double']}" if "errors_double" in row else ""
        config = " ".join(f"{value:g}" for value in row["config"])
        print(f"  {row['mode']} {row['esn0_db']:+.2f} dB  [{config}]  {row['errors_fixed']}/{row['trials']}{double}")


# ============================================================================
# Top-level scenarios
# ============================================================================


def per_scenario(mode, points, bursts_per_carrier, seed, carriers=CARRIERS, timing_limit=TIMING_LIMIT,
                 freq_limit=FREQ_LIMIT):
    """Reference bursts back to back on 16 carriers at 3 Msym/s. Carrier c
    runs at Es/N0 points[c mod len(points)], and the carriers' start offsets
    are spread over the slot so that decoding load stays even."""
    modulation, rate_index = MODES[mode]
    data_symbols = rbd_burst.data_symbols_for(REFERENCE_BYTES, rate_index, rbd_burst.QM[modulation])
    slot_symbols = rbd_burst.burst_length(data_symbols) + GUARD_SYMBOLS
    stagger = slot_symbols // CARRIERS
    if carriers * bursts_per_carrier > PLAN_ENTRIES:
        raise ValueError("more bursts than plan entries")
    rng = np.random.default_rng(seed)
    bursts = []
    for slot in range(1, bursts_per_carrier + 1):
        for carrier in range(carriers):
            bursts.append({
                "carrier": carrier,
                "slot": slot,
                "offset": carrier * stagger,
                "payload_bytes": REFERENCE_BYTES,
                "modulation": modulation,
                "rate_index": rate_index,
                "timing": float(rng.uniform(-timing_limit, timing_limit)),
                "freq": float(rng.uniform(-freq_limit, freq_limit)),
            })
    slots = bursts_per_carrier + 2
    return {
        "seed": seed,
        "slot_clocks": 2 * PERIOD * slot_symbols,
        "slots": slots,
        "superframe_slots": slots + 2,
        "carriers": [{"carrier": c, "period": PERIOD, "amplitude": AMPLITUDE, "esn0_db": points[c % len(points)]}
                     for c in range(carriers)],
        "bursts": bursts,
    }


def detect_scenario(esn0_db, entries_per_carrier, seed):
    """Short QPSK 1/3 bursts and empty entries in turn on 16 carriers, all
    at one Es/N0. Empty entries are as short as the rate rule allows, so a
    run holds as many empty windows as the plan can list."""
    if CARRIERS * entries_per_carrier > PLAN_ENTRIES:
        raise ValueError("more entries than plan entries")
    rng = np.random.default_rng(seed)
    sent_symbols = rbd_burst.burst_length(rbd_burst.data_symbols_for(SHORT_BYTES, 2, 2))
    empty_symbols = rbd_burst.burst_length(EMPTY_DATA_SYMBOLS)
    slot_symbols = DETECT_SLOT_SYMBOLS
    stagger = slot_symbols // CARRIERS
    entries = []
    for carrier in range(CARRIERS):
        start = slot_symbols + carrier * stagger
        for n in range(entries_per_carrier):
            present = n % 2 == 0
            slot, offset = divmod(start, slot_symbols)
            entry = {
                "carrier": carrier,
                "slot": slot,
                "offset": offset,
                "payload_bytes": SHORT_BYTES,
                "modulation": "qpsk",
                "rate_index": 2,
                "present": present,
                "timing": float(rng.uniform(-TIMING_LIMIT, TIMING_LIMIT)) if present else 0.0,
                "freq": float(rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)) if present else 0.0,
            }
            if not present:
                entry["data_symbols"] = EMPTY_DATA_SYMBOLS
            entries.append(entry)
            start += (sent_symbols if present else empty_symbols) + DETECT_GAP_SYMBOLS
    slots = max(e["slot"] for e in entries) + 2
    entries.sort(key=lambda e: (e["slot"], e["offset"], e["carrier"]))
    return {
        "seed": seed,
        "slot_clocks": 2 * PERIOD * slot_symbols,
        "slots": slots,
        "superframe_slots": slots + 2,
        "carriers": [{"carrier": c, "period": PERIOD, "amplitude": AMPLITUDE, "esn0_db": esn0_db}
                     for c in range(CARRIERS)],
        "bursts": entries,
    }


def write_case(case, out):
    """One run of a case definition into its build folder."""
    if case["kind"] == "per":
        scenario = per_scenario(case["mode"], case["points"], case["bursts_per_carrier"], case["seed"],
                                case.get("carriers", CARRIERS), case.get("timing_limit", TIMING_LIMIT),
                                case.get("freq_limit", FREQ_LIMIT))
    else:
        scenario = detect_scenario(case["esn0_db"], case["entries_per_carrier"], case["seed"])
    rbd_burst.write_scenario(scenario, out)
    with open(os.path.join(out, "case.json"), "w") as handle:
        json.dump(case, handle)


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
# Top-level runs
# ============================================================================


def build_simulator(build):
    """Builds the shared top-level testbench once, as scripts/sim.sh does."""
    os.makedirs(build, exist_ok=True)
    simulator = os.path.join(build, "top", "obj", "sim")
    if os.path.exists(simulator) and not os.environ.get("RBD_REBUILD"):
        return simulator
    with open(os.path.join(build, "build.log"), "w") as log:
        subprocess.run([os.path.join(ROOT, "scripts", "sim.sh"), "--top", os.path.join(build, "top")],
                       cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=True)
    return simulator


def finished_run(case, out):
    """The collected run of a finished simulation of the same case, or None."""
    done = os.path.join(out, "case.json")
    record = os.path.join(out, "seconds.txt")
    if not (os.path.exists(done) and os.path.exists(record)):
        return None
    with open(done) as handle, open(record) as timing:
        try:
            same = json.load(handle) == case
        except ValueError:
            same = False
        fields = timing.read().split()

    # A run stopped by a full disk leaves its files empty, so it counts as not run
    if not same or len(fields) != 2:
        return None
    return collect_run(out, int(fields[0]), float(fields[1]))


def run_simulation(job):
    simulator, case, out = job

    # A finished run of the same case is read back, not run again
    run = finished_run(case, out)
    if run is not None:
        return run
    record = os.path.join(out, "seconds.txt")
    if os.path.exists(record):
        os.remove(record)
    write_case(case, out)
    begin = time.time()
    with open(os.path.join(out, "run.log"), "w") as log:
        code = subprocess.run([simulator, "+verilator+rand+reset+2", f"+verilator+seed+{case['seed']}",
                               f"+CASE_DIR={out}", f"+TEST={SIM_TEST}"], cwd=out, stdout=log, stderr=subprocess.STDOUT).returncode
    seconds = time.time() - begin
    with open(os.path.join(out, "seconds.txt"), "w") as handle:
        handle.write(f"{code} {seconds:.1f}\n")
    return collect_run(out, code, seconds)


def collect_run(out, code, seconds):
    with open(os.path.join(out, "run.log")) as handle:
        log = handle.read()
    passed = any(line.startswith("TEST PASSED") for line in log.splitlines())
    run = {"folder": out, "passed": passed, "returncode": code, "seconds": round(seconds, 1), "entries": []}
    for line in log.splitlines():
        if line.startswith("largest outcome latency"):
            run["latency"] = int(line.split()[3])
        if line.startswith("run clocks"):
            run["clocks"] = int(line.split()[2])
    results = os.path.join(out, "results.txt")
    if not os.path.exists(results):
        return run
    with open(os.path.join(out, "bursts.json")) as handle:
        scenario = json.load(handle)["scenario"]
    esn0 = {c["carrier"]: c["esn0_db"] for c in scenario["carriers"]}
    with open(results) as handle:
        for line in handle:
            fields = line.split()
            terminal, carrier, present, outcome, reason, fixed, double, iterations, slips = (int(v) for v in
                                                                                            fields[:9])
            run["entries"].append({"terminal": terminal, "carrier": carrier, "esn0_db": esn0[carrier],
                                   "present": present, "outcome": outcome, "reason": reason, "fixed": fixed,
                                   "double": double, "iterations": iterations, "slips": slips,
                                   "report": [float(v) for v in fields[9:12]]})
    return run


def run_cases(build, cases, processes, finished_only=False):
    # Cases take turns run by run, so that a sweep stopped early still holds
    # finished runs of every case
    jobs = []
    for run in range(max((case.get("runs", 1) for case in cases), default=0)):
        for case in cases:
            if run < case.get("runs", 1):
                item = dict(case, seed=case["seed"] + run)
                jobs.append((item, os.path.join(build, f"{case['name']}_{run:03d}")))

    # Runs not finished are reported as failed runs, never left out
    if finished_only:
        runs = []
        for item, out in jobs:
            run = finished_run(item, out)
            runs.append(run if run else {"folder": out, "passed": False, "returncode": None, "seconds": 0.0,
                                         "entries": [], "missing": True})
        return runs
    simulator = build_simulator(build)
    with multiprocessing.Pool(processes) as pool:
        return list(pool.imap(run_simulation, [(simulator, item, out) for item, out in jobs]))


# ============================================================================
# Fitting and figures
# ============================================================================


def fit_point(rows, target=TARGET_PER):
    """Es/N0 at the target error rate from a logistic fit of the counts.
    Only points within a decade or so of the target are fitted, because the
    waterfall flattens away from it."""
    near = [r for r in rows if FIT_LOW <= r[1] / r[2] <= FIT_HIGH]
    if len({r[0] for r in near}) >= 2:
        rows = near
    x = np.array([r[0] for r in rows], dtype=float)
    errors = np.array([r[1] for r in rows], dtype=float)
    trials = np.array([r[2] for r in rows], dtype=float)
    centre = float(np.mean(x))

    def cost(theta):
        p = np.clip(expit(theta[0] + theta[1] * (x - centre)), 1e-12, 1 - 1e-12)
        return -np.sum(errors * np.log(p) + (trials - errors) * np.log(1 - p))

    theta = minimize(cost, [logit(max(1e-4, errors.sum() / trials.sum())), -5.0], method="Nelder-Mead").x
    if theta[1] >= 0:
        return float("nan"), theta
    return centre + (logit(target) - theta[0]) / theta[1], theta


def fit_with_interval(rows, seed):
    """Fitted point and its 95% interval, by resampling the counts."""
    point, _ = fit_point(rows)
    rng = np.random.default_rng(seed)
    draws = []
    for _ in range(BOOTSTRAP_DRAWS):
        counts = rng.binomial([r[2] for r in rows], [max(r[1], 0.5) / r[2] for r in rows])
        value, _ = fit_point([(r[0], c, r[2]) for r, c in zip(rows, counts)])
        if np.isfinite(value):
            draws.append(value)
    low, high = np.percentile(draws, [2.5, 97.5]) if draws else (float("nan"), float("nan"))
    return point, float(low), float(high), draws


def count_rows(entries, key):
    table = {}
    for entry in entries:
        if not entry["present"]:
            continue
        row = table.setdefault(entry["esn0_db"], [0, 0])
        row[0] += entry[key] != OUT_DECODED
        row[1] += 1
    return [(x, table[x][0], table[x][1]) for x in sorted(table)]


def interpolate_point(rows, target=TARGET_PER):
    """Es/N0 at the target rate by straight-line interpolation of the log
    rate between the lowest pair of neighbouring points that bracket it. A
    point with no errors counts half an error, so that its logarithm stays
    finite."""
    rates = [(x, max(e, 0.5) / n) for x, e, n in sorted(rows)]
    for (x0, r0), (x1, r1) in zip(rates, rates[1:]):
        if r0 > target >= r1:
            if r0 == r1:
                return x0
            return x0 + (x1 - x0) * math.log(r0 / target) / math.log(r0 / r1)
    return float("nan")


def interpolate_with_interval(rows, seed):
    """Interpolated point and its 95% interval, by resampling the counts."""
    point = interpolate_point(rows)
    rng = np.random.default_rng(seed)
    draws = []
    for _ in range(BOOTSTRAP_DRAWS):
        counts = rng.binomial([r[2] for r in rows], [max(r[1], 0.5) / r[2] for r in rows])
        value = interpolate_point([(r[0], c, r[2]) for r, c in zip(rows, counts)])
        if np.isfinite(value):
            draws.append(value)
    low, high = np.percentile(draws, [2.5, 97.5]) if draws else (float("nan"), float("nan"))
    return point, float(low), float(high), len(draws)


def rate_interval(errors, trials, confidence=0.95):
    """Two-sided Clopper-Pearson interval of a rate."""
    tail = (1 - confidence) / 2
    low = float(beta.ppf(tail, errors, trials - errors + 1)) if errors else 0.0
    high = float(beta.ppf(1 - tail, errors + 1, trials - errors)) if errors < trials else 1.0
    return low, high


def clopper_upper(hits, trials, confidence=0.95):
    """One-sided upper bound of a rate, Clopper-Pearson."""
    return float(beta.ppf(confidence, hits + 1, trials - hits)) if trials else float("nan")


# ============================================================================
# Command line
# ============================================================================


def load_cases(path):
    with open(os.path.join(ROOT, path)) as handle:
        return json.load(handle)


def accuracy(args):
    """Model sweeps, top-level sweeps and detection runs, then the figures.
    The figures command reads back the finished rbd_top runs and runs none."""
    os.makedirs(args.out, exist_ok=True)
    plan = load_cases(args.cases[0])
    report = {"cases": args.cases[0], "modes": {}}

    # Tracker false slips and decoder widths, on the model alone
    report["tracker"] = tracker_sweep(os.path.join(args.out, "sweep"), plan["tracker"], args.processes)
    report["widths"] = width_sweep(os.path.join(args.out, "sweep"), plan["widths"], args.processes)

    # Double-precision and fixed-point model sweeps
    model_rows = {}
    for mode, sweep in plan["model"].items():
        model_rows[mode] = model_sweep(os.path.join(args.out, "model"), mode, sweep["points"], sweep["trials"],
                                       sweep["seed"], args.processes)

    # rbd_top runs
    runs = run_cases(os.path.join(args.out, "top"), plan["top"], args.processes, args.command == "figures")
    failed = [run["folder"] for run in runs if not run["passed"]]

    # Packet error points and loss
    for mode in plan["model"]:
        entries = [e for run in runs if run["passed"] for e in run["entries"]
                   if run["folder"].split("/")[-1].startswith(mode)]
        double_rows = [(r["esn0_db"], r["errors_double"], r["trials"]) for r in model_rows[mode]]
        fixed_rows = [(r["esn0_db"], r["errors_fixed"], r["trials"]) for r in model_rows[mode]]
        top_rows = count_rows(entries, "outcome")
        double_point, double_low, double_high, double_draws = fit_with_interval(double_rows, 1)
        fixed_point, fixed_low, fixed_high, _ = fit_with_interval(fixed_rows, 2)
        result = {"model_double": double_rows, "model_fixed": fixed_rows, "top": top_rows,
                  "point_double": [double_point, double_low, double_high],
                  "point_fixed": [fixed_point, fixed_low, fixed_high]}
        if top_rows:
            result["bursts_top"] = sum(r[2] for r in top_rows)
            result["paired_top_vs_double"] = [count_rows(entries, "double"), count_rows(entries, "fixed")]

            # Without two points near the target rate the points only bracket it
            near = {x for x, e, n in top_rows if FIT_LOW <= e / n <= FIT_HIGH}
            above = [x for x, e, n in top_rows if e / n > TARGET_PER]
            below = [x for x, e, n in top_rows if e / n <= TARGET_PER and x > max(above, default=-99.0)]
            if len(near) < 2 or not below:
                low = max(above, default=None)
                high = min(below, default=None)
                result["point_top"] = [None, low, high]
                result["loss_db"] = [None, None if low is None else low - double_point,
                                     None if high is None else high - double_point]
            else:
                top_point, top_low, top_high, top_draws = fit_with_interval(top_rows, 3)
                size = min(len(top_draws), len(double_draws))
                losses = np.array(top_draws[:size]) - np.array(double_draws[:size])
                result["point_top"] = [top_point, top_low, top_high]
                result["loss_db"] = [top_point - double_point, *np.percentile(losses, [2.5, 97.5]).tolist()]
        report["modes"][mode] = result

    # Detection at the QPSK 1/3 point
    entries = [e for run in runs if run["passed"] for e in run["entries"]
               if run["folder"].split("/")[-1].startswith("detect")]
    sent = [e for e in entries if e["present"]]
    empty = [e for e in entries if not e["present"]]
    missed = sum(e["outcome"] == OUT_NO_BURST for e in sent)
    false_hits = sum(e["outcome"] != OUT_NO_BURST for e in empty)
    report["detection"] = {"sent": len(sent), "missed": missed, "empty": len(empty), "false": false_hits,
                           "missed_upper95": clopper_upper(missed, len(sent)),
                           "false_upper95": clopper_upper(false_hits, len(empty))}
    report["runs"] = [{k: v for k, v in run.items() if k != "entries"} for run in runs]
    report["largest_latency"] = max((run.get("latency", 0) for run in runs), default=0)
    with open(os.path.join(args.out, "accuracy.json"), "w") as handle:
        json.dump(report, handle, indent=1)
    print_report(report)

    # Every figure must come from completed runs and meet its target
    verdict = not failed
    verdict &= all(row["false_slips"] <= TARGET_FALSE_SLIPS * row["boundaries"] for row in report["tracker"])
    for mode, result in report["modes"].items():
        loss = result.get("loss_db", [None])[0]
        verdict &= loss is not None and loss < TARGET_LOSS_DB
    detection = report["detection"]
    verdict &= detection["sent"] > 0 and detection["empty"] > 0
    verdict &= detection["missed"] < TARGET_MISSED * max(1, detection["sent"])
    verdict &= detection["false"] < TARGET_FALSE * max(1, detection["empty"])
    for run in runs:
        if not run["passed"]:
            print(f"run {'not finished' if run.get('missing') else 'failed'}: {run['folder']}")
    print("ACCURACY TARGETS MET" if verdict else "ACCURACY TARGETS MISSED")
    return 0 if verdict else 1


def print_report(report):
    print_tracker(report["tracker"])
    print_widths(report["widths"])
    for mode, result in report["modes"].items():
        print(f"{mode}: 1% point, double model {result['point_double'][0]:.2f} dB "
              f"[{result['point_double'][1]:.2f}, {result['point_double'][2]:.2f}], "
              f"fixed model {result['point_fixed'][0]:.2f} dB")
        for rows, name in ((result["model_double"], "double"), (result["model_fixed"], "fixed"),
                           (result["top"], "rbd_top")):
            print(f"  {name:8s} " + "  ".join(f"{x:+.2f} dB {e}/{n}" for x, e, n in rows))
        if "loss_db" in result and result["loss_db"][0] is None:
            def text(value):
                return "none" if value is None else f"{value:.2f} dB"

            low, high = result["point_top"][1:]
            print(f"  rbd_top 1% point not fitted on {result['bursts_top']} bursts: highest point above 1% "
                  f"{text(low)}, lowest point at or below it {text(high)}")
            if high is None:
                print(f"  implementation loss at least {text(result['loss_db'][1])}")
            else:
                print(f"  implementation loss between {text(result['loss_db'][1])} and {text(result['loss_db'][2])}")
        elif "loss_db" in result:
            print(f"  rbd_top 1% point {result['point_top'][0]:.2f} dB [{result['point_top'][1]:.2f}, "
                  f"{result['point_top'][2]:.2f}] on {result['bursts_top']} bursts, implementation loss "
                  f"{result['loss_db'][0]:.2f} dB [{result['loss_db'][1]:.2f}, {result['loss_db'][2]:.2f}]")
    detection = report["detection"]
    print(f"detection: missed {detection['missed']} of {detection['sent']} (95% upper bound "
          f"{100 * detection['missed_upper95']:.2f}%), false {detection['false']} of {detection['empty']} empty "
          f"windows (95% upper bound {100 * detection['false_upper95']:.3f}%)")
    rates = [run["clocks"] / run["seconds"] for run in report["runs"] if run.get("clocks") and run["seconds"]]
    if rates:
        print(f"simulation speed: median {np.median(rates):.0f} clocks per second over {len(rates)} runs "
              f"of 16 carriers")
    print(f"largest outcome latency {report['largest_latency']} clocks")


def model_only(args):
    """The steps of the accuracy run that need no rbd_top: tracker false
    slips, decoder widths and the 1% points of both model twins."""
    os.makedirs(args.out, exist_ok=True)
    plan = load_cases(args.cases[0])
    report = {"cases": args.cases[0], "modes": {}}
    report["tracker"] = tracker_sweep(os.path.join(args.out, "sweep"), plan["tracker"], args.processes)
    print_tracker(report["tracker"])
    report["widths"] = width_sweep(os.path.join(args.out, "sweep"), plan["widths"], args.processes)
    print_widths(report["widths"])
    for mode, sweep in plan["model"].items():
        rows = model_sweep(os.path.join(args.out, "model"), mode, sweep["points"], sweep["trials"], sweep["seed"],
                           args.processes)
        double_rows = [(r["esn0_db"], r["errors_double"], r["trials"]) for r in rows]
        fixed_rows = [(r["esn0_db"], r["errors_fixed"], r["trials"]) for r in rows]
        report["modes"][mode] = {"model_double": double_rows, "model_fixed": fixed_rows,
                                 "point_double": list(fit_with_interval(double_rows, 1)[:3]),
                                 "point_fixed": list(fit_with_interval(fixed_rows, 2)[:3])}
        result = report["modes"][mode]
        print(f"{mode}: 1% point, double model {result['point_double'][0]:.2f} dB "
              f"[{result['point_double'][1]:.2f}, {result['point_double'][2]:.2f}], fixed model "
              f"{result['point_fixed'][0]:.2f} dB [{result['point_fixed'][1]:.2f}, {result['point_fixed'][2]:.2f}]")
        for table, name in ((double_rows, "double"), (fixed_rows, "fixed")):
            print(f"  {name:8s} " + "  ".join(f"{x:+.2f} dB {e}/{n}" for x, e, n in table))
    with open(os.path.join(args.out, "sweeps.json"), "w") as handle:
        json.dump(report, handle, indent=1)
    verdict = all(row["false_slips"] <= TARGET_FALSE_SLIPS * row["boundaries"] for row in report["tracker"])
    print("FALSE SLIP RATE MET" if verdict else "FALSE SLIP RATE MISSED")
    return 0 if verdict else 1


def top_only(args):
    """rbd_top runs of case files, with error counts per carrier Es/N0, and
    the pooled figures of each case. With --finished the runs are only read
    back, and a run not finished is named and left out of the pool."""
    cases = []
    for path in args.cases:
        cases += [case for case in load_cases(path)["top"] if case not in cases]
    runs = run_cases(args.out, cases, args.processes, args.finished)
    for run in runs:
        if run.get("missing"):
            print(f"{run['folder']}: not finished")
            continue
        rows = count_rows(run["entries"], "outcome")
        sent = [e for e in run["entries"] if e["present"]]
        empty = [e for e in run["entries"] if not e["present"]]
        print(f"{run['folder']}: passed {run['passed']}, {run.get('clocks', 0)} clocks in {run['seconds']} s, "
              f"latency {run.get('latency', 0)}")
        print("  " + "  ".join(f"{x:+.2f} dB {e}/{n}" for x, e, n in rows))
        print(f"  missed {sum(e['outcome'] == OUT_NO_BURST for e in sent)} of {len(sent)}, false "
              f"{sum(e['outcome'] != OUT_NO_BURST for e in empty)} of {len(empty)}")
    for case in cases:
        print_pooled(case, [run for run in runs if run["passed"] and
                            os.path.basename(run["folder"]).rsplit("_", 1)[0] == case["name"]])
    return 0 if all(run["passed"] for run in runs) else 1


def print_pooled(case, runs):
    """Counts of one case over its passed runs."""
    entries = [e for run in runs for e in run["entries"]]
    seeds = f"{case['seed']} to {case['seed'] + case.get('runs', 1) - 1}"
    print(f"{case['name']}: {len(runs)} of {case.get('runs', 1)} runs passed, seeds {seeds}")
    if case["kind"] == "detect":
        sent = [e for e in entries if e["present"]]
        empty = [e for e in entries if not e["present"]]
        missed = sum(e["outcome"] == OUT_NO_BURST for e in sent)
        false_hits = sum(e["outcome"] != OUT_NO_BURST for e in empty)
        print(f"  missed {missed} of {len(sent)} (95% upper bound {100 * clopper_upper(missed, len(sent)):.3f}%), "
              f"false {false_hits} of {len(empty)} (95% upper bound "
              f"{100 * clopper_upper(false_hits, len(empty)):.3f}%)")
        return

    # Failures, both model twins on the same bursts, and repaired slips reported
    rows = count_rows(entries, "outcome")
    fixed = dict((x, e) for x, e, _ in count_rows(entries, "fixed"))
    double = dict((x, e) for x, e, _ in count_rows(entries, "double"))
    print("  Es/N0 dB  failed     rate    95% interval       fixed  double  slips  failed with slips")
    for x, e, n in rows:
        low, high = rate_interval(e, n)
        point = [entry for entry in entries if entry["present"] and entry["esn0_db"] == x]
        slipped = sum(entry["slips"] > 0 for entry in point)
        failed_slipped = sum(entry["slips"] > 0 and entry["outcome"] != OUT_DECODED for entry in point)
        print(f"  {x:+7.2f}  {e:5d}/{n:<5d} {100 * e / n:6.2f}%  {100 * low:5.2f}% to {100 * high:5.2f}%"
              f"  {fixed[x]:5d}  {double[x]:5d}  {slipped:5d}  {failed_slipped:5d}")
    if len(rows) < 2:
        return
    point, low, high, draws = interpolate_with_interval(rows, 4)
    print(f"  1% point by interpolation {point:.2f} dB (95% interval {low:.2f} to {high:.2f} dB, "
          f"{draws} of {BOOTSTRAP_DRAWS} draws bracket 1%)")
    point, low, high, _ = fit_with_interval(rows, 3)
    print(f"  1% point by logistic fit {point:.2f} dB (95% interval {low:.2f} to {high:.2f} dB)")


def main(argv):
    parser = argparse.ArgumentParser(description="Long runs for the accuracy and load targets.")
    parser.add_argument("command", choices=("accuracy", "figures", "top", "model", "sweeps", "false", "case", "load",
                                                   "rates"))
    parser.add_argument("out", help="build folder")
    parser.add_argument("--cases", nargs="+", default=["dv/tests/cases/accuracy.json"])
    parser.add_argument("--case", default="dv/tests/cases/accuracy_top.json")
    parser.add_argument("--mode", choices=sorted(MODES), default="qpsk13")
    parser.add_argument("--points", type=float, nargs="+", default=[-1.0, -0.5, 0.0, 0.5, 1.0])
    parser.add_argument("--trials", type=int, default=1000)
    parser.add_argument("--esn0", type=float, default=10.0)
    parser.add_argument("--slots", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--norm", type=int, default=NORM_EIGHTHS, help="fixed decoder normalization, eighths")
    parser.add_argument("--w-drift", type=int, default=None, help="tracker drift prior weight of the fixed twin")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--finished", action="store_true", help="read back finished runs only")
    args = parser.parse_args(argv)

    # Runs are started inside their own folders, so every path must be absolute
    args.out = os.path.abspath(args.out)

    if args.command == "load":
        rbd_burst.write_scenario(full_load_scenario(args.esn0, args.slots, args.seed), args.out)
        return 0
    if args.command == "case":
        write_case(load_cases(args.case), args.out)
        return 0
    if args.command in ("accuracy", "figures"):
        return accuracy(args)
    if args.command == "top":
        return top_only(args)
    if args.command == "rates":
        return rate_offsets(args)
    if args.command == "sweeps":
        return model_only(args)
    if args.command == "model":
        rows = model_sweep(args.out, args.mode, args.points, args.trials, args.seed, args.processes, args.norm,
                           args.w_drift)
        with open(os.path.join(args.out, f"model_{args.mode}.json"), "w") as handle:
            json.dump(rows, handle, indent=1)
        return 0
    hits = model_false_detection(args.out, args.trials, args.seed)
    print(json.dumps({"false_detection": hits, "trials": args.trials}))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
