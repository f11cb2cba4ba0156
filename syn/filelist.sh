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
    line=${line%"${line##*[![:space:]]}"}
    [ -n "$line" ] || continue
    case $line in
      -f\ *) expand "${line#-f }" ;;
      -* | +*) ;;
      *) printf '%s ' "$root/$line" ;;
    esac
  done <"$root/$1"
}

expand "$list"
