#!/usr/bin/env bash
# Equivalence of one module with an earlier revision
set -uo pipefail

usage() {
  echo "usage: $0 DIR BASE TOP FILE..." >&2
  echo "Compares module TOP as the working tree has it with TOP at revision BASE," >&2
  echo "register by register. FILE names the sources from the top of the repository," >&2
  echo "packages first. A file under rtl/models/ is read as a black box, with the" >&2
  echo "macro's slow-corner Liberty from PDK_ROOT." >&2
  echo "Prints EQUIVALENT, DIFFERENT or NOANSWER, the module and a reason on one line." >&2
  exit 2
}

[ $# -ge 4 ] || usage
dir=$1
base=$2
top=$3
shift 3
files=("$@")

rm -rf "$dir"
mkdir -p "$dir/golden" "$dir/candidate"

# Take the sources of both sides
echo "equiv: $top at $base against the working tree"
if ! git archive "$base" rtl | tar -x -C "$dir/golden"; then
  echo "NOANSWER $top revision $base cannot be read"
  exit 0
fi
cp -r rtl "$dir/candidate/"

# Replace each macro model by its port list, and take its Liberty
libraries=()
for file in "${files[@]}"; do
  case "$file" in
    rtl/models/*)
      for side in golden candidate; do
        awk 'NR == 1 { print "(* blackbox *)"; next } { print } /^\);/ { print "endmodule"; exit }' \
          "$file" > "$dir/$side/$file"
      done
      library=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(basename "$file" .sv)_slow_1p08V_125C.lib
      if [ ! -f "$library" ]; then
        echo "NOANSWER $top no Liberty for $file at $library"
        exit 0
      fi
      libraries+=("$library")
      ;;
  esac
done

# Write a flat gate netlist of each side
for side in golden candidate; do
  echo "equiv: netlist of the $side side"
  if ! (cd "$dir/$side" && timeout 3600 yosys -q -l netlist.log -p \
    "read_slang --top $top ${files[*]}; synth -flatten -top $top; opt_clean -purge; \
     setundef -zero; write_verilog -noattr -noexpr $top.v" > /dev/null 2>&1); then
    echo "NOANSWER $top no netlist of the $side side, see $dir/$side/netlist.log"
    exit 0
  fi
done

# Compare register by register
liberty_list=$(IFS=,; echo "${libraries[*]}")
cat > "$dir/job.yaml" << EOF
input_paths: [golden/$top.v, candidate/$top.v]
verilog_design1_top: $top
verilog_design2_top: $top
registers: paired
fine_cells: both
liberty_files: [$liberty_list]
report_json: report.json
log_file: eqcheck.log
EOF
echo "equiv: comparing"
start=$SECONDS
(cd "$dir" && timeout -k 10 "${EQUIV_TIMEOUT:-3600}" eqcheck --config job.yaml > verdict.txt 2>&1)
status=$?
took="$((SECONDS - start)) s"
verdict=$(grep -m1 -o 'Verdict: .*' "$dir/verdict.txt" || true)
case $status in
  0) echo "EQUIVALENT $top $took ${verdict:-no verdict line}" ;;
  1) echo "DIFFERENT $top $took ${verdict:-no verdict line}" ;;
  *) echo "NOANSWER $top exit $status after $took ${verdict:-see $dir/verdict.txt}" ;;
esac
exit 0
