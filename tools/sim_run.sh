#!/usr/bin/env bash
# One test in the simulator
set -uo pipefail

usage() {
  echo "usage: $0 DIR [--random-start] NAME SEED [PLUSARGS...]" >&2
  echo "       $0 DIR --build" >&2
  echo "Takes the testbench from TB_FILELISTS, TB_SOURCES and TB_TOP, and the part" >&2
  echo "started from random state from DUT. Prints the result (PASS, FAIL, TIMEOUT," >&2
  echo "BUILT or NOBUILD), the run's label and a reason on one line." >&2
  exit 2
}

[ $# -ge 2 ] || usage
dir=$1
shift
random_start=0
build_only=0
while [ $# -gt 0 ]; do
  case "$1" in
    --random-start) random_start=1; shift ;;
    --build) build_only=1; shift ;;
    *) break ;;
  esac
done

mkdir -p "$dir/logs"

# Collect the testbench sources
sources=()
for list in $TB_FILELISTS; do
  sources+=(-f "$list")
done
sources+=($TB_SOURCES --top "$TB_TOP")

# Check that the testbench builds
if [ "$build_only" = 1 ]; then
  log=$dir/logs/build.log
  if poppy elab "${sources[@]}" > "$log" 2>&1; then
    echo "BUILT testbench"
  else
    echo "NOBUILD testbench see $log"
  fi
  exit 0
fi

[ $# -ge 2 ] || usage
name=$1
seed=$2
shift 2
label=$name.$seed
options=(--seed "$seed" --threads 1)
if [ "$random_start" = 1 ]; then
  label=$label.random
  options+=(--two-state=random:"$seed" --two-state-module "$DUT")
  for define in ${RANDOM_START_DEFINES:-}; do
    options+=(+define+"$define")
  done
fi
if [ -n "${SIM_CACHE:-}" ]; then
  mkdir -p "$SIM_CACHE"
  options+=(--cache "$SIM_CACHE")
fi
log=$dir/logs/$label.log

# Run with a wall-clock limit
start=$SECONDS
timeout -k 10 "${TEST_TIMEOUT:-600}" \
  poppy sim "${sources[@]}" "${options[@]}" "+TEST=$name" "+SEED=$seed" "$@" \
  > "$log" 2>&1
status=$?
took="$((SECONDS - start)) s"

# Keep the error messages, which a known failure must all name
grep -E "^ERROR:" "$log" > "$dir/logs/$label.errors"

# Classify from the exit status and the log
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  echo "TIMEOUT $label after $took"
elif grep -q "TEST FAILED" "$log"; then
  echo "FAIL $label $(grep -m1 "TEST FAILED" "$log")"
elif grep -q -E "^(ERROR|FATAL):" "$log"; then
  echo "FAIL $label $(grep -m1 -E "^(ERROR|FATAL):" "$log")"
elif [ $status -ne 0 ]; then
  echo "FAIL $label simulator exit status $status"
elif grep -q -x "TEST PASSED: $name" "$log"; then
  echo "PASS $label $took"
else
  echo "FAIL $label no result line in $log"
fi
exit 0
