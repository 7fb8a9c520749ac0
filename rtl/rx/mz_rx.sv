// Receive unit
module mz_rx
  import mz_pkg::*;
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

  logic unused_inputs;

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

  // Drive nothing until the equalizer and timing loop are built
  assign z_o           = '0;
  assign xf_o          = '0;
  assign phase_o       = '0;
  assign status_o      = '0;
  assign coef_rsp_o    = '0;
  assign unused_inputs = ^{rx_cfg_i, sym_i, dec_i, coef_req_i};

endmodule
