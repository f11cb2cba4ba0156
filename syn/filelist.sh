#!/usr/bin/env bash
# ============================================================================
# filelist.sh : expand a nested file list into absolute paths
# ============================================================================
set -eu
root=$1
list=$2

expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -n "$line" ] || continue
    case $line in
      -f\ *) expand "${line#-f }" ;;
      -* | +*) ;;
      *) echo "$root/$line" ;;
    esac
  done <"$root/$1"
}

expand "$list" | tr '\n' ' '
