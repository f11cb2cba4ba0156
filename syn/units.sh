#!/usr/bin/env bash
# ============================================================================
# units.sh : synthesis and slow-corner timing of rbd_top unit by unit
# ============================================================================
#
# usage: syn/units.sh <build dir> <parallel jobs> [unit ...]
#
# Synthesizes each unit instanced in rbd_top as its own top, from the same
# config.mk and constraint.sdc, then buffers and times it with syn/sta.tcl. The LDPC
# decoder keeps its hierarchy. The slang frontend gives every lane group
# instance a module of its own, so the four groups are still synthesized one by
# one. rbd_top's own glue (wiring and a few gates) is not in the figures.
# Writes <build dir>/summary.txt and each unit's buffered netlist
# (<unit>/buffered.v, read by syn/top_sta.sh); a unit whose synthesis, memory
# check or timing report is missing fails the run.

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT=$(mkdir -p "$1" && cd "$1" && pwd)
JOBS=$2
shift 2
UNITS=("$@")
if [ ${#UNITS[@]} -eq 0 ]; then
  mapfile -t UNITS < <(grep -v '^#' "$ROOT/syn/units.txt")
fi

run_unit() {
  local unit=$1 dir="$OUT/$1" extra=()
  [ "$unit" = rbd_ldpc_decoder ] && extra=(SYNTH_HIERARCHICAL=1)
  local res="$dir/results/ihp-sg13g2/$unit/base"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" DESIGN_NAME="$unit" \
    WORK_HOME="$dir" "${extra[@]}" synth > "$dir.synth.log" 2>&1 || { echo "$unit synth FAIL"; return 0; }
  python3 "$ROOT/syn/mem_check.py" "$res/mem.json" > "$dir.mem.txt" 2>&1 || { echo "$unit mem FAIL"; return 0; }
  RBD_NETLIST="$res/1_2_yosys.v" RBD_TOP="$unit" RBD_SDC="$ROOT/syn/constraint.sdc" \
    RBD_NETLIST_OUT="$dir/buffered.v" openroad -no_splash -exit "$ROOT/syn/sta.tcl" > "$dir.sta.txt" 2>&1 || { echo "$unit sta FAIL"; return 0; }
  echo "$unit done"
}
export -f run_unit
export OUT ROOT

printf '%s\n' "${UNITS[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_unit {}' | tee "$OUT/progress.txt"

python3 "$ROOT/syn/units_summary.py" "$OUT" "${UNITS[@]}" | tee "$OUT/summary.txt"
