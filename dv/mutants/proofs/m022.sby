# DC tie-off of m022 (unused_dc bit index), compared through the step control that reads the residual

[options]
mode prove

[engines]
# Signal correspondence merges the registers that match by induction over
# four frames, then property-directed reachability proves the rest unbounded
abc scorr -F 4; pdr

[script]
read_slang --top mz_rx_miter mz_pkg.sv mz_ctl_pkg.sv mz_frame_timer.sv mz_csa_mul.sv mz_staged_mul.sv mz_nlms_delta.sv mz_rx_front.sv mz_rx_front_mutant.sv mz_rx_miter.sv
prep -top mz_rx_miter
# Start both copies from one state, all flops at zero
setundef -zero -init

[files]
../../../rtl/mz_pkg.sv
../../../rtl/ctl/mz_ctl_pkg.sv
../../../rtl/ctl/mz_frame_timer.sv
../../../rtl/common/mz_csa_mul.sv
../../../rtl/common/mz_staged_mul.sv
../../../rtl/nlms/mz_nlms_delta.sv
../../../rtl/rx/mz_rx_front.sv
../../../build/mutants/proofs/m022/mz_rx_front_mutant.sv
mz_rx_miter.sv
