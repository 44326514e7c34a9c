#!/bin/sh
# Detailed-route slots

# Usage: route_slot.sh LOCK_DIR heavy|shared COMMAND...
# Two detailed routes fit the machine at once, or one heavy route alone. A
# heavy route takes both slots, and any other route the first free one. The
# locks are released when the command ends, however it ends.
lock_dir=$1
weight=$2
shift 2
mkdir -p "$lock_dir"

# Take both slots in order
if [ "$weight" = heavy ]; then
  exec flock "$lock_dir/slot1" flock "$lock_dir/slot2" "$@"
fi

# Take the first free slot
busy=75
while :; do
  for slot in slot1 slot2; do
    flock -n -E $busy "$lock_dir/$slot" "$@"
    status=$?
    if [ $status -ne $busy ]; then
      exit $status
    fi
  done
  sleep 20
done
