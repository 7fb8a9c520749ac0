#!/usr/bin/env bash
# Gate-level reset check
set -euo pipefail

usage() {
  echo "usage: $0 OUT_DIR PAIRS NAME=VALUE.." >&2
  echo "Synthesizes mz_top with gatesyn and the parameters given, then runs the netlist in Poppy" >&2
  echo "from unknown state with the kit's cell models and no timing, through the reset check bench." >&2
  exit 2
}

(($# >= 2)) || usage
out=$1
pairs=$2
shift 2
parameters=("$@")
cores=${NUM_CORES:-4}

# Check the programs and the kit
for program in gatesyn poppy timeout; do
  command -v "$program" > /dev/null || { echo "gls: $program is not on PATH"; exit 1; }
done
[[ -n ${PDK_ROOT:-} ]] || { echo "gls: PDK_ROOT is not set"; exit 1; }
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
std_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_lib=$kit/sg13g2_sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib
tech_lef=$kit/sg13g2_stdcell/lef/sg13g2_tech.lef
cell_models=$kit/sg13g2_stdcell/verilog/sg13g2_stdcell.v
cell_primitives=$kit/sg13g2_stdcell/verilog/sg13g2_udp.v
for file in "$std_lib" "$sram_lib" "$tech_lef" "$cell_models" "$cell_primitives" rtl/mz_rtl.f rtl/mz_sim_models.f \
  dv/gls/mz_gls_reset_tb.sv; do
  [[ -f $file ]] || { echo "gls: $file not found"; exit 1; }
done

rm -rf "$out"
mkdir -p "$out"
gate_parameters=()
for parameter in "${parameters[@]}"; do
  gate_parameters+=(-G "$parameter")
done

# Synthesize the top level flat
echo "gls: synthesizing mz_top ${parameters[*]}"
start=$SECONDS
gatesyn --top mz_top "${gate_parameters[@]}" --lib "$std_lib" --lib "$sram_lib" --lef "$tech_lef" \
  --dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
  --same-polarity --sdc syn/mz_pnr.sdc --threads "$cores" -o "$out/mz_top.v" -f rtl/mz_rtl.f \
  > "$out/synth.log" 2>&1 || { tail -20 "$out/synth.log"; echo "gls: synthesis failed"; exit 1; }
grep -h 'FLOW-040' "$out/synth.log" | sed 's/^/gls: /'
echo "gls: synthesis took $((SECONDS - start)) s"

# Run the netlist from unknown state: four-state, no timing
echo "gls: running the reset check on the netlist"
start=$SECONDS
status=0
timeout -k 10 "${GLS_TIMEOUT:-3600}" poppy sim rtl/mz_pkg.sv rtl/ctl/mz_ctl_pkg.sv "$cell_primitives" "$cell_models" \
  -f rtl/mz_sim_models.f "$out/mz_top.v" dv/gls/mz_gls_reset_tb.sv +define+MZ_GLS_PAIRS="$pairs" \
  -nospecify --top mz_gls_reset_tb --threads 1 > "$out/sim.log" 2>&1 || status=$?
echo "gls: simulation ended with status $status after $((SECONDS - start)) s, log in $out/sim.log"
grep -E '^gls:|^ERROR|TEST (PASSED|FAILED)' "$out/sim.log" | head -30 || true
if ((status != 0)) || ! grep -q '^TEST PASSED: gls_reset' "$out/sim.log"; then
  echo "gls: FAILED"
  exit 1
fi
echo "gls: PASSED"
