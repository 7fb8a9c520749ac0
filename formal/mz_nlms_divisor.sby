# Step control power bound and divisor floor

[options]
# Unbounded proof by k-induction over 56 cycles, which also checks every
# trace from reset to that depth
mode prove
depth 56

[engines]
smtbmc yices

[script]
read_slang --top mz_nlms_formal mz_pkg.sv mz_ctl_pkg.sv mz_frame_timer.sv mz_csa_mul.sv mz_staged_mul.sv mz_nlms_seed.sv mz_nlms_power.sv mz_nlms_gear.sv mz_nlms_recip.sv mz_nlms_delta.sv mz_nlms.sv mz_nlms_divisor_props.sv mz_nlms_formal.sv
prep -top mz_nlms_formal

[files]
../rtl/mz_pkg.sv
../rtl/ctl/mz_ctl_pkg.sv
../rtl/ctl/mz_frame_timer.sv
../rtl/common/mz_csa_mul.sv
../rtl/common/mz_staged_mul.sv
../rtl/nlms/mz_nlms_seed.sv
../rtl/nlms/mz_nlms_power.sv
../rtl/nlms/mz_nlms_gear.sv
../rtl/nlms/mz_nlms_recip.sv
../rtl/nlms/mz_nlms_delta.sv
../rtl/nlms/mz_nlms.sv
mz_nlms_divisor_props.sv
mz_nlms_formal.sv
