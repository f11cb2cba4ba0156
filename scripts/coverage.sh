#!/usr/bin/env bash
# ============================================================================
# coverage.sh : every test with coverage, merged and reported per module
# ============================================================================
# usage: scripts/coverage.sh <build dir> <parallel tests> [test ...]
#
# COVERAGE_REPORT_ONLY=1 merges and reports the results already in the build
# folder for the tests named. A test that finished on the same rtl and dv
# trees is not run again unless COVERAGE_FRESH=1, so a stopped run can be
# started again.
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
  # Longest first, as in scripts/run_tests.sh
  mapfile -t tests < <(cd "$root" && for glob in 'dv/top/*long*/' 'dv/top/*/' 'dv/unit/*/'; do
    ls -d $glob 2>/dev/null
  done | awk '!seen[$0]++' | sed 's:/$::' | xargs -n1 basename)
fi
mapfile -t known < <(grep -v '^#' "$root/dv/known_failures.txt" 2>/dev/null | awk 'NF {print $1}')

# Source stamp of a finished build or test
stamp=$( (git -C "$root" rev-parse HEAD:rtl HEAD:dv HEAD:scripts/coverage.sh HEAD:scripts/sim.sh \
    2>/dev/null || echo none
  git -C "$root" diff HEAD -- rtl dv scripts/coverage.sh scripts/sim.sh 2>/dev/null) |
  cksum | cut -d' ' -f1)

test_dir() {
  (cd "$root" && ls -d dv/unit/"$1" dv/top/"$1" dv/long/"$1" 2>/dev/null | head -n1)
}

# ============================================================================
# Builds with coverage
# ============================================================================

# Line, branch, toggle and covergroup points. Buses wider than 256 bits get
# no toggle points. The coverage set-up function of rbd_top holds about
# 13,000 calls, which gcc was still compiling after 20 minutes, so every
# function is split at 500 statements.
cover_flags=(--coverage-line --coverage-toggle --coverage-user --coverage-max-width 256
  --output-split-cfuncs 500)

# The top-level tests share the testbench of scripts/run_tests.sh, built once
# with coverage while holding a machine slot of rbd_top builds
top=$out/top
build_top() {
  if [ "${COVERAGE_FRESH:-0}" != 1 ] && [ -x "$top/obj/sim" ] &&
     [ "$(cat "$top/stamp" 2>/dev/null)" = "$stamp" ]; then
    echo ok >"$top.status"
    return
  fi
  rm -rf "$top"
  if SIM_TOP_JOBS=${SIM_TOP_JOBS:-$((jobs > 4 ? jobs : 4))} \
     "$root/scripts/slot.sh" top "$root/scripts/sim.sh" --top "$top" "${cover_flags[@]}" \
       >"$top.log" 2>&1 && [ -x "$top/obj/sim" ]; then
    rm -f "$top"/obj/*.o "$top"/obj/*.cpp "$top"/obj/*.gch
    echo "$stamp" >"$top/stamp"
    echo ok >"$top.status"
  else
    echo failed >"$top.status"
  fi
}

# Each unit test is built as scripts/sim.sh builds it, with coverage
build_unit() {
  local dir=$1 run=$2 name args csrc
  name=$(basename "$dir")
  args=()
  [ -f "$root/$dir/files.f" ] && args+=(-f "$dir/files.f")
  csrc=$(cd "$root" && ls "$dir"/*.c "$dir"/*.cpp 2>/dev/null || true)
  (cd "$root" && verilator --binary -j 1 --timing --assert -Wno-fatal -Wno-lint \
    -Wno-style --x-assign unique --x-initial unique "${cover_flags[@]}" \
    -CFLAGS "-I$root/dv/model" -MAKEFLAGS "OPT_FAST=-O1" \
    -f rtl/common.f "${args[@]}" "$dir/tb_$name.sv" $csrc \
    --top-module "tb_$name" --Mdir "$run/obj" -o sim) >"$run/build.log" 2>&1
  rm -f "$run"/obj/*.o "$run"/obj/*.cpp "$run"/obj/*.gch
}

# ============================================================================
# Runs
# ============================================================================

run_one() {
  local name=$1 dir run rc start seed
  dir=$(test_dir "$name")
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

  case $dir in
    dv/unit/*)
      start=$(date +%s)
      build_unit "$dir" "$run"
      echo "build $(($(date +%s) - start)) s" >"$run/time.log"
      if [ ! -x "$run/obj/sim" ]; then
        echo "FAIL $name (no build, see $run/build.log)" >"$out/$name.result"
        return
      fi
      start=$(date +%s)
      [ -f "$root/$dir/gen.py" ] && python3 "$root/$dir/gen.py" "$run" >"$run/gen.log" 2>&1
      seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)
      (cd "$run" && timeout 3600 ./obj/sim +verilator+rand+reset+2 \
        +verilator+seed+$((seed % 100000 + 1)) +verilator+coverage+file+"$run/coverage.dat" \
        +CASE_DIR="$run" +ROOT="$root" >"$run/run.log" 2>&1)
      rc=$? ;;
    *)
      if [ "$(cat "$top.status")" != ok ]; then
        echo "FAIL $name (testbench not built, see $top/build.log)" >"$out/$name.result"
        return
      fi
      start=$(date +%s)
      SIM_TIMEOUT=3600 "$root/scripts/sim.sh" "$root/$dir" "$run" "$top/obj/sim" \
        +verilator+coverage+file+"$run/coverage.dat" >"$run/sim.log" 2>&1
      rc=$? ;;
  esac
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

# ============================================================================
# Schedule
# ============================================================================

# As in scripts/run_tests.sh: the testbench build starts first, unit tests
# fill the other jobs, and top-level tests go ahead once it is built
start_all=$(date +%s)
units=()
tops=()
for t in "${tests[@]}"; do
  case $(test_dir "$t") in
    dv/top/* | dv/long/*) tops+=("$t") ;;
    *)                    units+=("$t") ;;
  esac
done

if [ "${COVERAGE_REPORT_ONLY:-0}" != 1 ]; then
  rm -f "$top.status"
  building=0
  if [ ${#tops[@]} -gt 0 ]; then
    build_top &
    building=1
  fi
  while :; do
    if [ $building -eq 1 ] && [ -s "$top.status" ]; then
      building=0
      [ "$(cat "$top.status")" = ok ] ||
        echo "FAIL testbench dv/top/tb_top.sv did not build, so no top-level test runs (see $top/build.log)"
    fi
    running=$(jobs -rp | wc -l)
    if [ "$running" -lt "$jobs" ] && [ $building -eq 0 ] && [ ${#tops[@]} -gt 0 ]; then
      run_one "${tops[0]}" &
      tops=("${tops[@]:1}")
    elif [ "$running" -lt "$jobs" ] && [ ${#units[@]} -gt 0 ]; then
      run_one "${units[0]}" &
      units=("${units[@]:1}")
    elif [ "$running" -eq 0 ] && [ $building -eq 0 ]; then
      break
    else
      wait -n
    fi
  done
  wait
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
[ -f "$top/times.tsv" ] && echo "testbench build $(awk '$1 == "build" {print $2}' "$top/times.tsv") s"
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
    case $(test_dir "$name") in dv/top/* | dv/long/*) tops=$((tops + 1)) ;; esac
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
  "$out/uncovered.txt" "$tops" "$root/dv/env/coverage_exclusions.txt" || status=1
[ "${COVERAGE_REPORT_ONLY:-0}" = 1 ] || echo "coverage run $(($(date +%s) - start_all)) s"
exit $status
