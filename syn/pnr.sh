#!/usr/bin/env bash
# ============================================================================
# pnr.sh : layout of rbd_top's units one after another
# ============================================================================
#
# usage: syn/pnr.sh <build dir> [unit ...]
#
# With no unit named, every unit of syn/units.txt is laid out, largest first.
# A name that is not in syn/units.txt fails the run before any layout starts.
# Each unit runs the whole OpenROAD flow from config.mk in <build dir>/<unit>
# while holding the machine's synthesis slot, and its memory check and
# syn/pnr_report.py must then pass. The run fails if any unit fails.

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT=$(mkdir -p "$1" && cd "$1" && pwd)
shift
mapfile -t KNOWN < <(grep -v '^#' "$ROOT/syn/units.txt")
UNITS=("$@")
[ ${#UNITS[@]} -gt 0 ] || UNITS=("${KNOWN[@]}")

[ -n "${FLOW_HOME:-}" ] || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
for unit in "${UNITS[@]}"; do
  printf '%s\n' "${KNOWN[@]}" | grep -qx "$unit" ||
    { echo "FAIL pnr: $unit is not a unit of syn/units.txt"; exit 1; }
done

failed=()
for unit in "${UNITS[@]}"; do
  dir=$OUT/$unit
  extra=()
  [ "$unit" = rbd_ldpc_decoder ] && extra=(SYNTH_HIERARCHICAL=1)
  if ! "$ROOT/scripts/slot.sh" synth make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" \
    DESIGN_NAME="$unit" WORK_HOME="$dir" "${extra[@]}" >"$dir.flow.log" 2>&1; then
    echo "FAIL $unit: flow (see $dir.flow.log)"
    failed+=("$unit")
  elif ! python3 "$ROOT/syn/mem_check.py" "$dir/results/ihp-sg13g2/$unit/base/mem.json" \
    >"$dir.mem.txt" 2>&1; then
    echo "FAIL $unit: memory check (see $dir.mem.txt)"
    failed+=("$unit")
  elif ! python3 "$ROOT/syn/pnr_report.py" "$dir" >"$dir.report.txt" 2>&1; then
    echo "FAIL $unit: sign-off criteria (see $dir.report.txt)"
    failed+=("$unit")
  else
    echo "$unit done"
  fi
done

echo "units laid out: $((${#UNITS[@]} - ${#failed[@]})) of ${#UNITS[@]}"
[ ${#failed[@]} -eq 0 ]
