// Coefficient snapshot of one pair
module mz_snapshot
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      boundary_i,
    input  logic      in_reset_d_i,
    input  logic      req_i,
    input  logic      release_i,
    input  snap_sel_t sel_i,
    output snap_sel_t hold_o,
    output snap_sel_t wait_o,
    output logic      in_force_o,
    output logic      req_pending_o,
    output logic      release_pending_o
);

  snap_sel_t sel_q;
  logic      req_pending_q;
  logic      release_pending_q;
  logic      in_force_q;

  logic      req_take;
  logic      release_take;
  logic      req_due;
  logic      release_due;

  // A release beats a request in the same write, and a request while the
  // snapshot is in force does nothing
  assign req_take     = req_i & ~release_i & ~in_force_q;
  assign release_take = release_i & in_force_q;

  // Take requests written in the boundary cycle at that boundary
  assign req_due      = (req_pending_q & ~release_i) | req_take;
  assign release_due  = release_pending_q | release_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else if (req_take) begin
      sel_q <= sel_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_pending_q     <= 1'b0;
      release_pending_q <= 1'b0;
      in_force_q        <= 1'b0;
    end else if (in_reset_d_i) begin
      req_pending_q     <= 1'b0;
      release_pending_q <= 1'b0;
      in_force_q        <= 1'b0;
    end else if (boundary_i) begin
      req_pending_q     <= 1'b0;
      release_pending_q <= 1'b0;
      in_force_q        <= (in_force_q | req_due) & ~release_due;
    end else begin
      req_pending_q     <= req_due;
      release_pending_q <= release_due;
    end
  end

  assign hold_o            = in_force_q ? sel_q : '0;
  assign wait_o            = req_pending_q ? sel_q : '0;
  assign in_force_o        = in_force_q;
  assign req_pending_o     = req_pending_q;
  assign release_pending_o = release_pending_q;

endmodule
