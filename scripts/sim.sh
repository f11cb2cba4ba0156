#!/usr/bin/env bash
# ============================================================================
# sim.sh : build and run one Verilator test directory
# ============================================================================
# A test directory holds tb_<name>.sv, an optional files.f (paths from the
# repository root), optional C or C++ sources and an optional gen.py that
# writes the test's inputs into the build folder before the run.
set -eu
dir=$(cd "$1" && pwd)
out=$2
root=$(cd "$(dirname "$0")/.." && pwd)
name=$(basename "$dir")
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Verilator is given the test folder relative to the root, because the path
# is written into the generated C++, which must not depend on where the
# repository or a mutant's copy of it lies
case $dir in
  "$root"/*) test_dir=${dir#"$root"/} ;;
  *)         test_dir=$dir ;;
esac

# Wall, user and system seconds of each step, children included
times_file=$out/times.tsv
printf 'step\twall_s\tuser_s\tsys_s\n' >"$times_file"

args=()
[ -f "$dir/files.f" ] && args+=(-f "$test_dir/files.f")
csrc=$(cd "$root" && ls "$test_dir"/*.c "$test_dir"/*.cpp 2>/dev/null || true)
if [ -f "$dir/gen.py" ]; then
  TIMEFORMAT=$'gen\t%R\t%U\t%S'
  { time python3 "$dir/gen.py" "$out" 2>&3; } 3>&2 2>>"$times_file"
fi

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
cd "$root"
TIMEFORMAT=$'build\t%R\t%U\t%S'
{ time nice -n 5 verilator --binary -j 4 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -CFLAGS "-I$root/dv/model" -MAKEFLAGS "$make_flags" \
  -f rtl/common.f "${args[@]}" "$test_dir/tb_$name.sv" $csrc \
  --top-module "tb_$name" --Mdir "$out/obj" -o "sim" >"$out/build.log" 2>&1; } 2>>"$times_file"

seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)
cd "$out"
TIMEFORMAT=$'run\t%R\t%U\t%S'
{ time timeout 900 ./obj/sim +verilator+rand+reset+2 +verilator+seed+$((seed % 100000 + 1)) \
  +CASE_DIR="$out" +ROOT="$root" >"$out/run.log" 2>&1; } 2>>"$times_file"
