#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration with latch, loop and driver checks
# ============================================================================
# Drivers and loops inside each module are checked on the hierarchy, which
# is several times faster than check on the flattened netlist because the
# bit-level edge model of the wide decoder muxes dominates its run time.
# Loops that cross module boundaries are found by scc after flattening.
set -u
out=$1
filelist=$2
top=$3
mkdir -p "$out"
yosys -q -l "$out/elab.log" -p "
  read_slang -f $filelist --top $top -DSYNTHESIS --keep-hierarchy
  hierarchy -check -top $top
  proc
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
  flatten
  scc -expect 0
" >/dev/null 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q 'Found 0 SCCs' "$out/elab.log"; then
  echo "PASS elab $top"
else
  echo "FAIL elab $top"
  grep -E 'ERROR|Warning|Assert|SCC' "$out/elab.log" | head -50
  rc=1
fi
exit $rc
