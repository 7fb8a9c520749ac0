// Receive unit
module mz_rx
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  frame_t       frame_i,
    input  pair_ctl_t    ctl_cfg_i,
    input  adapt_cfg_t   cfg_i,
    input  rx_cfg_t      rx_cfg_i,
    input  adc_rd_t      adc_i,
    input  ec_echo_t     echo_i,
    input  tx_sym_t      sym_i,
    input  tcs_dec_t     dec_i,
    output rx_residual_t residual_o,
    output rx_z_t        z_o,
    output rx_xf_t       xf_o,
    output phase_t       phase_o,
    output rx_status_t   status_o,
    input  coef_req_t    coef_req_i,
    output coef_rsp_t    coef_rsp_o
);

  rx_ffe_strobe_t                 ffe_strobe;
  rx_xf_strobe_t                  xf_strobe;
  rx_loop_strobe_t                loop_strobe;
  ffe_coef_t       [         1:0] pair_coef;
  logic            [FFE_TAPS-1:0] lms_write;

  mz_rx_sched u_sched (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .frame_i(frame_i),
      .ffe_o  (ffe_strobe),
      .xf_o   (xf_strobe),
      .loop_o (loop_strobe)
  );

  mz_rx_front u_front (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .adc_i     (adc_i),
      .echo_i    (echo_i),
      .residual_o(residual_o)
  );

  mz_rx_ffe u_ffe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .strobe_i   (ffe_strobe),
      .in_reset_i (ctl_cfg_i.in_reset),
      .state_i    (ctl_cfg_i.state),
      .guard_i    (cfg_i.guard),
      .rx_cfg_i   (rx_cfg_i),
      .residual_i (residual_o),
      .dec_i      (dec_i),
      .z_o        (z_o),
      .pair_coef_o(pair_coef),
      .lms_write_o(lms_write),
      .coef_req_i (coef_req_i),
      .coef_rsp_o (coef_rsp_o)
  );

  mz_rx_xf u_xf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .strobe_i   (xf_strobe),
      .in_reset_i (ctl_cfg_i.in_reset),
      .sym_i      (sym_i),
      .pair_coef_i(pair_coef),
      .xf_o       (xf_o)
  );

  mz_rx_timing u_timing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .strobe_i  (loop_strobe),
      .in_reset_i(ctl_cfg_i.in_reset),
      .state_i   (ctl_cfg_i.state),
      .guard_i   (cfg_i.guard),
      .kp_i      (rx_cfg_i.kp),
      .ki_i      (rx_cfg_i.ki),
      .i_en_i    (rx_cfg_i.i_en),
      .dec_i     (dec_i),
      .phase_o   (phase_o),
      .status_o  (status_o)
  );

  // Keep the update strobes for the checker
  logic unused_lms_write;

  assign unused_lms_write = ^lms_write;

endmodule
