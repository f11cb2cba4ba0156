#!/usr/bin/env python3
# ============================================================================
# slip_model.py : floating-point model of the tracker's slip test
# ============================================================================

import math
import sys

import numpy as np

# Angles in degrees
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
# Slip test of the previous release
# ----------------------------------------------------------------------------


def margin_test(measured, threshold, preamble_phase):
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

        margin = 2.5 * spread
        trusted = margin + spread < threshold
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
# Step test against a slow reference
# ----------------------------------------------------------------------------


def wrap(angle):
    return (angle + 180.0) % 360.0 - 180.0


def step_test(measured, threshold, preamble_phase):
    blocks = len(measured)
    slips = np.zeros(blocks, bool)
    track = preamble_phase
    reference = preamble_phase
    drift = 0.0
    gap = 1
    pend = 0
    pend_negative = False
    pend_sum = 0.0
    spread = threshold / 4

    for block in range(blocks):
        predicted = track + drift * gap
        reference_predicted = reference + drift * gap
        deviation = wrap(measured[block] - predicted)
        reference_deviation = wrap(measured[block] - reference_predicted)
        last = block == blocks - 1

        level = threshold + 2.0 * spread
        trusted = 3.0 * spread < threshold
        pending = pend > 0

        over = trusted and abs(deviation) > threshold
        agree = pending and (deviation < 0) == pend_negative
        settle = agree and (pend == 2 or last)
        decisive = abs(pend_sum + reference_deviation) > (pend + 1) * level
        confirm = settle and decisive
        extend = agree and not settle
        start = over and not pending and not last and gap != 3 and block >= 3
        accept = not (start or extend or confirm)

        if confirm:
            slips[block - pend] = True

        if start:
            pend_negative = deviation < 0
            pend_sum = reference_deviation
        if extend:
            pend_sum += reference_deviation
        if start or extend:
            gap += 1
        else:
            gap = 1
            track = predicted + deviation
            reference = reference_predicted + reference_deviation
        if accept and block != 0:
            track = predicted + deviation / 2
            reference = reference_predicted + reference_deviation / 4
            drift += deviation / 8
            weight = 2 if block <= 1 else 4 if block <= 3 else 8
            spread += (min(abs(reference_deviation), 2 * threshold) - spread) / weight
        pend = 1 if start else pend + 1 if extend else 0

    return slips


# ----------------------------------------------------------------------------
# Rates over many bursts
# ----------------------------------------------------------------------------


def rates(modulation, esn0_db, test, generator, bursts):
    threshold = THRESHOLDS[modulation]
    # Two-pilot block phase, 1 / (4 Es/N0) rad^2
    sigma = math.degrees(math.sqrt(1.0 / (4.0 * 10.0 ** (esn0_db / 10.0))))

    false_slips = 0
    for _ in range(bursts):
        measured = generator.normal(0.0, sigma, 73)
        preamble = generator.normal(0.0, sigma / math.sqrt(32.0))
        false_slips += test(measured, threshold, preamble).sum()

    found = 0
    for _ in range(bursts):
        truth = np.zeros(12)
        truth[6:] = 2 * threshold
        measured = truth + generator.normal(0.0, sigma, 12)
        preamble = generator.normal(0.0, sigma / math.sqrt(32.0))
        found += test(measured, threshold, preamble)[6]

    return false_slips / (73 * bursts), found / bursts


def main():
    bursts = int(sys.argv[1]) if len(sys.argv) > 1 else 300
    generator = np.random.default_rng(7)
    print("modulation  Es/N0  false per block (margin, step)  found (margin, step)")
    for modulation, esn0_db in POINTS:
        old_false, old_found = rates(modulation, esn0_db, margin_test, generator, bursts)
        new_false, new_found = rates(modulation, esn0_db, step_test, generator, bursts)
        print(f"{modulation:10s} {esn0_db:5.1f}  {100 * old_false:8.3f}% {100 * new_false:8.3f}%"
              f"  {100 * old_found:6.1f}% {100 * new_found:6.1f}%")


if __name__ == "__main__":
    main()
