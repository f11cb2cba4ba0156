#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator -Wall and slang over each shipped top
# ============================================================================
set -u
out=$1
filelist=$2
shift 2
mkdir -p "$out"
status=0
for top in "$@"; do
  if verilator --lint-only -Wall rtl/lint.vlt -f "$filelist" --top-module "$top" \
      >"$out/$top.verilator.log" 2>&1; then
    echo "PASS verilator $top"
  else
    echo "FAIL verilator $top"
    cat "$out/$top.verilator.log"
    status=1
  fi
  if slang --error-limit=50 -Weverything -Wno-unused -f "$filelist" --top "$top" \
      >"$out/$top.slang.log" 2>&1 && ! grep -q 'warning:' "$out/$top.slang.log"; then
    echo "PASS slang $top"
  else
    echo "FAIL slang $top"
    cat "$out/$top.slang.log"
    status=1
  fi
done
exit $status
