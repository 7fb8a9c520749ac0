// Feedback equalizer
module mz_tcs_dfe
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  frame_t                     frame_i,
    input  logic                       clear_i,
    input  logic      [MU_SHIFT_W-1:0] mu_shift_i,
    input  logic                       snap_i,
    input  tcs_bit_t                   dec_i,
    input  err_t                       e_i,
    input  logic                       adapt_i,
    input  logic                       ffe_on_i,
    output dfe_fb_t                    feedback_o,
    output pre_coef_t [  DFE_TAPS-1:0] export_o,
    input  coef_req_t                  coef_req_i,
    output coef_rsp_t                  coef_rsp_o
);

  localparam dfe_coef_t COEF_MAX = {1'b0, {(DFE_COEF_W - 1) {1'b1}}};
  localparam dfe_coef_t COEF_MIN = {1'b1, {(DFE_COEF_W - 1) {1'b0}}};
  localparam pre_coef_t EXPORT_MAX = {1'b0, {(PRE_COEF_W - 1) {1'b1}}};
  localparam int unsigned STEP_WIDE_W = ERR_W + DFE_ERR_SHIFT + 2;
  localparam dfe_sum_t SUM_HALF = dfe_sum_t'(1 << (DFE_SUM_SHIFT - 1));
  localparam int unsigned LOW_W = 16;
  localparam logic [DFE_GROUP_W-1:0] LAST_GROUP = DFE_GROUP_W'(DFE_GROUPS - 1);
  localparam logic [DFE_SUM_GROUP_W-1:0] LAST_SUM_GROUP = DFE_SUM_GROUP_W'(DFE_SUM_GROUPS - 1);

  typedef logic signed [DFE_COEF_W:0] coef_wide_t;
  typedef logic signed [STEP_WIDE_W-1:0] step_wide_t;
  typedef logic [$clog2(DFE_SUM_LANES+1)-1:0] neg_count_t;
  typedef logic [LOW_W-1:DFE_SUM_SHIFT] low_t;
  typedef logic [DFE_SUM_W-LOW_W-1:0] high_t;
  typedef dfe_sum_t [1:0] row_pair_t;

  // Compress three rows into a sum and a carry row
  function automatic row_pair_t compress(dfe_sum_t x, dfe_sum_t y, dfe_sum_t z);
    compress[0] = x ^ y ^ z;
    compress[1] = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic dfe_coef_t step_coef(dfe_coef_t coef, dfe_step_t step);
    coef_wide_t total;
    total = coef_wide_t'(coef) + coef_wide_t'(step);
    if (total > coef_wide_t'(COEF_MAX)) begin
      return COEF_MAX;
    end else if (total < coef_wide_t'(COEF_MIN)) begin
      return COEF_MIN;
    end
    return dfe_coef_t'(total);
  endfunction

  // Only the positive end can overflow, since the rounding adds
  function automatic pre_coef_t round_export(dfe_coef_t coef);
    pre_coef_t upper;
    upper = coef[DFE_COEF_W-1:EXPORT_SHIFT];
    if (coef[EXPORT_SHIFT-1] && (upper == EXPORT_MAX)) begin
      return EXPORT_MAX;
    end
    return upper + pre_coef_t'(coef[EXPORT_SHIFT-1]);
  endfunction

  // Start the sum in the slot before DFE_SUM_SLOT, so that its first group
  // of taps is read in DFE_SUM_SLOT. The strobe is decoded one slot ahead.
  logic dfe_sum_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_sum_start_q <= 1'b0;
    end else begin
      dfe_sum_start_q <= (frame_i.slot == DFE_SUM_SLOT - slot_t'(2));
    end
  end

  // Shift each decision in, newest at bit 0
  logic [DFE_HIST-1:0] dfe_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_hist_q <= '0;
    end else if (clear_i) begin
      dfe_hist_q <= '0;
    end else if (dec_i.valid) begin
      dfe_hist_q <= {dfe_hist_q[DFE_HIST-2:0], dec_i.plus};
    end
  end

  // Form D_b from e(n) in slots 40 and 41, and decide on the update in
  // frame n
  step_wide_t step_scaled;
  step_wide_t step_half;
  step_wide_t step_shifted;
  step_wide_t dfe_step_sum_q;
  logic       dfe_step_en_q;
  dfe_step_t  dfe_step_q;
  dfe_step_t  dfe_step_neg_q;
  logic       dfe_pending_q;
  logic       upd_start;

  assign step_scaled = step_wide_t'(e_i) <<< DFE_ERR_SHIFT;
  assign step_half   = step_wide_t'(1) <<< (mu_shift_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_step_en_q <= 1'b0;
    end else if (clear_i) begin
      dfe_step_en_q <= 1'b0;
    end else begin
      dfe_step_en_q <= dec_i.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_step_sum_q <= '0;
    end else if (clear_i) begin
      dfe_step_sum_q <= '0;
    end else if (dec_i.valid) begin
      dfe_step_sum_q <= step_scaled + step_half;
    end
  end

  assign step_shifted = dfe_step_sum_q >>> mu_shift_i;

  // mu_b is at least 6, so D_b and -D_b fit in 16 bits
  logic unused_step;

  assign unused_step = ^step_shifted[STEP_WIDE_W-1:DFE_STEP_W];

  // Keep both signs, so that each lane only selects its addend
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_step_q     <= '0;
      dfe_step_neg_q <= '0;
    end else if (clear_i) begin
      dfe_step_q     <= '0;
      dfe_step_neg_q <= '0;
    end else if (dfe_step_en_q) begin
      dfe_step_q     <= dfe_step_t'(step_shifted);
      dfe_step_neg_q <= dfe_step_t'(-step_shifted);
    end
  end

  // Wait for the equalizer, so that the timing loop acquires on the
  // postcursors before the feedback taps take them
  assign upd_start = frame_i.last && dfe_pending_q && ffe_on_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_pending_q <= 1'b0;
    end else if (clear_i || frame_i.last) begin
      dfe_pending_q <= 1'b0;
    end else if (dec_i.valid) begin
      dfe_pending_q <= adapt_i && !dec_i.data;
    end
  end

  // Decode the coefficient window
  logic                      coef_hit;
  logic                      coef_index_ok;
  logic                      coef_err;
  logic                      coef_wr;
  logic      [DFE_TAP_W-1:0] coef_tap;
  dfe_coef_t                 coef_wdata;
  dfe_coef_t                 coef_rdata;

  assign coef_hit = coef_req_i.valid && (coef_req_i.space == CS_DFE);
  assign coef_index_ok = (coef_req_i.index < COEF_INDEX_W'(DFE_TAPS));
  assign coef_err = clear_i || !coef_index_ok;
  assign coef_wr = coef_hit && coef_req_i.write && !coef_err;
  assign coef_tap = coef_req_i.index[DFE_TAP_W-1:0];
  assign coef_wdata = dfe_coef_t'(coef_req_i.wdata[DFE_COEF_W-1:0]);

  // Walk the groups of eight taps in slots 0 to 7 of frame n + 1
  logic                   upd_busy_q;
  logic [DFE_GROUP_W-1:0] upd_group_q;
  logic                   upd_last;
  logic                   update_en;

  assign upd_last  = upd_busy_q && (upd_group_q == LAST_GROUP);
  assign update_en = upd_busy_q && !snap_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_busy_q  <= 1'b0;
      upd_group_q <= '0;
    end else if (clear_i) begin
      upd_busy_q  <= 1'b0;
      upd_group_q <= '0;
    end else if (upd_start) begin
      upd_busy_q  <= 1'b1;
      upd_group_q <= '0;
    end else if (upd_busy_q) begin
      upd_busy_q  <= !upd_last;
      upd_group_q <= upd_group_q + 1'b1;
    end
  end

  // Step the taps of this group; tap k takes sigma(n - k) from history bit k
  dfe_coef_t [ DFE_TAPS-1:0] dfe_coef_q;
  pre_coef_t [ DFE_TAPS-1:0] dfe_export_q;
  dfe_coef_t [DFE_LANES-1:0] lane_coef;

  always_comb begin
    for (int unsigned i = 0; i < DFE_LANES; i++) begin
      int unsigned k;
      k = DFE_LANES * int'(upd_group_q) + i;
      lane_coef[i] = step_coef(dfe_coef_q[k], dfe_hist_q[k+1] ? dfe_step_q : dfe_step_neg_q);
    end
  end

  // A window write of a tap in the cycle of its update is kept
  dfe_coef_t [DFE_TAPS-1:0] coef_d;
  logic      [DFE_TAPS-1:0] coef_en;

  always_comb begin
    for (int unsigned k = 0; k < DFE_TAPS; k++) begin
      if (coef_wr && (coef_tap == DFE_TAP_W'(k))) begin
        coef_en[k] = 1'b1;
        coef_d[k]  = coef_wdata;
      end else begin
        coef_en[k] = update_en && (upd_group_q == DFE_GROUP_W'(k / DFE_LANES));
        coef_d[k]  = lane_coef[k%DFE_LANES];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_coef_q <= '0;
    end else if (clear_i) begin
      dfe_coef_q <= '0;
    end else begin
      for (int unsigned k = 0; k < DFE_TAPS; k++) begin
        if (coef_en[k]) begin
          dfe_coef_q[k] <= coef_d[k];
        end
      end
    end
  end

  // Round the export view after the last group, which keeps the rounding
  // off the update path. A window write is rounded at once, so the view is
  // exact from slot 9 to the frame boundary.
  logic dfe_export_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_export_slot_q <= 1'b0;
    end else if (clear_i) begin
      dfe_export_slot_q <= 1'b0;
    end else begin
      dfe_export_slot_q <= upd_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_export_q <= '0;
    end else if (clear_i) begin
      dfe_export_q <= '0;
    end else begin
      for (int unsigned k = 0; k < DFE_TAPS; k++) begin
        if (coef_wr && (coef_tap == DFE_TAP_W'(k))) begin
          dfe_export_q[k] <= round_export(coef_wdata);
        end else if (dfe_export_slot_q) begin
          dfe_export_q[k] <= round_export(dfe_coef_q[k]);
        end
      end
    end
  end

  assign export_o   = dfe_export_q;

  // Read the window
  assign coef_rdata = dfe_coef_q[coef_tap];

  always_comb begin
    coef_rsp_o = '0;
    if (coef_hit) begin
      coef_rsp_o.done = 1'b1;
      coef_rsp_o.err  = coef_err;
      if (!coef_err && !coef_req_i.write) begin
        coef_rsp_o.rdata = {{(DATA_W - DFE_COEF_W) {coef_rdata[DFE_COEF_W-1]}}, coef_rdata};
      end
    end
  end

  // Walk the groups of four taps in slots 8 to 23
  logic                       sum_busy_q;
  logic [DFE_SUM_GROUP_W-1:0] sum_group_q;
  logic                       sum_last;

  assign sum_last = sum_busy_q && (sum_group_q == LAST_SUM_GROUP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_busy_q  <= 1'b0;
      sum_group_q <= '0;
    end else if (clear_i) begin
      sum_busy_q  <= 1'b0;
      sum_group_q <= '0;
    end else if (dfe_sum_start_q) begin
      sum_busy_q  <= 1'b1;
      sum_group_q <= '0;
    end else if (sum_busy_q) begin
      sum_busy_q  <= !sum_last;
      sum_group_q <= sum_group_q + 1'b1;
    end
  end

  // Sign each term b_k a(n - k); tap k of S(n) meets the newest decision
  // a(n - 1) at history bit k - 1. A negative term is held as the complement
  // of its tap, and the ones that complete the negations are counted.
  dfe_coef_t  [DFE_SUM_LANES-1:0] term_d;
  neg_count_t                     neg_count_d;
  dfe_coef_t  [DFE_SUM_LANES-1:0] sum_term_s1;
  neg_count_t                     sum_neg_s1;
  logic                           sum_valid_s1;
  logic                           sum_first_s1;
  logic                           sum_last_s1;

  always_comb begin
    neg_count_d = '0;
    for (int unsigned i = 0; i < DFE_SUM_LANES; i++) begin
      int unsigned k;
      k = DFE_SUM_LANES * int'(sum_group_q) + i;
      term_d[i] = dfe_hist_q[k] ? dfe_coef_q[k] : ~dfe_coef_q[k];
      neg_count_d = neg_count_d + neg_count_t'(!dfe_hist_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_s1 <= 1'b0;
      sum_first_s1 <= 1'b0;
      sum_last_s1  <= 1'b0;
    end else if (clear_i) begin
      sum_valid_s1 <= 1'b0;
      sum_first_s1 <= 1'b0;
      sum_last_s1  <= 1'b0;
    end else begin
      sum_valid_s1 <= sum_busy_q;
      sum_first_s1 <= sum_busy_q && (sum_group_q == '0);
      sum_last_s1  <= sum_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_term_s1 <= '0;
      sum_neg_s1  <= '0;
    end else if (sum_busy_q) begin
      sum_term_s1 <= term_d;
      sum_neg_s1  <= neg_count_d;
    end
  end

  // Accumulate the group in carry-save form, so that no carry runs through
  // the loop. The rows wrap at DFE_SUM_W bits, which holds S exactly.
  dfe_sum_t  [DFE_SUM_LANES-1:0] term_row;
  dfe_sum_t                      acc_sum_in;
  dfe_sum_t                      acc_carry_in;
  row_pair_t                     level1_a;
  row_pair_t                     level1_b;
  row_pair_t                     level2;
  row_pair_t                     level3;
  row_pair_t                     level4;
  dfe_sum_t                      dfe_acc_sum_q;
  dfe_sum_t                      dfe_acc_carry_q;

  always_comb begin
    for (int unsigned i = 0; i < DFE_SUM_LANES; i++) begin
      term_row[i] = dfe_sum_t'(sum_term_s1[i]);
    end
  end

  assign acc_sum_in = sum_first_s1 ? '0 : dfe_acc_sum_q;
  assign acc_carry_in = sum_first_s1 ? '0 : dfe_acc_carry_q;

  assign level1_a = compress(term_row[0], term_row[1], term_row[2]);
  assign level1_b = compress(term_row[3], dfe_sum_t'(sum_neg_s1), acc_sum_in);
  assign level2 = compress(level1_a[0], level1_a[1], level1_b[0]);
  assign level3 = compress(level2[0], level2[1], level1_b[1]);
  assign level4 = compress(level3[0], level3[1], acc_carry_in);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_acc_sum_q   <= '0;
      dfe_acc_carry_q <= '0;
    end else if (clear_i) begin
      dfe_acc_sum_q   <= '0;
      dfe_acc_carry_q <= '0;
    end else if (sum_valid_s1) begin
      dfe_acc_sum_q   <= level4[0];
      dfe_acc_carry_q <= level4[1];
    end
  end

  // Add the low part of the two rows and the rounding half in slot 25, the
  // high part with its carry in slot 26
  logic              dfe_low_en_q;
  logic              dfe_round_en_q;
  logic    [LOW_W:0] low_total;
  low_t              dfe_low_q;
  logic              dfe_low_carry_q;
  high_t             high_total;
  dfe_fb_t           dfe_feedback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_low_en_q   <= 1'b0;
      dfe_round_en_q <= 1'b0;
    end else if (clear_i) begin
      dfe_low_en_q   <= 1'b0;
      dfe_round_en_q <= 1'b0;
    end else begin
      dfe_low_en_q   <= sum_valid_s1 && sum_last_s1;
      dfe_round_en_q <= dfe_low_en_q;
    end
  end

  assign low_total = {1'b0, dfe_acc_sum_q[LOW_W-1:0]} + {1'b0, dfe_acc_carry_q[LOW_W-1:0]} +
                     {1'b0, SUM_HALF[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_low_q       <= '0;
      dfe_low_carry_q <= 1'b0;
    end else if (clear_i) begin
      dfe_low_q       <= '0;
      dfe_low_carry_q <= 1'b0;
    end else if (dfe_low_en_q) begin
      dfe_low_q       <= low_total[LOW_W-1:DFE_SUM_SHIFT];
      dfe_low_carry_q <= low_total[LOW_W];
    end
  end

  assign high_total = dfe_acc_sum_q[DFE_SUM_W-1:LOW_W] + dfe_acc_carry_q[DFE_SUM_W-1:LOW_W] +
                      high_t'(dfe_low_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_feedback_q <= '0;
    end else if (clear_i) begin
      dfe_feedback_q <= '0;
    end else if (dfe_round_en_q) begin
      dfe_feedback_q <= dfe_fb_t'({high_total, dfe_low_q});
    end
  end

  assign feedback_o = dfe_feedback_q;

endmodule
