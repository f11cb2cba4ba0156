#!/usr/bin/env python3
"""Summarizes syn/units.sh: cells, area, macros and slow-corner slack per unit.

usage: units_summary.py <build dir> <unit> ...
A unit with a missing or unparsed report is printed as FAIL and the exit
status is 1.
"""
import re
import sys
from pathlib import Path


def slack_lines(text, title):
    """Endpoint rows (endpoint, required, arrival, slack) of one section."""
    part = text.split(f"RBD {title}\n", 1)
    if len(part) < 2:
        return None
    rows = []
    for line in part[1].split("RBD ", 1)[0].splitlines():
        m = re.match(r"^(\S+)(?: \(\S+\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+\((MET|VIOLATED)\)", line)
        if m:
            rows.append((float(m.group(4)), m.group(1)))
    return rows


def unit_figures(out, unit):
    base = out / unit
    stat = base / "reports/ihp-sg13g2" / unit / "base/synth_stat.txt"
    sta = Path(f"{base}.sta.txt")
    if not stat.exists() or not sta.exists():
        return None
    text = stat.read_text()
    area = re.findall(r"Chip area for (?:top )?module '\\?%s':\s+([\d.]+)" % unit, text)
    cells = re.findall(r"^\s+(\d+)\s+[\d.E+]+\s+cells$", text, re.M)
    macros = sorted(set(re.findall(r"(RM_IHPSG13_\w+)", text)))
    timing = sta.read_text()
    reg = slack_lines(timing, "register-to-register paths")
    inp = slack_lines(timing, "input-to-register paths")
    outp = slack_lines(timing, "register-to-output paths")
    if not area or not cells or reg is None or inp is None or outp is None:
        return None
    return dict(area=float(area[-1]), cells=int(cells[-1]), macros=macros,
                reg=reg, inp=inp, out=outp)


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    failed = False
    total_area = total_cells = 0
    worst = []
    print(f"{'unit':24} {'cells':>9} {'area um2':>12} {'reg-reg ns':>10} {'in ns':>7} {'out ns':>7}  macros")
    for unit in units:
        fig = unit_figures(out, unit)
        if fig is None:
            print(f"{unit:24} FAIL: synthesis or timing report missing or unparsed")
            failed = True
            continue
        total_area += fig["area"]
        total_cells += fig["cells"]
        best = lambda rows: f"{min(r[0] for r in rows):7.2f}" if rows else "      -"
        print(f"{unit:24} {fig['cells']:9d} {fig['area']:12.0f} {best(fig['reg']):>10} "
              f"{best(fig['inp'])} {best(fig['out'])}  {' '.join(fig['macros'])}")
        worst += [(s, unit, ep) for s, ep in fig["reg"]]
    print(f"{'sum of units':24} {total_cells:9d} {total_area:12.0f}")
    # A bus counts once: its bits differ only in the index
    print("\n20 worst register-to-register endpoint registers, bits of a bus"
          " counted once, by unit (slow corner)")
    seen, listed = set(), []
    for s, unit, ep in sorted(worst):
        key = (unit, re.sub(r"\[\d+\]", "[]", ep))
        if key not in seen and len(listed) < 20:
            seen.add(key)
            listed.append((unit, s, key[1]))
    for unit in units:
        for u, s, ep in listed:
            if u == unit:
                print(f"  {unit:22} {s:7.2f}  {ep}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
