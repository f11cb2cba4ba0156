#!/usr/bin/env bash
# ============================================================================
# mutants_equiv.sh : prove surviving mutants equivalent
# ============================================================================
set -u
out=${1:-build/mutants_equiv}
jobs=${2:-2}
shift 2 2>/dev/null || shift $#
ids=" $* "
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
mkdir -p "$out"
out=$(cd "$out" && pwd)
status=0

# ============================================================================
# Copies
# ============================================================================

# A check names its row in its file name (m58_... or ldpc_m30_...). With no
# rows named, the checks of dv/mutants/equiv are run, and make formal runs
# those of formal/equiv itself. Named rows run their checks from both
# folders, which is how make mutants proves its survivors.
candidates=("$root"/dv/mutants/equiv/m*.eqy "$root"/dv/mutants/equiv/m*.ys
  "$root"/dv/mutants/equiv/m*.sby)
[ "$ids" = "  " ] || candidates+=("$root"/formal/equiv/*.eqy)

# Each check runs in its own folder, where rtl/, dv/ and formal/ point at
# the repository and gate/ holds the mutated file at its repository path, so
# the check names both copies by relative paths.
checks=()
for check_file in "${candidates[@]}"; do
  [ -e "$check_file" ] || continue
  check=$(basename "$check_file")
  id=$(printf '%s\n' "$check" | grep -oiE '(^|_)m[0-9]+(_|\.|$)' | head -n 1 | tr -d _. |
    tr '[:lower:]' '[:upper:]')
  if [ "$ids" != "  " ]; then
    case $ids in
      *" $id "*) ;;
      *) continue ;;
    esac
  fi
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
  ln -s "$root/formal" "$run/formal"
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

# Every named row must have a check
for id in $ids; do
  lower=$(printf '%s' "$id" | tr '[:upper:]' '[:lower:]')
  found=0
  for check_file in "${checks[@]}"; do
    case $(basename "$check_file") in
      "$lower"_* | *_"$lower"_*) found=1 ;;
    esac
  done
  [ $found -eq 1 ] || { echo "FAIL $id (no check that runs)"; status=1; }
done

# ============================================================================
# Checks
# ============================================================================

# A check that runs past 30 minutes is undecided, so it fails. A .sby check
# is a SymbiYosys task on the two copies.
run_check() {
  local check_file=$1
  local check
  check=$(basename "$check_file")
  cd "$out/${check%.*}" || return
  date +%s >start
  case $check in
    *.eqy) TMPDIR=/tmp timeout 1800 eqy -f -j 1 -d work "$check_file" >check.log 2>&1 ;;
    *.ys) TMPDIR=/tmp timeout 1800 yosys -q -l check.log "$check_file" >/dev/null 2>&1 ;;
    *.sby) TMPDIR=/tmp timeout 1800 sby -f -j 1 --prefix work "$check_file" >check.log 2>&1 ;;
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
  start=$(cat "$run/start" 2>/dev/null || echo 0)
  end=$(stat -c %Y "$run/rc" 2>/dev/null || echo 0)
  if [ "$rc" = 0 ] && { [ "${check##*.}" = ys ] || grep -q 'DONE (PASS' "$run/check.log"; }; then
    echo "EQUIVALENT $check ($((end - start)) s)"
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
