// Best state cover points
module mz_tcs_best_cover
  import mz_tcs_vit_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  quarter_en_i,
    input pm_t  [VIT_STATES-1:0] pm_i
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Count the states that hold the smallest metric modulo 2^17
  logic [VIT_STATE_W:0] smallest;

  always_comb begin
    smallest = '0;
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      logic least;
      least = 1'b1;
      for (int unsigned t = 0; t < VIT_STATES; t++) begin
        pm_t gap;
        gap = pm_i[t] - pm_i[s];
        if (gap[PM_W-1]) least = 1'b0;
      end
      smallest = smallest + (VIT_STATE_W + 1)'(least);
    end
  end

  c_tied_best :
  cover property (quarter_en_i && !clear_i && smallest > 1);

endmodule
