// Testbench interface of mz_top
interface mz_tb_if
  import mz_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic clk_i
);
  logic                                             rst_ni;
  logic                                             apb_psel_i;
  logic                                             apb_penable_i;
  logic                                             apb_pwrite_i;
  logic               [         15:0]               apb_paddr_i;
  logic               [         31:0]               apb_pwdata_i;
  logic               [          3:0]               apb_pstrb_i;
  logic               [          2:0]               apb_pprot_i;
  logic               [         31:0]               apb_prdata_o;
  logic                                             apb_pready_o;
  logic                                             apb_pslverr_o;
  logic                                             irq_o;
  logic               [NUM_PAIRS-1:0]               dac_strobe_i;
  logic               [NUM_PAIRS-1:0][SAMPLE_W-1:0] dac_data_o;
  logic               [NUM_PAIRS-1:0]               adc_strobe_i;
  logic               [NUM_PAIRS-1:0][SAMPLE_W-1:0] adc_data_i;
  logic               [NUM_PAIRS-1:0][ PHASE_W-1:0] pll_phase_o;
  logic               [          1:0]               pll_ref_pair_o;
  logic                                             pll_ref_hold_o;
  logic               [NUM_PAIRS-1:0]               tx_payload_valid_i;
  logic               [NUM_PAIRS-1:0][  BEAT_W-1:0] tx_payload_data_i;
  logic               [NUM_PAIRS-1:0]               tx_payload_ready_o;
  logic               [NUM_PAIRS-1:0][  BITS_W-1:0] tx_payload_bits_o;
  logic               [NUM_PAIRS-1:0]               rx_payload_valid_o;
  logic               [NUM_PAIRS-1:0][  BEAT_W-1:0] rx_payload_data_o;
  logic               [NUM_PAIRS-1:0][  BITS_W-1:0] rx_payload_bits_o;
  logic               [NUM_PAIRS-1:0]               rx_payload_ready_i;

  // Observation points inside each pair
  wire tx_sym_t                                     obs_sym            [NUM_PAIRS];
  wire ec_echo_t                                    obs_echo           [NUM_PAIRS];
  wire rx_residual_t                                obs_residual       [NUM_PAIRS];
  wire nlms_ec_step_t                               obs_step           [NUM_PAIRS];
  wire ec_count_t                                   obs_count          [NUM_PAIRS];
  wire nlms_status_t                                obs_status         [NUM_PAIRS];
  wire rx_z_t                                       obs_z              [NUM_PAIRS];
  wire tcs_dec_t                                    obs_dec            [NUM_PAIRS];
  wire tcs_err_t                                    obs_err            [NUM_PAIRS];
  wire rx_xf_t                                      obs_xf             [NUM_PAIRS];
  wire pre_wr_t                                     obs_pre_wr         [NUM_PAIRS];
  wire pre_coef_t     [ DFE_TAPS-1:0]               obs_dfe_export     [NUM_PAIRS];
  wire tcs_status_t                                 obs_tcs_status     [NUM_PAIRS];
  wire tcs_event_t                                  obs_tcs_event      [NUM_PAIRS];
  wire pair_state_e                                 obs_state          [NUM_PAIRS];
endinterface
