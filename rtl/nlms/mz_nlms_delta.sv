// Step deltas and update conditions
module mz_nlms_delta
  import mz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  frame_t                      frame_i,
    input  logic                        in_reset_i,
    input  pair_state_e                 state_i,
    input  logic                        freeze_i,
    input  logic                        guard_i,
    input  logic                        snap_ec_i,
    input  logic                        sym_on_i,
    input  logic          [ GAIN_W-1:0] gain_i,
    input  rx_residual_t                residual_i,
    input  tcs_err_t                    err_i,
    output nlms_ec_step_t               step_o,
    output logic                        decision_now_o,
    output logic          [TX_ON_W-1:0] tx_on_o
);

  localparam int unsigned PROD_W = GAIN_W + RES_W;
  localparam int unsigned DELTA_SHIFT = 20;
  localparam int unsigned SCALED_W = PROD_W + 1 - DELTA_SHIFT;
  localparam int unsigned RES_FRAC = 18;
  localparam int unsigned ERR_FRAC = 15;
  localparam int unsigned ERR_SHIFT = RES_FRAC - ERR_FRAC;
  localparam int unsigned FULL_LANES = 16;

  // The load pulses are registered, so they show in slots 1 and 25. The
  // residual source's phase-1 delta of frame n is formed in frame n + 1.
  localparam slot_t PASS_SLOT = slot_t'(0);
  localparam slot_t LOAD1_SLOT = slot_t'(24);
  localparam slot_t RES1_PART_SLOT = slot_t'(14);
  localparam slot_t RES1_JOIN_SLOT = slot_t'(16);
  localparam slot_t RES1_ROUND_SLOT = slot_t'(17);
  localparam slot_t RES0_PART_SLOT = slot_t'(34);
  localparam slot_t RES0_JOIN_SLOT = slot_t'(36);
  localparam slot_t RES0_ROUND_SLOT = slot_t'(37);
  localparam slot_t DEC_PART_SLOT = slot_t'(40);
  localparam slot_t DEC_JOIN_SLOT = slot_t'(42);
  localparam slot_t DEC_ROUND_SLOT = slot_t'(43);

  typedef logic [TX_ON_W-1:0] tx_on_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PROD_W:0] prod_sum_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  typedef enum logic [1:0] {
    SRC_NONE     = 2'd0,
    SRC_RESIDUAL = 2'd1,
    SRC_DECISION = 2'd2
  } source_e;

  // F counts to the taps per phase of the product build, also in reduced builds
  localparam tx_on_t TX_ON_FULL = tx_on_t'(EC_ROWS_PER_PHASE * FULL_LANES);
  localparam prod_sum_t DELTA_HALF = prod_sum_t'(1) <<< (DELTA_SHIFT - 1);
  localparam scaled_t DELTA_MAX = scaled_t'({1'b0, {(DELTA_W - 1) {1'b1}}});
  localparam scaled_t DELTA_MIN = -DELTA_MAX - scaled_t'(1);

  // Slot before a given one, for the strobes decoded one slot ahead
  function automatic slot_t slot_ahead(slot_t target);
    return (target == '0) ? slot_t'(LAST_SLOT) : target - slot_t'(1);
  endfunction

  // Decode the pass, load and round strobes one slot ahead. The timer leaves
  // reset in slot 0, so the slot-0 strobe resets high.
  logic pass_slot_q;
  logic load1_slot_q;
  logic res1_round_q;
  logic res0_round_q;
  logic dec_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_slot_q  <= 1'b1;
      load1_slot_q <= 1'b0;
      res1_round_q <= 1'b0;
      res0_round_q <= 1'b0;
      dec_round_q  <= 1'b0;
    end else begin
      pass_slot_q  <= (frame_i.slot == slot_ahead(PASS_SLOT));
      load1_slot_q <= (frame_i.slot == slot_ahead(LOAD1_SLOT));
      res1_round_q <= (frame_i.slot == slot_ahead(RES1_ROUND_SLOT));
      res0_round_q <= (frame_i.slot == slot_ahead(RES0_ROUND_SLOT));
      dec_round_q  <= (frame_i.slot == slot_ahead(DEC_ROUND_SLOT));
    end
  end

  // Decode the error source of the state
  source_e source;

  always_comb begin
    case (state_i)
      ST_ECHO_TRAIN: source = SRC_RESIDUAL;
      ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_SWITCHOVER, ST_DATA: source = SRC_DECISION;
      default: source = SRC_NONE;
    endcase
  end

  assign decision_now_o = (source == SRC_DECISION);

  // Count the symbols sent with the transmitter on, F(n)
  tx_on_t tx_on_q;
  tx_on_t tx_on_d;
  logic   tx_on_en;

  assign tx_on_en = in_reset_i | pass_slot_q;

  always_comb begin
    if (in_reset_i || !sym_on_i) begin
      tx_on_d = '0;
    end else if (tx_on_q == TX_ON_FULL) begin
      tx_on_d = tx_on_q;
    end else begin
      tx_on_d = tx_on_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_on_q <= '0;
    end else if (tx_on_en) begin
      tx_on_q <= tx_on_d;
    end
  end

  assign tx_on_o = tx_on_q;

  // Keep the source and guard of symbol n for the pass of frame n + 1
  source_e source_prev_q;
  logic    guard_prev_q;
  logic    prev_en;

  assign prev_en = in_reset_i | frame_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_prev_q <= SRC_NONE;
      guard_prev_q  <= 1'b0;
    end else if (prev_en) begin
      source_prev_q <= in_reset_i ? SRC_NONE : source;
      guard_prev_q  <= ~in_reset_i & guard_i;
    end
  end

  // Decide the pass in slot 0, F(n) is still in the counter
  logic update_q;
  logic update_d;
  logic decision_q;
  logic decision_d;
  logic pass_en;

  assign pass_en = in_reset_i | pass_slot_q;
  assign update_d = ~in_reset_i & (source_prev_q != SRC_NONE) & (tx_on_q == TX_ON_FULL) &
                    ~guard_prev_q & ~freeze_i & ~snap_ec_i;
  assign decision_d = ~in_reset_i & (source_prev_q == SRC_DECISION);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q   <= 1'b0;
      decision_q <= 1'b0;
    end else if (pass_en) begin
      update_q   <= update_d;
      decision_q <= decision_d;
    end
  end

  // Choose the error operand. An absent pulse or another source gives zero.
  logic  res1_part_q;
  logic  res0_part_q;
  logic  dec_part_q;
  logic  mul_part_en;
  logic  mul_join_en_q;
  logic  res1_take;
  logic  res0_take;
  logic  dec_take;
  res_t  err_operand;
  res_t  err_scaled;
  prod_t mul_prod;

  // Decode the multiplier slots in the slot before, to keep the frame timer
  // off the operand choice. The slot only steps by one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res1_part_q   <= 1'b0;
      res0_part_q   <= 1'b0;
      dec_part_q    <= 1'b0;
      mul_join_en_q <= 1'b0;
    end else begin
      res1_part_q <= (frame_i.slot == slot_ahead(RES1_PART_SLOT));
      res0_part_q <= (frame_i.slot == slot_ahead(RES0_PART_SLOT));
      dec_part_q <= (frame_i.slot == slot_ahead(DEC_PART_SLOT));
      mul_join_en_q <= (frame_i.slot == slot_ahead(
          RES1_JOIN_SLOT
      )) | (frame_i.slot == slot_ahead(
          RES0_JOIN_SLOT
      )) | (frame_i.slot == slot_ahead(
          DEC_JOIN_SLOT
      ));
    end
  end

  assign mul_part_en = res1_part_q | res0_part_q | dec_part_q;

  assign res1_take = res1_part_q & (source_prev_q == SRC_RESIDUAL) & residual_i.valid &
                     residual_i.phase;
  assign res0_take = res0_part_q & (source == SRC_RESIDUAL) & residual_i.valid & ~residual_i.phase;
  assign dec_take = dec_part_q & (source == SRC_DECISION) & err_i.valid;
  assign err_scaled = res_t'(err_i.e) <<< ERR_SHIFT;

  always_comb begin
    if (res1_take || res0_take) begin
      err_operand = residual_i.residual;
    end else if (dec_take) begin
      err_operand = err_scaled;
    end else begin
      err_operand = '0;
    end
  end

  // Register the error operand in its slot, so the multiply starts at flops
  res_t err_operand_q;
  logic mul_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_operand_q <= '0;
    end else if (mul_part_en) begin
      err_operand_q <= err_operand;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_start_q <= 1'b0;
    end else begin
      mul_start_q <= mul_part_en;
    end
  end

  // Multiply g by the error in the two following slots
  mz_staged_mul #(
      .A_W     (GAIN_W),
      .B_W     (RES_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1),
      .PROD_W  (PROD_W)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(mul_start_q),
      .join_en_i(mul_join_en_q),
      .a_i      (gain_i),
      .b_i      (err_operand_q),
      .prod_o   (mul_prod)
  );

  // Round and saturate, delta = sat24((g err + 2^19) >> 20)
  prod_sum_t prod_sum;
  scaled_t   scaled;
  delta_t    delta;
  logic      unused_prod_low;

  assign prod_sum = prod_sum_t'(mul_prod) + DELTA_HALF;
  assign scaled = scaled_t'(prod_sum >>> DELTA_SHIFT);
  assign unused_prod_low = ^prod_sum[DELTA_SHIFT-1:0];

  always_comb begin
    if (scaled > DELTA_MAX) begin
      delta = delta_t'(DELTA_MAX);
    end else if (scaled < DELTA_MIN) begin
      delta = delta_t'(DELTA_MIN);
    end else begin
      delta = delta_t'(scaled);
    end
  end

  // Hold each phase's delta until its load. The decision source writes both.
  delta_t delta0_q;
  delta_t delta1_q;
  delta_t delta_d;
  logic   delta0_en;
  logic   delta1_en;

  assign delta0_en = in_reset_i |
                     (res0_round_q & (source != SRC_DECISION)) |
                     (dec_round_q & (source == SRC_DECISION));
  assign delta1_en = in_reset_i |
                     (dec_round_q & (source != SRC_RESIDUAL)) |
                     (res1_round_q & (source_prev_q == SRC_RESIDUAL));
  assign delta_d = in_reset_i ? '0 : delta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta0_q <= '0;
    end else if (delta0_en) begin
      delta0_q <= delta_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta1_q <= '0;
    end else if (delta1_en) begin
      delta1_q <= delta_d;
    end
  end

  // Pulse the loads in slots 1 and 25 with the delta beside them
  logic   load0_q;
  logic   load1_q;
  logic   load0_d;
  logic   load1_d;
  delta_t delta_out_q;
  delta_t delta_out_d;
  logic   delta_out_en;

  assign load0_d = ~in_reset_i & pass_slot_q;
  assign load1_d = ~in_reset_i & load1_slot_q;
  assign delta_out_en = in_reset_i | pass_slot_q | load1_slot_q;

  always_comb begin
    if (in_reset_i) begin
      delta_out_d = '0;
    end else if (pass_slot_q) begin
      delta_out_d = delta0_q;
    end else begin
      delta_out_d = delta1_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load0_q <= 1'b0;
      load1_q <= 1'b0;
    end else begin
      load0_q <= load0_d;
      load1_q <= load1_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_out_q <= '0;
    end else if (delta_out_en) begin
      delta_out_q <= delta_out_d;
    end
  end

  assign step_o.load0    = load0_q;
  assign step_o.load1    = load1_q;
  assign step_o.delta    = delta_out_q;
  assign step_o.update   = update_q;
  assign step_o.decision = decision_q;

  // Tie off the sample beside the residual
  logic unused_dg;

  assign unused_dg = ^residual_i.dg;

endmodule
