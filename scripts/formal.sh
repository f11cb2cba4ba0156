#!/usr/bin/env bash
# ============================================================================
# formal.sh : run every SymbiYosys task under formal/
# ============================================================================
set -u
out=${1:-build/formal}
mkdir -p "$out"
out=$(cd "$out" && pwd)
root=$(pwd)
status=0
pids=()
names=()

# Every task of every proof runs in parallel, one solver each
for sby_file in formal/*.sby; do
  [ -e "$sby_file" ] || continue
  proof=$(basename "$sby_file" .sby)
  for task in $(sby --dumptasks "$sby_file"); do
    sby -f -d "$out/${proof}_$task" "$sby_file" "$task" >"$out/${proof}_$task.log" 2>&1 &
    pids+=($!)
    names+=("${proof}_$task")
  done
done

# A bounded pass names its depth, and anything but PASS fails
for index in "${!pids[@]}"; do
  wait "${pids[$index]}"
  rc=$?
  name=${names[$index]}
  mode=$(sed -n 's/^mode[[:space:]]*//p' "$out/$name/config.sby" 2>/dev/null | head -n 1)
  depth=$(sed -n 's/^depth[[:space:]]*//p' "$out/$name/config.sby" 2>/dev/null | head -n 1)
  if [ $rc -eq 0 ] && [ "$mode" = prove ]; then
    echo "PROVEN $name"
  elif [ $rc -eq 0 ] && [ "$mode" = bmc ]; then
    echo "BOUNDED $name depth $depth"
  elif [ $rc -eq 0 ] && [ "$mode" = cover ]; then
    echo "COVERED $name within depth $depth"
  else
    echo "FAIL $name (sby rc $rc)"
    grep -E 'summary|DONE' "$out/$name.log" | tail -n 8
    status=1
  fi
done

# ============================================================================
# Mutant equivalence checks
# ============================================================================

# A check names its row of the mutant table in its file name (m04_saturate
# or ldpc_m30). It runs in its own folder, where rtl/ and formal/ point at
# the repository and gate/ holds the mutated file at its repository path,
# so the .eqy file names both copies by relative paths.
table=dv/mutants/mutants.tsv
eqy_pids=()
eqy_names=()
for eqy_file in formal/equiv/*.eqy; do
  [ -e "$eqy_file" ] || continue
  check=$(basename "$eqy_file" .eqy)
  id=$(printf '%s\n' "$check" | grep -oiE '(^|_)m[0-9]+(_|$)' | head -n 1 | tr -d _ |
    tr '[:lower:]' '[:upper:]')
  run=$out/equiv/$check
  rm -rf "$run"
  mkdir -p "$run"
  ln -s "$root/rtl" "$run/rtl"
  ln -s "$root/formal" "$run/formal"

  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$id" ] || [ -z "$row" ]; then
    echo "FAIL $check (no row ${id:-named} in the mutant table)"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ file line _ _ old new <<<"$row"
  mkdir -p "$run/gate/$(dirname "$file")"
  cp "$file" "$run/gate/$file"
  if ! python3 scripts/mutants_apply.py "$run/gate/$file" "$line" "$old" "$new"; then
    echo "FAIL $check ($file:$line no longer holds the old text)"
    status=1
    continue
  fi

  # A check that runs past 15 minutes is undecided, so it fails
  (cd "$run" && timeout 900 eqy -f -d work "$root/$eqy_file" >eqy.log 2>&1) &
  eqy_pids+=($!)
  eqy_names+=("$check")
done

# Anything but a PASS fails
for index in "${!eqy_pids[@]}"; do
  wait "${eqy_pids[$index]}"
  rc=$?
  check=${eqy_names[$index]}
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$out/equiv/$check/eqy.log"; then
    echo "EQUIVALENT $check"
  else
    echo "FAIL $check (eqy rc $rc)"
    grep -E 'ERROR|FAIL|DONE' "$out/equiv/$check/eqy.log" | tail -n 8
    status=1
  fi
done
exit $status
