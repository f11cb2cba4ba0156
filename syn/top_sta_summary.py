#!/usr/bin/env python3
# ============================================================================
# top_sta_summary.py : figures of the rbd_top timing report
# ============================================================================
"""usage: top_sta_summary.py <top_sta.txt> <top> <unit instance> ...

Exits with status 1 and prints the reason when a section of the report is
missing or unparsed, when a unit instance has no cells in the netlist, or when
the setup or hold WNS of any path class is negative at either corner.
"""
import re
import sys

CLASSES = ("reg_to_reg", "input_to_reg", "reg_to_output")
CHECKS = (("slow", "max"), ("slow", "min"), ("fast", "max"), ("fast", "min"))
CROSSING_PATHS = 20


def unit_of(pin):
    """Instance of rbd_top that holds a pin, or the top level."""
    return pin.split("/", 1)[0] if pin.count("/") > 1 else "top level"


def main(path, top, instances):
    text = open(path, errors="replace").read()
    missing = []
    negative = []

    def figure(name):
        m = re.search(rf"^RBD figure {name} (\d+)", text, re.M)
        if not m:
            missing.append(f"figure {name}")
            return 0
        return int(m.group(1))

    cells = figure("cells")
    buffered = figure("buffered_cells")
    macros = figure("macros")
    area = re.search(r"^Design area ([\d.]+) um\^2", text, re.M)
    if not area:
        missing.append("design area")
    if "RBD done" not in text:
        missing.append("end of report")

    print(f"cells {cells:,} ({buffered:,} after buffering), "
          f"area {float(area.group(1)) if area else 0:,.0f} µm², macros {macros}")
    for m in re.finditer(r"^RBD macro (\S+) (\d+)", text, re.M):
        print(f"  {m.group(1):36} {int(m.group(2)):4d}")

    # Cells and area by unit
    units = {m.group(1): (int(m.group(2)), float(m.group(3)))
             for m in re.finditer(r"^RBD unit (\S+) cells (\d+) area ([\d.]+)", text, re.M)}
    print(f"\n{'unit instance':24} {'cells':>10} {'area (µm²)':>14}")
    for name in [top] + sorted(instances):
        if name in units:
            print(f"{name:24} {units[name][0]:10,} {units[name][1]:14,.0f}")
        elif name == top:
            print(f"{name:24} {0:10,} {0:14,.0f}")
        else:
            missing.append(f"cells of {name}")
    for name in sorted(set(units) - set(instances) - {top}):
        missing.append(f"unexpected instance {name}")

    # Slack by class
    print("\nclass           corner check   WNS (ns)   TNS (ns)  failing endpoints")
    for name in CLASSES:
        for corner, delay in CHECKS:
            check = "setup" if delay == "max" else "hold"
            key = rf"^RBD slack {name} {corner} {delay} "
            m = re.search(key + r"wns (\S+) tns (\S+) endpoints (\d+)", text, re.M)
            if m:
                wns = float(m.group(1))
                print(f"{name:15} {corner:6} {check:5} {wns:10.3f} "
                      f"{float(m.group(2)):10.3f} {int(m.group(3)):8d}")
                if wns < 0:
                    negative.append(f"{name} {corner} {check} {wns:+.3f} ns")
            elif re.search(key + "none", text, re.M):
                print(f"{name:15} {corner:6} {check:5}   no paths")
            else:
                missing.append(f"slack {name} {corner} {delay}")

    # Paths across unit boundaries
    for corner, delay in (("slow", "max"), ("fast", "min")):
        check = "setup" if delay == "max" else "hold"
        part = re.search(rf"^RBD crossing paths {corner} {delay}\n(.*?)^RBD crossing end",
                         text, re.M | re.S)
        if not part:
            missing.append(f"crossing paths {corner} {delay}")
            continue
        body = [line for line in part.group(1).splitlines() if line.startswith("RBD ")]
        rows = [re.match(r"^RBD cross (-?\d+\.\d+) (\S+) (\S+)$", line) for line in body]
        if not all(rows) or not rows:
            missing.append(f"crossing path rows {corner} {delay}")
            continue
        print(f"\n{len(rows)} worst paths across a unit boundary, {corner} corner, {check}")
        print(f"{'slack (ns)':>10}  {'from':22} {'to':22} startpoint -> endpoint")
        for row in rows:
            slack, start, end = row.groups()
            print(f"{float(slack):10.3f}  {unit_of(start):22} {unit_of(end):22} {start} -> {end}")
        if len(rows) < CROSSING_PATHS:
            print(f"(only {len(rows)} such paths)")

    if missing:
        print("\nFAIL: missing or unparsed: " + ", ".join(missing))
    if negative:
        print("\nFAIL: negative WNS: " + ", ".join(negative))
    return 1 if missing or negative else 0


if __name__ == "__main__":
    if len(sys.argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        sys.exit(2)
    sys.exit(main(sys.argv[1], sys.argv[2], sys.argv[3:]))
