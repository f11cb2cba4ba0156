#!/usr/bin/env bash
# ============================================================================
# slot.sh : run a command while holding one machine slot of its class
# ============================================================================
# Classes and their slot counts: synth (synthesis or layout) 1, top (build of
# rbd_top for simulation) 2. The locks live outside the work tree, so that
# every checkout on the machine shares them.
set -u
class=$1
shift
case $class in
  synth) count=1 ;;
  top)   count=2 ;;
  *)     echo "slot.sh: unknown class $class" >&2; exit 2 ;;
esac
dir=${RBD_SLOT_DIR:-/tmp/rbd-slots}
mkdir -p "$dir"

while :; do
  for index in $(seq 1 "$count"); do
    exec {lock}>"$dir/$class.$index.lock"
    if flock -n "$lock"; then
      "$@"
      exit $?
    fi
    exec {lock}>&-
  done
  sleep 15
done
