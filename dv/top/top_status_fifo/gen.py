#!/usr/bin/env python3
# ============================================================================
# gen.py : bursts and invalid entries that fill the status FIFO
# ============================================================================

import json
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402
import rbd_plan_fill  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_status_fifo.json")
CARRIER = 0
OUTCOME_LATE = 4
REASON_SF_ENDED = 11


def main():
    out = sys.argv[1]
    with open(CASE) as handle:
        case = json.load(handle)

    bursts = [dict(burst, carrier=CARRIER, modulation="qpsk", rate_index=burst.get("rate_index", 2))
              for burst in case["bursts"]]
    scenario = {
        "seed": case["seed"],
        "slot_clocks": 2 * case["period"] * case["slot_symbols"],
        "slots": case["slots"],
        "superframe_slots": case["superframe_slots"],
        "carriers": [{"carrier": CARRIER, "period": case["period"], "amplitude": case["amplitude"],
                      "esn0_db": case["esn0_db"]}],
        "bursts": bursts,
    }
    rbd_burst.write_scenario(scenario, out)

    # Fill entries run ahead of the bursts in the first plan, meet entries
    # alone in the second
    disabled = case["disabled_carrier"]
    fill = rbd_plan_fill.fill_entries(case["fill_entries"], case["fill_terminal"], CARRIER, disabled)
    meet = rbd_plan_fill.fill_entries(case["meet_entries"], case["meet_terminal"], CARRIER, disabled)
    bursts_plan = rbd_plan_fill.read_plan(f"{out}/plan.txt")
    # An entry whose slot index lies past the superframe never starts and
    # ends late when the superframe does
    late = rbd_plan_fill.valid_entry(case["late_slot"], case["late_offset"], case["late_terminal"], CARRIER)
    plan = [row[0] for row in fill] + bursts_plan + [late]
    rbd_plan_fill.write_plan(f"{out}/plan.txt", plan)
    rbd_plan_fill.write_plan(f"{out}/plan_1.txt", [row[0] for row in meet])

    rows = [(terminal, carrier, 0, modulation) for _, carrier, modulation, _, terminal in fill]
    rows += [(terminal, carrier, case["superframe_slots"], modulation)
             for _, carrier, modulation, _, terminal in meet]
    rows.append((case["late_terminal"], CARRIER, case["late_slot"], 0))
    rbd_plan_fill.append_expected(f"{out}/expect.txt", rows)

    # Terminal, plan entry, carrier, outcome and reason of every entry that
    # takes no context
    with open(f"{out}/fill.txt", "w") as handle:
        handle.write(f"{len(fill) + len(meet) + 1}\n")
        for entries in (fill, meet):
            for index, (_, carrier, _, reason, terminal) in enumerate(entries):
                handle.write(f"{terminal} {index} {carrier} {rbd_plan_fill.OUTCOME_MEMORY_ERROR} {reason}\n")
        handle.write(f"{case['late_terminal']} {len(plan) - 1} {CARRIER} {OUTCOME_LATE} {REASON_SF_ENDED}\n")


if __name__ == "__main__":
    main()
