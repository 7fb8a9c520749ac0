// Decision unit schedule checker
module mz_tcs_schedule_checker
  import mz_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input frame_t   frame_i,
    input rx_z_t    z_i,
    input tcs_dec_t dec_o,
    input tcs_err_t err_o
);

  localparam slot_t DEC_SLOT = slot_t'(40);

  slot_t slot;

  assign slot = frame_i.slot;

  // Note the pulses of the frame so far
  logic z_seen_q;
  logic dec_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_seen_q   <= 1'b0;
      dec_seen_q <= 1'b0;
    end else if (frame_i.last) begin
      z_seen_q   <= 1'b0;
      dec_seen_q <= 1'b0;
    end else begin
      if (z_i.valid) z_seen_q <= 1'b1;
      if (dec_o.valid) dec_seen_q <= 1'b1;
    end
  end

  // Read only the flags and the error of the structures
  logic unused_fields;

  assign unused_fields = ^{z_i, dec_o, err_o};

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_dec_slot :
  assert property (dec_o.valid |-> slot == DEC_SLOT)
  else $error("decision outside slot 40");

  a_dec_once :
  assert property (dec_o.valid |-> !dec_seen_q)
  else $error("second decision in one frame");

  a_err_with_dec :
  assert property (err_o.valid == dec_o.valid && (!err_o.valid || err_o.e == dec_o.e))
  else $error("error pulse differs from the decision pulse");

  a_dec_after_z :
  assert property (dec_o.valid |-> z_seen_q)
  else $error("decision without z in the frame");

endmodule
