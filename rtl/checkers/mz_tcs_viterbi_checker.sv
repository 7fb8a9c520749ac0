// Trellis decoder checker
module mz_tcs_viterbi_checker
  import mz_pkg::*;
  import mz_tcs_vit_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input frame_t                     frame_i,
    input logic                       clear_i,
    input vit_sym_t                   sym_i,
    input rx_beat_t                   beat_o,
    input logic     [PM_GROWTH_W-1:0] growth_o,
    input logic                       growth_valid_o,
    input logic                       sym_valid_s2_q,
    input logic                       vit_init_s0,
    input bm_t      [    SUBSETS-1:0] branch_acs_bm_s2,
    input pm_t      [ VIT_STATES-1:0] acs_best_pm_s3,
    input logic     [ VIT_STATES-1:0] acs_tb_surv_s3,
    input logic                       best_valid_s4_q,
    input logic                       tb_step_en,
    input tb_step_t                   tb_step
);

  localparam slot_t BEAT_SLOT = slot_t'(45);
  localparam slot_t GROWTH_SLOT = slot_t'(45);
  localparam slot_t TB_START_SLOT = slot_t'(43);
  localparam tb_step_t LAST_STEP = tb_step_t'(TB_DEPTH - 1);
  localparam int unsigned REL_W = PM_W + 3;
  localparam logic [REL_W-1:0] SPREAD_LIMIT = REL_W'(1) << (PM_W - 1);
  localparam int unsigned SETTLE = 4;
  localparam int unsigned COUNT_W = 3;
  localparam int SPREAD_MAX = 5 * BM_MAX;
  localparam int SPREAD_SETTLED = 4 * BM_MAX;

  typedef logic [REL_W-1:0] rel_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [REL_W-1:0] diff_t;

  logic unused_inputs;

  assign unused_inputs = ^{frame_i.last, sym_i.first, sym_i.y};

  // Unwrapped shadow of the metrics, kept relative to the smallest. Its
  // comparisons are exact, so agreeing with it proves the modular ones.
  rel_t [VIT_STATES-1:0] rel_q;
  rel_t [VIT_STATES-1:0] rel_init;
  rel_t [VIT_STATES-1:0] rel_best;
  rel_t [VIT_STATES-1:0] rel_d;
  logic [VIT_STATES-1:0] pick_d;
  logic [VIT_STATES-1:0] pick_q;
  logic [VIT_STATES-1:0] gap_small;
  rel_t                  rel_min;
  rel_t                  growth_q;

  always_comb begin
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      rel_init[s] = (s == 0) ? '0 : REL_W'(PM_INIT_OTHER);
    end
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      vit_state_t next;
      vit_state_t pred0;
      vit_state_t pred1;
      rel_t       cand0;
      rel_t       cand1;
      next = vit_state_t'(s);
      pred0 = {next[2], 1'b0, next[0] ^ next[3], next[3]};
      pred1 = {next[2], 1'b1, next[0] ^ next[3], next[3]};
      cand0 = rel_q[pred0] + REL_W'(branch_acs_bm_s2[{next[1], next[3]}]);
      cand1 = rel_q[pred1] + REL_W'(branch_acs_bm_s2[{~next[1], next[3]}]);
      pick_d[s] = cand1 < cand0;
      rel_best[s] = pick_d[s] ? cand1 : cand0;
      gap_small[s] = ((cand1 > cand0) ? cand1 - cand0 : cand0 - cand1) < SPREAD_LIMIT;
    end
    rel_min = rel_best[0];
    for (int unsigned s = 1; s < VIT_STATES; s++) begin
      if (rel_best[s] < rel_min) rel_min = rel_best[s];
    end
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      rel_d[s] = rel_best[s] - rel_min;
    end
  end

  // Synchronous reset, so that the assertions and a proof start from it
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      rel_q    <= rel_init;
      pick_q   <= '0;
      growth_q <= '0;
    end else if (vit_init_s0) begin
      rel_q <= rel_init;
    end else if (sym_valid_s2_q) begin
      rel_q    <= rel_d;
      pick_q   <= pick_d;
      growth_q <= rel_min;
    end
  end

  // Count the symbols since the metrics were loaded, up to SETTLE
  count_t settle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || vit_init_s0) begin
      settle_q <= '0;
    end else if (sym_valid_s2_q && settle_q < count_t'(SETTLE)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Steps since the traceback started
  tb_step_t steps_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      steps_q <= '0;
    end else if (best_valid_s4_q) begin
      steps_q <= '0;
    end else if (tb_step_en) begin
      steps_q <= steps_q + 1'b1;
    end
  end

  // Formal form, one clocked expression each
  logic  spread_ok;
  logic  tracks_ok;
  logic  surv_ok;
  logic  gap_ok;
  logic  beat_slot_ok;
  logic  beat_high_ok;
  logic  steps_ok;
  beat_t beat_high;

  pm_t   pm_gap;
  pm_t   rel_gap;

  always_comb begin
    pm_gap    = '0;
    rel_gap   = '0;
    spread_ok = 1'b1;
    tracks_ok = 1'b1;
    for (int unsigned s = 0; s < VIT_STATES; s++) begin
      if (rel_q[s] >= SPREAD_LIMIT) spread_ok = 1'b0;
      pm_gap  = acs_best_pm_s3[s] - acs_best_pm_s3[0];
      rel_gap = pm_t'(rel_q[s] - rel_q[0]);
      if (pm_gap != rel_gap) tracks_ok = 1'b0;
    end
  end

  // Bound every difference of two metrics, taken modulo 2^17 as a signed
  // number, in both signs, because 2^16 reads as -2^16 either way
  logic spread_bound_ok;
  logic spread_settled_ok;

  always_comb begin
    spread_bound_ok   = 1'b1;
    spread_settled_ok = 1'b1;
    for (int unsigned a = 0; a < VIT_STATES; a++) begin
      for (int unsigned b = 0; b < VIT_STATES; b++) begin
        pm_t   gap;
        diff_t diff;
        gap  = acs_best_pm_s3[a] - acs_best_pm_s3[b];
        diff = diff_t'($signed(gap));
        if (diff > diff_t'(SPREAD_MAX) || diff < -diff_t'(SPREAD_MAX)) spread_bound_ok = 1'b0;
        if (diff > diff_t'(SPREAD_SETTLED) || diff < -diff_t'(SPREAD_SETTLED))
          spread_settled_ok = 1'b0;
      end
    end
  end

  logic sym_rate_ok;
  logic beat_rate_ok;
  logic bm_ok;

  assign sym_rate_ok  = (sym_i.bits >= bits_t'(MIN_BITS)) && (sym_i.bits <= bits_t'(MAX_BITS));
  assign beat_rate_ok = (beat_o.bits >= bits_t'(MIN_BITS)) && (beat_o.bits <= bits_t'(MAX_BITS));

  always_comb begin
    bm_ok = 1'b1;
    for (int unsigned j = 0; j < SUBSETS; j++) begin
      if (branch_acs_bm_s2[j] > bm_t'(BM_MAX)) bm_ok = 1'b0;
    end
  end

  assign surv_ok      = acs_tb_surv_s3 == pick_q;
  assign gap_ok       = !sym_valid_s2_q || (&gap_small);
  assign beat_high    = beat_o.data >> beat_o.bits;
  assign beat_slot_ok = !beat_o.valid || (frame_i.slot == BEAT_SLOT);
  assign beat_high_ok = !beat_o.valid || (beat_high == '0);
  assign steps_ok     = !tb_step_en || ((tb_step == steps_q) && (tb_step <= LAST_STEP));

  f_metric_spread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spread_ok);

  f_metric_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracks_ok);

  f_survivor_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) surv_ok);

  f_candidate_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gap_ok);

  f_beat_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_slot_ok);

  f_beat_high_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_high_ok);

  f_tb_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steps_ok);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Slicer input
  a_sym_slot :
  assert property (sym_i.valid && !clear_i |-> frame_i.slot == VIT_SYM_SLOT)
  else $error("symbol outside slot 39");

  a_sym_rate :
  assert property (sym_i.valid |-> sym_rate_ok)
  else $error("symbol rate out of range");

  // Metrics
  a_metric_spread :
  assert property (spread_ok)
  else $error("path metric spread of 2^16 or more");

  a_metric_spread_bound :
  assert property (spread_bound_ok)
  else $error("path metric spread above 5 * 8128");

  a_metric_spread_settled :
  assert property (settle_q == count_t'(SETTLE) |-> spread_settled_ok)
  else $error("path metric spread above 4 * 8128 after the fourth symbol");

  a_metric_tracks :
  assert property (tracks_ok)
  else $error("path metrics differ from the unwrapped ones");

  a_survivor_exact :
  assert property (surv_ok)
  else $error("survivor differs from the unwrapped comparison");

  a_candidate_gap :
  assert property (gap_ok)
  else $error("candidates 2^16 or more apart");

  a_bm_bound :
  assert property (sym_valid_s2_q |-> bm_ok)
  else $error("branch metric above 8128");

  // Traceback
  a_tb_start_slot :
  assert property (best_valid_s4_q |-> frame_i.slot == TB_START_SLOT)
  else $error("traceback started outside slot 43");

  a_tb_depth :
  assert property (disable iff (!rst_ni || clear_i)
                   best_valid_s4_q |-> ##TB_DEPTH (tb_step_en && tb_step == LAST_STEP))
  else $error("traceback did not take 48 steps");

  a_tb_steps :
  assert property (steps_ok)
  else $error("traceback step count wrong");

  a_tb_run :
  assert property (disable iff (!rst_ni || clear_i) best_valid_s4_q |=> tb_step_en && tb_step == '0)
  else $error("traceback did not start");

  // Beats and growth
  a_beat_slot :
  assert property (beat_slot_ok)
  else $error("beat outside slot 45");

  a_beat_high_zero :
  assert property (beat_high_ok)
  else $error("beat bits above b not zero");

  a_beat_rate :
  assert property (beat_o.valid |-> beat_rate_ok)
  else $error("beat rate out of range");

  a_growth_slot :
  assert property (growth_valid_o |-> frame_i.slot == GROWTH_SLOT)
  else $error("growth outside slot 45");

  a_growth_exact :
  assert property (growth_valid_o |-> REL_W'(growth_o) == growth_q && growth_q <= REL_W'(BM_MAX))
  else $error("growth differs from the best metric step");

  a_clear_quiet :
  assert property (clear_i |=> !beat_o.valid && !growth_valid_o && !tb_step_en)
  else $error("decoder active after clear");

  a_known :
  assert property (!$isunknown({beat_o.valid, growth_valid_o, tb_step_en}))
  else $error("unknown control output");

endmodule
