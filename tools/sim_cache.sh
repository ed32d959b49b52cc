#!/usr/bin/env bash
# Run the simulator with a compile cache of its own, one of SLOTS under DIR
# usage: sim_cache.sh DIR SLOTS COMMAND...
#
# A cache folder serves one run at a time: runs that share one compile again
# instead of reading it. Each run therefore takes the first slot that no other
# run holds, and with every slot taken, or SLOTS 0, it runs without a cache.
set -u
dir=$1
slots=$2
shift 2

if [ "$slots" -gt 0 ]; then
  mkdir -p "$dir" || exit 5
  for ((slot = 0; slot < slots; slot++)); do
    exec {lock}>"$dir/slot$slot.lock" || exit 5
    if flock -n "$lock"; then
      # The simulator inherits the lock, which ends with its run
      exec "$@" --cache "$dir/slot$slot"
    fi
    exec {lock}>&-
  done
fi
exec "$@"
