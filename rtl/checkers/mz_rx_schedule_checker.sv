// Receive schedule checker
module mz_rx_schedule_checker
  import mz_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input frame_t                        frame_i,
    input pair_ctl_t                     ctl_cfg_i,
    input tcs_dec_t                      dec_i,
    input rx_z_t                         z_o,
    input rx_xf_t                        xf_o,
    input logic      [     FFE_TAPS-1:0] lms_write,
    input logic                          ffe_mul_start,
    input err_t                          ffe_e,
    input logic      [2**MU_SHIFT_W-1:0] ffe_mu_select
);

  localparam slot_t Z_SLOT = slot_t'(38);
  localparam slot_t DEC_SLOT = slot_t'(40);
  localparam slot_t XF_SLOT = slot_t'(31);
  localparam slot_t FFE_UPDATE_LAST_SLOT = slot_t'(10);

  slot_t slot;
  logic  in_reset;

  assign slot     = frame_i.slot;
  assign in_reset = ctl_cfg_i.in_reset;

  // Note the pulses of the frame so far
  logic z_seen_q;
  logic xf_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_seen_q  <= 1'b0;
      xf_seen_q <= 1'b0;
    end else if (frame_i.last) begin
      z_seen_q  <= 1'b0;
      xf_seen_q <= 1'b0;
    end else begin
      if (z_o.valid) z_seen_q <= 1'b1;
      if (xf_o.valid) xf_seen_q <= 1'b1;
    end
  end

  // Keep the error of the last decision slot, zero without a decision
  err_t last_e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_e_q <= '0;
    end else if (in_reset) begin
      last_e_q <= '0;
    end else if (slot == DEC_SLOT) begin
      last_e_q <= dec_i.valid ? dec_i.e : '0;
    end
  end

  // Read only the flags and the error of the structures
  logic unused_fields;

  assign unused_fields = ^{ctl_cfg_i, dec_i, z_o, xf_o};

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // z(n)
  a_z_slot :
  assert property (z_o.valid |-> slot == Z_SLOT)
  else $error("z outside slot 38");

  a_z_once :
  assert property (z_o.valid |-> !z_seen_q)
  else $error("second z in one frame");

  a_z_each_frame :
  assert property (slot == Z_SLOT - slot_t'(1) |=> z_o.valid == !$past(in_reset))
  else $error("z pulse does not follow the reset state of slot 37");

  // Filtered symbols
  a_xf_slot :
  assert property (xf_o.valid |-> slot == XF_SLOT)
  else $error("xf outside slot 31");

  a_xf_once :
  assert property (xf_o.valid |-> !xf_seen_q)
  else $error("second xf in one frame");

  // Equalizer update
  a_ffe_update_slots :
  assert property (|lms_write |-> slot <= FFE_UPDATE_LAST_SLOT)
  else $error("equalizer update outside slots 0 to 10");

  a_ffe_error_held :
  assert property (ffe_e == last_e_q)
  else $error("equalizer error differs from the last decision's");

  a_ffe_update_error :
  assert property (ffe_mul_start |-> ffe_e == last_e_q)
  else $error("equalizer update started without the last decision's error");

  a_ffe_mu_one_hot :
  assert property ($onehot(ffe_mu_select))
  else $error("equalizer step shift select is not one-hot");

endmodule
