#!/usr/bin/env python3
"""Checks a synthesis run's mem.json: no RAM above the flow's 4,096 bits.

Yosys turns the constant tables (the LDPC shift table, the demapper and
phase tracker tables) into read-only memories before the flow's memory check,
which counts them as RAMs. They map to logic. Every RAM above 4,096 bits must
be an SRAM macro behind the RAM wrappers, so a memory with a write port above
that size fails here. Prints one line per memory above 1,024 bits.
"""
import json
import sys

RAM_MAX_BITS = 4096

def main(path):
    data = json.load(open(path))
    failed = False
    for module in data["modules"].values():
        for cell in module["cells"].values():
            if not cell["type"].startswith("$mem"):
                continue
            par = cell["parameters"]
            size, width = int(par["SIZE"], 2), int(par["WIDTH"], 2)
            writes = int(par.get("WR_PORTS", "0"), 2)
            kind = "RAM" if writes else "ROM"
            src = cell.get("attributes", {}).get("src", "?").split("/")[-1]
            if size * width > 1024:
                print(f"{kind} {size} x {width} = {size * width} bits  {src}")
            if writes and size * width > RAM_MAX_BITS:
                print(f"FAIL: RAM of {size * width} bits is not a macro  {src}")
                failed = True
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
