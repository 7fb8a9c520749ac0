// Frame timer checker
module mz_frame_timer_checker
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input frame_t [       COPIES-1:0] frame_o,
    input logic   [FRAME_COUNT_W-1:0] frame_count_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam slot_t LAST = slot_t'(LAST_SLOT);

  slot_t slot;

  assign slot = frame_o[0].slot;

  // Check the first copy. The units decode their slot strobes one slot
  // ahead, which holds only while the slot steps by one and wraps at 47.
  a_slot_range :
  assert property (slot <= LAST);

  a_slot_steps :
  assert property (slot != LAST |=> frame_o[0].slot == $past(slot) + slot_t'(1));

  a_slot_wraps :
  assert property (slot == LAST |=> frame_o[0].slot == '0);

  a_last_in_slot_47 :
  assert property (frame_o[0].last == (slot == LAST));

  // Leave reset in slot 0
  a_reset_slot :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |=> !rst_ni || slot == '0);

  // Check that every copy shows the same slot in the same cycle
  for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
    a_copy_equal :
    assert property (frame_o[copy] == frame_o[0]);
  end

  // Count one frame per wrap
  a_count_steps :
  assert property (frame_o[0].last |=> frame_count_o == $past(frame_count_o) + 1'b1);

  a_count_held :
  assert property (!frame_o[0].last |=> $stable(frame_count_o));

endmodule
