// Feedback equalizer checker
module mz_tcs_dfe_checker
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input frame_t                    frame_i,
    input logic                      clear_i,
    input logic                      snap_i,
    input dfe_coef_t [ DFE_TAPS-1:0] dfe_coef_q,
    input pre_coef_t [ DFE_TAPS-1:0] dfe_export_q,
    input logic                      update_en,
    input logic                      dfe_export_slot_q,
    input logic                      upd_busy_q,
    input logic      [ DFE_HIST-1:0] dfe_hist_q,
    input dfe_fb_t                   dfe_feedback_q,
    input logic                      coef_wr,
    input logic      [DFE_TAP_W-1:0] coef_tap,
    input dfe_coef_t                 coef_wdata
);

  localparam slot_t UPDATE_END = slot_t'(DFE_GROUPS);
  localparam int EXPORT_MAX = (1 << (PRE_COEF_W - 1)) - 1;
  localparam int EXPORT_HALF = 1 << (EXPORT_SHIFT - 1);

  // Round every tap as the export format asks
  logic [DFE_TAPS-1:0] export_ok;

  always_comb begin
    for (int unsigned k = 0; k < DFE_TAPS; k++) begin
      int rounded;
      rounded = (int'(dfe_coef_q[k]) + EXPORT_HALF) >>> EXPORT_SHIFT;
      if (rounded > EXPORT_MAX) rounded = EXPORT_MAX;
      export_ok[k] = (int'(dfe_export_q[k]) == rounded);
    end
  end

  // Form S(n) at once from the taps and the decisions, and round it
  localparam slot_t SUM_CHECK_SLOT = slot_t'(30);

  longint sum_now;
  longint feedback_now;
  logic   written_q;

  always_comb begin
    sum_now = 0;
    for (int unsigned k = 0; k < DFE_TAPS; k++) begin
      sum_now += dfe_hist_q[k] ? longint'(dfe_coef_q[k]) : -longint'(dfe_coef_q[k]);
    end
    feedback_now = (sum_now + (longint'(1) <<< (DFE_SUM_SHIFT - 1))) >>> DFE_SUM_SHIFT;
  end

  // Skip frames with a window write, whose place in the sum depends on its slot
  always_ff @(posedge clk_i) begin
    if (!rst_ni || frame_i.last) begin
      written_q <= 1'b0;
    end else if (coef_wr) begin
      written_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_update_slot :
  assert property (update_en |-> frame_i.slot < UPDATE_END && !snap_i)
  else $error("feedback update outside slots 0 to 7 or under a snapshot");

  a_coef_held :
  assert property (!update_en && !coef_wr && !clear_i |=> $stable(dfe_coef_q))
  else $error("feedback coefficient changed without an update or a write");

  a_write_kept :
  assert property (coef_wr && !clear_i |=> dfe_coef_q[$past(coef_tap)] == $past(coef_wdata))
  else $error("window write of a feedback tap lost");

  a_export_round :
  assert property (!upd_busy_q && !dfe_export_slot_q |-> export_ok == '1)
  else $error("export view differs from the rounded coefficients");

  a_feedback_sum :
  assert property (frame_i.slot == SUM_CHECK_SLOT && !written_q && !clear_i && !$past(
      clear_i, SUM_CHECK_SLOT
  ) |-> longint'(dfe_feedback_q) == feedback_now)
  else $error("rounded feedback sum differs from the taps and decisions");

  a_clear :
  assert property (clear_i |=> dfe_coef_q == '0 && dfe_export_q == '0)
  else $error("feedback coefficients not cleared by the pair reset");

endmodule
