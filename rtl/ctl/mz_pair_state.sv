// Pair reset, commit and state
module mz_pair_state
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        boundary_i,
    input  cmd_t        cmd_i,
    input  logic        manual_stage_d_i,
    input  pair_state_e state_stage_d_i,
    input  logic        seq_move_i,
    input  pair_state_e seq_state_i,
    output logic        reset_pending_o,
    output logic        in_reset_o,
    output logic        in_reset_d_o,
    output logic        commit_pending_o,
    output logic        commit_now_o,
    output logic        manual_o,
    output logic        manual_commit_o,
    output pair_state_e state_o,
    output pair_state_e state_d_o,
    output logic        state_change_o
);

  logic        reset_pending_q;
  logic        in_reset_q;
  logic        in_reset_d;
  logic        commit_pending_q;
  logic        commit_now;
  logic        manual_q;
  logic        manual_commit;
  pair_state_e state_q;
  pair_state_e state_d;
  logic        state_change;
  logic        reset_req;

  // Hold the pair in reset from the write until the clearing frame ends.
  // Frame 0 after the global reset is a clearing frame.
  assign reset_req  = reset_pending_q | cmd_i[CMD_RESET];
  assign in_reset_d = boundary_i ? reset_req : (in_reset_q | cmd_i[CMD_RESET]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_pending_q <= 1'b0;
    end else if (boundary_i | cmd_i[CMD_RESET]) begin
      reset_pending_q <= ~boundary_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= in_reset_d;
    end
  end

  // Keep COMMIT until the frame boundary, a pair reset cancels it
  assign commit_now = boundary_i & (commit_pending_q | cmd_i[CMD_COMMIT]) & ~cmd_i[CMD_RESET];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
    end else if (boundary_i | cmd_i[CMD_COMMIT] | cmd_i[CMD_RESET]) begin
      commit_pending_q <= ~boundary_i & ~cmd_i[CMD_RESET];
    end
  end

  // Load MANUAL with the commit, kept through a pair reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      manual_q <= 1'b0;
    end else if (commit_now) begin
      manual_q <= manual_stage_d_i;
    end
  end

  // Set the state. A commit with MANUAL set forces it, otherwise the
  // sequencer moves it.
  assign manual_commit = commit_now & manual_stage_d_i;

  always_comb begin
    state_d = state_q;
    if (in_reset_d) begin
      state_d = ST_IDLE;
    end else if (manual_commit) begin
      state_d = state_stage_d_i;
    end else if (seq_move_i) begin
      state_d = seq_state_i;
    end
  end

  assign state_change = (state_d != state_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else if (state_change) begin
      state_q <= state_d;
    end
  end

  assign reset_pending_o  = reset_pending_q;
  assign in_reset_o       = in_reset_q;
  assign in_reset_d_o     = in_reset_d;
  assign commit_pending_o = commit_pending_q;
  assign commit_now_o     = commit_now;
  assign manual_o         = manual_q;
  assign manual_commit_o  = manual_commit;
  assign state_o          = state_q;
  assign state_d_o        = state_d;
  assign state_change_o   = state_change;

endmodule
