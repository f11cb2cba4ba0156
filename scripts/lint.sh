#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator -Wall and slang over each shipped top
# ============================================================================
# usage: scripts/lint.sh <build dir> <file list> <parallel jobs> <top ...>
set -u
out=$1
filelist=$2
jobs=$3
shift 3
mkdir -p "$out"

lint_top() {
  local top=$1 log="$out/$1"
  if verilator --lint-only -Wall rtl/lint.vlt -f "$filelist" --top-module "$top" \
      >"$log.verilator.log" 2>&1; then
    echo "PASS verilator $top" >"$log.result"
  else
    { echo "FAIL verilator $top"; cat "$log.verilator.log"; } >"$log.result"
  fi
  if slang --error-limit=50 -Weverything -Wno-unused -f "$filelist" --top "$top" \
      >"$log.slang.log" 2>&1 && ! grep -q 'warning:' "$log.slang.log"; then
    echo "PASS slang $top" >>"$log.result"
  else
    { echo "FAIL slang $top"; cat "$log.slang.log"; } >>"$log.result"
  fi
}
export -f lint_top
export out filelist

rm -f "$out"/*.result
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'lint_top {}'

# Results in the order of the list; a top without a result fails
status=0
for top in "$@"; do
  if [ -f "$out/$top.result" ]; then
    cat "$out/$top.result"
    grep -q '^FAIL' "$out/$top.result" && status=1
    [ "$(grep -c '^PASS' "$out/$top.result")" -eq 2 ] || status=1
  else
    echo "FAIL lint $top: no result"
    status=1
  fi
done
exit $status
