#!/usr/bin/env bash
# Run the simulator with a compile cache under DIR
# usage: sim_cache.sh DIR SLOTS COMMAND...
#        sim_cache.sh --shared DIR SLOTS COMMAND...
#        sim_cache.sh --warm DIR COMMAND...
#
# The simulator compiles the code that a run executes into its cache folder
# and adds to it in later runs. A folder that is still being filled serves one
# run at a time, because runs that share it compile again instead of reading
# it, so a plain run takes the first of SLOTS folders that no other run holds.
# With every slot taken, or SLOTS 0, it runs without a cache.
#
# --warm fills DIR/warm, one run at a time. Once the rule that ran the warm-up
# has written DIR/warm.done, --shared runs all read that one folder's files
# at the same time. Copies per run would hold the same compiled code once per
# core, and the host reclaims the pages of such large files under load.
set -u

mode=slot
case "$1" in
  --warm | --shared)
    mode=${1#--}
    shift
    ;;
esac
dir=$1
shift

if [ "$mode" = warm ]; then
  mkdir -p "$dir" || exit 5
  exec {lock}>"$dir/warm.lock" || exit 5
  flock "$lock" || exit 5
  exec "$@" --cache "$dir/warm"
fi

slots=$1
shift
[ "$slots" -gt 0 ] || exec "$@"
mkdir -p "$dir" || exit 5

# Each shared run gets a folder of hard links to the warm one. The simulator
# replaces a file that it extends and may delete the compiled code of a
# folder under load, and either would otherwise reach every later run.
if [ "$mode" = shared ] && [ -f "$dir/warm.done" ]; then
  private=$(mktemp -d "$dir/run.XXXXXX") || exit 5
  trap 'rm -rf "$private"' EXIT
  trap 'exit 143' TERM
  trap 'exit 130' INT
  cp -al "$dir/warm/." "$private/" || exit 5
  "$@" --cache "$private"
  exit
fi

for ((slot = 0; slot < slots; slot++)); do
  exec {lock}>"$dir/slot$slot.lock" || exit 5
  if flock -n "$lock"; then
    # The simulator inherits the lock, which ends with its run
    exec "$@" --cache "$dir/slot$slot"
  fi
  exec {lock}>&-
done
exec "$@"
