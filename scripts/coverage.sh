#!/usr/bin/env bash
# ============================================================================
# coverage.sh : every test with coverage, merged and reported per module
# ============================================================================
# usage: scripts/coverage.sh <build dir> <parallel tests> [test ...]
#
# COVERAGE_LAUNCH is put in front of every top-level build, for example a
# script that holds a machine slot. COVERAGE_REPORT_ONLY=1 merges and reports
# the results already in the build folder for the tests named. A test that
# finished on the same rtl and dv trees is not run again unless
# COVERAGE_FRESH=1, so a stopped run can be started again.
set -u
out=$1
jobs=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

if [ $# -gt 0 ]; then
  tests=("$@")
else
  mapfile -t tests < <(cd "$root" && ls -d dv/top/*/ dv/unit/*/ | sed 's:/$::' | xargs -n1 basename)
fi
mapfile -t known < <(grep -v '^#' "$root/dv/known_failures.txt" 2>/dev/null | awk 'NF {print $1}')

# Source stamp of a finished test
stamp=$( (git -C "$root" rev-parse HEAD:rtl HEAD:dv HEAD:scripts/coverage.sh 2>/dev/null || echo none
  git -C "$root" diff HEAD -- rtl dv scripts/coverage.sh 2>/dev/null) | cksum | cut -d' ' -f1)

# ============================================================================
# Build and run with coverage
# ============================================================================

# Same build and run as scripts/sim.sh, with line, branch, toggle and
# covergroup points. Buses wider than 256 bits get no toggle points.
# The coverage set-up function of an rbd_top build holds about 13,000 calls,
# which gcc was still compiling after 20 minutes, so every function is split
# at 500 statements. Top-level builds take two jobs each.
run_one() {
  local name=$1 dir run args csrc seed rc launch start
  dir=$(cd "$root" && ls -d dv/unit/"$name" dv/top/"$name" 2>/dev/null | head -n1)
  run=$out/$name

  # Resume
  if [ "${COVERAGE_FRESH:-0}" != 1 ] && [ -s "$run/coverage.dat" ] &&
     [ "$(cat "$run/stamp" 2>/dev/null)" = "$stamp" ] &&
     grep -qE '^(PASS|FAILED-TEST) ' "$out/$name.result" 2>/dev/null; then
    return
  fi
  rm -f "$out/$name.result"
  rm -rf "$run"
  mkdir -p "$run"
  if [ -z "$dir" ]; then
    echo "FAIL $name (no such test)" >"$out/$name.result"
    return
  fi
  args=()
  [ -f "$root/$dir/files.f" ] && args+=(-f "$root/$dir/files.f")
  csrc=$(ls "$root/$dir"/*.c "$root/$dir"/*.cpp 2>/dev/null || true)
  [ -f "$root/$dir/gen.py" ] && python3 "$root/$dir/gen.py" "$run" >"$run/gen.log" 2>&1
  launch=()
  build_jobs=1
  case $dir in
    dv/top/*)
      build_jobs=2
      [ -n "${COVERAGE_LAUNCH:-}" ] && launch=($COVERAGE_LAUNCH) ;;
  esac

  start=$(date +%s)
  (cd "$root" && "${launch[@]}" verilator --binary -j "$build_jobs" --timing --assert -Wno-fatal -Wno-lint \
    -Wno-style --x-assign unique --x-initial unique \
    --coverage-line --coverage-toggle --coverage-user --coverage-max-width 256 \
    --output-split-cfuncs 500 \
    -CFLAGS "-I$root/dv/model" -MAKEFLAGS "OPT_FAST=-O1" \
    -f rtl/common.f "${args[@]}" "$dir/tb_$name.sv" $csrc \
    --top-module "tb_$name" --Mdir "$run/obj" -o sim) >"$run/build.log" 2>&1
  echo "build $(($(date +%s) - start)) s" >"$run/time.log"
  if [ ! -x "$run/obj/sim" ]; then
    echo "FAIL $name (no build, see $run/build.log)" >"$out/$name.result"
    return
  fi
  rm -f "$run"/obj/*.o "$run"/obj/*.cpp "$run"/obj/*.gch

  start=$(date +%s)
  seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)
  (cd "$run" && timeout 3600 ./obj/sim +verilator+rand+reset+2 \
    +verilator+seed+$((seed % 100000 + 1)) +verilator+coverage+file+"$run/coverage.dat" \
    +CASE_DIR="$run" +ROOT="$root" >"$run/run.log" 2>&1)
  rc=$?
  echo "run $(($(date +%s) - start)) s" >>"$run/time.log"
  echo "$stamp" >"$run/stamp"
  if [ $rc -eq 124 ]; then
    echo "FAIL $name (wall-clock time-out of 3600 s)" >"$out/$name.result"
  elif [ ! -s "$run/coverage.dat" ]; then
    echo "FAIL $name (no coverage file, rc $rc)" >"$out/$name.result"
  elif [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$run/run.log"; then
    echo "PASS $name" >"$out/$name.result"
  else
    echo "FAILED-TEST $name (rc $rc, coverage kept)" >"$out/$name.result"
  fi
}
export -f run_one
export root out stamp COVERAGE_LAUNCH COVERAGE_FRESH

if [ "${COVERAGE_REPORT_ONLY:-0}" != 1 ]; then
  printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'
fi

# ============================================================================
# Merge and report
# ============================================================================

# A test that fails keeps its coverage. It fails this target unless it is a
# listed known failure.
status=0
files=()
tops=0
if [ "$(git -C "$root" rev-parse --show-toplevel 2>/dev/null)" = "$root" ]; then
  echo "commit $(git -C "$root" rev-parse --short HEAD)$(git -C "$root" diff --quiet HEAD -- rtl dv || echo ' with uncommitted changes')"
else
  echo "commit unknown, $root is not a git checkout"
fi
for name in "${tests[@]}"; do
  line=$(cat "$out/$name.result" 2>/dev/null || echo "FAIL $name (no result)")
  is_known=0
  for k in "${known[@]}"; do [ "$k" = "$name" ] && is_known=1; done
  times=$(tr '\n' ' ' 2>/dev/null <"$out/$name/time.log")
  case $line in
    FAIL\ *) status=1 ;;
    FAILED-TEST\ *)
      if [ $is_known -eq 1 ]; then line="KNOWN $line"; else status=1; fi ;;
  esac
  echo "$line${times:+ ($times)}"
  if [ -s "$out/$name/coverage.dat" ]; then
    files+=("$out/$name/coverage.dat")
    [ -d "$root/dv/top/$name" ] && tops=$((tops + 1))
  fi
done
[ ${#files[@]} -gt 0 ] || { echo "FAIL coverage: no coverage file"; exit 1; }

if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  echo "FAIL coverage: verilator_coverage could not merge (see $out/merge.log)"
  exit 1
fi
if ! verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
    >"$out/annotate.log" 2>&1; then
  echo "FAIL coverage: verilator_coverage could not annotate (see $out/annotate.log)"
  status=1
fi

python3 "$root/scripts/coverage_report.py" "$out/merged.dat" "$root/rtl/rbd.f" \
  "$out/uncovered.txt" "$tops" || status=1
exit $status
