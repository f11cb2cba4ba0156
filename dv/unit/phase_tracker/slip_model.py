#!/usr/bin/env python3
# ============================================================================
# slip_model.py : floating-point model of the tracker's slip test
# ============================================================================
# Prints false slips per block and true slips found for the slip test with
# and without the spread margin. Angles are in degrees, and a block phase
# has the error of two pilot symbols, 1 / (4 Es/N0) rad^2.

import math
import sys

import numpy as np

THRESHOLDS = {"QPSK": 45.0, "8PSK": 22.5, "16APSK": 15.0}

POINTS = [
    ("QPSK", 0.0),
    ("QPSK", 6.0),
    ("QPSK", 10.0),
    ("8PSK", 15.0),
    ("16APSK", 12.8),
    ("16APSK", 15.0),
    ("16APSK", 20.0),
]

# ----------------------------------------------------------------------------
# Slip test of one burst
# ----------------------------------------------------------------------------


def slip_test(measured, threshold, preamble_phase, use_margin):
    blocks = len(measured)
    slips = np.zeros(blocks, bool)
    track = preamble_phase
    drift = 0.0
    gap = 1
    pend = 0
    pend_negative = False
    pend_sum = 0.0
    spread = threshold / 4

    for block in range(blocks):
        predicted = track + drift * gap
        deviation = (measured[block] - predicted + 180.0) % 360.0 - 180.0
        last = block == blocks - 1

        margin = 2.5 * spread if use_margin else 0.0
        trusted = margin + spread < threshold if use_margin else True
        level = threshold + margin

        over = trusted and abs(deviation) > threshold
        agree = pend > 0 and over and (deviation < 0) == pend_negative
        settle = agree and (pend == 2 or last)
        decisive = abs(pend_sum + deviation) > (pend + 1) * level
        confirm = settle and decisive
        marginal = settle and not decisive
        extend = agree and not settle
        start = over and not agree and not last and gap != 3
        slip_here = over and not agree and not start and abs(deviation) > level + margin
        alone = over and not agree and not start and not slip_here
        accept = not over or marginal or alone

        if slip_here:
            slips[block] = True
        if confirm:
            slips[block - pend] = True

        if start:
            pend_negative = deviation < 0
            pend_sum = deviation
        if extend:
            pend_sum += deviation
        if start or extend:
            gap += 1
        else:
            gap = 1
            track = predicted + deviation
        if accept and block != 0:
            track = predicted + deviation / 2
            drift += deviation / 8
            spread += (min(abs(deviation), 2 * threshold) - spread) / 8
        pend = 1 if start else pend + 1 if extend else 0

    return slips


# ----------------------------------------------------------------------------
# Rates over many bursts
# ----------------------------------------------------------------------------


def rates(modulation, esn0_db, use_margin, generator, bursts):
    threshold = THRESHOLDS[modulation]
    sigma = math.degrees(math.sqrt(1.0 / (4.0 * 10.0 ** (esn0_db / 10.0))))

    false_slips = 0
    for _ in range(bursts):
        measured = generator.normal(0.0, sigma, 73)
        preamble = generator.normal(0.0, sigma / math.sqrt(32.0))
        false_slips += slip_test(measured, threshold, preamble, use_margin).sum()

    found = 0
    for _ in range(bursts):
        truth = np.zeros(12)
        truth[6:] = 2 * threshold
        measured = truth + generator.normal(0.0, sigma, 12)
        preamble = generator.normal(0.0, sigma / math.sqrt(32.0))
        found += slip_test(measured, threshold, preamble, use_margin)[6]

    return false_slips / (73 * bursts), found / bursts


def main():
    bursts = int(sys.argv[1]) if len(sys.argv) > 1 else 300
    generator = np.random.default_rng(7)
    print("modulation  Es/N0  false per block (no margin, margin)  found (no margin, margin)")
    for modulation, esn0_db in POINTS:
        old_false, old_found = rates(modulation, esn0_db, False, generator, bursts)
        new_false, new_found = rates(modulation, esn0_db, True, generator, bursts)
        print(f"{modulation:10s} {esn0_db:5.1f}  {100 * old_false:8.3f}% {100 * new_false:8.3f}%"
              f"  {100 * old_found:6.1f}% {100 * new_found:6.1f}%")


if __name__ == "__main__":
    main()
