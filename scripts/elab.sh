#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration with latch, loop and driver checks
# ============================================================================
set -u
out=$1
filelist=$2
top=$3
mkdir -p "$out"
yosys -q -l "$out/elab.log" -p "
  read_slang -f $filelist --top $top -DSYNTHESIS
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
" >/dev/null 2>&1
rc=$?
if [ $rc -eq 0 ]; then
  echo "PASS elab $top"
else
  echo "FAIL elab $top"
  grep -E 'ERROR|Warning|Assert' "$out/elab.log" | head -50
fi
exit $rc
