// Gear counter and step size
module mz_nlms_gear
  import mz_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  frame_t                                          frame_i,
    input  logic                                            in_reset_i,
    input  pair_state_e                                     state_i,
    input  logic                                            update_i,
    input  logic        [         MU_W-1:0]                 mu_track_i,
    input  logic        [        GEARS-1:0][      MU_W-1:0] mu_gear_i,
    input  logic        [        GEARS-2:0][GEAR_LEN_W-1:0] gear_len_i,
    output logic        [         MU_W-1:0]                 mu_o,
    output logic        [$clog2(GEARS)-1:0]                 pass_gear_o
);

  // The count saturates above the largest sum of the three lengths
  localparam int unsigned COUNT_W = GEAR_LEN_W + 2;
  localparam int unsigned GEAR_W = $clog2(GEARS);
  localparam int unsigned BOUNDS = GEARS - 1;

  localparam slot_t PASS_SLOT = slot_t'(0);
  localparam slot_t COUNT_SLOT = slot_t'(1);
  localparam slot_t GEAR_SLOT = slot_t'(2);
  localparam slot_t MU_SLOT = slot_t'(3);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [GEAR_W-1:0] gear_t;
  typedef logic [MU_W-1:0] mu_t;

  localparam count_t COUNT_MAX = '1;
  localparam gear_t LAST_GEAR = gear_t'(GEARS - 1);

  logic echo_train;

  assign echo_train = (state_i == ST_ECHO_TRAIN);

  // Remember whether the previous frame was in ECHO_TRAIN
  logic echo_prev_q;
  logic echo_prev_en;

  assign echo_prev_en = in_reset_i | frame_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_prev_q <= 1'b0;
    end else if (echo_prev_en) begin
      echo_prev_q <= ~in_reset_i & echo_train;
    end
  end

  // Count the passes that write updates, from zero on entry to ECHO_TRAIN.
  // The clear wins over the pass that starts with it, whose update carries
  // Slot before a given one, for the strobes decoded one slot ahead
  function automatic slot_t slot_ahead(slot_t target);
    return (target == '0) ? slot_t'(LAST_SLOT) : target - slot_t'(1);
  endfunction

  // Decode the slot strobes one slot ahead. The timer leaves reset in slot 0,
  // so a slot-0 strobe resets high.
  logic pass_slot_q;
  logic count_slot_q;
  logic gear_slot_q;
  logic mu_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_slot_q  <= 1'b1;
      count_slot_q <= 1'b0;
      gear_slot_q  <= 1'b0;
      mu_slot_q    <= 1'b0;
    end else begin
      pass_slot_q  <= (frame_i.slot == slot_ahead(PASS_SLOT));
      count_slot_q <= (frame_i.slot == slot_ahead(COUNT_SLOT));
      gear_slot_q  <= (frame_i.slot == slot_ahead(GEAR_SLOT));
      mu_slot_q    <= (frame_i.slot == slot_ahead(MU_SLOT));
    end
  end

  // the error of the frame before the entry.
  count_t count_q;
  count_t count_d;
  logic   count_en;
  logic   count_clear;

  assign count_clear = in_reset_i | (echo_train & ~echo_prev_q);
  assign count_en = in_reset_i | count_slot_q;

  always_comb begin
    if (count_clear) begin
      count_d = '0;
    end else if (update_i && count_q != COUNT_MAX) begin
      count_d = count_q + 1'b1;
    end else begin
      count_d = count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

  // Sum the gear lengths
  count_t [BOUNDS-1:0] bound_q;
  count_t [BOUNDS-1:0] bound_d;
  count_t              bound_sum;
  logic                bound_en;

  always_comb begin
    bound_sum = '0;
    for (int unsigned index = 0; index < BOUNDS; index++) begin
      bound_sum = bound_sum + count_t'(gear_len_i[index]);
      bound_d[index] = bound_sum;
    end
  end

  assign bound_en = count_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else if (bound_en) begin
      bound_q <= bound_d;
    end
  end

  // Pick the first gear whose bound lies above the count
  gear_t gear_q;
  gear_t gear_d;
  logic  gear_en;

  always_comb begin
    gear_d = LAST_GEAR;
    for (int index = BOUNDS - 1; index >= 0; index--) begin
      if (count_q < bound_q[index]) gear_d = gear_t'(index);
    end
  end

  assign gear_en = gear_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_q <= '0;
    end else if (gear_en) begin
      gear_q <= gear_d;
    end
  end

  // Select mu(n), the gear in ECHO_TRAIN and tracking otherwise
  mu_t  mu_q;
  mu_t  mu_d;
  logic mu_en;

  assign mu_d  = echo_train ? mu_gear_i[gear_q] : mu_track_i;
  assign mu_en = mu_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mu_q <= '0;
    end else if (mu_en) begin
      mu_q <= mu_d;
    end
  end

  assign mu_o = mu_q;

  // Keep the gear of the mu that the starting pass uses
  gear_t pass_gear_q;
  gear_t pass_gear_d;
  logic  pass_gear_en;

  assign pass_gear_en = in_reset_i | pass_slot_q;
  assign pass_gear_d  = (~in_reset_i & echo_prev_q) ? gear_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_gear_q <= '0;
    end else if (pass_gear_en) begin
      pass_gear_q <= pass_gear_d;
    end
  end

  assign pass_gear_o = pass_gear_q;

endmodule
