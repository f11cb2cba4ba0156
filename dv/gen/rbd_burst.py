#!/usr/bin/env python3
# ============================================================================
# rbd_burst.py : burst stimulus generator and code parameters
# ============================================================================

import argparse
import functools
import json
import math
import os
import shutil
import sys

import numpy as np
import py3gpp
import py3gpp.codes
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph

# ============================================================================
# Constants
# ============================================================================

PREAMBLE_SYMBOLS = 64
SEGMENT_SYMBOLS = 32
PILOT_SYMBOLS = 2
MAX_BURST_SYMBOLS = 4096
MIN_PAYLOAD_BITS = 256
MAX_PAYLOAD_BITS = 1536
CRC_BITS = 16
SAMPLES_PER_SYMBOL = 2
SAMPLE_BITS = 12
ROLL_OFF = 0.25
RRC_SPAN_SYMBOLS = 8

BG2_SYSTEMATIC = 10
BG2_COLUMNS = 52
BG2_ROWS = 42
MIN_ROWS = 4

LIFTING_SIZES = (36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160)

UNIQUE_WORD = 0x2707_8790_D841_9FFB_11FE_9868_2C47_F16F
PILOT_INDEX = 0

QM = {"qpsk": 2, "8psk": 3, "16apsk": 4}
MODULATION_CODE = {"qpsk": 0, "8psk": 1, "16apsk": 2}
RATES = (1 / 5, 1 / 4, 1 / 3, 2 / 5, 1 / 2, 3 / 5, 2 / 3, 3 / 4, 4 / 5)
RING_RATIO_UQ35 = (101, 101, 101, 101, 101, 101, 101, 91, 88)

# ============================================================================
# Code parameters
# ============================================================================


def lifting_set(zc):
    for index, sizes in enumerate(getZarray()):
        if zc in sizes:
            return index
    raise ValueError(f"{zc} is not a lifting size")


def code_params(payload_bytes, data_symbols, qm):
    k_prime = 8 * payload_bytes + CRC_BITS
    if k_prime > 640:
        kb = 10
    elif k_prime > 560:
        kb = 9
    elif k_prime > 192:
        kb = 8
    else:
        kb = 6
    zc = min(z for z in LIFTING_SIZES if kb * z >= k_prime)
    k = BG2_SYSTEMATIC * zc
    filler = k - k_prime
    ncb = (BG2_COLUMNS - 2) * zc
    e = qm * data_symbols
    last = e + filler - 1 if e + filler <= ncb else ncb - 1
    rows = min(BG2_ROWS, max(MIN_ROWS, last // zc - 7))
    return {
        "zc_index": LIFTING_SIZES.index(zc),
        "zc": zc,
        "kb": kb,
        "k_prime": k_prime,
        "k": k,
        "filler": filler,
        "ncb": ncb,
        "e": e,
        "rows": rows,
        "set_index": lifting_set(zc),
    }


def burst_length(data_symbols):
    return PREAMBLE_SYMBOLS + data_symbols + PILOT_SYMBOLS * math.ceil(data_symbols / SEGMENT_SYMBOLS)


def data_symbols_for(payload_bytes, rate_index, qm):
    """Fewest data symbols that carry the payload at the nominal rate."""
    k_prime = 8 * payload_bytes + CRC_BITS
    return math.ceil(k_prime / (RATES[rate_index] * qm))


# ============================================================================
# CRC and LDPC encoding
# ============================================================================


def payload_bits(payload):
    """Bytes to bits, a_0 the MSB of byte 0."""
    return np.unpackbits(np.array([int(byte) for byte in payload], dtype=np.uint8)).astype(int)


def crc_attach(bits):
    return py3gpp.nrCRCEncode(np.asarray(bits, dtype=int), "16")[:, 0].astype(int)


@functools.lru_cache(maxsize=None)
def base_graph(set_index):
    """py3gpp's base graph 2 table of one set, read from its CSV once."""
    return _load_basegraph(set_index, 2)


def parity_ok(base, zc, bits):
    """Syndrome check over the circulants that are present only, which is
    py3gpp's _check_cw without its empty positions."""
    for row in base:
        syndrome = np.zeros(zc, dtype=int)
        for column in np.nonzero(row >= 0)[0]:
            syndrome ^= np.roll(bits[column * zc : (column + 1) * zc], -int(row[column]))
        if syndrome.any():
            return False
    return True


def ldpc_encode(block_bits, params):
    """Code block of K' bits to the 50 Zc circular buffer bits, -1 for filler."""
    zc = params["zc"]
    k = params["k"]
    message = np.full(k, -1, dtype=int)
    message[: len(block_bits)] = block_bits

    # nrLDPCEncode in py3gpp 0.6.0 derives the set index from K = 10 Zc
    # instead of from Zc, so for Zc up to 64 it uses the wrong shift set, and
    # it is slow. Encode with py3gpp's own table and encoder at the set
    # holding Zc, for every size.
    clean = np.where(message < 0, 0, message)
    full = _encode_thangaraj(base_graph(params["set_index"]), zc, clean).astype(int)
    full[:k][message < 0] = -1
    codeword = full[2 * zc :]

    check = np.concatenate([np.where(message < 0, 0, message)[: 2 * zc], np.where(codeword < 0, 0, codeword)])
    if not parity_ok(base_graph(params["set_index"]), zc, check.astype(int)):
        raise RuntimeError("encoder output fails the parity check")
    return codeword


def rate_match(codeword, e, qm):
    """NR bit selection from k0 = 0 and bit interleaving, any Qm."""
    selected = np.resize(codeword[codeword >= 0], e)
    return selected.reshape(qm, e // qm).ravel(order="F")


def rate_match_py3gpp(codeword, e, qm):
    name = {2: "QPSK", 4: "16QAM"}[qm]
    return py3gpp.nrRateMatchLDPC(codeword.reshape(-1, 1).astype(float), e, 0, name, 1).astype(int)


# ============================================================================
# Mapping
# ============================================================================

APSK_INNER = {0b1100: 1, 0b1110: 3, 0b1111: 5, 0b1101: 7}
APSK_OUTER = (0b0100, 0b0000, 0b1000, 0b1010, 0b0010, 0b0110, 0b0111, 0b0011, 0b1011, 0b1001, 0b0001, 0b0101)


def ring_ratio(rate_index):
    return RING_RATIO_UQ35[rate_index] / 32.0


def constellation(modulation, rate_index=0):
    """Points indexed by label value, b0 the most significant label bit."""
    if modulation == "qpsk":
        points = np.zeros(4, dtype=complex)
        for label in range(4):
            b0, b1 = label >> 1, label & 1
            points[label] = ((1 - 2 * b0) + 1j * (1 - 2 * b1)) / math.sqrt(2)
        return points
    if modulation == "8psk":
        points = np.zeros(8, dtype=complex)
        for m in range(8):
            points[m ^ (m >> 1)] = np.exp(1j * (2 * m + 1) * math.pi / 8)
        return points
    if modulation == "16apsk":
        gamma = ring_ratio(rate_index)
        inner = math.sqrt(16 / (4 + 12 * gamma**2))
        outer = gamma * inner
        points = np.zeros(16, dtype=complex)
        for label, odd in APSK_INNER.items():
            points[label] = inner * np.exp(1j * odd * math.pi / 4)
        for index, label in enumerate(APSK_OUTER):
            points[label] = outer * np.exp(1j * (2 * index + 1) * math.pi / 12)
        return points
    raise ValueError(f"unknown modulation {modulation}")


def map_bits(bits, modulation, rate_index=0):
    qm = QM[modulation]
    groups = np.asarray(bits, dtype=int).reshape(-1, qm)
    labels = np.zeros(len(groups), dtype=int)
    for i in range(qm):
        labels = (labels << 1) | groups[:, i]
    return constellation(modulation, rate_index)[labels]


def preamble_symbols():
    q = np.array([(UNIQUE_WORD >> (2 * k)) & 3 for k in range(PREAMBLE_SYMBOLS)])
    return np.exp(1j * (math.pi / 4 + q * math.pi / 2))


def burst_symbols(data):
    """Preamble, then data segments each closed by a pilot block."""
    pilot = np.full(PILOT_SYMBOLS, np.exp(1j * PILOT_INDEX * math.pi / 2 + 1j * math.pi / 4))
    parts = [preamble_symbols()]
    for start in range(0, len(data), SEGMENT_SYMBOLS):
        parts.append(data[start : start + SEGMENT_SYMBOLS])
        parts.append(pilot)
    return np.concatenate(parts)


def symbol_kinds(data_symbols):
    """0 preamble, 1 pilot, 2 data for every burst symbol."""
    kinds = [0] * PREAMBLE_SYMBOLS
    for start in range(0, data_symbols, SEGMENT_SYMBOLS):
        kinds += [2] * min(SEGMENT_SYMBOLS, data_symbols - start) + [1] * PILOT_SYMBOLS
    return np.array(kinds)


# ============================================================================
# Pulse shaping
# ============================================================================


def rrc(t, beta=ROLL_OFF):
    """Root-raised-cosine pulse at time t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.zeros_like(t)
    edge = 1 / (4 * beta)
    centre = np.abs(t) < 1e-9
    corner = np.abs(np.abs(t) - edge) < 1e-9
    other = ~(centre | corner)
    out[centre] = 1 - beta + 4 * beta / math.pi
    out[corner] = (beta / math.sqrt(2)) * (
        (1 + 2 / math.pi) * math.sin(math.pi / (4 * beta)) + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta))
    )
    x = t[other]
    out[other] = (np.sin(math.pi * x * (1 - beta)) + 4 * beta * x * np.cos(math.pi * x * (1 + beta))) / (
        math.pi * x * (1 - (4 * beta * x) ** 2)
    )
    return out


def rrc_taps():
    span = RRC_SPAN_SYMBOLS * SAMPLES_PER_SYMBOL
    taps = rrc(np.arange(-span, span + 1) / SAMPLES_PER_SYMBOL)
    return taps / math.sqrt(np.sum(taps**2))


def rrc_gain():
    return 1 / math.sqrt(np.sum(rrc(np.arange(-RRC_SPAN_SYMBOLS * 2, RRC_SPAN_SYMBOLS * 2 + 1) / 2) ** 2))


def shaped_rms():
    """RMS per sample of unit-energy symbols after both filters."""
    overall = np.convolve(rrc_taps(), rrc_taps())
    return math.sqrt(np.sum(overall**2) / SAMPLES_PER_SYMBOL)


def symbol_spacing(rate_ppm=0.0):
    """Samples per symbol of a terminal whose symbol clock is rate_ppm fast."""
    return SAMPLES_PER_SYMBOL / (1 + rate_ppm * 1e-6)


def transmit(symbols, first_sample, total_samples, rate_ppm=0.0):
    """Transmit-filtered burst at 2 samples per symbol, first symbol peak at
    the fractional sample position first_sample."""
    out = np.zeros(total_samples, dtype=complex)
    gain = rrc_gain()
    spacing = symbol_spacing(rate_ppm)
    span = RRC_SPAN_SYMBOLS * SAMPLES_PER_SYMBOL
    for k, symbol in enumerate(symbols):
        centre = first_sample + spacing * k
        low = max(0, int(math.floor(centre)) - span)
        high = min(total_samples, int(math.ceil(centre)) + span + 1)
        if low >= high:
            continue
        n = np.arange(low, high)
        out[low:high] += symbol * gain * rrc((n - centre) / spacing)
    return out


# ============================================================================
# Bursts and carrier streams
# ============================================================================


class Burst:
    """One scheduled burst and everything needed to check its outcome."""

    def __init__(self, rng, slot, offset, payload_bytes, modulation="qpsk", rate_index=2, data_symbols=None,
                 amplitude=256.0, timing=0.0, freq=0.0, phase=None, present=True, terminal=0, rate_ppm=0.0):
        self.slot = slot
        self.offset = offset
        self.payload_bytes = payload_bytes
        self.modulation = modulation
        self.rate_index = rate_index
        qm = QM[modulation]
        self.data_symbols = data_symbols or data_symbols_for(payload_bytes, rate_index, qm)
        self.amplitude = amplitude
        self.timing = timing
        self.freq = freq
        self.rate_ppm = rate_ppm
        self.phase = float(rng.uniform(0, 2 * math.pi)) if phase is None else phase
        self.present = present
        self.terminal = terminal
        if not MIN_PAYLOAD_BITS <= 8 * payload_bytes <= MAX_PAYLOAD_BITS:
            raise ValueError(f"payload of {payload_bytes} bytes is out of range")
        if burst_length(self.data_symbols) > MAX_BURST_SYMBOLS:
            raise ValueError(f"{self.data_symbols} data symbols exceed the burst length")
        self.params = code_params(payload_bytes, self.data_symbols, qm)
        self.payload = [int(b) for b in rng.integers(0, 256, payload_bytes)]

        self.block = crc_attach(payload_bits(self.payload))
        self.codeword = ldpc_encode(self.block, self.params)
        self.bits = rate_match(self.codeword, self.params["e"], qm)
        self.symbols = burst_symbols(map_bits(self.bits, modulation, rate_index))

    @property
    def length(self):
        return burst_length(self.data_symbols)

    @property
    def span_symbols(self):
        """Burst length in nominal symbol periods."""
        return self.length * symbol_spacing(self.rate_ppm) / SAMPLES_PER_SYMBOL

    def plan_words(self, carrier, superframe_slots=None):
        slot_index = self.slot % superframe_slots if superframe_slots else self.slot
        words = [
            (slot_index & 0xFFFF) | ((self.offset & 0xFFF) << 16) | ((carrier & 0xF) << 28),
            (self.data_symbols & 0xFFF) | (MODULATION_CODE[self.modulation] << 12) | ((self.rate_index & 0xF) << 14)
            | ((self.payload_bytes & 0xFF) << 18),
            (self.terminal & 0xFFFF) | ((int(round(self.amplitude * 16)) & 0xFFFF) << 16),
            0,
        ]
        return words

    def record(self, carrier):
        return {
            "carrier": carrier,
            "slot": self.slot,
            "offset": self.offset,
            "terminal": self.terminal,
            "present": self.present,
            "modulation": self.modulation,
            "rate_index": self.rate_index,
            "payload_bytes": self.payload_bytes,
            "data_symbols": self.data_symbols,
            "burst_length": self.length,
            "amplitude": self.amplitude,
            "timing": self.timing,
            "freq": self.freq,
            "rate_ppm": self.rate_ppm,
            "phase": self.phase,
            "payload": self.payload,
            "params": self.params,
        }


def carrier_stream(rng, bursts, slot_symbols, slots, esn0_db, reference_amplitude, phase_noise=0.0):
    """Matched-filtered, quantized samples of one carrier over whole slots.

    The noise level follows from esn0_db at reference_amplitude, so bursts at
    another amplitude see a proportionally different Es/N0.
    """
    total = SAMPLES_PER_SYMBOL * slot_symbols * slots
    scale = 1 / shaped_rms()
    received = np.zeros(total, dtype=complex)

    for burst in bursts:
        if not burst.present:
            continue
        first = SAMPLES_PER_SYMBOL * (burst.slot * slot_symbols + burst.offset + burst.timing)
        wave = transmit(burst.symbols, first, total, burst.rate_ppm) * burst.amplitude * scale
        n = np.arange(total)
        rotation = 2 * math.pi * burst.freq * (n - first) / SAMPLES_PER_SYMBOL + burst.phase
        if phase_noise > 0:
            rotation = rotation + np.cumsum(rng.normal(0, phase_noise, total))
        received += wave * np.exp(1j * rotation)

    # White noise at the transmit filter output, Es/N0 per symbol
    noise_std = reference_amplitude * scale * 10 ** (-esn0_db / 20)
    if np.isfinite(esn0_db):
        received += (rng.normal(0, 1, total) + 1j * rng.normal(0, 1, total)) * noise_std / math.sqrt(2)

    filtered = np.convolve(received, rrc_taps(), mode="same")
    return quantize(filtered)


def quantize(samples):
    limit = 2 ** (SAMPLE_BITS - 1)
    i = np.clip(np.round(samples.real), -limit, limit - 1).astype(int)
    q = np.clip(np.round(samples.imag), -limit, limit - 1).astype(int)
    return i, q


def pack_sample(i, q):
    mask = (1 << SAMPLE_BITS) - 1
    return ((int(q) & mask) << SAMPLE_BITS) | (int(i) & mask)


# ============================================================================
# Scenario files
# ============================================================================


def build_scenario(scenario):
    """Bursts and sample streams of every carrier in a scenario dictionary."""
    rng = np.random.default_rng(scenario["seed"])
    slot_clocks = scenario["slot_clocks"]
    slots = scenario["slots"]
    carriers = {}
    for carrier in scenario["carriers"]:
        period = carrier["period"]
        if slot_clocks % (SAMPLES_PER_SYMBOL * period) != 0:
            raise ValueError("a slot must hold whole symbols of every carrier")
        carriers[carrier["carrier"]] = dict(carrier, slot_symbols=slot_clocks // (SAMPLES_PER_SYMBOL * period))

    bursts = []
    for terminal, spec in enumerate(scenario["bursts"]):
        carrier = carriers[spec["carrier"]]
        burst = Burst(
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
            rate_ppm=spec.get("rate_ppm", 0.0),
        )
        burst.plan = spec.get("plan", 0)
        if burst.offset + burst.length + 8 > carrier["slot_symbols"] * (slots - burst.slot):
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
            carrier.get("phase_noise", 0.0),
        )
    return carriers, bursts, streams


def write_scenario(scenario, out):
    write_built(scenario, *build_scenario(scenario), out)


def write_built(scenario, carriers, bursts, streams, out):
    """Stimulus files of a built scenario, which the caller may have changed
    after build_scenario."""
    os.makedirs(out, exist_ok=True)
    shutil.copyfile(os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv"), f"{out}/bg2.csv")

    superframe_slots = scenario.get("superframe_slots", scenario["slots"])
    plans = sorted({burst.plan for _, burst in bursts} | {0})
    for plan in plans:
        members = [(carrier, burst) for carrier, burst in bursts if burst.plan == plan]
        name = "plan.txt" if plan == 0 else f"plan_{plan}.txt"
        with open(f"{out}/{name}", "w") as handle:
            handle.write(f"{len(members)}\n")
            for carrier, burst in members:
                words = burst.plan_words(carrier, superframe_slots)
                handle.write(" ".join(f"{word:08x}" for word in words) + "\n")

    with open(f"{out}/expect.txt", "w") as handle:
        handle.write(f"{len(bursts)}\n")
        for entry, (carrier, burst) in enumerate(bursts):
            slot_symbols = carriers[carrier]["slot_symbols"]
            end = SAMPLES_PER_SYMBOL * (burst.slot * slot_symbols + burst.offset + burst.timing + burst.span_symbols)
            nominal = SAMPLES_PER_SYMBOL * (burst.slot * slot_symbols + burst.offset)
            handle.write(
                f"{entry} {burst.terminal} {carrier} {burst.slot} {int(burst.present)} "
                f"{burst.payload_bytes} {burst.length} {int(math.ceil(end))} {nominal} "
                f"{burst.data_symbols} {MODULATION_CODE[burst.modulation]} {burst.rate_index}\n"
            )
            handle.write(" ".join(f"{byte:02x}" for byte in burst.payload) + "\n")

    with open(f"{out}/carriers.txt", "w") as handle:
        handle.write(f"{scenario['slot_clocks']} {scenario['slots']} {superframe_slots}\n")
        handle.write(f"{len(carriers)}\n")
        for number, carrier in carriers.items():
            handle.write(f"{number} {carrier['period']} {carrier['slot_symbols']}\n")

    for number, (i, q) in streams.items():
        with open(f"{out}/carrier_{number}.txt", "w") as handle:
            handle.write(f"{len(i)}\n")
            handle.write("\n".join(f"{pack_sample(a, b):06x}" for a, b in zip(i, q)) + "\n")

    with open(f"{out}/bursts.json", "w") as handle:
        json.dump({"scenario": scenario, "bursts": [burst.record(c) for c, burst in bursts]}, handle, indent=1)


# ============================================================================
# Command line
# ============================================================================


def main(argv):
    parser = argparse.ArgumentParser(description="Write burst stimulus for a scenario.")
    parser.add_argument("scenario", help="scenario JSON file")
    parser.add_argument("out", help="output folder")
    parser.add_argument("--params", action="store_true", help="print the code parameters of every burst")
    args = parser.parse_args(argv)

    with open(args.scenario) as handle:
        scenario = json.load(handle)
    write_scenario(scenario, args.out)
    if args.params:
        with open(f"{args.out}/bursts.json") as handle:
            for record in json.load(handle)["bursts"]:
                print(record["terminal"], record["params"])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
