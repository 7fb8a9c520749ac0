# Update count of m013 (count_updates_q reset value), compared through the register block that loads it

[options]
mode prove

[engines]
# Signal correspondence merges the registers that match by induction over
# four frames, then property-directed reachability proves the rest unbounded
abc scorr -F 4; pdr

[script]
read_slang --top mz_ec_miter -G UPDATES_AT_PORT=0 mz_pkg.sv mz_ctl_pkg.sv mz_frame_timer.sv mz_csa_mul.sv mz_staged_mul.sv mz_ec_access.sv mz_ec_lane.sv mz_ec_reduce.sv mz_ec.sv mz_staged_reg.sv mz_adapt_regs.sv mz_ram_2p.sv mz_ec_mutant.sv mz_ec_miter.sv
prep -top mz_ec_miter
# Start both copies from one state, all flops at zero
setundef -zero -init

[files]
../../../rtl/mz_pkg.sv
../../../rtl/ctl/mz_ctl_pkg.sv
../../../rtl/ctl/mz_frame_timer.sv
../../../rtl/common/mz_csa_mul.sv
../../../rtl/common/mz_staged_mul.sv
../../../rtl/ec/mz_ec_access.sv
../../../rtl/ec/mz_ec_lane.sv
../../../rtl/ec/mz_ec_reduce.sv
../../../rtl/ec/mz_ec.sv
../../../rtl/ctl/mz_staged_reg.sv
../../../rtl/ctl/mz_adapt_regs.sv
mz_ram_2p.sv
../../../build/mutants/proofs/m013/mz_ec_mutant.sv
mz_ec_miter.sv
