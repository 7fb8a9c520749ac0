// Path metric comparison proof top
module mz_tcs_pm_formal
  import mz_pkg::*;
  import mz_tcs_vit_pkg::*;
#(
    parameter int unsigned WIDE_W = 18
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              clear_i,
    input logic                              en_i,
    input logic                              init_i,
    input bm_t  [   SUBSETS-1:0]             bm_i,
    input logic [VIT_STATES-1:0][WIDE_W-1:0] wide0_i,
    input logic [VIT_STATES-1:0][WIDE_W-1:0] wide1_i,
    input logic                              best_en_i,
    input pm_t  [VIT_STATES-1:0]             best_pm_i,
    input logic [VIT_STATES-1:0][WIDE_W-1:0] best_wide_i
);

  // Start every trace in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Run the add-compare-select on free branch metrics from any metrics
  pm_t  [VIT_STATES-1:0] pm;
  logic [VIT_STATES-1:0] surv;

  mz_tcs_acs u_acs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .en_i   (en_i),
      .init_i (init_i),
      .bm_i   (bm_i),
      .pm_o   (pm),
      .surv_o (surv)
  );

  // Run the best-state search on free metrics
  vit_state_t                   best_state;
  logic       [PM_GROWTH_W-1:0] growth;

  mz_tcs_vit_best u_best (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .quarter_en_i(best_en_i),
      .best_en_i   (1'b0),
      .growth_en_i (1'b0),
      .first_i     (1'b0),
      .pm_i        (best_pm_i),
      .state_o     (best_state),
      .growth_o    (growth)
  );

  // Read the states kept by the first level of the search
  vit_state_t [VIT_STATES/2-1:0] best_half_state;

  for (genvar i = 0; i < VIT_STATES / 2; i++) begin : g_half
    assign best_half_state[i] = u_best.half[i].state;
  end

  mz_tcs_pm_compare_props #(
      .WIDE_W(WIDE_W)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acs_en         (en_i),
      .acs_load       (clear_i || init_i),
      .bm             (bm_i),
      .pm             (pm),
      .surv           (surv),
      .wide0          (wide0_i),
      .wide1          (wide1_i),
      .best_en        (best_en_i),
      .best_pm        (best_pm_i),
      .best_wide      (best_wide_i),
      .best_half_state(best_half_state)
  );

  // Tie off the outputs that no property reads
  logic unused_growth;

  assign unused_growth = ^{growth, best_state};

endmodule
