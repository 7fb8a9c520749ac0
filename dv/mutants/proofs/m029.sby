# Monitors of m029 (dg_q reset value), compared at the monitor's outputs

[options]
mode prove

[engines]
# Signal correspondence merges the registers that match by induction over
# four frames, then property-directed reachability proves the rest unbounded
abc scorr -F 4; pdr

[script]
read_slang --top mz_monitor_miter mz_pkg.sv mz_ctl_pkg.sv mz_frame_timer.sv mz_csa_mul.sv mz_staged_mul.sv mz_monitor.sv mz_monitor_mutant.sv mz_monitor_miter.sv
prep -top mz_monitor_miter
# Start both copies from one state, all flops at zero
setundef -zero -init

[files]
../../../rtl/mz_pkg.sv
../../../rtl/ctl/mz_ctl_pkg.sv
../../../rtl/ctl/mz_frame_timer.sv
../../../rtl/common/mz_csa_mul.sv
../../../rtl/common/mz_staged_mul.sv
../../../rtl/ctl/mz_monitor.sv
../../../build/mutants/proofs/m029/mz_monitor_mutant.sv
mz_monitor_miter.sv
