// Receiver front end mutant miter
module mz_rx_miter
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input pair_ctl_t                ctl_cfg_i,
    input adapt_cfg_t               cfg_i,
    input adc_rd_t                  adc_i,
    input ec_echo_t                 echo_i,
    input pair_state_e              state_i,
    input logic                     in_reset_i,
    input logic        [GAIN_W-1:0] gain_i,
    input logic                     sym_on_i,
    input tcs_err_t                 err_i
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

  // Drive the unchanged and the mutated front end alike
  rx_residual_t gold_residual;
  rx_residual_t gate_residual;

  mz_rx_front u_gold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .adc_i     (adc_i),
      .echo_i    (echo_i),
      .residual_o(gold_residual)
  );

  mz_rx_front_mutant u_gate (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .adc_i     (adc_i),
      .echo_i    (echo_i),
      .residual_o(gate_residual)
  );

  // Feed each residual stream to its own copy of the step control that reads it
  nlms_ec_step_t               gold_step;
  nlms_ec_step_t               gate_step;
  logic          [TX_ON_W-1:0] gold_tx_on;
  logic          [TX_ON_W-1:0] gate_tx_on;
  logic                        gold_decision_now;
  logic                        gate_decision_now;

  mz_nlms_delta u_gold_delta (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame),
      .in_reset_i    (in_reset_i),
      .state_i       (state_i),
      .freeze_i      (cfg_i.freeze),
      .guard_i       (cfg_i.guard),
      .snap_ec_i     (cfg_i.snap_ec),
      .sym_on_i      (sym_on_i),
      .gain_i        (gain_i),
      .residual_i    (gold_residual),
      .err_i         (err_i),
      .step_o        (gold_step),
      .decision_now_o(gold_decision_now),
      .tx_on_o       (gold_tx_on)
  );

  mz_nlms_delta u_gate_delta (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame),
      .in_reset_i    (in_reset_i),
      .state_i       (state_i),
      .freeze_i      (cfg_i.freeze),
      .guard_i       (cfg_i.guard),
      .snap_ec_i     (cfg_i.snap_ec),
      .sym_on_i      (sym_on_i),
      .gain_i        (gain_i),
      .residual_i    (gate_residual),
      .err_i         (err_i),
      .step_o        (gate_step),
      .decision_now_o(gate_decision_now),
      .tx_on_o       (gate_tx_on)
  );

  // Compare the residual port but its residual field in every cycle, and the
  // step control, the only reader of that field, in every cycle
  logic same_port;
  logic same_step;

  assign same_port = (gold_residual.valid == gate_residual.valid) &&
      (gold_residual.phase == gate_residual.phase) && (gold_residual.dg == gate_residual.dg);
  assign same_step = (gold_step == gate_step) && (gold_tx_on == gate_tx_on) &&
      (gold_decision_now == gate_decision_now);

  always_comb begin
    assert (same_port && same_step);
  end

endmodule
