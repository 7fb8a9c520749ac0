#!/usr/bin/env bash
# Layout of one block
set -euo pipefail

usage() {
  echo "usage: $0 OUT_DIR BLOCK TOP MACROS [NAME=VALUE..]" >&2
  echo "Synthesizes TOP with the parameters given, lays it out with laypnr under the stock flow," >&2
  echo "proves the routed netlist against the RTL with eqcheck and checks the final reports." >&2
  echo "MACROS is 1 for a block that holds SRAM macros. NUM_CORES sets the threads." >&2
  exit 2
}

(($# >= 4)) || usage
out=$1
block=$2
top=$3
macros=$4
shift 4
parameters=("$@")
cores=${NUM_CORES:-4}
repo=$(pwd)

# Check the programs and the kits
for program in gatesyn laypnr eqcheck yosys python3 make; do
  command -v "$program" > /dev/null || { echo "pnr: $program is not on PATH"; exit 1; }
done
[[ -n ${PDK_ROOT:-} && -d $PDK_ROOT/ihp-sg13g2 ]] || { echo "pnr: PDK_ROOT does not hold ihp-sg13g2"; exit 1; }
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "pnr: FLOW_HOME holds no flow Makefile"; exit 1; }
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
std_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_lib=$kit/sg13g2_sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib
tech_lef=$kit/sg13g2_stdcell/lef/sg13g2_tech.lef
for file in "$std_lib" "$sram_lib" "$tech_lef" syn/config.mk syn/mz_pnr.sdc syn/mz_pnr_check.py rtl/mz_rtl.f; do
  [[ -f $file ]] || { echo "pnr: $file not found"; exit 1; }
done

# Start from an empty output folder
rm -rf "$out"
mkdir -p "$out/syn" "$out/flow" "$out/eq/in"
out=$(cd "$out" && pwd -P)
gate_parameters=()
for parameter in "${parameters[@]}"; do
  gate_parameters+=(-G "$parameter")
done
elapsed() {
  echo "$(($(date +%s) - $1)) s"
}

# Synthesize the block, keeping its stages for the proof
echo "pnr: $block: synthesizing $top ${parameters[*]}"
start=$(date +%s)
gatesyn --top "$top" "${gate_parameters[@]}" --lib "$std_lib" --lib "$sram_lib" --lef "$tech_lef" \
  --dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
  --same-polarity --sdc syn/mz_pnr.sdc --threads "$cores" --stages "$out/eq/in/stages" \
  -o "$out/syn/$top.v" -f rtl/mz_rtl.f > "$out/syn/synth.log" 2>&1 ||
  { tail -20 "$out/syn/synth.log"; echo "pnr: $block: synthesis failed"; exit 1; }
grep -h 'FLOW-040' "$out/syn/synth.log" | sed "s/^/pnr: $block: /"
echo "pnr: $block: synthesis took $(elapsed "$start")"

# Place and route under the stock flow
echo "pnr: $block: placing and routing, logs in $out/flow/logs"
start=$(date +%s)
flow_log=$out/flow/logs/ihp-sg13g2/$block/base
status=0
(cd "$out/flow" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" PNR_BLOCK="$block" PNR_TOP="$top" \
  PNR_NETLIST="$out/syn/$top.v" PNR_MACROS="$macros" "$flow_log/6_report.log") > "$out/flow.log" 2>&1 || status=$?
echo "pnr: $block: flow finished with status $status after $(elapsed "$start")"
if ((status != 0)); then
  grep -E '^\[ERROR|^Error|Error [0-9]' "$out/flow.log" | head -20 || tail -20 "$out/flow.log"
  exit 1
fi

# Prove the routed netlist equal to the RTL
echo "pnr: $block: proving the routed netlist against the RTL"
start=$(date +%s)
results=$out/flow/results/ihp-sg13g2/$block/base
gatesyn ref --top "$top" "${gate_parameters[@]}" --lib "$std_lib" --lib "$sram_lib" \
  -o "$out/eq/in/ref.v" -f rtl/mz_rtl.f > "$out/eq/ref.log" 2>&1 ||
  { tail -20 "$out/eq/ref.log"; echo "pnr: $block: the reference was not written"; exit 1; }
cp "$results/6_final.v" "$out/eq/in/routed.v"
cat > "$out/eq/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$std_lib', '$sram_lib']
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $cores
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
status=0
(cd "$out/eq" && eqcheck --config job.yaml) > "$out/eq/result.txt" 2>&1 || status=$?
tail -3 "$out/eq/result.txt" | sed "s/^/pnr: $block: /"
echo "pnr: $block: equivalence check ended with status $status after $(elapsed "$start")"
((status == 0)) || { echo "pnr: $block: the routed netlist is not proved equal to the RTL"; exit 1; }

# Check the final reports
python3 syn/mz_pnr_check.py "$block" "$out/flow/reports/ihp-sg13g2/$block/base" "$flow_log" | tee "$out/summary.txt"
