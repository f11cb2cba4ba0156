#!/usr/bin/env python3
# ============================================================================
# rbd_recovery.py : fault scenarios built on the burst generator
# ============================================================================

import json
import math
import os
import shutil
import sys

import numpy as np
import py3gpp.codes

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rbd_burst  # noqa: E402

# ============================================================================
# Plan word fields
# ============================================================================

# Field name: (word, lsb, width)
FIELDS = {
    "slot": (0, 0, 16),
    "offset": (0, 16, 12),
    "carrier": (0, 28, 4),
    "data_len": (1, 0, 12),
    "modulation": (1, 12, 2),
    "rate": (1, 14, 4),
    "bytes": (1, 18, 8),
    "reserved": (1, 26, 6),
    "terminal": (2, 0, 16),
    "amplitude": (2, 16, 16),
    "word3": (3, 0, 32),
}


def set_field(words, name, value):
    word, lsb, width = FIELDS[name]
    mask = ((1 << width) - 1) << lsb
    words[word] = (words[word] & ~mask) | ((int(value) << lsb) & mask)


# ============================================================================
# Faulty bursts
# ============================================================================


def corrupt_crc(burst):
    """Re-encode the burst with one CRC bit inverted, so the codeword is
    valid and only the CRC check can fail."""
    qm = rbd_burst.QM[burst.modulation]
    block = burst.block.copy()
    block[-1] ^= 1
    burst.block = block
    burst.codeword = rbd_burst.ldpc_encode(block, burst.params)
    burst.bits = rbd_burst.rate_match(burst.codeword, burst.params["e"], qm)
    burst.symbols = rbd_burst.burst_symbols(rbd_burst.map_bits(burst.bits, burst.modulation, burst.rate_index))


def scramble(rng, burst):
    """Random data bits in place of the codeword, so no decode converges."""
    burst.bits = rng.integers(0, 2, len(burst.bits))
    burst.symbols = rbd_burst.burst_symbols(rbd_burst.map_bits(burst.bits, burst.modulation, burst.rate_index))


def slip_symbol(data_symbols, segment):
    """Burst position of the data symbol midway between the pilot blocks
    that close segments `segment - 1` and `segment`."""
    last = min(rbd_burst.SEGMENT_SYMBOLS, data_symbols - segment * rbd_burst.SEGMENT_SYMBOLS)
    if last <= 0:
        raise ValueError(f"segment {segment} is past the last data symbol")
    segment_start = rbd_burst.PREAMBLE_SYMBOLS + segment * (rbd_burst.SEGMENT_SYMBOLS + rbd_burst.PILOT_SYMBOLS)
    return segment_start + last // 2


# ============================================================================
# Carrier streams
# ============================================================================


def carrier_stream(rng, bursts, slot_symbols, slots, esn0_db, reference_amplitude):
    """As rbd_burst.carrier_stream, with phase steps on single bursts."""
    total = rbd_burst.SAMPLES_PER_SYMBOL * slot_symbols * slots
    scale = 1 / rbd_burst.shaped_rms()
    received = np.zeros(total, dtype=complex)
    n = np.arange(total)

    for burst in bursts:
        if not burst.present:
            continue
        first = rbd_burst.SAMPLES_PER_SYMBOL * (burst.physical_slot * slot_symbols + burst.offset + burst.timing)
        wave = rbd_burst.transmit(burst.symbols, first, total) * burst.amplitude * scale
        rotation = 2 * math.pi * burst.freq * (n - first) / rbd_burst.SAMPLES_PER_SYMBOL + burst.phase

        # A slip turns the carrier phase between two symbol peaks
        for symbol, degrees in burst.phase_steps:
            edge = first + rbd_burst.SAMPLES_PER_SYMBOL * (symbol - 0.5)
            rotation = rotation + np.where(n >= edge, math.radians(degrees), 0.0)
        received += wave * np.exp(1j * rotation)

    if np.isfinite(esn0_db):
        noise_std = reference_amplitude * scale * 10 ** (-esn0_db / 20)
        received += (rng.normal(0, 1, total) + 1j * rng.normal(0, 1, total)) * noise_std / math.sqrt(2)

    filtered = np.convolve(received, rbd_burst.rrc_taps(), mode="same")
    return rbd_burst.quantize(filtered)


# ============================================================================
# Scenario
# ============================================================================


def expand_trains(scenario):
    """Listed bursts and trains of `count` bursts a carrier, `spacing`
    symbols apart from `offset` plus `stagger` times the carrier's place in
    the list. With trains, the plan is sorted into start order."""
    specs = list(scenario.get("bursts", []))
    for train in scenario.get("trains", []):
        shared = {key: value for key, value in train.items()
                  if key not in ("carriers", "offset", "spacing", "count", "stagger")}
        for n in range(train["count"]):
            for place, carrier in enumerate(train["carriers"]):
                offset = train["offset"] + n * train["spacing"] + place * train.get("stagger", 0)
                specs.append(dict(shared, carrier=carrier, offset=offset))
    if scenario.get("trains"):
        specs.sort(key=lambda spec: (spec["slot"], spec["offset"]))
    return specs


def build(scenario):
    rng = np.random.default_rng(scenario["seed"])
    slot_clocks = scenario["slot_clocks"]
    slots = scenario["slots"]
    superframe_slots = scenario.get("superframe_slots", slots)
    carriers = {}
    for carrier in scenario["carriers"]:
        period = carrier["period"]
        if slot_clocks % (rbd_burst.SAMPLES_PER_SYMBOL * period) != 0:
            raise ValueError("a slot must hold whole symbols of every carrier")
        carriers[carrier["carrier"]] = dict(carrier, slot_symbols=slot_clocks // (rbd_burst.SAMPLES_PER_SYMBOL * period))

    bursts = []
    for terminal, spec in enumerate(expand_trains(scenario)):
        carrier = carriers[spec["carrier"]]
        burst = rbd_burst.Burst(
            rng,
            slot=spec["slot"],
            offset=spec["offset"],
            payload_bytes=spec["payload_bytes"],
            modulation=spec.get("modulation", "qpsk"),
            rate_index=spec.get("rate_index", 2),
            data_symbols=spec.get("data_symbols"),
            amplitude=spec.get("amplitude", carrier["amplitude"]),
            timing=spec.get("timing", 0.0),
            freq=spec.get("freq", 0.0),
            present=spec.get("present", True),
            terminal=spec.get("terminal", terminal + 1),
        )
        burst.plan = spec.get("plan", 0)
        burst.physical_slot = spec["slot"]
        burst.plan_slot = spec.get("plan_slot", spec["slot"] % superframe_slots)
        burst.fields = spec.get("fields", {})
        burst.phase_steps = []
        if spec.get("crc_error"):
            corrupt_crc(burst)
        if spec.get("scramble"):
            scramble(rng, burst)
        for segment, degrees in spec.get("slips", []):
            burst.phase_steps.append((slip_symbol(burst.data_symbols, segment), degrees))
        if burst.present and burst.offset + burst.length + 8 > carrier["slot_symbols"] * (slots - burst.slot):
            raise ValueError(f"burst of terminal {burst.terminal} runs past the last slot")
        bursts.append((spec["carrier"], burst))

    streams = {}
    for number, carrier in carriers.items():
        own = [burst for c, burst in bursts if c == number]
        streams[number] = carrier_stream(
            rng,
            own,
            carrier["slot_symbols"],
            slots,
            carrier.get("esn0_db", float("inf")),
            carrier["amplitude"],
        )
    return carriers, bursts, streams


def plan_words(carrier, burst):
    words = burst.plan_words(carrier)
    set_field(words, "slot", burst.plan_slot)
    for name, value in burst.fields.items():
        set_field(words, name, value)
    return words


def write_scenario(scenario, out):
    carriers, bursts, streams = build(scenario)
    os.makedirs(out, exist_ok=True)
    shutil.copyfile(os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv"), f"{out}/bg2.csv")
    superframe_slots = scenario.get("superframe_slots", scenario["slots"])

    # One file per plan, entries in listed order
    plans = sorted({burst.plan for _, burst in bursts} | {0})
    for plan in plans:
        members = [(carrier, burst) for carrier, burst in bursts if burst.plan == plan]
        name = "plan.txt" if plan == 0 else f"plan_{plan}.txt"
        with open(f"{out}/{name}", "w") as handle:
            handle.write(f"{len(members)}\n")
            for carrier, burst in members:
                handle.write(" ".join(f"{word:08x}" for word in plan_words(carrier, burst)) + "\n")

    # The expected slot is the plan's slot index, and the end sample follows
    # the slot in which the samples were sent
    with open(f"{out}/expect.txt", "w") as handle:
        handle.write(f"{len(bursts)}\n")
        for entry, (carrier, burst) in enumerate(bursts):
            slot_symbols = carriers[carrier]["slot_symbols"]
            start = burst.physical_slot * slot_symbols + burst.offset
            end = rbd_burst.SAMPLES_PER_SYMBOL * (start + burst.timing + burst.length)
            nominal = rbd_burst.SAMPLES_PER_SYMBOL * start
            handle.write(
                f"{entry} {burst.terminal} {carrier} {burst.plan_slot} {int(burst.present)} "
                f"{burst.payload_bytes} {burst.length} {int(math.ceil(end))} {nominal} "
                f"{burst.data_symbols} {rbd_burst.MODULATION_CODE[burst.modulation]} {burst.rate_index}\n"
            )
            handle.write(" ".join(f"{byte:02x}" for byte in burst.payload) + "\n")

    with open(f"{out}/carriers.txt", "w") as handle:
        handle.write(f"{scenario['slot_clocks']} {scenario['slots']} {superframe_slots}\n")
        handle.write(f"{len(carriers)}\n")
        for number, carrier in carriers.items():
            handle.write(f"{number} {carrier['period']} {carrier['slot_symbols']}\n")

    # A carrier with a sample limit goes silent after that many samples
    for number, (i, q) in streams.items():
        limit = carriers[number].get("samples", len(i))
        i, q = i[:limit], q[:limit]
        with open(f"{out}/carrier_{number}.txt", "w") as handle:
            handle.write(f"{len(i)}\n")
            handle.write("\n".join(f"{rbd_burst.pack_sample(a, b):06x}" for a, b in zip(i, q)) + "\n")

    with open(f"{out}/bursts.json", "w") as handle:
        records = []
        for carrier, burst in bursts:
            record = burst.record(carrier)
            record["plan_slot"] = burst.plan_slot
            record["phase_steps"] = burst.phase_steps
            records.append(record)
        json.dump({"scenario": scenario, "bursts": records}, handle, indent=1)


def run_case(name, out):
    """Writes the stimulus of dv/tests/cases/<name>.json into out."""
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    with open(os.path.join(root, "dv", "tests", "cases", f"{name}.json")) as handle:
        scenario = json.load(handle)
    write_scenario(scenario, out)


if __name__ == "__main__":
    run_case(sys.argv[1], sys.argv[2])
