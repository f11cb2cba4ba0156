#!/usr/bin/env bash
# ============================================================================
# gate_check.sh : netlist simulation of rbd_top
# ============================================================================
#
# usage: scripts/gate_check.sh <build dir> <netlist of make synth>

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
OUT=$(mkdir -p "$1" && cd "$1" && pwd)
NETLIST=$2
TOP=rbd_top
CELLS="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog"
MODELS=("$CELLS/sg13g2_stdcell.v" "$CELLS/sg13g2_udp.v" "$ROOT/dv/gate/rbd_sram_models.v")
SIM_LIMIT=${GATE_SIM_LIMIT:-3600}
TOP_SIM_LIMIT=${GATE_TOP_SIM_LIMIT:-86400}
BUILD_JOBS=${GATE_JOBS:-2}
# Address space of each netlist build and run, in bytes, so that a build
# too large for the shared machine fails instead of taking it down
MEMORY=${GATE_MEMORY:-15000000000}

summary="$OUT/summary.txt"
: > "$summary"
failed=0
ran=0

note() {
  echo "$*" | tee -a "$summary"
}

# Builds and runs of rbd_top take a slot of the machine first
RUNNER=()
guarded() {
  "${RUNNER[@]}" prlimit --as="$MEMORY" "$@"
}

[ -s "$NETLIST" ] || { note "FAIL       no netlist ($NETLIST), run make synth first"; exit 1; }
NETLIST=$(cd "$(dirname "$NETLIST")" && pwd)/$(basename "$NETLIST")
grep -q "^module $TOP *(" "$NETLIST" || { note "FAIL       no module $TOP in $NETLIST"; exit 1; }

# Verilator ignores the specify blocks that drive the cells' delayed pins
VERILATOR_MODELS=("$OUT/sg13g2_stdcell_verilator.v" "$CELLS/sg13g2_udp.v" "$ROOT/dv/gate/rbd_sram_models.v")
python3 "$ROOT/dv/gate/verilator_cells.py" "$CELLS/sg13g2_stdcell.v" "${VERILATOR_MODELS[0]}" > /dev/null ||
  { note "FAIL       no cell models for Verilator"; exit 1; }

first_error() {
  grep -v 'ifnone with an edge-sensitive path' "$1" | grep -m1 -iE 'error|give up|sorry|unknown module|killed|memory' | cut -c1-160
}

# A testbench passes on its own TEST PASSED line and a clean exit
verdict() {
  local label=$1 log=$2 rc=$3
  if [ "$rc" -eq 124 ]; then
    note "FAIL       $label: no result after its wall-clock limit"
    return 1
  fi
  if [ "$rc" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    note "PASS       $label: $(grep -m1 -E '^checked|^TEST PASSED' "$log")"
    return 0
  fi
  note "FAIL       $label: $(grep -m1 -E 'TEST FAILED|X on|ERROR|Error|fatal|Assertion|watchdog' "$log" | cut -c1-160) (exit $rc)"
  return 1
}

count() {
  case $1 in
    0) ran=$((ran + 1)) ;;
    *) failed=1 ;;
  esac
}

# ============================================================================
# Icarus and Verilator runs
# ============================================================================

# run_icarus <label> <log prefix> <top module> <file> ...
# ICARUS_LIMIT sets the wall-clock limit of the run
run_icarus() {
  local label=$1 log=$2 top=$3
  shift 3
  if ! guarded timeout 14400 iverilog -g2012 -s "$top" -o "$log.vvp" "$@" > "$log.build.log" 2>&1; then
    note "NOT BUILT  $label: $(first_error "$log.build.log")"
    return 2
  fi
  guarded timeout "${ICARUS_LIMIT:-$SIM_LIMIT}" vvp -n "$log.vvp" > "$log.run.log" 2>&1
  local rc=$?
  rm -f "$log.vvp"
  verdict "$label" "$log.run.log" $rc
}

# One testbench in Verilator, built and run as scripts/sim.sh does with the
# RTL. Verilator has two states, so every register starts from a seeded
# random value instead of X. VERILATOR_TOP names a top module other than
# tb_<test>, and VERILATOR_PLUSARGS adds plusargs to the run.
# run_verilator <label> <work dir> <test dir> <limit> <file> ...
run_verilator() {
  local label=$1 dir=$2 test_dir=$3 limit=$4
  shift 4
  local test seed top
  test=$(basename "$test_dir")
  top=${VERILATOR_TOP:-tb_$test}
  mkdir -p "$dir"
  if [ -f "$test_dir/gen.py" ] && ! python3 "$test_dir/gen.py" "$dir" > "$dir/gen.log" 2>&1; then
    note "FAIL       $label: its generator failed (see $dir/gen.log)"
    return 1
  fi
  if ! (cd "$ROOT" && guarded timeout 28800 verilator --binary -j "$BUILD_JOBS" --timing --assert \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    --timescale 1ns/1ps -CFLAGS "-I$ROOT/dv/model" -MAKEFLAGS "OPT_FAST=-O1" \
    "$@" --top-module "$top" --Mdir "$dir/obj" -o sim) > "$dir/build.log" 2>&1; then
    note "NOT BUILT  $label: $(grep -m1 -E '%Error|error:|Killed|bad_alloc|memory' "$dir/build.log" | cut -c1-160)"
    return 2
  fi
  seed=$(printf '%s' "$test" | cksum | cut -d' ' -f1)
  (cd "$dir" && guarded timeout "$limit" ./obj/sim +verilator+rand+reset+2 \
    +verilator+seed+$((seed % 100000 + 1)) +CASE_DIR="$dir" +ROOT="$ROOT" ${VERILATOR_PLUSARGS:-}) \
    > "$dir/run.log" 2>&1
  local rc=$?
  rm -rf "$dir/obj"
  verdict "$label" "$dir/run.log" $rc
}

# RTL files of one test, with some files left out
# test_files <test dir> <file pattern to leave out>
test_files() {
  { "$ROOT/syn/filelist.sh" "$ROOT" rtl/common.f
    [ -f "$1/files.f" ] && "$ROOT/syn/filelist.sh" "$ROOT" "${1#"$ROOT"/}/files.f"
  } | tr ' ' '\n' | grep -v '^$' | grep -v -E "$2" | awk '!seen[$0]++'
}

# ============================================================================
# Cell models
# ============================================================================

# rbd_top's netlist is built in Icarus with the cell models written inline,
# because a module scope per cell would not fit the machine. Every cell kind
# inline must equal its PDK model for 0, 1 and X inputs, and a shift register
# of flip-flop cells must match its behavioural twin in every form used.
INLINE_MODELS=("$CELLS/sg13g2_udp.v" "$ROOT/dv/gate/rbd_sram_models.v")
mkdir -p "$OUT/cells"
if python3 "$ROOT/dv/gate/inline_check.py" "$CELLS/sg13g2_stdcell.v" "$OUT/cells/inline" \
  > "$OUT/cells/inline.log" 2>&1; then
  run_icarus "cells inline against their models" "$OUT/cells/inline/run" tb_inline \
    "$OUT/cells/inline/tb.v" "$OUT/cells/inline/cells.v" "$OUT/cells/inline/cells_inline.v" "${MODELS[@]}"
  count $?
else
  note "FAIL       cells inline against their models: $(tail -1 "$OUT/cells/inline.log")"
  failed=1
fi

test_dir="$ROOT/dv/gate/cell_order"
chain="$test_dir/rbd_cell_chain.v"
run_icarus "cell order in Icarus" "$OUT/cells/order_icarus" tb_cell_order \
  "$test_dir/tb_cell_order.sv" "$chain" "${MODELS[@]}"
count $?
if python3 "$ROOT/dv/gate/inline_cells.py" "$CELLS/sg13g2_stdcell.v" "$chain" "$OUT/cells/chain_inline.v" \
  > "$OUT/cells/chain_inline.log" 2>&1; then
  run_icarus "cell order inline in Icarus" "$OUT/cells/order_inline" tb_cell_order \
    "$test_dir/tb_cell_order.sv" "$OUT/cells/chain_inline.v" "${INLINE_MODELS[@]}"
  count $?
else
  note "FAIL       cell order inline in Icarus: $(tail -1 "$OUT/cells/chain_inline.log")"
  failed=1
fi
run_verilator "cell order in Verilator" "$OUT/cells/order_verilator" "$test_dir" "$SIM_LIMIT" \
  "$test_dir/tb_cell_order.sv" "$chain" "${VERILATOR_MODELS[@]}"
count $?

# ============================================================================
# Reset check of rbd_top
# ============================================================================

# Icarus starts every register and macro word as X. The check runs through
# the memory sweep until s_axis_tready is high and for a window after it,
# about 10,500 clocks, so it has the wall-clock limit of a top-level run.
dir="$OUT/$TOP"
mkdir -p "$dir"
if ! python3 "$ROOT/dv/gate/reset_tb.py" "$NETLIST" "$TOP" "$dir/tb_reset.v"; then
  note "FAIL       $TOP reset: no testbench"
  failed=1
elif ! python3 "$ROOT/dv/gate/inline_cells.py" "$CELLS/sg13g2_stdcell.v" "$NETLIST" "$dir/netlist_inline.v" \
  > "$dir/inline.log" 2>&1; then
  note "FAIL       $TOP reset: $(tail -1 "$dir/inline.log")"
  failed=1
else
  RUNNER=("$ROOT/scripts/slot.sh" top)
  ICARUS_LIMIT=$TOP_SIM_LIMIT run_icarus "$TOP reset" "$dir/reset" tb_reset "$dir/tb_reset.v" \
    "$dir/netlist_inline.v" "${INLINE_MODELS[@]}"
  count $?
  RUNNER=()
  rm -f "$dir/netlist_inline.v"
fi

# ============================================================================
# CRC framer testbench on its module of the netlist
# ============================================================================

# The framer decides whether a payload leaves the block, so its module runs
# its own testbench
unit=rbd_crc_framer
test_dir="$ROOT/dv/unit/${unit#rbd_}"
part="$OUT/$unit/$unit.v"
mkdir -p "$OUT/$unit"
if ! python3 "$ROOT/dv/gate/netlist_part.py" "$NETLIST" "$unit\$$TOP.u_${unit#rbd_}" "$unit" "$part" \
  > "$OUT/$unit/part.log" 2>&1; then
  note "FAIL       $unit testbench: $(cat "$OUT/$unit/part.log")"
  failed=1
else
  mapfile -t rtl < <(test_files "$test_dir" "/$unit\.sv\$")
  csrc=()
  mapfile -t csrc < <(ls "$test_dir"/*.c "$test_dir"/*.cpp 2>/dev/null)
  run_verilator "$unit testbench" "$OUT/$unit/unit" "$test_dir" "$SIM_LIMIT" \
    "${rtl[@]}" "$test_dir/tb_${unit#rbd_}.sv" "${csrc[@]}" "$part" "${VERILATOR_MODELS[@]}"
  count $?
fi

# ============================================================================
# top_qpsk_clean on rbd_top
# ============================================================================

# Files and include folders of a nested file list, as absolute paths
# top_list <file list>
top_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%"${line##*[![:space:]]}"}
    case $line in
      '') ;;
      -f\ *) top_list "${line#-f }" || return 1 ;;
      +incdir+*) echo "+incdir+$ROOT/${line#+incdir+}" ;;
      -* | +*) echo "top_list: option $line in $1 not handled" >&2; return 1 ;;
      *) echo "$ROOT/$line" ;;
    esac
  done < "$ROOT/$1"
}

# The shared testbench is built from dv/top/tb_top.f with the wrapper in
# place of rbd_top and run with +TEST. Its copy instantiates only this test,
# because the other tests read internal names (memory arrays, unit internals)
# that the netlist does not keep, and a module that is not instantiated is
# not elaborated. The netlist's top is renamed and held in a wrapper of
# rbd_top's name that carries the internal streams the environment reads by
# name, and the job queue's ports, which the environment also reads.
test=top_qpsk_clean
test_dir="$ROOT/dv/top/$test"
work="$OUT/$TOP/$test"
mkdir -p "$work"
awk -v test="$test" '
  /^  tb_[A-Za-z0-9_]+ +[A-Za-z0-9_]+ \(\);$/ { if ($2 != test) next; kept++ }
  { print }
  END { exit kept == 1 ? 0 : 1 }' "$ROOT/dv/top/tb_top.sv" > "$work/tb_top.sv"
tb_copy=$?
files=()
top_list dv/top/tb_top.f > "$work/files.txt" && mapfile -t files < "$work/files.txt"
if [ $tb_copy -ne 0 ] || [ ${#files[@]} -eq 0 ]; then
  note "FAIL       $TOP $test: no copy of the shared testbench with this test alone"
  failed=1
elif ! python3 "$ROOT/dv/gate/netlist_part.py" "$NETLIST" "$TOP" "${TOP}_netlist" "$work/netlist.v" \
  > "$work/part.log" 2>&1 ||
  ! python3 "$ROOT/dv/gate/top_wrapper.py" "$ROOT/rtl/top/$TOP.sv" "$work/netlist.v" "${TOP}_netlist" \
  "$work/wrapper.sv" u_job_queue > "$work/wrapper.log" 2>&1; then
  note "FAIL       $TOP $test: no wrapper ($(tail -1 "$work/wrapper.log" 2>/dev/null || cat "$work/part.log"))"
  failed=1
else
  build_files=()
  for file in "${files[@]}"; do
    case $file in
      "$ROOT/rtl/top/$TOP.sv") build_files+=("$work/wrapper.sv" "$work/netlist.v") ;;
      "$ROOT/dv/top/tb_top.sv") build_files+=("$work/tb_top.sv") ;;
      *) build_files+=("$file") ;;
    esac
  done
  RUNNER=("$ROOT/scripts/slot.sh" top)
  VERILATOR_TOP=tb_top VERILATOR_PLUSARGS="+TEST=$test" \
    run_verilator "$TOP $test" "$work/run" "$test_dir" "$TOP_SIM_LIMIT" \
    "${build_files[@]}" "${VERILATOR_MODELS[@]}"
  count $?
  RUNNER=()
fi

echo
echo "gate-level check: $ran passed (summary in $summary)"
if [ $failed -ne 0 ] || [ $ran -ne 7 ]; then
  echo "FAIL gate-level check"
  exit 1
fi
echo "PASS gate-level check"
