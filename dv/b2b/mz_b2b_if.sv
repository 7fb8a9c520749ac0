// Back-to-back observation points
interface mz_b2b_if
  import mz_pkg::*;
#(
    parameter int unsigned CHIPS = 2,
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic clk_i
);
  wire tx_sym_t      sym     [CHIPS][NUM_PAIRS];
  wire rx_residual_t residual[CHIPS][NUM_PAIRS];
  wire rx_z_t        z       [CHIPS][NUM_PAIRS];
  wire tcs_dec_t     dec     [CHIPS][NUM_PAIRS];
  wire tcs_err_t     err     [CHIPS][NUM_PAIRS];
  wire rx_xf_t       xf      [CHIPS][NUM_PAIRS];
  wire pair_state_e  state   [CHIPS][NUM_PAIRS];
endinterface
