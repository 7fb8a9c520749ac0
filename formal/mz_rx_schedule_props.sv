// Receive schedule properties
module mz_rx_schedule_props
  import mz_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input frame_t                  frame_i,
    input logic                    in_reset,
    input rx_z_t                   z,
    input rx_xf_t                  xf,
    input tcs_dec_t                dec,
    input tcs_err_t                err,
    input logic     [FFE_TAPS-1:0] ffe_write,
    input logic                    ffe_mul_start,
    input err_t                    ffe_e,
    input logic                    dfe_update,
    input logic                    dfe_step_load,
    input logic                    feedback_load
);

  localparam slot_t Z_SLOT = slot_t'(38);
  localparam slot_t DEC_SLOT = slot_t'(40);
  localparam slot_t XF_SLOT = slot_t'(31);
  localparam slot_t FFE_UPDATE_LAST_SLOT = slot_t'(10);
  localparam slot_t DFE_UPDATE_LAST_SLOT = slot_t'(7);
  localparam slot_t DFE_STEP_SLOT = slot_t'(41);
  localparam slot_t FEEDBACK_FIRST_SLOT = slot_t'(8);
  localparam slot_t FEEDBACK_LAST_SLOT = slot_t'(35);

  slot_t slot;

  assign slot = frame_i.slot;

  // Keep the previous cycle
  logic past_valid_q;
  logic past_in_reset_q;
  logic past2_in_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q    <= 1'b0;
      past_in_reset_q <= 1'b0;
      past2_in_reset_q <= 1'b0;
    end else begin
      past_valid_q    <= 1'b1;
      past_in_reset_q <= in_reset;
      past2_in_reset_q <= past_in_reset_q;
    end
  end

  // Note the pulses seen in the frame so far
  logic z_seen_q;
  logic dec_seen_q;
  logic xf_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_seen_q   <= 1'b0;
      dec_seen_q <= 1'b0;
      xf_seen_q  <= 1'b0;
    end else if (frame_i.last) begin
      z_seen_q   <= 1'b0;
      dec_seen_q <= 1'b0;
      xf_seen_q  <= 1'b0;
    end else begin
      if (z.valid) z_seen_q <= 1'b1;
      if (dec.valid) dec_seen_q <= 1'b1;
      if (xf.valid) xf_seen_q <= 1'b1;
    end
  end

  // Keep the error of the last decision, zero for a frame without one, as
  // the update of the next frame must use it
  err_t last_e_q;
  logic last_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_e_q   <= '0;
      last_dec_q <= 1'b0;
    end else if (in_reset) begin
      last_e_q   <= '0;
      last_dec_q <= 1'b0;
    end else if (slot == DEC_SLOT) begin
      last_e_q   <= dec.valid ? dec.e : '0;
      last_dec_q <= dec.valid;
    end
  end

  // Decision pulses of the frame before, for the feedback update
  logic dec_prev_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_prev_frame_q <= 1'b0;
    end else if (frame_i.last) begin
      dec_prev_frame_q <= dec_seen_q || dec.valid;
    end
  end

  // Pulses of this frame lie behind
  f_seen_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!z_seen_q || slot > Z_SLOT) && (!dec_seen_q || slot > DEC_SLOT) &&
                   (!xf_seen_q || slot > XF_SLOT));

  // z(n)
  f_z_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !z.valid || slot == Z_SLOT);

  f_z_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(z.valid && z_seen_q));

  f_z_each_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(past_valid_q && slot == Z_SLOT) || z.valid == !past_in_reset_q);

  // Decision and error
  f_dec_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dec.valid || slot == DEC_SLOT);

  f_dec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dec.valid && dec_seen_q));

  f_err_with_dec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   err.valid == dec.valid && (!err.valid || err.e == dec.e));

  f_dec_after_z :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dec.valid || z_seen_q);

  f_dec_each_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(slot == DEC_SLOT && z_seen_q && !past_in_reset_q && !past2_in_reset_q) || dec.valid);

  // Filtered symbols
  f_xf_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !xf.valid || slot == XF_SLOT);

  f_xf_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(xf.valid && xf_seen_q));

  // Equalizer update
  f_ffe_update_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(|ffe_write) || slot <= FFE_UPDATE_LAST_SLOT);

  f_ffe_error_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ffe_e == last_e_q);

  f_ffe_update_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ffe_mul_start || ffe_e == last_e_q);

  // Feedback update and sum
  f_dfe_update_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !dfe_update || slot <= DFE_UPDATE_LAST_SLOT);

  f_dfe_update_after_dec :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dfe_update || dec_prev_frame_q);

  f_dfe_step_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dfe_step_load || slot == DFE_STEP_SLOT);

  f_feedback_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !feedback_load || (slot >= FEEDBACK_FIRST_SLOT && slot <= FEEDBACK_LAST_SLOT));

endmodule
