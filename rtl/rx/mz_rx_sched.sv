// Receive unit slot strobes
module mz_rx_sched
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  frame_t          frame_i,
    output rx_ffe_strobe_t  ffe_o,
    output rx_xf_strobe_t   xf_o,
    output rx_loop_strobe_t loop_o
);

  function automatic slot_t slot_plus(slot_t slot, int unsigned offset);
    return slot_t'((int'(slot) + offset) % SLOTS);
  endfunction

  function automatic slot_t slot_distance(slot_t slot, slot_t first);
    return (slot >= first) ? slot - first : slot_t'(int'(slot) + SLOTS - int'(first));
  endfunction

  function automatic logic in_window(slot_t slot, slot_t first, slot_t last);
    if (first <= last) return (slot >= first) && (slot <= last);
    return (slot >= first) || (slot <= last);
  endfunction

  localparam slot_t UPD_MUL1_FIRST = slot_plus(UPD_READ_FIRST_SLOT, 1);
  localparam slot_t UPD_MUL1_LAST = slot_plus(UPD_READ_LAST_SLOT, 1);
  localparam slot_t UPD_MUL2_FIRST = slot_plus(UPD_READ_FIRST_SLOT, 2);
  localparam slot_t UPD_MUL2_LAST = slot_plus(UPD_READ_LAST_SLOT, 2);
  localparam slot_t UPD_DELTA_FIRST = slot_plus(UPD_READ_FIRST_SLOT, 3);
  localparam slot_t UPD_DELTA_LAST = slot_plus(UPD_READ_LAST_SLOT, 3);
  localparam slot_t PAIR_MUL1_FIRST = slot_plus(PAIR_READ_FIRST_SLOT, 1);
  localparam slot_t PAIR_MUL1_LAST = slot_plus(PAIR_READ_LAST_SLOT, 1);
  localparam slot_t PAIR_MUL2_FIRST = slot_plus(PAIR_READ_FIRST_SLOT, 2);
  localparam slot_t PAIR_MUL2_LAST = slot_plus(PAIR_READ_LAST_SLOT, 2);
  localparam slot_t PAIR_ACC_FIRST = slot_plus(PAIR_READ_FIRST_SLOT, 3);
  localparam slot_t PAIR_ACC_LAST = slot_plus(PAIR_READ_LAST_SLOT, 3);

  // Decode the slot that follows, so that every strobe leaves a flop
  slot_t           slot_next;
  rx_ffe_strobe_t  ffe_d;
  rx_ffe_strobe_t  ffe_q;
  logic            xf_round_d;
  logic            xf_round_q;
  rx_loop_strobe_t loop_d;
  rx_loop_strobe_t loop_q;

  assign slot_next = (frame_i.slot == slot_t'(LAST_SLOT)) ? '0 : frame_i.slot + slot_t'(1);

  always_comb begin
    ffe_d.frame_end      = (slot_next == slot_t'(LAST_SLOT));
    ffe_d.frame_start    = (slot_next == '0);
    ffe_d.dec            = (slot_next == DEC_SLOT);

    ffe_d.upd_read       = in_window(slot_next, UPD_READ_FIRST_SLOT, UPD_READ_LAST_SLOT);
    ffe_d.upd_read_step  = UPD_STEP_W'(slot_distance(slot_next, UPD_READ_FIRST_SLOT));
    ffe_d.upd_mul1       = in_window(slot_next, UPD_MUL1_FIRST, UPD_MUL1_LAST);
    ffe_d.upd_mul2       = in_window(slot_next, UPD_MUL2_FIRST, UPD_MUL2_LAST);
    ffe_d.upd_delta      = in_window(slot_next, UPD_DELTA_FIRST, UPD_DELTA_LAST);
    ffe_d.upd_write      = in_window(slot_next, UPD_WRITE_FIRST_SLOT, UPD_WRITE_LAST_SLOT);
    ffe_d.upd_write_step = UPD_STEP_W'(slot_distance(slot_next, UPD_WRITE_FIRST_SLOT));

    ffe_d.pair.read      = in_window(slot_next, PAIR_READ_FIRST_SLOT, PAIR_READ_LAST_SLOT);
    ffe_d.pair.index     = HIST_W'(slot_distance(PAIR_READ_LAST_SLOT, slot_next));
    ffe_d.pair.mul1      = in_window(slot_next, PAIR_MUL1_FIRST, PAIR_MUL1_LAST);
    ffe_d.pair.mul2      = in_window(slot_next, PAIR_MUL2_FIRST, PAIR_MUL2_LAST);
    ffe_d.pair.acc       = in_window(slot_next, PAIR_ACC_FIRST, PAIR_ACC_LAST);
    ffe_d.pair.first     = (slot_next == PAIR_ACC_FIRST);

    ffe_d.tap0_mul1      = (slot_next == TAP0_SLOT);
    ffe_d.tap0_mul2      = (slot_next == slot_plus(TAP0_SLOT, 1));
    ffe_d.z_sum          = (slot_next == Z_SUM_SLOT);
    ffe_d.z_round        = (slot_next == Z_ROUND_SLOT);

    xf_round_d           = (slot_next == XF_ROUND_SLOT);

    loop_d.dec           = (slot_next == DEC_SLOT);
    loop_d.mul2          = (slot_next == slot_plus(DEC_SLOT, 1));
    loop_d.sum           = (slot_next == DET_SLOT);
    loop_d.loop          = (slot_next == LOOP_SLOT);
    loop_d.phase         = (slot_next == PHASE_SLOT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_q      <= '0;
      xf_round_q <= 1'b0;
      loop_q     <= '0;
    end else begin
      ffe_q      <= ffe_d;
      xf_round_q <= xf_round_d;
      loop_q     <= loop_d;
    end
  end

  assign ffe_o  = ffe_q;
  assign loop_o = loop_q;
  assign xf_o   = '{frame_end: ffe_q.frame_end, pair: ffe_q.pair, round: xf_round_q};

  logic unused_last;

  assign unused_last = frame_i.last;

endmodule
