#!/usr/bin/env bash
# ============================================================================
# formal.sh : run every SymbiYosys task under formal/
# ============================================================================
set -u
out=${1:-build/formal}
mkdir -p "$out"
status=0
pids=()
names=()

# Every task of every proof runs in parallel, one solver each
for sby_file in formal/*.sby; do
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
exit $status
