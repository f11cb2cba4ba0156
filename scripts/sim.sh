#!/usr/bin/env bash
# ============================================================================
# sim.sh : build and run one Verilator test directory
# ============================================================================
# A unit test directory holds tb_<name>.sv, an optional files.f (paths from
# the repository root), optional C or C++ sources and an optional gen.py that
# writes the test's inputs into the build folder before the run.
#
# The top-level tests (dv/top, dv/long) are modules of one testbench,
# dv/top/tb_top.sv, which +TEST=<name> points at one of them at run time.
#   sim.sh --top <out> [verilator option ...]      builds it into <out>/obj/sim
#   sim.sh <test dir> <out> [<binary> [plusarg ...]]  runs one test from it
# A top-level test given no binary builds its own copy into <out>/top first. SIM_TIMEOUT
# sets the wall-clock limit of a run in seconds.
set -eu
root=$(cd "$(dirname "$0")/.." && pwd)
run_limit=${SIM_TIMEOUT:-900}

# Compiler cache
make_flags="OPT_FAST=-O1"
if [ -n "${CCACHE_DIR:-}" ] && command -v ccache >/dev/null; then
  make_flags+=" OBJCACHE=ccache"
  export CCACHE_BASEDIR=$root
fi

# Run-time code is built at -O1 and the one-time set-up code (Verilator's slow
# files, a quarter of the source) unoptimized, which halves its compile time.
# The build runs at a lower priority than the simulations, so that a long run
# near its wall-clock limit is not starved by the compilers of other tests.
# Sources are given relative to the root, because the paths are written into
# the generated C++, which must not depend on where the repository or a
# mutant's copy of it lies.
verilate() {
  local jobs=$1 log=$2
  shift 2
  (cd "$root" && nice -n 5 verilator --binary -j "$jobs" --timing --assert -Wno-fatal -Wno-lint \
    -Wno-style --x-assign unique --x-initial unique \
    -CFLAGS "-I$root/dv/model" -MAKEFLAGS "$make_flags" \
    -f rtl/common.f "$@" -o sim) >"$log" 2>&1
}

# ============================================================================
# Shared top-level testbench
# ============================================================================

if [ "$1" = --top ]; then
  out=$2
  shift 2
  mkdir -p "$out"
  out=$(cd "$out" && pwd)
  printf 'step\twall_s\tuser_s\tsys_s\n' >"$out/times.tsv"
  rm -f "$out/obj/sim"
  TIMEFORMAT=$'build\t%R\t%U\t%S'
  { time verilate "${SIM_TOP_JOBS:-4}" "$out/build.log" -f dv/top/tb_top.f "$@" \
      --top-module tb_top --Mdir "$out/obj"; } 2>>"$out/times.tsv"
  exit
fi

# ============================================================================
# One test
# ============================================================================

dir=$(cd "$1" && pwd)
out=$2
name=$(basename "$dir")
mkdir -p "$out"
out=$(cd "$out" && pwd)
case $dir in
  "$root"/*) test_dir=${dir#"$root"/} ;;
  *)         test_dir=$dir ;;
esac
case $test_dir in
  dv/top/* | dv/long/*) shared=1 ;;
  *)                    shared=0 ;;
esac

# Wall, user and system seconds of each step, children included
times_file=$out/times.tsv
printf 'step\twall_s\tuser_s\tsys_s\n' >"$times_file"

if [ -f "$dir/gen.py" ]; then
  TIMEFORMAT=$'gen\t%R\t%U\t%S'
  { time python3 "$dir/gen.py" "$out" 2>&3; } 3>&2 2>>"$times_file"
fi

plusargs=()
if [ $shared -eq 1 ]; then
  if [ $# -ge 3 ]; then
    binary=$(cd "$(dirname "$3")" && pwd)/$(basename "$3")
    shift 3
    plusargs=("$@")
  else
    "$0" --top "$out/top"
    tail -n +2 "$out/top/times.tsv" >>"$times_file"
    binary=$out/top/obj/sim
  fi
  plusargs+=(+TEST="$name")
else
  args=()
  [ -f "$dir/files.f" ] && args+=(-f "$test_dir/files.f")
  csrc=$(cd "$root" && ls "$test_dir"/*.c "$test_dir"/*.cpp 2>/dev/null || true)
  TIMEFORMAT=$'build\t%R\t%U\t%S'
  { time verilate 4 "$out/build.log" "${args[@]}" "$test_dir/tb_$name.sv" $csrc \
      --top-module "tb_$name" --Mdir "$out/obj"; } 2>>"$times_file"
  binary=$out/obj/sim
fi

seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)
cd "$out"
TIMEFORMAT=$'run\t%R\t%U\t%S'
{ time timeout "$run_limit" "$binary" +verilator+rand+reset+2 +verilator+seed+$((seed % 100000 + 1)) \
  +CASE_DIR="$out" +ROOT="$root" "${plusargs[@]}" >"$out/run.log" 2>&1; } 2>>"$times_file"
