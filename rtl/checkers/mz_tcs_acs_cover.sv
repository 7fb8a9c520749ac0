// Path metric cover points
module mz_tcs_acs_cover
  import mz_tcs_vit_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  en_i,
    input logic                  init_i,
    input bm_t  [   SUBSETS-1:0] bm_i,
    input pm_t  [VIT_STATES-1:0] pm_o
);

  localparam int unsigned S2_BIT = 2;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Find candidates that tie in an add-compare-select
  logic tie;

  always_comb begin
    tie = 1'b0;
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      vit_state_t next;
      vit_state_t pred0;
      vit_state_t pred1;
      subset_t    subset0;
      subset_t    subset1;
      pm_t        cand0;
      pm_t        cand1;
      next    = vit_state_t'(s);
      pred0   = {next[2], 1'b0, next[0] ^ next[3], next[3]};
      pred1   = pred0 | vit_state_t'(1 << S2_BIT);
      subset0 = {next[1], next[3]};
      subset1 = {~next[1], next[3]};
      cand0   = pm_o[pred0] + pm_t'(bm_i[subset0]);
      cand1   = pm_o[pred1] + pm_t'(bm_i[subset1]);
      if (cand0 == cand1) tie = 1'b1;
    end
  end

  c_tied_select :
  cover property (en_i && !clear_i && !init_i && tie);

  // Metrics pass 2^17 and wrap
  c_metric_wrap :
  cover property (en_i && !clear_i && !init_i && pm_o[0][PM_W-1] ##1 !pm_o[0][PM_W-1]);

endmodule
