#!/usr/bin/env bash
# ============================================================================
# mutants_run.sh : apply each mutant to a copy and run its test
# ============================================================================
set -u
out=$1
jobs=$2
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/dv/mutants/mutants.tsv
active=$root/dv/mutants/active.txt
waivers=$root/dv/mutants/waivers.tsv
open_rows=$root/dv/mutants/open.tsv
mkdir -p "$out"
out=$(cd "$out" && pwd)
[ -f "$table" ] || { echo "FAIL mutants: no table"; exit 1; }

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy=$out/$id/src
  rm -rf "$out/$id"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/scripts" "$copy/"
  if ! python3 "$root/scripts/mutants_apply.py" "$copy/$file" "$line" "$old" "$new"
  then
    echo "GONE $id ($file:$line no longer holds the old text)" >"$out/$id.result"
    return
  fi
  "$copy/scripts/sim.sh" "$copy/dv/unit/$test" "$out/$id/run" >"$out/$id.log" 2>&1
  local rc=$?
  if [ ! -x "$out/$id/run/obj/sim" ]; then
    echo "NOBUILD $id" >"$out/$id.result"
  elif [ $rc -eq 124 ]; then
    echo "TIMEOUT $id against $test" >"$out/$id.result"
  elif [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$out/$id/run/run.log"; then
    echo "KILLED $id by $test" >"$out/$id.result"
  else
    echo "SURVIVED $id ($file:$line) against $test" >"$out/$id.result"
  fi
}
export -f run_one
export out root

rows=$(grep '^M' "$table" | awk -F'\t' 'NF >= 7')
# MUTANT_IDS (space separated) runs only those rows, for a row being worked on
selected=$(printf '%s\n' "$rows" | while IFS=$'\t' read -r id file line kind test old new; do
  if [ -n "${MUTANT_IDS:-}" ]; then
    printf ' %s ' "$MUTANT_IDS" | grep -q " $id " || continue
  fi
  grep -qx "$test" "$active" 2>/dev/null && printf '%s\n' "$id"
done)
[ -n "$selected" ] || { echo "FAIL mutants: no active rows"; exit 1; }
[ -z "${MUTANT_IDS:-}" ] || echo "subset: only rows $MUTANT_IDS are run"

printf '%s\n' "$rows" | while IFS=$'\t' read -r id file line kind test old new; do
  printf '%s\n' "$selected" | grep -qx "$id" || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

killed=0
equivalent=0
open=0
survived=0
other=0
for id in $selected; do
  result=$(cat "$out/$id.result" 2>/dev/null || echo "NORESULT $id")
  echo "$result"
  case $result in
    KILLED*) killed=$((killed + 1)) ;;
    SURVIVED*)
      lower=$(printf '%s' "$id" | tr '[:upper:]' '[:lower:]')
      proof=$(ls "$root"/formal/equiv/*"$lower"_*.eqy "$root"/dv/mutants/equiv/"$lower"_*.eqy \
        "$root"/dv/mutants/equiv/"$lower"_*.ys 2>/dev/null | head -n 1)
      if [ -n "$proof" ]; then
        case $proof in
          */dv/mutants/equiv/*) runner="scripts/mutants_equiv.sh" ;;
          *) runner="make formal" ;;
        esac
        echo "  equivalent: proved by ${proof#"$root"/} in $runner"
        equivalent=$((equivalent + 1))
      elif grep -q "^$id	" "$waivers" 2>/dev/null; then
        echo "  waived: $(grep "^$id	" "$waivers" | cut -f2)"
      elif grep -q "^$id	" "$open_rows" 2>/dev/null; then
        echo "  open, listed in the README known issues: $(grep "^$id	" "$open_rows" | cut -f2)"
        open=$((open + 1))
      else
        survived=$((survived + 1))
      fi ;;
    *) other=$((other + 1)) ;;
  esac
done
waived=$(grep -c '^M' "$waivers" 2>/dev/null || true)
echo "equivalent: $equivalent, waived: $waived, open survivors (see README): $open"
echo "mutants: $((killed + equivalent)) passed, $((survived + other)) failed"
[ $survived -eq 0 ] && [ $other -eq 0 ] && [ "$waived" -le 2 ]
