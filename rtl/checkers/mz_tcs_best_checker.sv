// Best state checker
module mz_tcs_best_checker
  import mz_pkg::*;
  import mz_tcs_vit_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        clear_i,
    input logic                        quarter_en_i,
    input pm_t        [VIT_STATES-1:0] pm_i,
    input vit_state_t                  state_o
);

  // Keep the metrics that the search took
  pm_t  [VIT_STATES-1:0] pm_q;
  logic                  check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_q    <= '0;
      check_q <= 1'b0;
    end else begin
      check_q <= quarter_en_i && !clear_i;
      if (quarter_en_i) pm_q <= pm_i;
    end
  end

  // No metric lies below the chosen one modulo 2^17, and none of a lower
  // state equals it
  logic best_ok;
  pm_t  chosen;

  assign chosen = pm_q[state_o];

  always_comb begin
    best_ok = 1'b1;
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      pm_t gap;
      gap = pm_q[s] - chosen;
      if (gap[PM_W-1]) best_ok = 1'b0;
      if (gap == '0 && vit_state_t'(s) < state_o) best_ok = 1'b0;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_best_smallest :
  assert property (check_q |-> best_ok)
  else $error("best state is not the smallest metric");

endmodule
