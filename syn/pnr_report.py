#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures of finished units as a table
# ============================================================================
"""usage: pnr_report.py <flow work folder> ...

Each folder is the WORK_HOME of one unit's layout. The script exits with
status 1 and prints the reason when a report is missing or unparsed, the
timing run fails, a setup or hold WNS at either corner is negative, the
router leaves a DRC or antenna violation, or a signal net is not routed.
"""
import os
import re
import subprocess
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
STA_TCL = Path(__file__).resolve().parent / "pnr_sta.tcl"


class ReportError(Exception):
    pass


def read(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def last_match(pattern, text, what):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise ReportError(f"no {what}")
    return found[-1]


# ============================================================================
# Flow reports
# ============================================================================

def finish_figures(reports, logs):
    area, util = last_match(r"^Design area ([\d.]+) u\^2 ([\d.]+)% utilization",
                            read(logs / "6_report.log"), "design area in 6_report.log")
    text = read(reports / "6_finish.rpt")
    power = {}
    for corner in ("slow", "fast"):
        part = text.split(f"Corner: {corner}\n", 1)
        if len(part) < 2:
            raise ReportError(f"no {corner} power in 6_finish.rpt")
        total = re.search(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", part[1], re.M)
        if not total:
            raise ReportError(f"unparsed {corner} power in 6_finish.rpt")
        power[corner] = float(total.group(1)) * 1e3
    return float(area), float(util), power


def route_figures(logs):
    text = read(logs / "5_2_route.log")
    drc = last_match(r"Number of violations = (\d+)", text, "DRC count in 5_2_route.log")
    antenna = last_match(r"ANT-0002\] Found (\d+) net violations", text,
                         "antenna check in 5_2_route.log")
    routed = "Design has unrouted nets" not in text
    return int(drc), int(antenna), routed


# ============================================================================
# Timing per corner
# ============================================================================

def corner_timing(results):
    for name in ("6_final.odb", "6_final.sdc", "6_final.spef"):
        if not (results / name).exists():
            raise ReportError(f"missing {results / name}")
    env = dict(os.environ, RBD_RESULTS=str(results))
    run = subprocess.run(["openroad", "-no_splash", "-exit", str(STA_TCL)], env=env,
                         capture_output=True, text=True, timeout=3600)
    if run.returncode != 0:
        raise ReportError(f"timing run failed: {run.stderr.strip()[-300:]}")
    timing = {}
    routed = re.search(r"^RBD routed ([01])$", run.stdout, re.M)
    if not routed:
        raise ReportError("no routing check from pnr_sta.tcl")
    unrouted = re.findall(r"Net (\S+) is not routed", run.stdout + run.stderr)
    if routed.group(1) == "0" and not unrouted:
        raise ReportError("unrouted nets reported without names by pnr_sta.tcl")
    for line in run.stdout.splitlines():
        m = re.match(r"RBD corner (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)",
                     line)
        if m:
            timing[m.group(1)] = [float(v) for v in m.groups()[1:]]
    for corner in ("slow", "fast"):
        if corner not in timing:
            raise ReportError(f"no {corner} timing from pnr_sta.tcl")
    return timing, unrouted


# ============================================================================
# Table
# ============================================================================

# ============================================================================
# Sign-off criteria
# ============================================================================

def criteria_misses(timing, drc, antenna, flow_routed, unrouted):
    misses = []
    for corner in ("slow", "fast"):
        setup_ws, _, hold_ws, _ = timing[corner]
        if setup_ws < 0:
            misses.append(f"setup WNS {setup_ws:+.3f} ns at the {corner} corner")
        if hold_ws < 0:
            misses.append(f"hold WNS {hold_ws:+.3f} ns at the {corner} corner")
    if drc > 0:
        misses.append(f"{drc} DRC violations after detailed routing")
    if antenna > 0:
        misses.append(f"{antenna} nets with antenna violations")
    if not flow_routed:
        misses.append("the flow's routing log reports unrouted nets")
    if unrouted:
        shown = ", ".join(unrouted[:5]) + (", ..." if len(unrouted) > 5 else "")
        misses.append(f"{len(unrouted)} unrouted nets in 6_final.odb ({shown})")
    return misses


def unit_row(work):
    units = sorted(p.name for p in (work / "results" / PLATFORM).glob("*") if p.is_dir())
    if len(units) != 1:
        raise ReportError(f"expected one design under {work}/results/{PLATFORM}, found {units}")
    unit = units[0]
    results = work / "results" / PLATFORM / unit / "base"
    logs = work / "logs" / PLATFORM / unit / "base"
    area, util, power = finish_figures(work / "reports" / PLATFORM / unit / "base", logs)
    drc, antenna, flow_routed = route_figures(logs)
    timing, unrouted = corner_timing(results)
    cells = [unit, f"{area:,.0f}", f"{util:.0f}"]
    for corner in ("slow", "fast"):
        setup_ws, setup_tns, hold_ws, hold_tns = timing[corner]
        cells.append(f"{setup_ws:+.2f} / {setup_tns:.2f}")
        cells.append(f"{hold_ws:+.2f} / {hold_tns:.2f}")
    cells += [str(drc), str(antenna), str(len(unrouted)),
              f"{power['slow']:.2f} / {power['fast']:.2f}"]
    row = "| " + " | ".join(cells) + " |"
    return row, criteria_misses(timing, drc, antenna, flow_routed, unrouted)


def main(folders):
    if not folders:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    print("| Unit | Area (µm²) | Utilization (%) | Setup WNS / TNS, slow (ns) "
          "| Hold WNS / TNS, slow (ns) | Setup WNS / TNS, fast (ns) "
          "| Hold WNS / TNS, fast (ns) | DRC | Antenna | Unrouted nets "
          "| Power slow / fast (mW) |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")
    failed = False
    for folder in folders:
        try:
            row, misses = unit_row(Path(folder))
        except (ReportError, subprocess.TimeoutExpired) as error:
            print(f"FAIL {folder}: {error}", file=sys.stderr)
            failed = True
            continue
        print(row)
        for miss in misses:
            print(f"FAIL {folder}: {miss}", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
