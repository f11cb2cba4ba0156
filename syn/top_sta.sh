#!/usr/bin/env bash
# ============================================================================
# top_sta.sh : rbd_top timing at both corners from its netlist
# ============================================================================
#
# usage: syn/top_sta.sh <build dir> <netlist of make synth> [top]

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT=$(mkdir -p "$1" && cd "$1" && pwd)
NETLIST=$2
TOP=${3:-rbd_top}
mapfile -t UNITS < <(grep -v '^#' "$ROOT/syn/units.txt")

fail() {
  echo "FAIL top_sta: $*"
  exit 1
}

[ -s "$NETLIST" ] || fail "no netlist ($NETLIST), run make synth first"
NETLIST=$(cd "$(dirname "$NETLIST")" && pwd)/$(basename "$NETLIST")

# Every unit must be a module of its own in the netlist
for unit in "${UNITS[@]}"; do
  grep -q "^module \\\\\?$unit\\\$$TOP\\.u_${unit#rbd_} " "$NETLIST" ||
    fail "$unit is not a module of its own in $NETLIST"
done

report="$OUT/top_sta.txt"
RBD_NETLIST="$NETLIST" RBD_TOP="$TOP" RBD_SDC="$ROOT/syn/constraint.sdc" \
  openroad -no_splash -exit "$ROOT/syn/top_sta.tcl" > "$report" 2>&1 ||
  fail "OpenROAD (see $report)"

instances=()
for unit in "${UNITS[@]}"; do
  instances+=("u_${unit#rbd_}")
done
python3 "$ROOT/syn/top_sta_summary.py" "$report" "$TOP" "${instances[@]}" | tee "$OUT/summary.txt"
