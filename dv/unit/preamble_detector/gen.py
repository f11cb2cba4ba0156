# ============================================================================
# gen.py : preamble detector test windows and expected outcomes
# ============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import burst_model as bm  # noqa: E402

# ============================================================================
# Test plan
# ============================================================================

SEED = 20261220
CARRIERS = 16
WORD_SAMPLES = 4
WINDOW_SAMPLES = bm.WINDOW_WORDS * WORD_SAMPLES
COUNT_MOD = 1 << 32

EDGE_TRIALS = 96
NOISE_TRIALS = 1200
STRONG_TRIALS = 2400
BACK_TO_BACK_TRIALS = 48
SENSITIVITY_TRIALS = 3200
LOW_TRIALS = 1600
ERROR_TRIALS = 16
KILL_TRIALS = 32
FLOOR_TRIALS = 2400

# Outcome categories, shared with the testbench
CAT_EDGE = 0
CAT_NOISE = 1
CAT_STRONG = 2
CAT_AFTER_STRONG = 3
CAT_LATE_FIRST = 4
CAT_ON_TIME_SECOND = 5
CAT_SENSITIVITY = 6
CAT_OVERRUN = 7
CAT_ECC = 8
CAT_KILL = 9
CAT_NOISE_FLOOR = 10
CAT_LOW = 11

DETECT_FACTOR = 73 / 16
SENSITIVITY_ESN0_DB = -0.15
LOW_ESN0_DB = -0.5
EDGE_ESN0_DB = 6.0
STRONG_ESN0_DB = 10.0

# Spread of the window floor about the true noise power, drawn for one group
# of noise-only windows
FLOOR_SPREAD = 0.12

# Pair phasor limit and the band around it left to either decision, degrees
PHASOR_LIMIT = 45.0
PHASOR_BAND = 1.0


def window_start(nominal):
    return nominal - bm.SPS * bm.EARLY


def first_word(nominal):
    return ((window_start(nominal) - 1) % COUNT_MOD) >> 2


def detection_ratio(x, w0, floor, end_offset):
    """Best eligible pair power over the threshold in floating point.
    end_offset is the preceding burst's end relative to the window start."""
    c = bm.correlations(x / 16.0, w0)
    power = np.abs(c) ** 2
    pairs = power[:-1] + power[1:]
    if end_offset is not None:
        first = max(end_offset - 1, 0)
        pairs[:min(first, len(pairs))] = 0
    best = int(np.argmax(pairs))
    angle = abs(np.degrees(np.angle(c[best] + c[best + 1])))
    ratio = float(pairs[best]) / (DETECT_FACTOR * (floor * 2 ** bm.REF_SHIFT) ** 2)

    # Near the phasor limit the fixed-point decision may go either way
    if angle > PHASOR_LIMIT + PHASOR_BAND:
        ratio = 0.0
    elif angle > PHASOR_LIMIT - PHASOR_BAND and ratio > 0.9:
        ratio = 1.0
    return ratio


class Plan:
    def __init__(self, rng):
        self.rng = rng
        self.jobs = []
        self.samples = []
        self.next_start = [int(rng.integers(4000, 1 << 20)) for _ in range(CARRIERS)]
        # One carrier runs across the wrap of the sample count
        self.next_start[5] = COUNT_MOD - 3000
        self.turn = 0

    def carrier(self):
        c = self.turn % CARRIERS
        self.turn += 1
        return c

    def group(self, carrier, windows, sigma, floor_scale=1.0):
        """windows: list of (gap before in samples, bursts, category)
        bursts: list of (offset from nominal in samples, esn0 dB, freq,
        data symbols, modulation). Builds one continuous segment. The
        window floor is the true noise power times floor_scale."""
        nominal = []
        at = self.next_start[carrier]
        for gap, _, _ in windows:
            at += gap
            nominal.append(at)
        origin = nominal[0] - 64
        length = nominal[-1] - origin + 260
        x = bm.noise(length, sigma, self.rng)
        truth = []
        for ns, (_, bursts, _) in zip(nominal, windows):
            starts = []
            for offset, esn0, freq, data, modulation in bursts:
                symbols = bm.burst_symbols(data, self.rng, modulation)
                amplitude = sigma * np.sqrt(10 ** (esn0 / 10))
                start = ns - origin + offset
                bm.add_burst(x, symbols, start, amplitude, freq, self.rng.uniform(0, 2 * np.pi))
                starts.append((ns + offset, len(symbols)))
            truth.append(starts)
        i, q = bm.quantize(x)
        words = ((q & 0xFFF) << 12) | (i & 0xFFF)
        noise_power = sigma * sigma / 256
        floor = int(round(noise_power * floor_scale))
        previous_end = None
        for ns, (_, bursts, category), starts in zip(nominal, windows, truth):
            base = first_word(ns % COUNT_MOD) * WORD_SAMPLES
            lo = (ns - bm.SPS * bm.EARLY - 1) - origin
            lo -= (ns - bm.SPS * bm.EARLY - 1) % WORD_SAMPLES
            self.samples.append(words[lo:lo + WINDOW_SAMPLES])
            w0 = ns - bm.SPS * bm.EARLY
            ratio = detection_ratio(i + 1j * q, w0 - origin, floor,
                                    None if previous_end is None else previous_end - w0)
            if starts:
                true_start, symbols = starts[0]
                hyp_q8 = int(round((true_start - w0) * 256))
                end = (int(np.floor(true_start)) + 2 * symbols) % COUNT_MOD
                length_symbols = symbols
                previous_end = int(np.floor(true_start)) + 2 * symbols
            else:
                hyp_q8, end, length_symbols = -1, 0, 0
                previous_end = None
            self.jobs.append((carrier, ns % COUNT_MOD, floor, category, hyp_q8, end, length_symbols,
                              base % COUNT_MOD, int(round(ratio * 256))))
        self.next_start[carrier] = nominal[-1] + 4000

    def write(self, out):
        with open(os.path.join(out, "det_jobs.txt"), "w") as f:
            f.write(f"{len(self.jobs)}\n")
            for job in self.jobs:
                f.write(" ".join(str(v) for v in job) + "\n")
        with open(os.path.join(out, "det_samples.hex"), "w") as f:
            f.write("\n".join(f"{w:06x}" for w in np.concatenate(self.samples)) + "\n")


# ============================================================================
# Cases
# ============================================================================


def main(out):
    rng = np.random.default_rng(SEED)
    plan = Plan(rng)
    cases = []
    edge_offsets = [-8.0, -7.75, -7.5, 7.5, 7.75, 8.0]
    for n in range(EDGE_TRIALS):
        tau = edge_offsets[n % len(edge_offsets)]
        freq = 0.05 if (n // len(edge_offsets)) % 2 else -0.05
        cases.append(("edge", tau, freq))
    cases += [("noise",)] * NOISE_TRIALS
    cases += [("strong", float(rng.uniform(-8, 8)), float(rng.uniform(-0.05, 0.05)))
              for _ in range(STRONG_TRIALS)]
    cases += [("b2b", float(rng.uniform(-0.05, 0.05)))] * BACK_TO_BACK_TRIALS
    cases += [("sens", float(rng.uniform(-8, 8)), float(rng.uniform(-0.05, 0.05)))
              for _ in range(SENSITIVITY_TRIALS)]
    cases += [("overrun",)] * ERROR_TRIALS + [("ecc",)] * ERROR_TRIALS
    cases += [("kill", float(rng.uniform(-2, 2)))] * KILL_TRIALS
    cases += [("floor",)] * FLOOR_TRIALS
    cases += [("low", float(rng.uniform(-8, 8)), float(rng.uniform(-0.05, 0.05)))
              for _ in range(LOW_TRIALS)]
    order = rng.permutation(len(cases))
    for index in order:
        case = cases[index]
        c = plan.carrier()
        kind = case[0]
        if kind == "edge":
            _, tau, freq = case
            plan.group(c, [(0, [(2 * tau, EDGE_ESN0_DB, freq, 32, "qpsk")], CAT_EDGE)],
                       float(rng.uniform(150, 300)))
        elif kind == "noise":
            plan.group(c, [(0, [], CAT_NOISE)], float(rng.uniform(100, 300)))
        elif kind == "strong":
            _, tau, freq = case
            data = 32
            length = 64 + data + 2
            # Empty slot one symbol after the strong burst's nominal end
            plan.group(c, [(0, [(2 * tau, STRONG_ESN0_DB, freq, data, "16apsk")], CAT_STRONG),
                           (2 * length + 2, [], CAT_AFTER_STRONG)],
                       float(rng.uniform(80, 120)))
        elif kind == "b2b":
            _, freq = case
            data = 32
            length = 64 + data + 2
            plan.group(c, [(0, [(2.0, EDGE_ESN0_DB, freq, data, "qpsk")], CAT_LATE_FIRST),
                           (2 * length + 2, [(0.0, EDGE_ESN0_DB, -freq, data, "qpsk")],
                            CAT_ON_TIME_SECOND)],
                       float(rng.uniform(150, 300)))
        elif kind == "sens":
            _, tau, freq = case
            plan.group(c, [(0, [(2 * tau, SENSITIVITY_ESN0_DB, freq, 32, "qpsk")],
                            CAT_SENSITIVITY)], float(rng.uniform(150, 300)))
        elif kind == "low":
            _, tau, freq = case
            plan.group(c, [(0, [(2 * tau, LOW_ESN0_DB, freq, 32, "qpsk")], CAT_LOW)],
                       float(rng.uniform(150, 300)))
        elif kind == "overrun":
            plan.group(c, [(0, [(0.0, EDGE_ESN0_DB, 0.0, 32, "qpsk")], CAT_OVERRUN)], 200.0)
        elif kind == "ecc":
            plan.group(c, [(0, [(0.0, EDGE_ESN0_DB, 0.0, 32, "qpsk")], CAT_ECC)], 200.0)
        elif kind == "kill":
            _, tau = case
            plan.group(c, [(0, [(2 * tau, EDGE_ESN0_DB, 0.0, 32, "qpsk")], CAT_KILL)], 200.0)
        else:
            floor_scale = max(0.5, 1 + FLOOR_SPREAD * float(rng.standard_normal()))
            plan.group(c, [(0, [], CAT_NOISE_FLOOR)], float(rng.uniform(100, 300)), floor_scale)
    plan.write(out)


if __name__ == "__main__":
    main(sys.argv[1])
