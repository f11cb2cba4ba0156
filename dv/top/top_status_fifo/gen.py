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
    rbd_plan_fill.write_plan(f"{out}/plan.txt", [row[0] for row in fill] + bursts_plan)
    rbd_plan_fill.write_plan(f"{out}/plan_1.txt", [row[0] for row in meet])

    rows = [(terminal, carrier, 0, modulation) for _, carrier, modulation, _, terminal in fill]
    rows += [(terminal, carrier, case["superframe_slots"], modulation)
             for _, carrier, modulation, _, terminal in meet]
    rbd_plan_fill.append_expected(f"{out}/expect.txt", rows)

    with open(f"{out}/fill.txt", "w") as handle:
        handle.write(f"{len(fill) + len(meet)}\n")
        for entries in (fill, meet):
            for index, (_, carrier, _, reason, terminal) in enumerate(entries):
                handle.write(f"{terminal} {index} {carrier} {reason}\n")


if __name__ == "__main__":
    main()
