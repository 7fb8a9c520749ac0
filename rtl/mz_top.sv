// Musanze-EC top level
module mz_top
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned LANES     = 16
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // APB
    input  logic                                apb_psel_i,
    input  logic                                apb_penable_i,
    input  logic                                apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0]               apb_paddr_i,
    input  logic [    DATA_W-1:0]               apb_pwdata_i,
    input  logic [APB_STRB_W-1:0]               apb_pstrb_i,
    input  logic [APB_PROT_W-1:0]               apb_pprot_i,
    output logic [    DATA_W-1:0]               apb_prdata_o,
    output logic                                apb_pready_o,
    output logic                                apb_pslverr_o,
    output logic                                irq_o,
    // Converters
    input  logic [ NUM_PAIRS-1:0]               dac_strobe_i,
    output logic [ NUM_PAIRS-1:0][SAMPLE_W-1:0] dac_data_o,
    input  logic [ NUM_PAIRS-1:0]               adc_strobe_i,
    input  logic [ NUM_PAIRS-1:0][SAMPLE_W-1:0] adc_data_i,
    output logic [ NUM_PAIRS-1:0][ PHASE_W-1:0] pll_phase_o,
    output logic [REF_PAIR_W-1:0]               pll_ref_pair_o,
    output logic                                pll_ref_hold_o,
    // Payload
    input  logic [ NUM_PAIRS-1:0]               tx_payload_valid_i,
    input  logic [ NUM_PAIRS-1:0][  BEAT_W-1:0] tx_payload_data_i,
    output logic [ NUM_PAIRS-1:0]               tx_payload_ready_o,
    output logic [ NUM_PAIRS-1:0][  BITS_W-1:0] tx_payload_bits_o,
    output logic [ NUM_PAIRS-1:0]               rx_payload_valid_o,
    output logic [ NUM_PAIRS-1:0][  BEAT_W-1:0] rx_payload_data_o,
    output logic [ NUM_PAIRS-1:0][  BITS_W-1:0] rx_payload_bits_o,
    input  logic [ NUM_PAIRS-1:0]               rx_payload_ready_i
);

  frame_t       [NUM_PAIRS-1:0] ctl_pair_frame;
  pair_ctl_t    [NUM_PAIRS-1:0] ctl_pair_cfg;
  adapt_cfg_t   [NUM_PAIRS-1:0] ctl_pair_adapt_cfg;
  rx_cfg_t      [NUM_PAIRS-1:0] ctl_pair_rx_cfg;
  coef_req_t    [NUM_PAIRS-1:0] ctl_pair_coef_req;
  coef_rsp_t    [NUM_PAIRS-1:0] tx_ctl_coef_rsp;
  coef_rsp_t    [NUM_PAIRS-1:0] shp_ctl_coef_rsp;
  coef_rsp_t    [NUM_PAIRS-1:0] ec_ctl_coef_rsp;
  coef_rsp_t    [NUM_PAIRS-1:0] rx_ctl_coef_rsp;
  coef_rsp_t    [NUM_PAIRS-1:0] tcs_ctl_coef_rsp;
  rx_status_t   [NUM_PAIRS-1:0] rx_ctl_status;
  tcs_status_t  [NUM_PAIRS-1:0] tcs_ctl_status;
  tcs_event_t   [NUM_PAIRS-1:0] tcs_ctl_event;
  rx_residual_t [NUM_PAIRS-1:0] rx_ctl_residual;
  tcs_err_t     [NUM_PAIRS-1:0] tcs_ctl_err;
  tx_status_t   [NUM_PAIRS-1:0] tx_ctl_status;
  shp_status_t  [NUM_PAIRS-1:0] shp_ctl_status;
  fifo_status_t [NUM_PAIRS-1:0] fifo_ctl_status;
  ec_count_t    [NUM_PAIRS-1:0] ec_ctl_count;
  nlms_status_t [NUM_PAIRS-1:0] nlms_ctl_status;
  pair_event_t  [NUM_PAIRS-1:0] pair_ctl_event;
  logic                         unused_prot;

  // Ignore the APB protection bits
  assign unused_prot = ^apb_pprot_i;

  mz_ctl #(
      .NUM_PAIRS(NUM_PAIRS),
      .LANES    (LANES)
  ) u_ctl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_pstrb_i         (apb_pstrb_i),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .irq_o               (irq_o),
      .pll_ref_pair_o      (pll_ref_pair_o),
      .pll_ref_hold_o      (pll_ref_hold_o),
      .pair_frame_o        (ctl_pair_frame),
      .pair_cfg_o          (ctl_pair_cfg),
      .pair_adapt_cfg_o    (ctl_pair_adapt_cfg),
      .pair_rx_cfg_o       (ctl_pair_rx_cfg),
      .pair_coef_req_o     (ctl_pair_coef_req),
      .pair_tx_coef_rsp_i  (tx_ctl_coef_rsp),
      .pair_shp_coef_rsp_i (shp_ctl_coef_rsp),
      .pair_ec_coef_rsp_i  (ec_ctl_coef_rsp),
      .pair_rx_coef_rsp_i  (rx_ctl_coef_rsp),
      .pair_tcs_coef_rsp_i (tcs_ctl_coef_rsp),
      .pair_tx_status_i    (tx_ctl_status),
      .pair_shp_status_i   (shp_ctl_status),
      .pair_fifo_status_i  (fifo_ctl_status),
      .pair_event_i        (pair_ctl_event),
      .pair_ec_count_i     (ec_ctl_count),
      .pair_nlms_status_i  (nlms_ctl_status),
      .pair_rx_status_i    (rx_ctl_status),
      .pair_tcs_status_i   (tcs_ctl_status),
      .pair_tcs_event_i    (tcs_ctl_event),
      .pair_residual_i     (rx_ctl_residual),
      .pair_err_i          (tcs_ctl_err)
  );

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_pair
    mz_pair #(
        .LANES(LANES)
    ) u_pair (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .frame_i           (ctl_pair_frame[p]),
        .ctl_cfg_i         (ctl_pair_cfg[p]),
        .adapt_cfg_i       (ctl_pair_adapt_cfg[p]),
        .rx_cfg_i          (ctl_pair_rx_cfg[p]),
        .coef_req_i        (ctl_pair_coef_req[p]),
        .tx_coef_rsp_o     (tx_ctl_coef_rsp[p]),
        .shp_coef_rsp_o    (shp_ctl_coef_rsp[p]),
        .ec_coef_rsp_o     (ec_ctl_coef_rsp[p]),
        .rx_coef_rsp_o     (rx_ctl_coef_rsp[p]),
        .tcs_coef_rsp_o    (tcs_ctl_coef_rsp[p]),
        .tx_status_o       (tx_ctl_status[p]),
        .shp_status_o      (shp_ctl_status[p]),
        .fifo_status_o     (fifo_ctl_status[p]),
        .ec_count_o        (ec_ctl_count[p]),
        .nlms_status_o     (nlms_ctl_status[p]),
        .rx_status_o       (rx_ctl_status[p]),
        .tcs_status_o      (tcs_ctl_status[p]),
        .tcs_event_o       (tcs_ctl_event[p]),
        .residual_o        (rx_ctl_residual[p]),
        .err_o             (tcs_ctl_err[p]),
        .event_o           (pair_ctl_event[p]),
        .payload_valid_i   (tx_payload_valid_i[p]),
        .payload_data_i    (tx_payload_data_i[p]),
        .payload_ready_o   (tx_payload_ready_o[p]),
        .payload_bits_o    (tx_payload_bits_o[p]),
        .rx_payload_valid_o(rx_payload_valid_o[p]),
        .rx_payload_data_o (rx_payload_data_o[p]),
        .rx_payload_bits_o (rx_payload_bits_o[p]),
        .rx_payload_ready_i(rx_payload_ready_i[p]),
        .dac_strobe_i      (dac_strobe_i[p]),
        .dac_data_o        (dac_data_o[p]),
        .adc_strobe_i      (adc_strobe_i[p]),
        .adc_data_i        (adc_data_i[p]),
        .pll_phase_o       (pll_phase_o[p])
    );
  end

endmodule
