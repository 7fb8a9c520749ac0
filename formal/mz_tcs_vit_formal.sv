// Trellis decoder proof top
module mz_tcs_vit_formal
  import mz_pkg::*;
  import mz_tcs_vit_pkg::*;
#(
    parameter int unsigned PARTS = 1,
    parameter int unsigned PART  = 0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input frame_t   frame_i,
    input logic     clear_i,
    input logic     far_master_i,
    input vit_sym_t sym_i
);

  // Start every trace in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Run the whole decoder on free symbols, slots, rates and clears
  rx_beat_t                   beat;
  logic     [PM_GROWTH_W-1:0] growth;
  logic                       growth_valid;

  mz_tcs_viterbi u_viterbi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame_i),
      .clear_i       (clear_i),
      .far_master_i  (far_master_i),
      .sym_i         (sym_i),
      .beat_o        (beat),
      .growth_o      (growth),
      .growth_valid_o(growth_valid)
  );

  // Tie off the outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{beat, growth, growth_valid};

endmodule

// Check the metrics inside the decoder
bind mz_tcs_vit_formal mz_tcs_pm_spread_props #(
    .PARTS(PARTS),
    .PART (PART)
) u_spread_props (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .bm     (u_viterbi.branch_acs_bm_s2),
    .bm_next(u_viterbi.u_branch.bm_d),
    .pm     (u_viterbi.acs_best_pm_s3)
);
