#!/usr/bin/env bash
# Command in a slot of the shared job pool
set -uo pipefail

if [ $# -eq 0 ]; then
  echo "usage: $0 COMMAND [ARGUMENTS...]" >&2
  echo "Runs COMMAND once one of the slots in MZ_SLOTS is free, or at once when MZ_SLOTS is unset." >&2
  exit 2
fi

# Run at once outside a pool, and inside a slot already held
if [ -z "${MZ_SLOTS:-}" ] || [ -n "${MZ_SLOT_HELD:-}" ]; then
  exec "$@"
fi

count=$(cat "$MZ_SLOTS/count" 2> /dev/null)
if ! [[ "$count" =~ ^[1-9][0-9]*$ ]]; then
  echo "FAIL slot pool $MZ_SLOTS has no slot count" >&2
  exit 1
fi

# Take the first free slot. The lock stays on the open descriptor, which the
# command inherits, so the slot is free again only when the command and every
# process it started have ended.
while :; do
  for ((slot = 0; slot < count; slot++)); do
    exec {lock}> "$MZ_SLOTS/$slot.lock"
    if flock -n "$lock"; then
      export MZ_SLOT_HELD=$slot
      exec "$@"
    fi
    exec {lock}>&-
  done
  sleep "${MZ_SLOT_POLL:-1}"
done
