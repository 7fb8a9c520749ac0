// Datapath of one pair
module mz_pair
  import mz_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  frame_t       frame_i,
    input  pair_ctl_t    ctl_cfg_i,
    input  adapt_cfg_t   adapt_cfg_i,
    input  rx_cfg_t      rx_cfg_i,
    input  coef_req_t    coef_req_i,
    output coef_rsp_t    tx_coef_rsp_o,
    output coef_rsp_t    shp_coef_rsp_o,
    output coef_rsp_t    ec_coef_rsp_o,
    output coef_rsp_t    rx_coef_rsp_o,
    output coef_rsp_t    tcs_coef_rsp_o,
    output tx_status_t   tx_status_o,
    output shp_status_t  shp_status_o,
    output fifo_status_t fifo_status_o,
    output ec_count_t    ec_count_o,
    output nlms_status_t nlms_status_o,
    output rx_status_t   rx_status_o,
    output tcs_status_t  tcs_status_o,
    output tcs_event_t   tcs_event_o,
    output rx_residual_t residual_o,
    output tcs_err_t     err_o,
    output pair_event_t  event_o,
    // Transmit payload
    input  logic         payload_valid_i,
    input  beat_t        payload_data_i,
    output logic         payload_ready_o,
    output bits_t        payload_bits_o,
    // Receive payload
    output logic         rx_payload_valid_o,
    output beat_t        rx_payload_data_o,
    output bits_t        rx_payload_bits_o,
    input  logic         rx_payload_ready_i,
    // Converters and sampling phase
    input  logic         dac_strobe_i,
    output sample_t      dac_data_o,
    input  logic         adc_strobe_i,
    input  sample_t      adc_data_i,
    output phase_t       pll_phase_o
);

  tx_sym_t                      tx_shp_sym;
  dac_wr_t                      shp_dac_wr;
  adc_rd_t                      adc_rx_rd;
  ec_echo_t                     ec_rx_echo;
  rx_residual_t                 rx_nlms_residual;
  nlms_ec_step_t                nlms_ec_step;
  rx_xf_t                       rx_ec_xf;
  ec_xf_t                       ec_nlms_xf;
  rx_z_t                        rx_tcs_z;
  tcs_dec_t                     tcs_rx_dec;
  tcs_err_t                     tcs_nlms_err;
  pre_wr_t                      tcs_tx_pre_wr;
  pre_coef_t     [DFE_TAPS-1:0] tcs_tx_dfe_export;
  ec_count_t                    ec_ctl_count;
  nlms_status_t                 nlms_ctl_status;
  logic                         tx_ctl_underrun;
  logic                         tx_ctl_ack_sent;
  logic                         tcs_ctl_overrun;
  logic                         dac_ctl_under;
  logic                         adc_ctl_over;
  logic                         adc_ctl_under;
  logic                         dac_ctl_started;
  logic                         adc_ctl_started;
  logic                         ec_ctl_saturation;

  mz_tx u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_i        (frame_i),
      .ctl_cfg_i      (ctl_cfg_i),
      .payload_valid_i(payload_valid_i),
      .payload_data_i (payload_data_i),
      .payload_ready_o(payload_ready_o),
      .payload_bits_o (payload_bits_o),
      .sym_o          (tx_shp_sym),
      .status_o       (tx_status_o),
      .underrun_o     (tx_ctl_underrun),
      .ack_sent_o     (tx_ctl_ack_sent),
      .pre_wr_i       (tcs_tx_pre_wr),
      .dfe_export_i   (tcs_tx_dfe_export),
      .coef_req_i     (coef_req_i),
      .coef_rsp_o     (tx_coef_rsp_o)
  );

  mz_shp u_shp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .ctl_cfg_i (ctl_cfg_i),
      .sym_i     (tx_shp_sym),
      .dac_wr_o  (shp_dac_wr),
      .status_o  (shp_status_o),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(shp_coef_rsp_o)
  );

  mz_dac_fifo u_dac_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_reset_i  (ctl_cfg_i.in_reset),
      .wr_i        (shp_dac_wr),
      .dac_strobe_i(dac_strobe_i),
      .dac_data_o  (dac_data_o),
      .started_o   (dac_ctl_started),
      .under_o     (dac_ctl_under)
  );

  mz_adc_fifo u_adc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .frame_i     (frame_i),
      .in_reset_i  (ctl_cfg_i.in_reset),
      .adc_strobe_i(adc_strobe_i),
      .adc_data_i  (adc_data_i),
      .rd_o        (adc_rx_rd),
      .started_o   (adc_ctl_started),
      .over_o      (adc_ctl_over),
      .under_o     (adc_ctl_under)
  );

  mz_ec #(
      .LANES(LANES)
  ) u_ec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (adapt_cfg_i),
      .sym_i     (tx_shp_sym),
      .xf_i      (rx_ec_xf),
      .step_i    (nlms_ec_step),
      .echo_o    (ec_rx_echo),
      .count_o   (ec_ctl_count),
      .pass_xf_o (ec_nlms_xf),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(ec_coef_rsp_o)
  );

  mz_nlms u_nlms (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (adapt_cfg_i),
      .sym_i     (tx_shp_sym),
      .residual_i(rx_nlms_residual),
      .pass_xf_i (ec_nlms_xf),
      .err_i     (tcs_nlms_err),
      .step_o    (nlms_ec_step),
      .status_o  (nlms_ctl_status)
  );

  mz_rx u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (adapt_cfg_i),
      .rx_cfg_i  (rx_cfg_i),
      .adc_i     (adc_rx_rd),
      .echo_i    (ec_rx_echo),
      .sym_i     (tx_shp_sym),
      .dec_i     (tcs_rx_dec),
      .residual_o(rx_nlms_residual),
      .z_o       (rx_tcs_z),
      .xf_o      (rx_ec_xf),
      .phase_o   (pll_phase_o),
      .status_o  (rx_status_o),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(rx_coef_rsp_o)
  );

  mz_tcs u_tcs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_i        (frame_i),
      .ctl_cfg_i      (ctl_cfg_i),
      .adapt_cfg_i    (adapt_cfg_i),
      .rx_cfg_i       (rx_cfg_i),
      .z_i            (rx_tcs_z),
      .dec_o          (tcs_rx_dec),
      .err_o          (tcs_nlms_err),
      .pre_wr_o       (tcs_tx_pre_wr),
      .dfe_export_o   (tcs_tx_dfe_export),
      .status_o       (tcs_status_o),
      .event_o        (tcs_event_o),
      .rx_overrun_o   (tcs_ctl_overrun),
      .payload_valid_o(rx_payload_valid_o),
      .payload_data_o (rx_payload_data_o),
      .payload_bits_o (rx_payload_bits_o),
      .payload_ready_i(rx_payload_ready_i),
      .coef_req_i     (coef_req_i),
      .coef_rsp_o     (tcs_coef_rsp_o)
  );

  // Gather status and events for the control unit
  assign fifo_status_o.dac_started = dac_ctl_started;
  assign fifo_status_o.adc_started = adc_ctl_started;
  assign ec_count_o = ec_ctl_count;
  assign nlms_status_o = nlms_ctl_status;
  assign residual_o = rx_nlms_residual;
  assign err_o = tcs_nlms_err;

  assign ec_ctl_saturation = ec_ctl_count.valid &
                             ((ec_ctl_count.acc_sat != '0) | (ec_ctl_count.coef_sat != '0));

  assign event_o.adc_over = adc_ctl_over;
  assign event_o.adc_under = adc_ctl_under;
  assign event_o.dac_under = dac_ctl_under;
  assign event_o.tx_underrun = tx_ctl_underrun;
  assign event_o.rx_overrun = tcs_ctl_overrun;
  assign event_o.saturation = ec_ctl_saturation;
  assign event_o.ack_sent = tx_ctl_ack_sent;

endmodule
