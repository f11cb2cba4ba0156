# ============================================================================
# gen.py : preamble estimator test bursts and their true parameters
# ============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "preamble_detector"))
import burst_model as bm  # noqa: E402

# ============================================================================
# Test plan
# ============================================================================

SEED = 20261221
CARRIERS = 16
WORD_SAMPLES = 4
WINDOW_SAMPLES = bm.WINDOW_WORDS * WORD_SAMPLES
COUNT_MOD = 1 << 32

LOW_TRIALS = 1500
HIGH_TRIALS = 120
KILL_TRIALS = 24
ECC_TRIALS = 12

LOW_ESN0_DB = -0.5
HIGH_ESN0_DB = 20.0
DATA_SYMBOLS = 96

CAT_LOW = 0
CAT_HIGH = 1
CAT_KILL = 2
CAT_ECC = 3

# Roll-off dependent factor of the timing bound for root-raised-cosine pulses
XI = 1 / 12 + bm.ROLLOFF ** 2 * (1 / 4 - 2 / np.pi ** 2)


def bounds(esn0_db):
    """Modified Cramer-Rao bounds over the 64 preamble symbols: timing in
    samples squared and phase in radians squared."""
    esn0 = 10 ** (esn0_db / 10)
    timing_symbols = 1 / (8 * np.pi ** 2 * XI * bm.PREAMBLE * esn0)
    phase = 1 / (2 * bm.PREAMBLE * esn0)
    return timing_symbols * bm.SPS ** 2, phase


def main(out):
    rng = np.random.default_rng(SEED)
    kinds = ([CAT_LOW] * LOW_TRIALS + [CAT_HIGH] * HIGH_TRIALS + [CAT_KILL] * KILL_TRIALS
             + [CAT_ECC] * ECC_TRIALS)
    kinds = [kinds[i] for i in rng.permutation(len(kinds))]
    next_start = [int(rng.integers(4000, 1 << 20)) for _ in range(CARRIERS)]
    next_start[3] = COUNT_MOD - 2500
    jobs = []
    samples = []
    for n, kind in enumerate(kinds):
        carrier = n % CARRIERS
        ns = next_start[carrier]
        next_start[carrier] += 3000
        esn0 = LOW_ESN0_DB if kind == CAT_LOW else HIGH_ESN0_DB
        amplitude = float(rng.uniform(150, 300)) if kind == CAT_LOW else float(rng.uniform(300, 500))
        sigma = amplitude / np.sqrt(10 ** (esn0 / 10))
        offset = float(rng.uniform(-8, 8)) * bm.SPS
        freq = float(rng.uniform(-0.05, 0.05))
        phase = float(rng.uniform(-np.pi, np.pi))
        origin = ns - 64
        length = 300 + 2 * bm.PREAMBLE
        x = bm.noise(length, sigma, rng)
        symbols = bm.burst_symbols(DATA_SYMBOLS, rng)
        bm.add_burst(x, symbols, ns - origin + offset, amplitude, freq, phase)
        i, q = bm.quantize(x)
        words = ((q & 0xFFF) << 12) | (i & 0xFFF)
        lo = (ns - bm.SPS * bm.EARLY - 1) - origin
        lo -= (ns - bm.SPS * bm.EARLY - 1) % WORD_SAMPLES
        samples.append(words[lo:lo + WINDOW_SAMPLES])
        base = (((ns - bm.SPS * bm.EARLY - 1) % COUNT_MOD) >> 2) * WORD_SAMPLES
        jobs.append((carrier, ns % COUNT_MOD, int(round(sigma * sigma / 256)), kind,
                     int(round(offset * 65536)), int(round(freq * (1 << 24))),
                     int(round(phase / (2 * np.pi) * (1 << 16))), len(symbols), base))
    timing_bound, phase_bound = bounds(LOW_ESN0_DB)
    with open(os.path.join(out, "est_jobs.txt"), "w") as f:
        f.write(f"{len(jobs)} {timing_bound:.8f} {phase_bound:.8f}\n")
        for job in jobs:
            f.write(" ".join(str(v) for v in job) + "\n")
    with open(os.path.join(out, "est_samples.hex"), "w") as f:
        f.write("\n".join(f"{w:06x}" for w in np.concatenate(samples)) + "\n")


if __name__ == "__main__":
    main(sys.argv[1])
