#!/usr/bin/env bash
# ============================================================================
# gate_check.sh : netlist simulation with Icarus Verilog
# ============================================================================
#
# usage: scripts/gate_check.sh <build dir> <synth-units build dir> [top_sta build dir]
#
# Each unit netlist of make synth-units runs its own unit testbench where
# Icarus builds it, and a generated reset testbench that checks every control
# output is known after reset. rbd_top's netlist (the glue of make top-sta
# with every unit netlist) runs top_qpsk_clean and top_reset where they
# build. Every netlist or testbench that does not build or run is listed with
# its reason. The run passes only when every netlist and testbench ran and
# passed.

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT=$(mkdir -p "$1" && cd "$1" && pwd)
UNITS_DIR=$(cd "$2" && pwd) || exit 1
TOP_DIR=${3:-}
CELLS="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog"
MODELS=("$CELLS/sg13g2_stdcell.v" "$CELLS/sg13g2_udp.v" "$ROOT/dv/gate/rbd_sram_models.v")
SIM_LIMIT=${GATE_SIM_LIMIT:-3600}
# Icarus took 2.5 GB to build the 291,000 cells of rbd_timing, so a netlist
# above this size is not built on the shared machine
MAX_CELLS=${GATE_MAX_CELLS:-400000}
mapfile -t UNITS < <(grep -v '^#' "$ROOT/syn/units.txt")

summary="$OUT/summary.txt"
: > "$summary"
ran=0
failed=0

note() {
  echo "$*" | tee -a "$summary"
}

first_error() {
  grep -v 'ifnone with an edge-sensitive path' "$1" | grep -m1 -iE 'error|give up|sorry|unknown module' | cut -c1-160
}

# ============================================================================
# One testbench on one netlist
# ============================================================================

# run_bench <label> <log prefix> <top module> <file> ...
run_bench() {
  local label=$1 log=$2 top=$3
  shift 3
  if ! timeout 3600 iverilog -g2012 -s "$top" -o "$log.vvp" "$@" > "$log.build.log" 2>&1; then
    note "NOT BUILT  $label: $(first_error "$log.build.log")"
    return 2
  fi
  timeout "$SIM_LIMIT" vvp -n "$log.vvp" > "$log.run.log" 2>&1
  local rc=$?
  rm -f "$log.vvp"
  if [ $rc -eq 124 ]; then
    note "FAIL       $label: no result after $SIM_LIMIT s"
    return 1
  fi
  if grep -q '^TEST PASSED' "$log.run.log"; then
    note "PASS       $label: $(grep -m1 '^checked' "$log.run.log")"
    return 0
  fi
  note "FAIL       $label: $(grep -m1 -E 'TEST FAILED|X on|ERROR|Error' "$log.run.log" | cut -c1-160)"
  return 1
}

# ============================================================================
# Unit netlists
# ============================================================================

for unit in "${UNITS[@]}"; do
  netlist="$UNITS_DIR/$unit/results/ihp-sg13g2/$unit/base/1_2_yosys.v"
  if [ ! -s "$netlist" ]; then
    note "NOT RUN    $unit: no netlist from make synth-units"
    continue
  fi
  cells=$(grep -E '^ +[0-9]+ +[-0-9.E+]+ +cells$' \
    "$UNITS_DIR/$unit/reports/ihp-sg13g2/$unit/base/synth_stat.txt" 2>/dev/null |
    tail -1 | awk '{print $1}')
  if [ -z "$cells" ]; then
    note "FAIL       $unit: no cell count in its synthesis report"
    failed=1
    continue
  fi
  if [ "$cells" -gt "$MAX_CELLS" ]; then
    note "NOT RUN    $unit: $cells cells, above the $MAX_CELLS that Icarus builds in the machine's memory"
    continue
  fi
  dir="$OUT/$unit"
  mkdir -p "$dir"

  # Reset check
  python3 "$ROOT/dv/gate/reset_tb.py" "$netlist" "$unit" "$dir/tb_reset.v" ||
    { note "FAIL       $unit reset: no testbench"; failed=1; continue; }
  run_bench "$unit reset" "$dir/reset" tb_reset "$dir/tb_reset.v" "$netlist" "${MODELS[@]}"
  case $? in
    0) ran=$((ran + 1)) ;;
    1) failed=1 ;;
    2) failed=1 ;;
  esac

  # Unit testbench, with the unit's own RTL module left out for its netlist
  test=${unit#rbd_}
  tb="$ROOT/dv/unit/$test/tb_$test.sv"
  if [ ! -f "$tb" ]; then
    note "NOT RUN    $unit unit testbench: none in dv/unit"
    continue
  fi
  mapfile -t rtl < <(
    { "$ROOT/syn/filelist.sh" "$ROOT" rtl/common.f
      [ -f "$ROOT/dv/unit/$test/files.f" ] &&
        "$ROOT/syn/filelist.sh" "$ROOT" "dv/unit/$test/files.f"
    } | tr ' ' '\n' | grep -v '^$' | grep -v "/$unit.sv\$" | awk '!seen[$0]++')
  (cd "$ROOT" && run_bench "$unit unit testbench" "$dir/unit" "tb_$test" \
    "${rtl[@]}" "$tb" "$netlist" "${MODELS[@]}")
  case $? in
    0) ran=$((ran + 1)) ;;
    1) failed=1 ;;
  esac
done

# ============================================================================
# rbd_top netlist
# ============================================================================

glue="$TOP_DIR/glue/results/ihp-sg13g2/rbd_top/base/1_2_yosys.v"
if [ -z "$TOP_DIR" ] || [ ! -s "$glue" ]; then
  note "NOT RUN    rbd_top: no glue netlist from make top-sta"
else
  netlists=("$glue")
  missing=()
  for unit in "${UNITS[@]}"; do
    netlist="$UNITS_DIR/$unit/results/ihp-sg13g2/$unit/base/1_2_yosys.v"
    [ -s "$netlist" ] && netlists+=("$netlist") || missing+=("$unit")
  done
  if [ ${#missing[@]} -gt 0 ]; then
    note "NOT RUN    rbd_top: no netlist of ${missing[*]}"
  elif [ "${GATE_TOP:-0}" != 1 ]; then
    note "NOT RUN    rbd_top: about 2.7 million cells, above the $MAX_CELLS that Icarus builds in the machine's memory (GATE_TOP=1 tries it)"
  else
    mkdir -p "$OUT/rbd_top"
    for test in top_qpsk_clean top_reset; do
      tb="$ROOT/dv/top/$test/tb_$test.sv"
      mapfile -t rtl < <(
        { "$ROOT/syn/filelist.sh" "$ROOT" rtl/common.f
          "$ROOT/syn/filelist.sh" "$ROOT" "dv/top/$test/files.f"
        } | tr ' ' '\n' | grep -v '^$' | grep -v '/rtl/' | awk '!seen[$0]++')
      (cd "$ROOT" && run_bench "rbd_top $test" "$OUT/rbd_top/$test" "tb_$test" \
        "$ROOT/rtl/common/rbd_pkg.sv" "${rtl[@]}" "$tb" "${netlists[@]}" "${MODELS[@]}")
      case $? in
        0) ran=$((ran + 1)) ;;
        1) failed=1 ;;
      esac
    done
  fi
fi

skipped=$(grep -c '^NOT ' "$summary")
echo
echo "gate-level check: $ran passed, $skipped not run or not built (summary in $summary)"
if [ $failed -ne 0 ] || [ "$skipped" -ne 0 ] || [ $ran -eq 0 ]; then
  echo "FAIL gate-level check"
  exit 1
fi
echo "PASS gate-level check"
