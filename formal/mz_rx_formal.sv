// Receive schedule proof top
module mz_rx_formal
  import mz_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input pair_ctl_t  ctl_cfg_i,
    input adapt_cfg_t cfg_i,
    input rx_cfg_t    rx_cfg_i,
    input adc_rd_t    adc_i,
    input ec_echo_t   echo_i,
    input tx_sym_t    sym_i,
    input coef_req_t  coef_req_i,
    input logic       payload_ready_i
);

  // Start every trace in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Run the frame timer
  frame_t frame;
  logic [mz_ctl_pkg::FRAME_COUNT_W-1:0] frame_count;

  mz_frame_timer u_frame_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_o      (frame),
      .frame_count_o(frame_count)
  );

  // Receive unit
  tcs_dec_t     dec;
  rx_residual_t residual;
  rx_z_t        z;
  rx_xf_t       xf;
  phase_t       phase;
  rx_status_t   rx_status;
  coef_rsp_t    rx_coef_rsp;

  mz_rx u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .rx_cfg_i  (rx_cfg_i),
      .adc_i     (adc_i),
      .echo_i    (echo_i),
      .sym_i     (sym_i),
      .dec_i     (dec),
      .residual_o(residual),
      .z_o       (z),
      .xf_o      (xf),
      .phase_o   (phase),
      .status_o  (rx_status),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(rx_coef_rsp)
  );

  // Decision unit
  tcs_err_t                   err;
  pre_wr_t                    pre_wr;
  pre_coef_t   [DFE_TAPS-1:0] dfe_export;
  tcs_status_t                tcs_status;
  tcs_event_t                 tcs_event;
  logic                       rx_overrun;
  logic                       payload_valid;
  beat_t                      payload_data;
  bits_t                      payload_bits;
  coef_rsp_t                  tcs_coef_rsp;

  mz_tcs u_tcs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_i        (frame),
      .ctl_cfg_i      (ctl_cfg_i),
      .adapt_cfg_i    (cfg_i),
      .rx_cfg_i       (rx_cfg_i),
      .z_i            (z),
      .dec_o          (dec),
      .err_o          (err),
      .pre_wr_o       (pre_wr),
      .dfe_export_o   (dfe_export),
      .status_o       (tcs_status),
      .event_o        (tcs_event),
      .rx_overrun_o   (rx_overrun),
      .payload_valid_o(payload_valid),
      .payload_data_o (payload_data),
      .payload_bits_o (payload_bits),
      .payload_ready_i(payload_ready_i),
      .coef_req_i     (coef_req_i),
      .coef_rsp_o     (tcs_coef_rsp)
  );

  // Tie off the outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{frame_count, residual, phase, rx_status, rx_coef_rsp, pre_wr, dfe_export,
                            tcs_status, tcs_event, rx_overrun, payload_valid, payload_data,
                            payload_bits, tcs_coef_rsp};

endmodule

// Check the schedule inside the receive unit and the decision unit
bind mz_rx_formal mz_rx_schedule_props u_schedule_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_i      (frame),
    .in_reset     (ctl_cfg_i.in_reset),
    .z            (z),
    .xf           (xf),
    .dec          (dec),
    .err          (err),
    .ffe_write    (u_rx.lms_write),
    .ffe_mul_start(u_rx.ffe_strobe.upd_mul1),
    .ffe_e        (u_rx.u_ffe.e_q),
    .dfe_update   (u_tcs.u_dfe.update_en),
    .dfe_step_load(u_tcs.u_dfe.dfe_step_en_q),
    .feedback_load(u_tcs.u_dfe.dfe_round_en_q)
);
