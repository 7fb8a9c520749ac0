// Receive payload FIFO checker
module mz_tcs_rx_fifo_checker
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         clear_i,
    input rx_beat_t                     beat_i,
    input logic                         valid_o,
    input beat_t                        data_o,
    input bits_t                        bits_o,
    input logic                         ready_i,
    input logic                         overrun_o,
    input logic     [RX_FIFO_CNT_W-1:0] fifo_count_q,
    input logic                         push,
    input logic                         pop,
    input logic                         full,
    input logic                         drop,
    input logic     [RX_FIFO_CNT_W-1:0] count_kept
);

  localparam logic [RX_FIFO_CNT_W-1:0] FULL_COUNT = RX_FIFO_CNT_W'(RX_FIFO_DEPTH);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Occupancy
  a_count_max :
  assert property (fifo_count_q <= FULL_COUNT)
  else $error("receive FIFO holds more than 16 beats");

  a_full :
  assert property (full == (fifo_count_q == FULL_COUNT))
  else $error("receive FIFO full flag disagrees with its count");

  a_count_step :
  assert property (!clear_i |=> fifo_count_q == $past(
      fifo_count_q
  ) + RX_FIFO_CNT_W'($past(
      push
  )) - RX_FIFO_CNT_W'($past(
      pop
  )))
  else $error("receive FIFO count does not follow its pushes and pops");

  a_valid_count :
  assert property (valid_o == (fifo_count_q != '0))
  else $error("receive FIFO valid disagrees with its count");

  // Handshake
  a_pop_valid :
  assert property (pop |-> valid_o && ready_i)
  else $error("receive FIFO popped without a handshake");

  a_head_held :
  assert property (valid_o && !ready_i && !clear_i |=> valid_o && $stable(
      data_o
  ) && $stable(
      bits_o
  ))
  else $error("receive FIFO head changed while it waited for ready");

  a_head_first :
  assert property (push && (count_kept == '0) && !clear_i |=> valid_o && data_o == $past(
      beat_i.data
  ) && bits_o == $past(
      beat_i.bits
  ))
  else $error("beat written into an empty receive FIFO is not at its head");

  a_bits_range :
  assert property (valid_o |-> bits_o >= bits_t'(MIN_BITS) && bits_o <= bits_t'(MAX_BITS))
  else $error("receive beat bit count out of range");

  // Overrun
  a_push_room :
  assert property (push |-> !full || pop)
  else $error("receive FIFO written while full");

  a_drop_full :
  assert property (beat_i.valid && full && !pop |-> drop && !push)
  else $error("beat into a full receive FIFO not dropped");

  a_overrun_pulse :
  assert property (overrun_o == (beat_i.valid && fifo_count_q == FULL_COUNT &&
      !(valid_o && ready_i)))
  else $error("receive overrun not flagged in the cycle of the dropped beat");

  // Pair reset
  a_clear_empty :
  assert property (clear_i |=> fifo_count_q == '0 && !valid_o && !overrun_o)
  else $error("receive FIFO not emptied by the pair reset");

endmodule
