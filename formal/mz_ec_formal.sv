// Echo canceller schedule proof top
module mz_ec_formal
  import mz_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input pair_ctl_t                 ctl_cfg_i,
    input adapt_cfg_t                cfg_i,
    input tx_sym_t                   sym_i,
    input rx_xf_t                    xf_i,
    input rx_residual_t              residual_i,
    input tcs_err_t                  err_i,
    input logic         [GAIN_W-1:0] gain_i,
    input delta_t                    delta_i,
    input coef_req_t                 coef_req_i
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

  // Take the load pulses and pass flags from the step control
  nlms_ec_step_t nlms_step;
  nlms_ec_step_t ec_step;
  logic [TX_ON_W-1:0] tx_on;
  logic decision_now;

  mz_nlms_delta u_nlms_delta (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame),
      .in_reset_i    (ctl_cfg_i.in_reset),
      .state_i       (ctl_cfg_i.state),
      .freeze_i      (cfg_i.freeze),
      .guard_i       (cfg_i.guard),
      .snap_ec_i     (cfg_i.snap_ec),
      .sym_on_i      (sym_i.on),
      .gain_i        (gain_i),
      .residual_i    (residual_i),
      .err_i         (err_i),
      .step_o        (nlms_step),
      .decision_now_o(decision_now),
      .tx_on_o       (tx_on)
  );

  // Replace the delta value by a free one, which covers every value the
  // step control can form and keeps its multiplier out of the proof
  always_comb begin
    ec_step = nlms_step;
    ec_step.delta = delta_i;
  end

  ec_echo_t  echo;
  ec_count_t count;
  coef_rsp_t coef_rsp;
  ec_xf_t    pass_xf;

  mz_ec #(
      .LANES(LANES)
  ) u_ec (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .sym_i     (sym_i),
      .xf_i      (xf_i),
      .step_i    (ec_step),
      .echo_o    (echo),
      .count_o   (count),
      .pass_xf_o (pass_xf),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(coef_rsp)
  );

  // Tie off the outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{frame_count, tx_on, decision_now, echo, count, coef_rsp, pass_xf};

endmodule

// Check the schedule inside the canceller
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
