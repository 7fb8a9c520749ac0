// Traceback mutant miter
module mz_traceback_miter
  import mz_pkg::*;
  import mz_tcs_vit_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        clear_i,
    input logic                        wr_en_i,
    input logic                        wr_first_i,
    input logic       [VIT_STATES-1:0] wr_surv_i,
    input uncoded_t   [   SUBSETS-1:0] wr_uncoded_i,
    input bits_t                       wr_bits_i,
    input logic                        start_i,
    input vit_state_t                  start_state_i
);

  // Drive the unchanged and the mutated traceback alike
  logic     gold_step_en;
  logic     gate_step_en;
  tb_step_t gold_step;
  tb_step_t gate_step;
  logic     gold_valid;
  logic     gate_valid;
  logic     gold_restart;
  logic     gate_restart;
  beat_t    gold_code;
  beat_t    gate_code;
  bits_t    gold_bits;
  bits_t    gate_bits;

  mz_tcs_traceback u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .wr_en_i      (wr_en_i),
      .wr_first_i   (wr_first_i),
      .wr_surv_i    (wr_surv_i),
      .wr_uncoded_i (wr_uncoded_i),
      .wr_bits_i    (wr_bits_i),
      .start_i      (start_i),
      .start_state_i(start_state_i),
      .step_en_o    (gold_step_en),
      .step_o       (gold_step),
      .dec_valid_o  (gold_valid),
      .dec_restart_o(gold_restart),
      .dec_code_o   (gold_code),
      .dec_bits_o   (gold_bits)
  );

  mz_tcs_traceback_mutant u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .wr_en_i      (wr_en_i),
      .wr_first_i   (wr_first_i),
      .wr_surv_i    (wr_surv_i),
      .wr_uncoded_i (wr_uncoded_i),
      .wr_bits_i    (wr_bits_i),
      .start_i      (start_i),
      .start_state_i(start_state_i),
      .step_en_o    (gate_step_en),
      .step_o       (gate_step),
      .dec_valid_o  (gate_valid),
      .dec_restart_o(gate_restart),
      .dec_code_o   (gate_code),
      .dec_bits_o   (gate_bits)
  );

  // Compare every output in every cycle
  logic same_steps;
  logic same_decisions;

  assign same_steps = (gold_step_en == gate_step_en) && (gold_step == gate_step);
  assign same_decisions = (gold_valid == gate_valid) && (gold_restart == gate_restart) &&
      (gold_code == gate_code) && (gold_bits == gate_bits);

  always_comb begin
    assert (same_steps && same_decisions);
  end

endmodule
