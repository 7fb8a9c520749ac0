// Checker binds

// Bind at file scope, so that the checkers are in place whatever the top
bind mz_tx mz_tx_checker u_tx_checker (
    .*,
    .pre_stage_q(u_precoder.stage_q)
);
bind mz_shp mz_shp_checker u_shp_checker (.*);
bind mz_dac_fifo mz_dac_fifo_checker u_dac_fifo_checker (.*);
bind mz_adc_fifo mz_adc_fifo_checker u_adc_fifo_checker (.*);
bind mz_ram_2p mz_ram_2p_checker #(
    .WORDS (WORDS),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_ram_2p_checker (.*);
bind mz_ec mz_ec_checker #(.LANES(LANES)) u_ec_checker (.*);
bind mz_nlms mz_nlms_checker #(.DIV_W(DIV_W)) u_nlms_checker (.*);
bind mz_rx mz_rx_checker u_rx_checker (.*);
bind mz_tcs mz_tcs_checker u_tcs_checker (.*);
bind mz_tcs_dfe mz_tcs_dfe_checker u_dfe_checker (.*);
bind mz_tcs_rx_fifo mz_tcs_rx_fifo_checker u_rx_fifo_checker (.*);
bind mz_tcs_viterbi mz_tcs_viterbi_checker u_viterbi_checker (.*);
bind mz_apb_slave mz_apb_checker u_apb_checker (.*);
bind mz_pair_regs mz_ctl_checker u_ctl_checker (.*);
bind mz_frame_timer mz_frame_timer_checker #(.COPIES(COPIES)) u_frame_timer_checker (.*);
bind mz_seq mz_seq_checker u_seq_checker (.*);
bind mz_regs mz_regs_checker #(.NUM_PAIRS(NUM_PAIRS)) u_regs_checker (.*);
bind mz_monitor mz_monitor_checker #(
    .POWERS(POWERS),
    .PWR_ED(PWR_ED)
) u_monitor_checker (.*);
bind mz_tcs mz_tcs_schedule_checker u_tcs_schedule_checker (.*);

// Cover points of the test plan
bind mz_seq mz_seq_cover u_seq_cover (.*);
bind mz_pair_regs mz_ctl_cover u_ctl_cover (.*);
bind mz_snapshot mz_snapshot_cover u_snapshot_cover (.*);
bind mz_dac_fifo mz_fifo_cover #(
    .FIFO   ("dac"),
    .COUNT_W(FIFO_CNT_W),
    .DEPTH  (FIFO_DEPTH)
) u_dac_fifo_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .run_i  (started_q & ~in_reset_i),
    .count_i(count_q)
);
bind mz_adc_fifo mz_fifo_cover #(
    .FIFO   ("adc"),
    .COUNT_W(FIFO_CNT_W),
    .DEPTH  (FIFO_DEPTH)
) u_adc_fifo_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .run_i  (started_q & ~in_reset_i),
    .count_i(count_q)
);
bind mz_tcs_rx_fifo mz_fifo_cover #(
    .FIFO   ("rx"),
    .COUNT_W(RX_FIFO_CNT_W),
    .DEPTH  (RX_FIFO_DEPTH)
) u_rx_fifo_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .run_i  (~clear_i),
    .count_i(fifo_count_q)
);
bind mz_ec mz_ec_cover u_ec_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_reset      (in_reset),
    .round_en      (round_en),
    .round_over    (round_over),
    .round_negative(round_value[$bits(round_value)-1]),
    .lane_acc_sat  (|lane_acc_sat),
    .lane_coef_sat (|lane_coef_sat),
    .coef_req_i    (coef_req_i),
    .coef_rsp_o    (coef_rsp_o)
);
bind mz_tx_precoder mz_tx_precoder_cover #(
    .SUM_W($bits(rounded)),
    .SYM_W(SYM_W)
) u_precoder_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .acc_done_s3(acc_done_s3),
    .rounded    (rounded)
);
bind mz_tcs_acs mz_tcs_acs_cover u_acs_cover (.*);
bind mz_tcs_vit_best mz_tcs_best_cover u_best_cover (.*);

// Run the proved schedule, divisor and update properties in simulation too
bind mz_ec mz_ec_schedule_props u_schedule_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_i      (frame_i),
    .in_reset     (in_reset),
    .step_i       (step_i),
    .echo_o       (echo_o),
    .count_o      (count_o),
    .ram_rd_en    (ram_rd_en),
    .ram_rd_addr  (ram_rd_addr),
    .ram_wr_en    (ram_wr_en),
    .ram_wr_addr  (ram_wr_addr),
    .row_valid_s1 (row_valid_s1),
    .row_phase_s1 (row_ctl_s1.phase),
    .row_valid_s4 (row_valid_s4),
    .pass_clear_q (pass_clear_q),
    .pass_update_q(pass_update_q),
    .lane_delta   (lane_delta_q[0]),
    .level_en     (level_en),
    .round_en     (round_en),
    .pass_done    (pass_done)
);
bind mz_rx mz_rx_schedule_checker u_rx_schedule_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_i      (frame_i),
    .ctl_cfg_i    (ctl_cfg_i),
    .dec_i        (dec_i),
    .z_o          (z_o),
    .xf_o         (xf_o),
    .lms_write    (lms_write),
    .ffe_mul_start(ffe_strobe.upd_mul1),
    .ffe_e        (u_ffe.e_q),
    .ffe_mu_select(u_ffe.mu_select_q)
);
