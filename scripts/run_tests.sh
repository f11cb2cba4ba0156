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

run_one() {
  local name=$1 dir
  dir=$(cd "$root" && ls -d dv/unit/"$name" dv/top/"$name" dv/long/"$name" 2>/dev/null | head -n1)
  [ -n "$dir" ] || { echo "FAIL $name (no such test)" >"$build/$name.result"; return; }
  "$root/scripts/sim.sh" "$root/$dir" "$build/$name" >"$build/$name.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$build/$name/run.log"; then
    echo "PASS $name" >"$build/$name.result"
  else
    echo "FAIL $name (rc $rc, see $build/$name.log)" >"$build/$name.result"
  fi
}
export -f run_one
export root build

rm -f "$build"/*.result
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

pass=0
fail=0
xfail=0
for t in "${tests[@]}"; do
  line=$(cat "$build/$t.result" 2>/dev/null || echo "FAIL $t (no result)")
  is_known=0
  for k in "${known[@]}"; do [ "$k" = "$t" ] && is_known=1; done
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
