#!/usr/bin/env bash
# ============================================================================
# coverage.sh : every test with coverage, merged and reported per module
# ============================================================================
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
  mapfile -t tests < <(cd "$root" && ls -d dv/unit/*/ dv/top/*/ | sed 's:/$::' | xargs -n1 basename)
fi

# ============================================================================
# Build and run with coverage
# ============================================================================

# Same build and run as scripts/sim.sh, with line, branch, toggle and
# covergroup points. Buses wider than 256 bits get no toggle points.
run_one() {
  local name=$1 dir run args csrc seed rc
  dir=$(cd "$root" && ls -d dv/unit/"$name" dv/top/"$name" 2>/dev/null | head -n1)
  run=$out/$name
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

  (cd "$root" && verilator --binary -j 1 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    --coverage-line --coverage-toggle --coverage-user --coverage-max-width 256 \
    -CFLAGS "-O1 -I$root/dv/model" \
    -f rtl/common.f "${args[@]}" "$dir/tb_$name.sv" $csrc \
    --top-module "tb_$name" --Mdir "$run/obj" -o sim) >"$run/build.log" 2>&1
  if [ ! -x "$run/obj/sim" ]; then
    echo "FAIL $name (no build, see $run/build.log)" >"$out/$name.result"
    return
  fi
  rm -f "$run"/obj/*.o "$run"/obj/*.cpp

  seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)
  (cd "$run" && timeout 3600 ./obj/sim +verilator+rand+reset+2 \
    +verilator+seed+$((seed % 100000 + 1)) +verilator+coverage+file+"$run/coverage.dat" \
    +CASE_DIR="$run" +ROOT="$root" >"$run/run.log" 2>&1)
  rc=$?
  if [ ! -s "$run/coverage.dat" ]; then
    echo "FAIL $name (no coverage file, rc $rc)" >"$out/$name.result"
  elif [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$run/run.log"; then
    echo "PASS $name" >"$out/$name.result"
  else
    echo "FAILED-TEST $name (rc $rc, coverage kept)" >"$out/$name.result"
  fi
}
export -f run_one
export root out

if [ "${COVERAGE_REPORT_ONLY:-0}" != 1 ]; then
  rm -f "$out"/*.result
  printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'
fi

# ============================================================================
# Merge and report
# ============================================================================

status=0
files=()
for name in "${tests[@]}"; do
  line=$(cat "$out/$name.result" 2>/dev/null || echo "FAIL $name (no result)")
  echo "$line"
  case $line in
    FAIL\ *) status=1 ;;
  esac
  [ -s "$out/$name/coverage.dat" ] && files+=("$out/$name/coverage.dat")
done
[ ${#files[@]} -gt 0 ] || { echo "FAIL coverage: no coverage file"; exit 1; }

if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  echo "FAIL coverage: verilator_coverage could not merge (see $out/merge.log)"
  exit 1
fi
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || status=1

python3 "$root/scripts/coverage_report.py" "$out/merged.dat" "$root/rtl/rbd.f" \
  "$out/uncovered.txt" || status=1
exit $status
