// Control unit
module mz_ctl
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned LANES     = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // APB
    input  logic                         apb_psel_i,
    input  logic                         apb_penable_i,
    input  logic                         apb_pwrite_i,
    input  addr_t                        apb_paddr_i,
    input  word_t                        apb_pwdata_i,
    input  strb_t                        apb_pstrb_i,
    output word_t                        apb_prdata_o,
    output logic                         apb_pready_o,
    output logic                         apb_pslverr_o,
    output logic                         irq_o,
    // Timing reference
    output ref_pair_t                    pll_ref_pair_o,
    output logic                         pll_ref_hold_o,
    // Pairs
    output frame_t       [NUM_PAIRS-1:0] pair_frame_o,
    output pair_ctl_t    [NUM_PAIRS-1:0] pair_cfg_o,
    output adapt_cfg_t   [NUM_PAIRS-1:0] pair_adapt_cfg_o,
    output rx_cfg_t      [NUM_PAIRS-1:0] pair_rx_cfg_o,
    output coef_req_t    [NUM_PAIRS-1:0] pair_coef_req_o,
    input  coef_rsp_t    [NUM_PAIRS-1:0] pair_tx_coef_rsp_i,
    input  coef_rsp_t    [NUM_PAIRS-1:0] pair_shp_coef_rsp_i,
    input  coef_rsp_t    [NUM_PAIRS-1:0] pair_ec_coef_rsp_i,
    input  coef_rsp_t    [NUM_PAIRS-1:0] pair_rx_coef_rsp_i,
    input  coef_rsp_t    [NUM_PAIRS-1:0] pair_tcs_coef_rsp_i,
    input  tx_status_t   [NUM_PAIRS-1:0] pair_tx_status_i,
    input  shp_status_t  [NUM_PAIRS-1:0] pair_shp_status_i,
    input  fifo_status_t [NUM_PAIRS-1:0] pair_fifo_status_i,
    input  pair_event_t  [NUM_PAIRS-1:0] pair_event_i,
    input  ec_count_t    [NUM_PAIRS-1:0] pair_ec_count_i,
    input  nlms_status_t [NUM_PAIRS-1:0] pair_nlms_status_i,
    input  rx_status_t   [NUM_PAIRS-1:0] pair_rx_status_i,
    input  tcs_status_t  [NUM_PAIRS-1:0] pair_tcs_status_i,
    input  tcs_event_t   [NUM_PAIRS-1:0] pair_tcs_event_i,
    input  rx_residual_t [NUM_PAIRS-1:0] pair_residual_i,
    input  tcs_err_t     [NUM_PAIRS-1:0] pair_err_i
);

  // The control unit takes copy 0 of the frame, pair p copy p + 1
  localparam int unsigned FRAME_COPIES = NUM_PAIRS + 1;

  frame_t      [ FRAME_COPIES-1:0] timer_frames;
  frame_t                          timer_frame;
  logic        [FRAME_COUNT_W-1:0] timer_frame_count;
  reg_req_t                        apb_regs_req;
  reg_rsp_t                        regs_apb_rsp;
  pair_req_t   [    NUM_PAIRS-1:0] regs_pair_req;
  reg_rsp_t    [    NUM_PAIRS-1:0] pair_regs_rsp;
  pair_state_e [    NUM_PAIRS-1:0] pair_regs_state;
  pair_state_e [    NUM_PAIRS-1:0] pair_regs_state_next;
  logic        [    NUM_PAIRS-1:0] pair_regs_irq;
  coef_rsp_t   [    NUM_PAIRS-1:0] pair_coef_rsp;
  role_e                           regs_pair_role;
  rx_cfg_t     [    NUM_PAIRS-1:0] regs_rx_cfg;

  mz_frame_timer #(
      .COPIES(FRAME_COPIES)
  ) u_frame_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_o      (timer_frames),
      .frame_count_o(timer_frame_count)
  );

  assign timer_frame = timer_frames[0];

  mz_apb_slave u_apb_slave (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (apb_psel_i),
      .penable_i(apb_penable_i),
      .pwrite_i (apb_pwrite_i),
      .paddr_i  (apb_paddr_i),
      .pwdata_i (apb_pwdata_i),
      .pstrb_i  (apb_pstrb_i),
      .prdata_o (apb_prdata_o),
      .pready_o (apb_pready_o),
      .pslverr_o(apb_pslverr_o),
      .req_o    (apb_regs_req),
      .rsp_i    (regs_apb_rsp)
  );

  mz_regs #(
      .NUM_PAIRS(NUM_PAIRS),
      .LANES    (LANES)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .boundary_i       (timer_frame.last),
      .frame_count_i    (timer_frame_count),
      .req_i            (apb_regs_req),
      .rsp_o            (regs_apb_rsp),
      .pair_req_o       (regs_pair_req),
      .pair_rsp_i       (pair_regs_rsp),
      .pair_state_i     (pair_regs_state),
      .pair_state_next_i(pair_regs_state_next),
      .pair_irq_i       (pair_regs_irq),
      .role_o           (regs_pair_role),
      .pll_ref_pair_o   (pll_ref_pair_o),
      .pll_ref_hold_o   (pll_ref_hold_o),
      .irq_o            (irq_o)
  );

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_pair
    // Merge the coefficient responses, idle units answer all zero
    assign pair_coef_rsp[p] = pair_tx_coef_rsp_i[p] | pair_shp_coef_rsp_i[p] |
                              pair_ec_coef_rsp_i[p] | pair_rx_coef_rsp_i[p] |
                              pair_tcs_coef_rsp_i[p];

    assign pair_frame_o[p] = timer_frames[p+1];

    mz_pair_regs #(
        .LANES       (LANES),
        .SPACES_BUILT(COEF_SPACES_BUILT)
    ) u_pair_regs (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .frame_i      (timer_frame),
        .role_i       (regs_pair_role),
        .req_i        (regs_pair_req[p]),
        .rsp_o        (pair_regs_rsp[p]),
        .cfg_o        (pair_cfg_o[p]),
        .state_next_o (pair_regs_state_next[p]),
        .coef_req_o   (pair_coef_req_o[p]),
        .coef_rsp_i   (pair_coef_rsp[p]),
        .tx_status_i  (pair_tx_status_i[p]),
        .shp_status_i (pair_shp_status_i[p]),
        .fifo_status_i(pair_fifo_status_i[p]),
        .event_i      (pair_event_i[p]),
        .ec_count_i   (pair_ec_count_i[p]),
        .nlms_status_i(pair_nlms_status_i[p]),
        .rx_status_i  (pair_rx_status_i[p]),
        .tcs_status_i (pair_tcs_status_i[p]),
        .tcs_event_i  (pair_tcs_event_i[p]),
        .residual_i   (pair_residual_i[p]),
        .err_i        (pair_err_i[p]),
        .adapt_cfg_o  (pair_adapt_cfg_o[p]),
        .rx_cfg_o     (regs_rx_cfg[p]),
        .irq_o        (pair_regs_irq[p])
    );

    assign pair_regs_state[p] = pair_cfg_o[p].state;

    // Run the loop integrator on the timing reference alone. The enable can
    // change in any cycle on a master, and the loop copies it in slot 42.
    always_comb begin
      pair_rx_cfg_o[p] = regs_rx_cfg[p];
      pair_rx_cfg_o[p].i_en = regs_rx_cfg[p].i_en & (pll_ref_pair_o == ref_pair_t'(p));
    end
  end

endmodule
