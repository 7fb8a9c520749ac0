#!/usr/bin/env bash
# Gate-level simulation
set -euo pipefail

usage() {
  echo "usage: $0 OUT_DIR PAIRS NAME=VALUE.." >&2
  echo "Synthesizes mz_top with gatesyn and the parameters given, keeping the modules of GLS_KEEP with" >&2
  echo "their ports, then runs the netlist in Poppy from unknown state with the kit's cell models and no" >&2
  echo "timing, through the reset check bench and through each top-level test NAME.SEED of GLS_TESTS." >&2
  exit 2
}

(($# >= 2)) || usage
out=$1
pairs=$2
shift 2
parameters=("$@")
cores=${NUM_CORES:-4}
keep=(${GLS_KEEP:-})
tests=(${GLS_TESTS:-})
((${#tests[@]} > 0)) || { echo "gls: GLS_TESTS names no test"; exit 1; }
for label in "${tests[@]}"; do
  [[ $label =~ ^[a-z0-9_]+\.[0-9]+$ ]] || { echo "gls: test $label is not given as NAME.SEED"; exit 1; }
done
total_start=$SECONDS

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
  dv/gls/mz_gls_reset_tb.sv dv/gls/mz_gls_dut.svh dv/tb.f dv/model/mz_model.c tools/sim_run.sh; do
  [[ -f $file ]] || { echo "gls: $file not found"; exit 1; }
done

rm -rf "$out"
mkdir -p "$out"
gate_parameters=()
for parameter in "${parameters[@]}"; do
  gate_parameters+=(-G "$parameter")
done
keep_options=()
for module in "${keep[@]}"; do
  keep_options+=(--keep "$module")
done
((${#keep[@]} == 0)) || keep_options+=(--keep-ports)

# Synthesize the top level, flat but for the kept modules
echo "gls: synthesizing mz_top ${parameters[*]}, keeping ${keep[*]:-nothing}"
start=$SECONDS
gatesyn --top mz_top "${gate_parameters[@]}" --lib "$std_lib" --lib "$sram_lib" --lef "$tech_lef" \
  --dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
  --same-polarity --sdc syn/mz_pnr.sdc "${keep_options[@]}" --threads "$cores" -o "$out/mz_top.v" -f rtl/mz_rtl.f \
  > "$out/synth.log" 2>&1 || { tail -20 "$out/synth.log"; echo "gls: synthesis failed"; exit 1; }
grep -h -E '\[FLOW-04[02]\]' "$out/synth.log" | sed 's/^/gls: /'
echo "gls: synthesis took $((SECONDS - start)) s"

passed=0
failed=0

# Run the reset check from unknown state: four-state, no timing
echo "gls: running the reset check on the netlist"
start=$SECONDS
status=0
timeout -k 10 "${GLS_TIMEOUT:-3600}" poppy sim rtl/mz_pkg.sv rtl/ctl/mz_ctl_pkg.sv "$cell_primitives" "$cell_models" \
  -f rtl/mz_sim_models.f "$out/mz_top.v" dv/gls/mz_gls_reset_tb.sv +define+MZ_GLS_PAIRS="$pairs" \
  -nospecify --top mz_gls_reset_tb --threads 1 > "$out/reset.log" 2>&1 || status=$?
grep -E '^gls:|^ERROR|TEST (PASSED|FAILED)' "$out/reset.log" | head -30 || true
if ((status == 0)) && grep -q '^TEST PASSED: gls_reset' "$out/reset.log"; then
  echo "gls: PASS gls_reset $((SECONDS - start)) s"
  passed=$((passed + 1))
else
  echo "gls: FAIL gls_reset, status $status after $((SECONDS - start)) s, log in $out/reset.log"
  failed=$((failed + 1))
fi

# Run the top-level tests on the netlist, with the units' ports as observation points
printf '%s\n' rtl/mz_pkg.sv rtl/ctl/mz_ctl_pkg.sv "$cell_primitives" "$cell_models" "$out/mz_top.v" > "$out/netlist.f"
for label in "${tests[@]}"; do
  test_name=${label%.*}
  seed=${label##*.}
  echo "gls: running the top-level test $test_name with seed $seed on the netlist"
  result=$(TB_FILELISTS="$out/netlist.f rtl/mz_sim_models.f dv/tb.f" TB_SOURCES=dv/model/mz_model.c TB_TOP=mz_tb \
    DUT=mz_top TEST_TIMEOUT="${GLS_TIMEOUT:-3600}" \
    tools/sim_run.sh "$out/test" "$test_name" "$seed" +incdir+dv/gls +define+MZ_GLS -nospecify) \
    || result="FAIL $label, the run script failed"
  [[ -n $result ]] || result="FAIL $label, no result line"
  log=$out/test/logs/$test_name.$seed.log
  grep -E '^(ERROR|FATAL)|TEST (PASSED|FAILED)' "$log" | head -30 || true
  echo "gls: $result"
  if [[ $result == PASS* ]]; then
    passed=$((passed + 1))
  else
    echo "gls: log in $log"
    failed=$((failed + 1))
  fi
done

echo "gls: $passed passed, $failed failed in $((SECONDS - total_start)) s"
((failed == 0))
