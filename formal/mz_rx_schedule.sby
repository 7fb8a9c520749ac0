# Receive schedule of the pair, receive unit and decision unit

[options]
# Unbounded proof by k-induction over 56 cycles, which also checks every
# trace from reset to that depth
mode prove
depth 56

[engines]
smtbmc yices

[script]
read_slang --top mz_rx_formal mz_pkg.sv mz_ctl_pkg.sv mz_rx_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_pkg.sv mz_frame_timer.sv mz_csa_mul.sv mz_rx_sched.sv mz_rx_mul.sv mz_staged_mul.sv mz_rx_front.sv mz_rx_ffe.sv mz_rx_xf.sv mz_rx_timing.sv mz_rx.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_mode.sv mz_tcs_slicer.sv mz_tcs_dfe.sv mz_tcs_deframer.sv mz_tcs_rx_fifo.sv mz_tcs.sv mz_rx_schedule_props.sv mz_rx_formal.sv
prep -top mz_rx_formal

[files]
../rtl/mz_pkg.sv
../rtl/ctl/mz_ctl_pkg.sv
../rtl/rx/mz_rx_pkg.sv
../rtl/tcs/mz_tcs_vit_pkg.sv
../rtl/tcs/mz_tcs_pkg.sv
../rtl/ctl/mz_frame_timer.sv
../rtl/common/mz_csa_mul.sv
../rtl/rx/mz_rx_sched.sv
../rtl/rx/mz_rx_mul.sv
../rtl/common/mz_staged_mul.sv
../rtl/rx/mz_rx_front.sv
../rtl/rx/mz_rx_ffe.sv
../rtl/rx/mz_rx_xf.sv
../rtl/rx/mz_rx_timing.sv
../rtl/rx/mz_rx.sv
../rtl/tcs/mz_tcs_branch.sv
../rtl/tcs/mz_tcs_acs.sv
../rtl/tcs/mz_tcs_vit_best.sv
../rtl/tcs/mz_tcs_vit_store.sv
../rtl/tcs/mz_tcs_traceback.sv
../rtl/tcs/mz_tcs_descrambler.sv
../rtl/tcs/mz_tcs_viterbi.sv
../rtl/tcs/mz_tcs_mode.sv
../rtl/tcs/mz_tcs_slicer.sv
../rtl/tcs/mz_tcs_dfe.sv
../rtl/tcs/mz_tcs_deframer.sv
../rtl/tcs/mz_tcs_rx_fifo.sv
../rtl/tcs/mz_tcs.sv
mz_rx_schedule_props.sv
mz_rx_formal.sv
