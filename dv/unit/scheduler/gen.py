#!/usr/bin/env python3
# ============================================================================
# gen.py : scheduler plans and expected outcomes from the NR rules
# ============================================================================
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
from py3gpp import nrDLSCHInfo

# ============================================================================
# Constants
# ============================================================================
LIFTING_SIZES = [36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160]
QM = {0: 2, 1: 3, 2: 4}
RATES = [Fraction(1, 5), Fraction(1, 4), Fraction(1, 3), Fraction(2, 5), Fraction(1, 2),
         Fraction(3, 5), Fraction(2, 3), Fraction(3, 4), Fraction(4, 5)]

KIND_START, KIND_MEM_ERROR, KIND_LATE = 0, 1, 2
RSN_NONE, RSN_INPUT_STALL, RSN_SLOT_MISSED, RSN_SF_ENDED = 0, 7, 10, 11
RSN_PLAN_ECC, RSN_PLAN_RANGE, RSN_PLAN_CARRIER = 12, 13, 14
RSN_PLAN_LENGTH, RSN_PLAN_RATE, RSN_PLAN_OVERLAP = 15, 16, 17

DISABLED_CARRIER = 12
GAP_CARRIER = 13
MISSED_CARRIER = 14
SILENT_CARRIER = 15
QUEUE_CARRIER = 10
OVERLAP_CARRIER = 11
SKIPPED_SLOT = 6
LAST_SLOT = 30


# ============================================================================
# Model of the plan entry rules
# ============================================================================
def burst_length(data_len):
    return 64 + data_len + 2 * ((data_len + 31) // 32)


def code_parameters(payload_bytes, modulation, data_len):
    k_prime = 8 * payload_bytes + 16
    if k_prime > 640:
        kb = 10
    elif k_prime > 560:
        kb = 9
    elif k_prime > 192:
        kb = 8
    else:
        kb = 6
    info = nrDLSCHInfo(8 * payload_bytes, 0.25)
    assert info["BGN"] == 2 and info["C"] == 1
    zc = int(info["Zc"])
    k = int(info["K"])
    filler = int(info["F"])
    ncb = int(info["N"])
    assert k == 10 * zc and k - k_prime == filler and ncb == 50 * zc
    assert zc == min(z for z in LIFTING_SIZES if kb * z >= k_prime)
    e = QM[modulation] * data_len
    last = e + filler - 1 if e + filler <= ncb else ncb - 1
    rows = min(42, max(4, last // zc + 2 - 10 + 1))
    return dict(k_prime=k_prime, kb=kb, zc=zc, zc_index=LIFTING_SIZES.index(zc), k=k,
                filler=filler, ncb=ncb, e=e, rows=rows)


def ring_ratio(rate_index):
    return {7: 91, 8: 88}.get(rate_index, 101)


def entry_words(entry):
    w0 = entry["slot_index"] | (entry["offset"] << 16) | (entry["carrier"] << 28)
    w1 = (entry["data_len"] | (entry["modulation"] << 12) | (entry["rate_index"] << 14)
          | (entry["payload_bytes"] << 18) | (entry.get("reserved", 0) << 26))
    w2 = entry["terminal"] | (entry["amplitude"] << 16)
    w3 = entry.get("word3", 0)
    return [w0 & 0xFFFFFFFF, w1 & 0xFFFFFFFF, w2, w3]


def classify(entry):
    """Outcome of an entry at walk time, by the priority of the reasons."""
    if entry.get("double_words"):
        return KIND_MEM_ERROR, RSN_PLAN_ECC
    if (entry["modulation"] == 3 or entry["rate_index"] > 8 or entry["payload_bytes"] < 32
            or entry["payload_bytes"] > 192 or entry.get("reserved", 0) or entry.get("word3", 0)):
        return KIND_MEM_ERROR, RSN_PLAN_RANGE
    if entry["carrier"] == DISABLED_CARRIER:
        return KIND_MEM_ERROR, RSN_PLAN_CARRIER
    if entry["data_len"] == 0 or burst_length(entry["data_len"]) > 4096:
        return KIND_MEM_ERROR, RSN_PLAN_LENGTH
    k_prime = 8 * entry["payload_bytes"] + 16
    rate = Fraction(k_prime, QM[entry["modulation"]] * entry["data_len"])
    if rate < Fraction(1, 5) or rate > Fraction(4, 5):
        return KIND_MEM_ERROR, RSN_PLAN_RATE
    return KIND_START, RSN_NONE


# ============================================================================
# Plans
# ============================================================================
def new_entry(rng, carrier, slot_index, offset, payload_bytes, modulation, data_len,
              rate_index=4):
    return dict(carrier=carrier, slot_index=slot_index, offset=offset,
                payload_bytes=payload_bytes, modulation=modulation, data_len=data_len,
                rate_index=rate_index, terminal=int(rng.integers(0, 1 << 16)),
                amplitude=int(rng.integers(0, 1 << 16)))


def plan_a(rng):
    entries = []

    # Every lifting size, at several rates and all three modulations
    by_zc = {}
    for payload_bytes in range(32, 193):
        zc = code_parameters(payload_bytes, 0, 1000)["zc"]
        by_zc.setdefault(zc, []).append(payload_bytes)
    assert sorted(by_zc) == LIFTING_SIZES
    code_entries = []
    for index, zc in enumerate(LIFTING_SIZES):
        for variant in range(2):
            choices = by_zc[zc]
            payload_bytes = choices[0] if variant == 0 else choices[-1]
            modulation = (index + variant) % 3
            rate = [Fraction(1, 5), Fraction(1, 3), Fraction(1, 2), Fraction(2, 3),
                    Fraction(4, 5)][(2 * index + variant) % 5]
            k_prime = 8 * payload_bytes + 16
            data_len = int(-(-Fraction(k_prime) // (rate * QM[modulation])))
            if burst_length(data_len) > 4096:
                data_len = int(-(-Fraction(k_prime) // (Fraction(1, 3) * QM[modulation])))
            code_entries.append((payload_bytes, modulation, data_len,
                                 int(rng.integers(0, 9))))
    started = {code_parameters(b, m, d)["zc"] for b, m, d, _ in code_entries
               if classify(new_entry(rng, 0, 0, 0, b, m, d))[0] == KIND_START}
    assert started == set(LIFTING_SIZES)
    for number, (payload_bytes, modulation, data_len, rate_index) in enumerate(code_entries):
        carrier = number % 10
        slot_index = number // 10
        entries.append(new_entry(rng, carrier, slot_index, int(rng.integers(0, 2000)),
                                 payload_bytes, modulation, data_len, rate_index))

    # Invalid entries, reported at walk time
    slot = 4
    bad = [
        dict(modulation=3),
        dict(rate_index=9),
        dict(payload_bytes=31),
        dict(payload_bytes=193),
        dict(reserved=1),
        dict(word3=0x100),
        dict(carrier=DISABLED_CARRIER),
        dict(data_len=0),
        dict(data_len=3795),
        dict(payload_bytes=192, modulation=0, data_len=900),
        dict(payload_bytes=32, modulation=2, data_len=3794),
        dict(double_words=[0]),
        dict(double_words=[1]),
        dict(double_words=[2]),
        dict(double_words=[3]),
        dict(double_words=[0, 2]),
        dict(double_words=[0, 1, 2, 3]),
    ]
    for number, change in enumerate(bad):
        entry = new_entry(rng, number % 10, slot, 100, 64, 0, 600)
        entry.update(change)
        entries.append(entry)

    # Longest burst and a single corrected bit
    entries.append(new_entry(rng, 0, 5, 0, 192, 0, 3794, 2))
    single = new_entry(rng, 1, 5, 0, 100, 1, 1500, 7)
    single["single_error"] = True
    entries.append(single)

    # Overlap on one carrier: the second starts inside the first
    entries.append(new_entry(rng, OVERLAP_CARRIER, 5, 0, 40, 0, 200))
    entries.append(new_entry(rng, OVERLAP_CARRIER, 5, 100, 40, 0, 200))
    entries.append(new_entry(rng, OVERLAP_CARRIER, 5, 400, 40, 0, 200))

    # A short input gap that ends before the entry is due
    entries.append(new_entry(rng, GAP_CARRIER, 5, 50, 64, 1, 600))

    # A silent carrier, ended only once its slot has been reached
    entries.append(new_entry(rng, SILENT_CARRIER, 5, 50, 64, 1, 600))

    # A slot that the slot counter skips
    entries.append(new_entry(rng, MISSED_CARRIER, SKIPPED_SLOT, 10, 64, 1, 600))

    # More entries for one carrier than its queue holds, then other carriers
    for slot in range(7, 13):
        entries.append(new_entry(rng, QUEUE_CARRIER, slot, 20, 64, 2, 400))
    for carrier in (0, 1, 2):
        entries.append(new_entry(rng, carrier, 9, 30, 96, 0, 700))

    # Never reached before the next superframe
    entries.append(new_entry(rng, 3, LAST_SLOT, 10, 64, 0, 600))
    entries.append(new_entry(rng, 4, LAST_SLOT, 10, 64, 0, 600))
    return entries


def plan_b(rng):
    entries = []
    for number in range(12):
        entries.append(new_entry(rng, number % 8, 1 + number // 8, 40, 48 + 8 * number,
                                 number % 3, 500 + 40 * number, number % 9))
    entries.append(new_entry(rng, 9, 2, 0, 64, 3, 600))
    entries.append(new_entry(rng, 9, LAST_SLOT, 0, 64, 0, 600))
    return entries


def expected(entry, plan_name):
    kind, reason = classify(entry)
    if kind != KIND_START:
        return kind, reason
    if entry["slot_index"] == LAST_SLOT:
        return KIND_LATE, RSN_SF_ENDED
    if plan_name == "a":
        if entry["carrier"] == SILENT_CARRIER:
            return KIND_LATE, RSN_INPUT_STALL
        if entry["slot_index"] == SKIPPED_SLOT:
            return KIND_LATE, RSN_SLOT_MISSED
        if entry["carrier"] == OVERLAP_CARRIER and entry["offset"] == 100:
            return KIND_MEM_ERROR, RSN_PLAN_OVERLAP
    return KIND_START, RSN_NONE


# ============================================================================
# Output
# ============================================================================
def write_plan(path, entries, plan_name, rng):
    with open(path, "w") as handle:
        handle.write(f"{len(entries)}\n")
        for index, entry in enumerate(entries):
            words = entry_words(entry)
            flip = [0, 0, 0, 0]
            for word in entry.get("double_words", []):
                first, second = rng.choice(39, 2, replace=False)
                flip[word] = (1 << int(first)) | (1 << int(second))
            if entry.get("single_error"):
                flip[0] = 1 << int(rng.integers(0, 39))
            kind, reason = expected(entry, plan_name)
            fields = [0] * 10
            length = burst_length(entry["data_len"])
            ratio = ring_ratio(entry["rate_index"])
            qm = QM.get(entry["modulation"], 0)
            if kind == KIND_START or reason in (RSN_INPUT_STALL, RSN_SLOT_MISSED, RSN_SF_ENDED,
                                                RSN_PLAN_OVERLAP):
                code = code_parameters(entry["payload_bytes"], entry["modulation"],
                                       entry["data_len"])
                fields = [code[name] for name in
                          ("k_prime", "kb", "zc", "zc_index", "k", "filler", "ncb", "e",
                           "rows")] + [1]
            values = ([index] + [f"{word:08x}" for word in words] + [f"{bits:010x}" for bits in flip]
                      + [kind, reason, entry["carrier"], entry["slot_index"], entry["offset"],
                         entry["data_len"], length, qm, ratio, entry["terminal"],
                         entry["amplitude"]] + fields)
            handle.write(" ".join(str(value) for value in values) + "\n")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(31415)
    write_plan(out / "plan_a.txt", plan_a(rng), "a", rng)
    write_plan(out / "plan_b.txt", plan_b(rng), "b", rng)


if __name__ == "__main__":
    main()
