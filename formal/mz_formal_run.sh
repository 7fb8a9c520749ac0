#!/usr/bin/env bash
# One formal proof, or one task of it
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 BUILD JOB [TASK]" >&2
  echo "Runs JOB.sby of this folder, or its task TASK, within FORMAL_TIMEOUT seconds," >&2
  echo "in BUILD, and prints PASS, FAIL or TIMEOUT, the label and the time on one line." >&2
  exit 2
fi
build=$1
job=$2
task=${3:-}
cd "$(dirname "$0")"

if [ -n "$task" ]; then
  label=$job:$task
  command=(sby -f -d "$build/${job}_$task" "$job.sby" "$task")
else
  label=$job
  command=(sby -f -d "$build/$job" "$job.sby")
fi

# Prove within the time limit, and take only an explicit PASS
start=$(date +%s)
timeout -k 10 "${FORMAL_TIMEOUT:-3600}" "${command[@]}" > "$build/${label/:/_}.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
verdict=$(head -n 1 "$build/${label/:/_}/status" 2> /dev/null | cut -d ' ' -f 1)
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  echo "TIMEOUT $label $seconds s"
elif [ $status -eq 0 ] && [ "$verdict" = PASS ]; then
  echo "PASS $label $seconds s"
else
  echo "FAIL $label $seconds s exit $status status ${verdict:-NONE}"
fi
