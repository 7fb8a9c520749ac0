# Traceback state of m024 (tb_state_q loaded while idle), every output compared

[options]
mode prove

[engines]
# Signal correspondence merges the survivor stores and every register that
# matches, then property-directed reachability proves the rest unbounded
abc scorr -F 4; pdr

[script]
read_slang --top mz_traceback_miter mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_traceback_mutant.sv mz_traceback_miter.sv
prep -top mz_traceback_miter
# Start both copies from one state, all flops at zero
setundef -zero -init

[files]
../../../rtl/mz_pkg.sv
../../../rtl/tcs/mz_tcs_vit_pkg.sv
../../../rtl/tcs/mz_tcs_vit_store.sv
../../../rtl/tcs/mz_tcs_traceback.sv
../../../build/mutants/proofs/m024/mz_tcs_traceback_mutant.sv
mz_traceback_miter.sv
