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
mkdir -p "$out"
out=$(cd "$out" && pwd)
[ -f "$table" ] || { echo "FAIL mutants: no table"; exit 1; }
[ -f "$active" ] || { echo "FAIL mutants: no active.txt"; exit 1; }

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

# ============================================================================
# Rows
# ============================================================================

# Every row of the table runs, so a row that cannot run fails: an unparsed
# line, a test missing from active.txt or a test folder that is gone
rows=$(grep '^M' "$table" | awk -F'\t' 'NF == 7')
bad=$(grep '^M' "$table" | awk -F'\t' 'NF != 7 { print $1 }')
unknown=0
for id in $bad; do
  echo "FAIL $id (row without seven fields)"
  unknown=$((unknown + 1))
done
# MUTANT_IDS (space separated) runs only those rows, for a row being worked on
selected=""
while IFS=$'\t' read -r id file line kind test old new; do
  if [ -n "${MUTANT_IDS:-}" ]; then
    printf ' %s ' "$MUTANT_IDS" | grep -q " $id " || continue
  fi
  if ! grep -qx "$test" "$active" || [ ! -d "$root/dv/unit/$test" ]; then
    echo "FAIL $id (test $test is not in active.txt or has no folder)"
    unknown=$((unknown + 1))
    continue
  fi
  selected+="$id"$'\n'
done <<<"$rows"
[ -n "$selected" ] || { echo "FAIL mutants: no rows to run"; exit 1; }
[ -z "${MUTANT_IDS:-}" ] || echo "subset: only rows $MUTANT_IDS are run"

printf '%s\n' "$rows" | while IFS=$'\t' read -r id file line kind test old new; do
  printf '%s' "$selected" | grep -qx "$id" || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

# ============================================================================
# Proofs of the survivors
# ============================================================================

# A survivor with an equivalence check counts as equivalent only when its
# check runs and passes here
proof_of() {
  local lower
  lower=$(printf '%s' "$1" | tr '[:upper:]' '[:lower:]')
  ls "$root"/formal/equiv/"$lower"_*.eqy "$root"/formal/equiv/*_"$lower"_*.eqy \
    "$root"/dv/mutants/equiv/"$lower"_*.eqy "$root"/dv/mutants/equiv/"$lower"_*.ys \
    "$root"/dv/mutants/equiv/"$lower"_*.sby 2>/dev/null
}

survivors=""
for id in $selected; do
  grep -q '^SURVIVED' "$out/$id.result" 2>/dev/null || continue
  [ -n "$(proof_of "$id")" ] && survivors+=" $id"
done
if [ -n "$survivors" ]; then
  "$root/scripts/mutants_equiv.sh" "$out/equiv" "$jobs" $survivors >"$out/equiv.log" 2>&1
fi

# ============================================================================
# Counts
# ============================================================================

# A survivor passes only by a proof that runs here or by one of the two
# waivers, and every other survivor fails the run
killed=0
equivalent=0
waived=0
survived=0
other=0
for id in $selected; do
  result=$(cat "$out/$id.result" 2>/dev/null || echo "NORESULT $id")
  echo "$result"
  case $result in
    KILLED*) killed=$((killed + 1)) ;;
    SURVIVED*)
      proofs=$(proof_of "$id")
      if [ -n "$proofs" ]; then
        passed=1
        for proof in $proofs; do
          check=$(basename "$proof")
          line=$(grep -E "^(EQUIVALENT|FAIL) $check( |$)" "$out/equiv.log" 2>/dev/null | head -n 1)
          case $line in
            EQUIVALENT*) echo "  equivalent: ${proof#"$root"/} passed (${line#*(}" ;;
            *)
              echo "  proof failed: ${proof#"$root"/} (${line:-no result})"
              passed=0 ;;
          esac
        done
        if [ $passed -eq 1 ]; then
          equivalent=$((equivalent + 1))
        else
          survived=$((survived + 1))
        fi
      elif grep -q "^$id	" "$waivers" 2>/dev/null; then
        echo "  waived: $(grep "^$id	" "$waivers" | cut -f2)"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi ;;
    *) other=$((other + 1)) ;;
  esac
done

# At most two waivers in the whole table, whether their rows ran or not
waivers_listed=$(grep -c '^M' "$waivers" 2>/dev/null || true)
rows_total=$(printf '%s\n' "$rows" | grep -c '^M')
rows_run=$(printf '%s' "$selected" | grep -c '^M')
echo "rows: $rows_total in the table, $rows_run run"
echo "killed: $killed, equivalent: $equivalent, waived: $waived ($waivers_listed listed)," \
  "survived: $survived, not run or no result: $((other + unknown))"
echo "mutants: $((killed + equivalent)) passed, $((survived + other + unknown)) failed"
[ "$waivers_listed" -le 2 ] || echo "FAIL mutants: $waivers_listed waivers, at most 2 allowed"
[ $survived -eq 0 ] && [ $other -eq 0 ] && [ $unknown -eq 0 ] && [ "$waivers_listed" -le 2 ]
