#!/usr/bin/env bash
# ============================================================================
# sim.sh : build and run one Verilator test directory
# ============================================================================
# A test directory holds tb_<name>.sv, an optional files.f (paths from the
# repository root), optional C or C++ sources and an optional gen.py that
# writes the test's inputs into the build folder before the run.
set -eu
dir=$1
out=$2
root=$(cd "$(dirname "$0")/.." && pwd)
name=$(basename "$dir")
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Wall, user and system seconds of each step, children included
times_file=$out/times.tsv
printf 'step\twall_s\tuser_s\tsys_s\n' >"$times_file"

args=()
[ -f "$dir/files.f" ] && args+=(-f "$dir/files.f")
csrc=$(ls "$dir"/*.c "$dir"/*.cpp 2>/dev/null || true)
if [ -f "$dir/gen.py" ]; then
  TIMEFORMAT=$'gen\t%R\t%U\t%S'
  { time python3 "$dir/gen.py" "$out" 2>&3; } 3>&2 2>>"$times_file"
fi

# Run-time code is built at -O1 and the one-time set-up code (Verilator's slow
# files, a quarter of the source) unoptimized, which halves its compile time
cd "$root"
TIMEFORMAT=$'build\t%R\t%U\t%S'
{ time verilator --binary -j 4 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -CFLAGS "-I$root/dv/model" -MAKEFLAGS "OPT_FAST=-O1" \
  -f rtl/common.f "${args[@]}" "$dir/tb_$name.sv" $csrc \
  --top-module "tb_$name" --Mdir "$out/obj" -o "sim" >"$out/build.log" 2>&1; } 2>>"$times_file"

seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)
cd "$out"
TIMEFORMAT=$'run\t%R\t%U\t%S'
{ time timeout 900 ./obj/sim +verilator+rand+reset+2 +verilator+seed+$((seed % 100000 + 1)) \
  +CASE_DIR="$out" +ROOT="$root" >"$out/run.log" 2>&1; } 2>>"$times_file"
