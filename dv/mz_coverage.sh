#!/usr/bin/env bash
# Coverage runs of one testbench
set -uo pipefail

usage() {
  echo "usage: $0 DIR TOP TESTS FILELIST..." >&2
  exit 2
}

[ $# -ge 4 ] || usage
dir=$1
top=$2
tests=$3
shift 3
filelists=("$@")
jobs=${JOBS:-2}
timeout_s=${TEST_TIMEOUT:-600}
known_failures=${KNOWN_FAILURES:-/dev/null}
[ -f "$known_failures" ] || known_failures=/dev/null

rm -rf "$dir"
mkdir -p "$dir/data" "$dir/logs"

# Leave the testbench and macro models uncounted, to save run time. The
# checkers stay in because their cover points are counted.
printf '`verilator_config\ncoverage_off -file "dv/*"\ncoverage_off -file "rtl/models/*"\n' \
  > "$dir/scope.vlt"

# Split each line into build options (-G, +define+) and run options
sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$tests" > "$dir/list"
if [ ! -s "$dir/list" ]; then
  echo "coverage: FAIL no tests in $tests"
  exit 1
fi
: > "$dir/runs"
declare -A image_of
images=0
while read -r name seed rest; do
  build=()
  run=()
  for option in $rest; do
    case "$option" in
      -G* | +define+*) build+=("$option") ;;
      *) run+=("$option") ;;
    esac
  done
  key="options ${build[*]:-}"
  if [ -z "${image_of[$key]+set}" ]; then
    image_of[$key]=$images
    echo "${build[*]:-}" > "$dir/build$images.options"
    images=$((images + 1))
  fi
  # Keep no trailing blank, which xargs -L takes as a continued line
  line="${image_of[$key]} $name $seed"
  [ ${#run[@]} -eq 0 ] || line+=" ${run[*]}"
  echo "$line" >> "$dir/runs"
done < "$dir/list"

# Build one image per set of build options
for ((image = 0; image < images; image++)); do
  read -r -a options < "$dir/build$image.options" || true
  echo "coverage: building $top in Verilator (image $image, options: ${options[*]:-none})"
  start=$SECONDS
  sources=()
  for list in "${filelists[@]}"; do
    sources+=(-f "$list")
  done
  if ! dv/mz_slot.sh verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
    -j "$jobs" -Mdir "$dir/obj$image" --top-module "$top" "${options[@]}" "$dir/scope.vlt" \
    "${sources[@]}" ${TB_SOURCES:-} > "$dir/build$image.log" 2>&1; then
    tail -40 "$dir/build$image.log"
    echo "coverage: FAIL $top does not build in Verilator, see $dir/build$image.log"
    exit 1
  fi
  echo "coverage: image $image built in $((SECONDS - start)) s"
done

# Run one test and classify it as the simulator runs are classified
run_one() {
  local image=$1 name=$2 seed=$3
  shift 3
  local label=$name.$seed
  local log=$dir/logs/$label.log
  local data=$dir/data/$label.dat
  local start=$SECONDS

  # Leave the stop to the testbench's own error limit, so that a failed run
  # ends with its failure line as in the simulator
  timeout -k 10 "$timeout_s" "$dir/obj$image/V$top" +TEST="$name" +SEED="$seed" "$@" \
    +verilator+seed+"$seed" +verilator+coverage+file+"$data" +verilator+error+limit+1000000 \
    > "$log" 2>&1
  local status=$?

  # Keep the error messages, which a known failure must all name
  grep -E "^\[[0-9]+\] %Error: " "$log" > "$dir/logs/$label.errors"
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "FAIL $label time-out after $timeout_s s"
  elif grep -q "TEST FAILED" "$log"; then
    echo "FAIL $label $(grep -m1 "TEST FAILED" "$log")"
  elif [ -s "$dir/logs/$label.errors" ]; then
    echo "FAIL $label $(head -n 1 "$dir/logs/$label.errors")"
  elif grep -q -E "^%(Error|Fatal)" "$log"; then
    echo "FAIL $label $(grep -m1 -E "^%(Error|Fatal)" "$log")"
  elif [ $status -ne 0 ]; then
    echo "FAIL $label exit status $status"
  elif ! grep -q -x "TEST PASSED: $name" "$log"; then
    echo "FAIL $label no result line in $log"
  elif [ ! -s "$data" ]; then
    echo "FAIL $label wrote no coverage data"
  else
    echo "PASS $label in $((SECONDS - start)) s"
    return
  fi
  # Count no data of a failed run
  rm -f "$data"
}
export -f run_one
export dir top timeout_s

# Run every test
echo "coverage: $(wc -l < "$dir/runs") runs of $top on $jobs cores"
start=$SECONDS
xargs -r -P "$jobs" -L 1 dv/mz_slot.sh bash -c 'run_one "$@"' run_one < "$dir/runs" | tee "$dir/results"
echo "coverage: runs of $top took $((SECONDS - start)) s"

# Count the results, allowing the known failures
python3 dv/mz_count_runs.py --known "$known_failures" --prefix "coverage: $top: " \
  "$dir/runs" "$dir/results" "$dir/logs"
