#!/usr/bin/env python3
# ============================================================================
# top_sta_summary.py : figures of the rbd_top timing report
# ============================================================================
"""usage: top_sta_summary.py <top_sta.txt>

Exits with status 1 when a section of the report is missing or unparsed.
"""
import re
import sys

CLASSES = ("reg_to_reg", "input_to_reg", "reg_to_output")
CHECKS = (("slow", "max"), ("slow", "min"), ("fast", "max"), ("fast", "min"))


def unit_of(pin):
    """Instance of rbd_top that holds a pin, or the port itself."""
    return pin.split("/", 1)[0] if "/" in pin else f"port {pin}"


def main(path):
    text = open(path, errors="replace").read()
    missing = []

    def figure(name):
        m = re.search(rf"^RBD figure {name} (\d+)", text, re.M)
        if not m:
            missing.append(f"figure {name}")
            return 0
        return int(m.group(1))

    cells = figure("cells")
    macros = figure("macros")
    area = re.search(r"^Design area ([\d.]+) um?\^2", text, re.M)
    if not area:
        missing.append("design area")
    if "RBD done" not in text:
        missing.append("end of report")

    print(f"cells {cells:,}, area {float(area.group(1)) if area else 0:,.0f} µm², "
          f"macros {macros}")
    for m in re.finditer(r"^RBD macro (\S+) (\d+)", text, re.M):
        print(f"  {m.group(1):36} {int(m.group(2)):4d}")

    print("\nclass           corner check   WNS (ns)   TNS (ns)  failing endpoints")
    for name in CLASSES:
        for corner, delay in CHECKS:
            check = "setup" if delay == "max" else "hold"
            key = rf"^RBD slack {name} {corner} {delay} "
            m = re.search(key + r"wns (\S+) tns (\S+) endpoints (\d+)", text, re.M)
            if m:
                print(f"{name:15} {corner:6} {check:5} {float(m.group(1)):10.3f} "
                      f"{float(m.group(2)):10.3f} {int(m.group(3)):8d}")
            elif re.search(key + "none", text, re.M):
                print(f"{name:15} {corner:6} {check:5}   no paths")
            else:
                missing.append(f"slack {name} {corner} {delay}")

    for corner, delay in (("slow", "max"), ("fast", "min")):
        check = "setup" if delay == "max" else "hold"
        part = re.search(rf"^RBD crossing paths {corner} {delay}\n(.*?)^RBD crossing end",
                         text, re.M | re.S)
        if not part:
            missing.append(f"crossing paths {corner} {delay}")
            continue
        rows = re.findall(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?\d+\.\d+)\s*$",
                          part.group(1), re.M)
        print(f"\n{len(rows)} worst paths across a unit boundary, {corner} corner, {check}")
        print(f"{'slack (ns)':>10}  {'from':22} {'to':22} startpoint -> endpoint")
        for start, end, slack in rows:
            print(f"{float(slack):10.2f}  {unit_of(start):22} {unit_of(end):22} {start} -> {end}")

    if missing:
        print("\nFAIL: missing or unparsed: " + ", ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print(__doc__.strip(), file=sys.stderr)
        sys.exit(2)
    sys.exit(main(sys.argv[1]))
