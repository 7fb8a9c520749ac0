rtl/checkers/mz_tx_checker.sv
rtl/checkers/mz_shp_checker.sv
rtl/checkers/mz_dac_fifo_checker.sv
rtl/checkers/mz_adc_fifo_checker.sv
rtl/checkers/mz_ram_2p_checker.sv
rtl/checkers/mz_ec_checker.sv
rtl/checkers/mz_nlms_checker.sv
rtl/checkers/mz_rx_checker.sv
rtl/checkers/mz_tcs_checker.sv
rtl/checkers/mz_tcs_dfe_checker.sv
rtl/checkers/mz_tcs_rx_fifo_checker.sv
rtl/checkers/mz_tcs_viterbi_checker.sv
rtl/checkers/mz_apb_checker.sv
rtl/checkers/mz_ctl_checker.sv
rtl/checkers/mz_frame_timer_checker.sv
rtl/checkers/mz_seq_checker.sv
rtl/checkers/mz_regs_checker.sv
rtl/checkers/mz_monitor_checker.sv
rtl/checkers/mz_rx_schedule_checker.sv
rtl/checkers/mz_tcs_schedule_checker.sv
rtl/checkers/mz_seq_cover.sv
rtl/checkers/mz_ctl_cover.sv
rtl/checkers/mz_snapshot_cover.sv
rtl/checkers/mz_fifo_cover.sv
rtl/checkers/mz_ec_cover.sv
rtl/checkers/mz_tx_precoder_cover.sv
rtl/checkers/mz_tcs_acs_cover.sv
rtl/checkers/mz_tcs_best_cover.sv
rtl/checkers/mz_binds.sv
formal/mz_ec_schedule_props.sv
formal/mz_nlms_divisor_props.sv
formal/mz_nlms_step_props.sv
formal/mz_nlms_update_props.sv
