#!/usr/bin/env bash
# ============================================================================
# mutants_equiv.sh : prove surviving mutants equivalent
# ============================================================================
set -u
out=${1:-build/mutants_equiv}
jobs=${2:-2}
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
mkdir -p "$out"
out=$(cd "$out" && pwd)
status=0

# ============================================================================
# Copies
# ============================================================================

# A check names its row in its file name (m58_...). It runs in its own
# folder, where rtl/ and dv/ point at the repository and gate/ holds the
# mutated file at its repository path, so the check names both copies by
# relative paths.
checks=()
for check_file in "$root"/dv/mutants/equiv/m*.eqy "$root"/dv/mutants/equiv/m*.ys; do
  [ -e "$check_file" ] || continue
  check=$(basename "$check_file")
  id=$(printf '%s\n' "$check" | grep -oE '^m[0-9]+' | tr '[:lower:]' '[:upper:]')
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$id" ] || [ -z "$row" ]; then
    echo "FAIL $check (no row ${id:-named} in the mutant table)"
    status=1
    continue
  fi
  run=$out/${check%.*}
  rm -rf "$run"
  mkdir -p "$run"
  ln -s "$root/rtl" "$run/rtl"
  ln -s "$root/dv" "$run/dv"
  IFS=$'\t' read -r _ file line _ _ old new <<<"$row"
  mkdir -p "$run/gate/$(dirname "$file")"
  cp "$root/$file" "$run/gate/$file"
  if ! python3 "$root/scripts/mutants_apply.py" "$run/gate/$file" "$line" "$old" "$new"; then
    echo "FAIL $check ($file:$line no longer holds the old text)"
    status=1
    continue
  fi
  checks+=("$check_file")
done

# ============================================================================
# Checks
# ============================================================================

# A check that runs past 30 minutes is undecided, so it fails
run_check() {
  local check_file=$1
  local check
  check=$(basename "$check_file")
  cd "$out/${check%.*}" || return
  case $check in
    *.eqy) TMPDIR=/tmp timeout 1800 eqy -f -j 1 -d work "$check_file" >check.log 2>&1 ;;
    *.ys) TMPDIR=/tmp timeout 1800 yosys -q -l check.log "$check_file" >/dev/null 2>&1 ;;
  esac
  echo $? >rc
}
export -f run_check
export out
[ ${#checks[@]} -gt 0 ] && printf '%s\n' "${checks[@]}" | xargs -P "$jobs" -I{} bash -c 'run_check {}'

for check_file in "${checks[@]}"; do
  check=$(basename "$check_file")
  run=$out/${check%.*}
  rc=$(cat "$run/rc" 2>/dev/null || echo none)
  if [ "$rc" = 0 ] && { [ "${check##*.}" = ys ] || grep -q 'DONE (PASS' "$run/check.log"; }; then
    echo "EQUIVALENT $check"
  elif [ "$rc" = 124 ]; then
    echo "FAIL $check (undecided after 30 minutes)"
    status=1
  else
    echo "FAIL $check (rc $rc)"
    grep -E 'ERROR|FAIL|DONE|unproven' "$run/check.log" 2>/dev/null | tail -n 8
    status=1
  fi
done
[ ${#checks[@]} -gt 0 ] || { echo "FAIL mutants_equiv: no checks"; status=1; }
exit $status
