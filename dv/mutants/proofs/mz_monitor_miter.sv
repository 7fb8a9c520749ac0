// Monitor mutant miter
module mz_monitor_miter
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           in_reset_i,
    input rx_residual_t                   residual_i,
    input tcs_err_t                       err_i,
    input logic                           growth_valid_i,
    input logic         [PM_GROWTH_W-1:0] growth_i,
    input logic                           rx_data_i,
    input logic         [MON_SHIFT_W-1:0] mon_shift_i,
    input logic         [MON_SHIFT_W-1:0] ed_shift_i
);

  // Run one frame timer for both copies
  frame_t frame;
  logic [FRAME_COUNT_W-1:0] frame_count;

  mz_frame_timer u_frame_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_o      (frame),
      .frame_count_o(frame_count)
  );

  // Drive the unchanged and the mutated monitor alike
  mon_t gold_mon;
  mon_t gate_mon;

  mz_monitor u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame),
      .in_reset_i    (in_reset_i),
      .residual_i    (residual_i),
      .err_i         (err_i),
      .growth_valid_i(growth_valid_i),
      .growth_i      (growth_i),
      .rx_data_i     (rx_data_i),
      .mon_shift_i   (mon_shift_i),
      .ed_shift_i    (ed_shift_i),
      .mon_o         (gold_mon)
  );

  mz_monitor_mutant u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame),
      .in_reset_i    (in_reset_i),
      .residual_i    (residual_i),
      .err_i         (err_i),
      .growth_valid_i(growth_valid_i),
      .growth_i      (growth_i),
      .rx_data_i     (rx_data_i),
      .mon_shift_i   (mon_shift_i),
      .ed_shift_i    (ed_shift_i),
      .mon_o         (gate_mon)
  );

  // Compare every monitor in every cycle
  always_comb begin
    assert (gold_mon == gate_mon);
  end

endmodule
