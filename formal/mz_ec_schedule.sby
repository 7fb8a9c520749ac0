# Echo canceller frame schedule, mz_ec with LANES=2

[options]
# Unbounded proof by k-induction over 56 cycles, which also checks every
# trace from reset to that depth
mode prove
depth 56

[engines]
smtbmc yices

[script]
read_slang --top mz_ec_formal mz_pkg.sv mz_ctl_pkg.sv mz_frame_timer.sv mz_csa_mul.sv mz_staged_mul.sv mz_nlms_delta.sv mz_ram_2p.sv mz_ec_access.sv mz_ec_lane.sv mz_ec_reduce.sv mz_ec.sv mz_ec_schedule_props.sv mz_ec_formal.sv
prep -top mz_ec_formal

[files]
../rtl/mz_pkg.sv
../rtl/ctl/mz_ctl_pkg.sv
../rtl/ctl/mz_frame_timer.sv
../rtl/common/mz_csa_mul.sv
../rtl/common/mz_staged_mul.sv
../rtl/nlms/mz_nlms_delta.sv
mz_ram_2p.sv
../rtl/ec/mz_ec_access.sv
../rtl/ec/mz_ec_lane.sv
../rtl/ec/mz_ec_reduce.sv
../rtl/ec/mz_ec.sv
mz_ec_schedule_props.sv
mz_ec_formal.sv
