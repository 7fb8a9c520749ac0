// Path metric spread properties
module mz_tcs_pm_spread_props
  import mz_pkg::*;
  import mz_tcs_vit_pkg::*;
#(
    parameter int unsigned PARTS = 1,
    parameter int unsigned PART  = 0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input bm_t  [   SUBSETS-1:0] bm,
    input bm_t  [   SUBSETS-1:0] bm_next,
    input pm_t  [VIT_STATES-1:0] pm
);

  localparam int unsigned SETTLE = 4;
  localparam int unsigned DIFF_W = PM_W + 3;
  localparam int unsigned BOUND_W = 4;
  localparam int BM_SCALE = BM_MAX;
  localparam int SPREAD_MAX = 5 * BM_MAX;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [BOUND_W-1:0] bound_t;
  typedef bound_t [VIT_STATES-1:0][VIT_STATES-1:0] pair_bound_t;

  function automatic vit_state_t pred(vit_state_t next, logic s2);
    return {next[2], s2, next[0] ^ next[3], next[3]};
  endfunction

  // Bound PM(a) - PM(b) in units of BM_MAX, from the metrics of symbol 0 on.
  // A branch into a costs at most BM_MAX and the branch kept by b costs
  // nothing, so one symbol makes the bound of a pair one more than that of
  // the best predecessor of a against the worst predecessor of b. Keep the
  // largest bound of each pair. The bounds repeat from the fifth symbol,
  // because every state reaches every state in four steps.
  function automatic pair_bound_t pair_bounds();
    pair_bound_t bound;
    pair_bound_t next;
    pair_bound_t largest;
    for (int unsigned a = 0; a < VIT_STATES; a++) begin
      for (int unsigned b = 0; b < VIT_STATES; b++) begin
        bound[a][b] = bound_t'(((a == 0) ? 0 : 2) - ((b == 0) ? 0 : 2));
      end
    end
    largest = bound;
    for (int unsigned c = 0; c <= SETTLE; c++) begin
      for (int unsigned a = 0; a < VIT_STATES; a++) begin
        for (int unsigned b = 0; b < VIT_STATES; b++) begin
          bound_t worst;
          worst = '1 << (BOUND_W - 1);
          for (int unsigned q = 0; q < 2; q++) begin
            bound_t best;
            best = ~('1 << (BOUND_W - 1));
            for (int unsigned p = 0; p < 2; p++) begin
              bound_t step;
              step = bound[pred(vit_state_t'(a), p[0])][pred(vit_state_t'(b), q[0])];
              if (step < best) best = step;
            end
            if (best > worst) worst = best;
          end
          next[a][b] = (a == b) ? '0 : worst + bound_t'(1);
          if (next[a][b] > largest[a][b]) largest[a][b] = next[a][b];
        end
      end
      bound = next;
    end
    return largest;
  endfunction

  localparam pair_bound_t PAIR_BOUND = pair_bounds();

  // Take each difference modulo 2^17 as a signed number. Both signs are
  // bounded, because a pair exactly 2^16 apart reads as -2^16 either way.
  diff_t [VIT_STATES-1:0][VIT_STATES-1:0] diff;

  always_comb begin
    for (int unsigned a = 0; a < VIT_STATES; a++) begin
      for (int unsigned b = 0; b < VIT_STATES; b++) begin
        pm_t gap;
        gap = pm[a] - pm[b];
        diff[a][b] = diff_t'($signed(gap));
      end
    end
  end

  // Check every pair once, in both signs, and note which belong to this
  // part. Pair k of the pairs a < b belongs to part k mod PARTS.
  logic pairs_ok;
  logic part_ok;
  logic spread_ok;

  always_comb begin
    int unsigned k;
    k         = 0;
    pairs_ok  = 1'b1;
    part_ok   = 1'b1;
    spread_ok = 1'b1;
    for (int unsigned a = 0; a < VIT_STATES; a++) begin
      for (int unsigned b = a + 1; b < VIT_STATES; b++) begin
        logic pair_ok;
        pair_ok = diff[a][b] <= diff_t'(int'(PAIR_BOUND[a][b]) * BM_SCALE) &&
            diff[a][b] >= -diff_t'(int'(PAIR_BOUND[b][a]) * BM_SCALE);
        if (!pair_ok) pairs_ok = 1'b0;
        if (k % PARTS == PART) begin
          if (!pair_ok) part_ok = 1'b0;
          if (diff[a][b] > diff_t'(SPREAD_MAX) || diff[a][b] < -diff_t'(SPREAD_MAX))
            spread_ok = 1'b0;
        end
        k++;
      end
    end
  end

  // Bound the branch metrics in the register and at its input
  logic bm_ok;

  always_comb begin
    bm_ok = 1'b1;
    for (int unsigned j = 0; j < SUBSETS; j++) begin
      if (bm[j] > bm_t'(BM_MAX) || bm_next[j] > bm_t'(BM_MAX)) bm_ok = 1'b0;
    end
  end

  // Assume every pair held in the cycle before. Each part then proves its
  // pairs from all of them, and the parts together prove every pair, since
  // the first pair to fail would be caught by its own part.
  logic pairs_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_ok_q <= 1'b1;
    end else begin
      pairs_ok_q <= pairs_ok;
    end
  end

  // Check the values of this cycle
  always_comb begin
    if (rst_ni) begin
      assume (pairs_ok_q);
      f_bm_bound : assert (bm_ok);
      f_pm_pairs : assert (part_ok);
      f_pm_spread : assert (spread_ok);
    end
  end

endmodule
