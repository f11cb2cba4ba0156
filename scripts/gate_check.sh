#!/usr/bin/env bash
# ============================================================================
# gate_check.sh : netlist simulation of the synthesized units and rbd_top
# ============================================================================
#
# usage: scripts/gate_check.sh <build dir> <synth-units build dir> [top_sta build dir]

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT=$(mkdir -p "$1" && cd "$1" && pwd)
UNITS_DIR=$(cd "$2" && pwd) || exit 1
TOP_DIR=${3:-}
CELLS="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog"
MODELS=("$CELLS/sg13g2_stdcell.v" "$CELLS/sg13g2_udp.v" "$ROOT/dv/gate/rbd_sram_models.v")
SIM_LIMIT=${GATE_SIM_LIMIT:-3600}
BUILD_JOBS=${GATE_JOBS:-2}
# Icarus took 2.5 GB to build the 291,000 cells of rbd_timing, so a netlist
# above this size is not built on the shared machine
MAX_CELLS=${GATE_MAX_CELLS:-400000}
# Verilator's C++ build of a netlist grows with its cell count, so larger
# netlists are not attempted unless this limit is raised
VERILATOR_MAX_CELLS=${GATE_VERILATOR_MAX_CELLS:-100000}
mapfile -t UNITS < <(grep -v '^#' "$ROOT/syn/units.txt")
# GATE_UNITS runs a subset, which can never pass, because the rest is not run
if [ -n "${GATE_UNITS:-}" ]; then
  read -ra UNITS <<< "$GATE_UNITS"
  partial=1
else
  partial=0
fi

summary="$OUT/summary.txt"
: > "$summary"

# Verilator ignores the specify blocks that drive the cells' delayed pins
VERILATOR_MODELS=("$OUT/sg13g2_stdcell_verilator.v" "$CELLS/sg13g2_udp.v" "$ROOT/dv/gate/rbd_sram_models.v")
python3 "$ROOT/dv/gate/verilator_cells.py" "$CELLS/sg13g2_stdcell.v" "${VERILATOR_MODELS[0]}" > /dev/null ||
  { echo "FAIL gate-level check: no cell models for Verilator"; exit 1; }
ran=0
failed=0

note() {
  echo "$*" | tee -a "$summary"
}

first_error() {
  grep -v 'ifnone with an edge-sensitive path' "$1" | grep -m1 -iE 'error|give up|sorry|unknown module' | cut -c1-160
}

# A testbench passes on its own TEST PASSED line and a clean exit
verdict() {
  local label=$1 log=$2 rc=$3
  if [ "$rc" -eq 124 ]; then
    note "FAIL       $label: no result after $SIM_LIMIT s"
    return 1
  fi
  if [ "$rc" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    note "PASS       $label: $(grep -m1 -E '^checked|^TEST PASSED' "$log")"
    return 0
  fi
  note "FAIL       $label: $(grep -m1 -E 'TEST FAILED|X on|ERROR|Error|fatal|Assertion' "$log" | cut -c1-160)"
  return 1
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
  verdict "$label" "$log.run.log" $rc
}

# One unit testbench on one netlist in Verilator, built and run as
# scripts/sim.sh does with the RTL. Verilator has two states, so every
# register starts from a seeded random value instead of X.
# run_unit_bench <label> <work dir> <test> <file> ...
run_unit_bench() {
  local label=$1 dir=$2 test=$3
  shift 3
  local seed
  mkdir -p "$dir"
  if [ -f "$ROOT/dv/unit/$test/gen.py" ] &&
    ! python3 "$ROOT/dv/unit/$test/gen.py" "$dir" > "$dir/gen.log" 2>&1; then
    note "FAIL       $label: its generator failed (see $dir/gen.log)"
    return 1
  fi
  if ! (cd "$ROOT" && timeout 5400 verilator --binary -j "$BUILD_JOBS" --timing --assert \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    --timescale 1ns/1ps -CFLAGS "-I$ROOT/dv/model" -MAKEFLAGS "OPT_FAST=-O1" \
    "$@" --top-module "tb_$test" --Mdir "$dir/obj" -o sim) > "$dir/build.log" 2>&1; then
    note "NOT BUILT  $label: $(grep -m1 -E '%Error|error:|Killed' "$dir/build.log" | cut -c1-160)"
    return 2
  fi
  seed=$(printf '%s' "$test" | cksum | cut -d' ' -f1)
  (cd "$dir" && timeout "$SIM_LIMIT" ./obj/sim +verilator+rand+reset+2 \
    +verilator+seed+$((seed % 100000 + 1)) +CASE_DIR="$dir" +ROOT="$ROOT") > "$dir/run.log" 2>&1
  local rc=$?
  rm -rf "$dir/obj"
  verdict "$label" "$dir/run.log" $rc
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
  dir="$OUT/$unit"
  mkdir -p "$dir"

  # Reset check in Icarus, which starts every register as X
  if [ "$cells" -gt "$MAX_CELLS" ]; then
    note "NOT RUN    $unit reset: $cells cells, above the $MAX_CELLS that Icarus builds in the machine's memory"
  elif ! python3 "$ROOT/dv/gate/reset_tb.py" "$netlist" "$unit" "$dir/tb_reset.v"; then
    note "FAIL       $unit reset: no testbench"
    failed=1
  else
    run_bench "$unit reset" "$dir/reset" tb_reset "$dir/tb_reset.v" "$netlist" "${MODELS[@]}"
    case $? in
      0) ran=$((ran + 1)) ;;
      *) failed=1 ;;
    esac
  fi

  # Unit testbench, with the unit's own RTL module left out for its netlist
  test=${unit#rbd_}
  tb="$ROOT/dv/unit/$test/tb_$test.sv"
  if [ ! -f "$tb" ]; then
    note "NOT RUN    $unit unit testbench: none in dv/unit"
    continue
  fi
  if [ "$cells" -gt "$VERILATOR_MAX_CELLS" ]; then
    note "NOT RUN    $unit unit testbench: $cells cells, above GATE_VERILATOR_MAX_CELLS ($VERILATOR_MAX_CELLS), not attempted"
    continue
  fi
  mapfile -t rtl < <(
    { "$ROOT/syn/filelist.sh" "$ROOT" rtl/common.f
      [ -f "$ROOT/dv/unit/$test/files.f" ] &&
        "$ROOT/syn/filelist.sh" "$ROOT" "dv/unit/$test/files.f"
    } | tr ' ' '\n' | grep -v '^$' | grep -v "/$unit.sv\$" | awk '!seen[$0]++')
  csrc=()
  mapfile -t csrc < <(ls "$ROOT/dv/unit/$test"/*.c "$ROOT/dv/unit/$test"/*.cpp 2>/dev/null)
  run_unit_bench "$unit unit testbench" "$dir/unit" "$test" \
    "${rtl[@]}" "$tb" "${csrc[@]}" "$netlist" "${VERILATOR_MODELS[@]}"
  case $? in
    0) ran=$((ran + 1)) ;;
    *) failed=1 ;;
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
if [ $partial -ne 0 ]; then
  echo "FAIL gate-level check: GATE_UNITS ran only ${UNITS[*]}"
  exit 1
fi
if [ $failed -ne 0 ] || [ "$skipped" -ne 0 ] || [ $ran -eq 0 ]; then
  echo "FAIL gate-level check"
  exit 1
fi
echo "PASS gate-level check"
