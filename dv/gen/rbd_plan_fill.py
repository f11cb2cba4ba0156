#!/usr/bin/env python3
# ============================================================================
# rbd_plan_fill.py : invalid plan entries that end at validation
# ============================================================================

import rbd_burst

MODULATION_INVALID = 3
FILL_DATA_SYMBOLS = 100
FILL_RATE_INDEX = 2
FILL_BYTES = 32
AMPLITUDE_UQ124 = 256 * 16

REASON_PLAN_RANGE = 13
REASON_PLAN_CARRIER = 14
OUTCOME_MEMORY_ERROR = 5


def fill_entry(index, terminal, carrier, disabled_carrier):
    """Plan words of one entry in slot 0 and its expected reason.

    Even entries name the enabled carrier with modulation 3, odd entries a
    valid burst on the disabled carrier.
    """
    invalid = index % 2 == 0
    target = carrier if invalid else disabled_carrier
    modulation = MODULATION_INVALID if invalid else 0
    words = [
        ((index & 0xFFF) << 16) | (target << 28),
        FILL_DATA_SYMBOLS | (modulation << 12) | (FILL_RATE_INDEX << 14) | (FILL_BYTES << 18),
        (terminal & 0xFFFF) | (AMPLITUDE_UQ124 << 16),
        0,
    ]
    reason = REASON_PLAN_RANGE if invalid else REASON_PLAN_CARRIER
    return words, target, modulation, reason


def valid_entry(slot, offset, terminal, carrier):
    """Plan words of a valid QPSK rate 1/3 entry of 32 bytes."""
    data_symbols = rbd_burst.data_symbols_for(FILL_BYTES, FILL_RATE_INDEX, rbd_burst.QM["qpsk"])
    return [
        (slot & 0xFFFF) | ((offset & 0xFFF) << 16) | (carrier << 28),
        data_symbols | (FILL_RATE_INDEX << 14) | (FILL_BYTES << 18),
        (terminal & 0xFFFF) | (AMPLITUDE_UQ124 << 16),
        0,
    ]


def fill_entries(count, first_terminal, carrier, disabled_carrier):
    return [fill_entry(index, first_terminal + index, carrier, disabled_carrier) + (first_terminal + index,)
            for index in range(count)]


def write_plan(path, entries):
    with open(path, "w") as handle:
        handle.write(f"{len(entries)}\n")
        for words in entries:
            handle.write(" ".join(f"{word:08x}" for word in words) + "\n")


def read_plan(path):
    with open(path) as handle:
        count = int(handle.readline())
        return [[int(word, 16) for word in handle.readline().split()] for _ in range(count)]


def append_expected(path, rows):
    """Adds entries to expect.txt; a row is (terminal, carrier, slot, modulation)."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    count = int(lines[0])
    length = rbd_burst.burst_length(FILL_DATA_SYMBOLS)
    for terminal, carrier, slot, modulation in rows:
        lines.append(f"{count} {terminal} {carrier} {slot} 0 {FILL_BYTES} {length} 0 0 "
                     f"{FILL_DATA_SYMBOLS} {modulation} {FILL_RATE_INDEX}")
        lines.append(" ".join(["00"] * FILL_BYTES))
        count += 1
    lines[0] = str(count)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
