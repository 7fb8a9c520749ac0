rtl/mz_pkg.sv
rtl/ctl/mz_ctl_pkg.sv
rtl/tx/mz_tx_pkg.sv
rtl/rx/mz_rx_pkg.sv
rtl/common/mz_dac_fifo.sv
rtl/common/mz_adc_fifo.sv
rtl/common/mz_ram_2p.sv
rtl/tx/mz_tx_mode.sv
rtl/tx/mz_tx_payload.sv
rtl/tx/mz_tx_scrambler.sv
rtl/tx/mz_tx_trellis.sv
rtl/tx/mz_tx_mapper.sv
rtl/tx/mz_tx_training.sv
rtl/tx/mz_tx_precoder.sv
rtl/tx/mz_tx.sv
rtl/shp/mz_shp_lane.sv
rtl/shp/mz_shp.sv
rtl/ec/mz_ec_access.sv
rtl/ec/mz_ec_lane.sv
rtl/ec/mz_ec_reduce.sv
rtl/ec/mz_ec.sv
rtl/common/mz_csa_mul.sv
rtl/common/mz_staged_mul.sv
rtl/nlms/mz_nlms_seed.sv
rtl/nlms/mz_nlms_power.sv
rtl/nlms/mz_nlms_gear.sv
rtl/nlms/mz_nlms_recip.sv
rtl/nlms/mz_nlms_delta.sv
rtl/nlms/mz_nlms.sv
rtl/rx/mz_rx_sched.sv
rtl/rx/mz_rx_mul.sv
rtl/rx/mz_rx_front.sv
rtl/rx/mz_rx_ffe.sv
rtl/rx/mz_rx_xf.sv
rtl/rx/mz_rx_timing.sv
rtl/rx/mz_rx.sv
rtl/tcs/mz_tcs_vit_pkg.sv
rtl/tcs/mz_tcs_pkg.sv
rtl/tcs/mz_tcs_branch.sv
rtl/tcs/mz_tcs_acs.sv
rtl/tcs/mz_tcs_vit_best.sv
rtl/tcs/mz_tcs_vit_store.sv
rtl/tcs/mz_tcs_traceback.sv
rtl/tcs/mz_tcs_descrambler.sv
rtl/tcs/mz_tcs_viterbi.sv
rtl/tcs/mz_tcs_mode.sv
rtl/tcs/mz_tcs_slicer.sv
rtl/tcs/mz_tcs_dfe.sv
rtl/tcs/mz_tcs_deframer.sv
rtl/tcs/mz_tcs_rx_fifo.sv
rtl/tcs/mz_tcs.sv
rtl/ctl/mz_frame_timer.sv
rtl/ctl/mz_apb_slave.sv
rtl/ctl/mz_regs.sv
rtl/ctl/mz_staged_reg.sv
rtl/ctl/mz_adapt_regs.sv
rtl/ctl/mz_monitor.sv
rtl/ctl/mz_seq.sv
rtl/ctl/mz_snapshot.sv
rtl/ctl/mz_seq_regs.sv
rtl/ctl/mz_coef_window.sv
rtl/ctl/mz_pair_state.sv
rtl/ctl/mz_pair_rates.sv
rtl/ctl/mz_pair_events.sv
rtl/ctl/mz_pair_regs.sv
rtl/ctl/mz_ctl.sv
rtl/mz_pair.sv
rtl/mz_top.sv
