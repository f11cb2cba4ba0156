#!/usr/bin/env bash
# ============================================================================
# top_sta.sh : hierarchical timing of rbd_top at both corners
# ============================================================================
#
# usage: syn/top_sta.sh <build dir> <synth-units build dir>

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT=$(mkdir -p "$1" && cd "$1" && pwd)
UNITS_DIR=$(cd "$2" && pwd) || exit 1
mapfile -t UNITS < <(grep -v '^#' "$ROOT/syn/units.txt")

fail() {
  echo "FAIL top_sta: $*"
  exit 1
}

# ============================================================================
# Unit netlists
# ============================================================================

netlists=()
for unit in "${UNITS[@]}"; do
  netlist="$UNITS_DIR/$unit/buffered.v"
  [ -s "$netlist" ] || fail "no buffered netlist of $unit ($netlist)"
  netlists+=("$netlist")
done

# ============================================================================
# Glue
# ============================================================================

# rbd_top is synthesized with every unit as a black box, which leaves its own
# wiring and the few gates between the units.
glue="$OUT/glue/results/ihp-sg13g2/rbd_top/base/1_2_yosys.v"
make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" DESIGN_NAME=rbd_top \
  WORK_HOME="$OUT/glue" SYNTH_BLACKBOXES="${UNITS[*]}" synth > "$OUT/glue.log" 2>&1 ||
  fail "glue synthesis (see $OUT/glue.log)"
[ -s "$glue" ] || fail "no glue netlist ($glue)"

# ============================================================================
# Timing
# ============================================================================

report="$OUT/top_sta.txt"
RBD_GLUE="$glue" RBD_UNIT_NETLISTS="${netlists[*]}" RBD_SDC="$ROOT/syn/constraint.sdc" \
  openroad -no_splash -exit "$ROOT/syn/top_sta.tcl" > "$report" 2>&1 ||
  fail "OpenROAD (see $report)"

python3 "$ROOT/syn/top_sta_summary.py" "$report" | tee "$OUT/summary.txt"
