// Decision unit
module mz_tcs
  import mz_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  frame_t                       frame_i,
    input  pair_ctl_t                    ctl_cfg_i,
    input  adapt_cfg_t                   adapt_cfg_i,
    input  rx_cfg_t                      rx_cfg_i,
    input  rx_z_t                        z_i,
    output tcs_dec_t                     dec_o,
    output tcs_err_t                     err_o,
    output pre_wr_t                      pre_wr_o,
    output pre_coef_t [DFE_TAPS-1:0]     dfe_export_o,
    output tcs_status_t                  status_o,
    output tcs_event_t                   event_o,
    output logic                         rx_overrun_o,
    // Receive payload
    output logic                         payload_valid_o,
    output beat_t                        payload_data_o,
    output bits_t                        payload_bits_o,
    input  logic                         payload_ready_i,
    // Coefficient access
    input  coef_req_t                    coef_req_i,
    output coef_rsp_t                    coef_rsp_o
);

  logic unused_inputs;

  // Drive nothing until the decision unit is built
  assign dec_o           = '0;
  assign err_o           = '0;
  assign pre_wr_o        = '0;
  assign dfe_export_o    = '0;
  assign status_o        = '0;
  assign event_o         = '0;
  assign rx_overrun_o    = 1'b0;
  assign payload_valid_o = 1'b0;
  assign payload_data_o  = '0;
  assign payload_bits_o  = '0;
  assign coef_rsp_o      = '0;
  assign unused_inputs   = ^{clk_i, rst_ni, frame_i, ctl_cfg_i, adapt_cfg_i, rx_cfg_i, z_i,
                             payload_ready_i, coef_req_i};

endmodule
