#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run every self-checking test
# ============================================================================
set -u
build=$1
jobs=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

if [ $# -gt 0 ]; then
  tests=("$@")
else
  # Longest first, so that no long test starts near the end of the run
  mapfile -t tests < <(cd "$root" && for glob in 'dv/top/*long*/' 'dv/top/*/' 'dv/unit/*/'; do
    ls -d $glob 2>/dev/null
  done | awk '!seen[$0]++' | sed 's:/$::' | xargs -n1 basename)
fi
mapfile -t known < <(grep -v '^#' "$root/dv/known_failures.txt" 2>/dev/null | awk 'NF {print $1}')

test_dir() {
  (cd "$root" && ls -d dv/unit/"$1" dv/top/"$1" dv/long/"$1" 2>/dev/null | head -n1)
}

# ============================================================================
# Jobs
# ============================================================================

# Every top-level test runs from one build of dv/top/tb_top.sv, which holds a
# machine slot of rbd_top builds while it compiles
top=$build/top
build_top() {
  local start
  start=$(date +%s)
  rm -f "$top.status"
  if SIM_TOP_JOBS=${SIM_TOP_JOBS:-$((jobs > 4 ? jobs : 4))} \
     "$root/scripts/slot.sh" top "$root/scripts/sim.sh" --top "$top" >"$top.log" 2>&1 &&
     [ -x "$top/obj/sim" ]; then
    echo ok >"$top.status"
  else
    echo failed >"$top.status"
  fi
  echo $(($(date +%s) - start)) >"$top.seconds"
}

run_one() {
  local name=$1 dir rc
  dir=$(test_dir "$name")
  [ -n "$dir" ] || { echo "FAIL $name (no such test)" >"$build/$name.result"; return; }
  case $dir in
    dv/unit/*)
      "$root/scripts/sim.sh" "$root/$dir" "$build/$name" >"$build/$name.log" 2>&1 ;;
    *)
      if [ "$(cat "$top.status")" != ok ]; then
        echo "FAIL $name (testbench not built, see $top/build.log)" >"$build/$name.result"
        return
      fi
      "$root/scripts/sim.sh" "$root/$dir" "$build/$name" "$top/obj/sim" >"$build/$name.log" 2>&1 ;;
  esac
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$build/$name/run.log"; then
    echo "PASS $name" >"$build/$name.result"
  else
    echo "FAIL $name (rc $rc, see $build/$name.log)" >"$build/$name.result"
  fi
}

# ============================================================================
# Schedule
# ============================================================================

# The testbench build starts first and unit tests fill the other jobs. Once it
# is built, top-level tests go ahead of the unit tests still waiting, in the
# order given.
units=()
tops=()
for t in "${tests[@]}"; do
  case $(test_dir "$t") in
    dv/top/* | dv/long/*) tops+=("$t") ;;
    *)                    units+=("$t") ;;
  esac
done

rm -f "$build"/*.result "$top.status" "$top.seconds"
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

# ============================================================================
# Results
# ============================================================================

if [ -s "$top.seconds" ] && [ -s "$top/times.tsv" ]; then
  built=$(awk '$1 == "build" {printf "%.0f", $2}' "$top/times.tsv")
  echo "testbench build ${built:-?} s, $(($(cat "$top.seconds") - ${built:-0})) s spent waiting for a machine slot"
fi

pass=0
fail=0
xfail=0
for t in "${tests[@]}"; do
  line=$(cat "$build/$t.result" 2>/dev/null || echo "FAIL $t (no result)")
  is_known=0
  for k in "${known[@]}"; do [ "$k" = "$t" ] && is_known=1; done

  # A known failure is excused only when its test ran
  case $line in *"(testbench not built"*) is_known=0 ;; esac
  case $line in
    PASS*)
      pass=$((pass + 1))
      [ $is_known -eq 1 ] && echo "$line (listed as a known failure, now passing)" || echo "$line" ;;
    *)
      if [ $is_known -eq 1 ]; then
        xfail=$((xfail + 1))
        echo "KNOWN $line"
      else
        fail=$((fail + 1))
        echo "$line"
      fi ;;
  esac
done
echo "known failures (see README): $xfail"
echo "test: $pass passed, $fail failed"
[ $fail -eq 0 ]
