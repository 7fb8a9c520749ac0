// Path metric comparison properties
module mz_tcs_pm_compare_props
  import mz_pkg::*;
  import mz_tcs_vit_pkg::*;
#(
    parameter int unsigned WIDE_W = 18
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      acs_en,
    input logic                                      acs_load,
    input bm_t        [     SUBSETS-1:0]             bm,
    input pm_t        [  VIT_STATES-1:0]             pm,
    input logic       [  VIT_STATES-1:0]             surv,
    input logic       [  VIT_STATES-1:0][WIDE_W-1:0] wide0,
    input logic       [  VIT_STATES-1:0][WIDE_W-1:0] wide1,
    input logic                                      best_en,
    input pm_t        [  VIT_STATES-1:0]             best_pm,
    input logic       [  VIT_STATES-1:0][WIDE_W-1:0] best_wide,
    input vit_state_t [VIT_STATES/2-1:0]             best_half_state
);

  // Metrics whose spread is below 2^16 can be moved by a multiple of 2^17
  // into [0, 2^18), which keeps their residues and their order, so 18 bits
  // cover every unwrapped case
  typedef logic [WIDE_W-1:0] wide_t;

  localparam wide_t SPREAD_LIMIT = wide_t'(1) << (PM_W - 1);

  function automatic wide_t distance(wide_t a, wide_t b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Form the candidates of each state from the trellis
  pm_t [VIT_STATES-1:0] cand0;
  pm_t [VIT_STATES-1:0] cand1;

  always_comb begin
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      vit_state_t next;
      vit_state_t pred0;
      vit_state_t pred1;
      next = vit_state_t'(s);
      pred0 = {next[2], 1'b0, next[0] ^ next[3], next[3]};
      pred1 = {next[2], 1'b1, next[0] ^ next[3], next[3]};
      cand0[s] = pm[pred0] + pm_t'(bm[{next[1], next[3]}]);
      cand1[s] = pm[pred1] + pm_t'(bm[{~next[1], next[3]}]);
    end
  end

  // Tie each candidate to an unwrapped metric, the two of a state closer
  // than 2^16
  always_comb begin
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      if (acs_en) begin
        assume (pm_t'(wide0[s]) == cand0[s]);
        assume (pm_t'(wide1[s]) == cand1[s]);
        assume (distance(wide0[s], wide1[s]) < SPREAD_LIMIT);
      end
    end
  end

  // Keep the unwrapped choice of each state for the next cycle
  logic [VIT_STATES-1:0] pick_d;
  pm_t  [VIT_STATES-1:0] kept_d;
  logic [VIT_STATES-1:0] pick_q;
  pm_t  [VIT_STATES-1:0] kept_q;
  logic                  acs_check_q;

  always_comb begin
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      pick_d[s] = wide1[s] < wide0[s];
      kept_d[s] = pm_t'(pick_d[s] ? wide1[s] : wide0[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acs_check_q <= 1'b0;
      pick_q      <= '0;
      kept_q      <= '0;
    end else begin
      acs_check_q <= acs_en && !acs_load;
      pick_q      <= pick_d;
      kept_q      <= kept_d;
    end
  end

  // Tie the metrics of the best-state search to unwrapped ones, each pair
  // that its first level compares closer than 2^16
  localparam int unsigned HALVES = VIT_STATES / 2;

  always_comb begin
    for (int unsigned i = 0; i < HALVES; i++) begin
      if (best_en) begin
        assume (pm_t'(best_wide[2*i]) == best_pm[2*i]);
        assume (pm_t'(best_wide[2*i+1]) == best_pm[2*i+1]);
        assume (distance(best_wide[2*i], best_wide[2*i+1]) < SPREAD_LIMIT);
      end
    end
  end

  // Keep the right state only when its unwrapped metric is smaller
  logic half_ok;

  always_comb begin
    half_ok = 1'b1;
    for (int unsigned i = 0; i < HALVES; i++) begin
      vit_state_t expected;
      expected = vit_state_t'((best_wide[2*i+1] < best_wide[2*i]) ? 2 * i + 1 : 2 * i);
      if (best_half_state[i] != expected) half_ok = 1'b0;
    end
  end

  f_survivor_unwrapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !acs_check_q || surv == pick_q);

  f_metric_unwrapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !acs_check_q || pm == kept_q);

  f_best_pick_unwrapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !best_en || half_ok);

endmodule
