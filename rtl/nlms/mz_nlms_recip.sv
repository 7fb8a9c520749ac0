// Reciprocal and step gain
module mz_nlms_recip
  import mz_pkg::*;
#(
    parameter int unsigned DIV_W = 24
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  slot_t              slot_i,
    input  logic               in_reset_i,
    input  logic  [ DIV_W-1:0] divisor_i,
    input  logic  [  MU_W-1:0] mu_i,
    input  logic               decision_i,
    output logic  [GAIN_W-1:0] gain_o
);

  // Formats of the Newton-Raphson steps
  localparam int unsigned LEAD_W = $clog2(DIV_W);
  localparam int unsigned SEED_W = 10;
  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned NORM_TOP = DIV_W - 1;
  localparam int unsigned SEED_INDEX_LSB = NORM_TOP - SEED_INDEX_W;
  localparam int unsigned NORM_DROP = 8;
  localparam int unsigned NORM_HIGH_W = DIV_W - NORM_DROP;
  localparam int unsigned T1_W = NORM_HIGH_W + SEED_W;
  localparam int unsigned SU1_W = T1_W + SEED_W;
  localparam int unsigned Y1_SHIFT = 17;
  localparam int unsigned Y1_W = 18;
  localparam int unsigned T2_SHIFT = 11;
  localparam int unsigned T2_W = 31;
  localparam int unsigned YU2_W = Y1_W + T2_W;
  localparam int unsigned Y2_SHIFT = 28;
  localparam int unsigned Y2_W = 21;
  localparam int unsigned MUY2_W = MU_W + Y2_W;
  localparam int unsigned GAIN_SHIFT = 11;
  localparam int unsigned DECISION_GAIN_SHIFT = 2;
  localparam int unsigned DECISION_DROP = GAIN_SHIFT - DECISION_GAIN_SHIFT;
  localparam int unsigned FULL_W = MUY2_W + GAIN_SHIFT;
  localparam int unsigned SHIFTED_W = FULL_W + 1;
  localparam int unsigned MUL_A_W = T2_W;
  localparam int unsigned MUL_B_W = Y1_W;
  localparam int unsigned MUL_W = MUL_A_W + MUL_B_W;

  // Slots of each step
  localparam slot_t NORM_SLOT = slot_t'(4);
  localparam slot_t SEED_SLOT = slot_t'(5);
  localparam slot_t T1_PART_SLOT = slot_t'(6);
  localparam slot_t T1_JOIN_SLOT = slot_t'(7);
  localparam slot_t SU1_PART_SLOT = slot_t'(9);
  localparam slot_t SU1_JOIN_SLOT = slot_t'(10);
  localparam slot_t Y1_SLOT = slot_t'(11);
  localparam slot_t MY1_PART_SLOT = slot_t'(12);
  localparam slot_t MY1_JOIN_SLOT = slot_t'(13);
  localparam slot_t YU2_PART_SLOT = slot_t'(15);
  localparam slot_t YU2_JOIN_SLOT = slot_t'(16);
  localparam slot_t MUY2_PART_SLOT = slot_t'(18);
  localparam slot_t MUY2_JOIN_SLOT = slot_t'(19);
  localparam slot_t GAIN_SLOT = slot_t'(20);

  typedef logic [LEAD_W-1:0] lead_t;
  typedef logic [DIV_W-1:0] norm_t;
  typedef logic [SEED_W-1:0] seed_t;
  typedef logic [T1_W-1:0] t1_t;
  typedef logic [SU1_W:0] su1_sum_t;
  typedef logic [Y1_W-1:0] y1_t;
  typedef logic [T2_W-1:0] t2_t;
  typedef logic [YU2_W:0] yu2_sum_t;
  typedef logic [Y2_W-1:0] y2_t;
  typedef logic [SHIFTED_W-1:0] shifted_t;
  typedef logic [FULL_W-1:0] full_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic [MUL_A_W-1:0] mul_a_t;
  typedef logic [MUL_B_W-1:0] mul_b_t;

  localparam su1_sum_t Y1_HALF = su1_sum_t'(1) << (Y1_SHIFT - 1);
  localparam yu2_sum_t Y2_HALF = yu2_sum_t'(1) << (Y2_SHIFT - 1);
  localparam gain_t GAIN_MAX = '1;

  // Negate modulo 2^T2_W. Bit i flips when any lower bit is set, and the
  // prefix OR is built as a tree so that the corrections u1 and u2 hold no
  // borrow chain in front of the operand register.
  function automatic t2_t negate(t2_t value);
    t2_t below;
    below = value << 1;
    for (int unsigned span = 1; span < T2_W; span = span * 2) begin
      below = below | (below << span);
    end
    return value ^ below;
  endfunction

  // Slot before a given one, for the strobes decoded one slot ahead
  function automatic slot_t slot_ahead(slot_t target);
    return (target == '0) ? slot_t'(LAST_SLOT) : target - slot_t'(1);
  endfunction

  // Decode the slot strobes one slot ahead. The timer leaves reset in slot 0,
  // so a slot-0 strobe resets high.
  logic norm_slot_q;
  logic seed_slot_q;
  logic y1_slot_q;
  logic gain_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_slot_q <= 1'b0;
      seed_slot_q <= 1'b0;
      y1_slot_q   <= 1'b0;
      gain_slot_q <= 1'b0;
    end else begin
      norm_slot_q <= (slot_i == slot_ahead(NORM_SLOT));
      seed_slot_q <= (slot_i == slot_ahead(SEED_SLOT));
      y1_slot_q   <= (slot_i == slot_ahead(Y1_SLOT));
      gain_slot_q <= (slot_i == slot_ahead(GAIN_SLOT));
    end
  end

  // Find the leading one and normalize in slot 4
  lead_t lead;
  lead_t lead_q;
  norm_t norm;
  norm_t norm_q;
  logic  norm_en;

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < DIV_W; bit_index++) begin
      if (divisor_i[bit_index]) lead = lead_t'(bit_index);
    end
  end

  assign norm = divisor_i << (lead_t'(NORM_TOP) - lead);
  assign norm_en = norm_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
      norm_q <= '0;
    end else if (norm_en) begin
      lead_q <= lead;
      norm_q <= norm;
    end
  end

  // Look up the seed in slot 5
  seed_t seed;
  seed_t seed_q;
  logic  seed_en;

  mz_nlms_seed u_seed (
      .index_i(norm_q[SEED_INDEX_LSB+:SEED_INDEX_W]),
      .seed_o (seed)
  );

  assign seed_en = seed_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q <= '0;
    end else if (seed_en) begin
      seed_q <= seed;
    end
  end

  // Share one multiplier among the five products, whose slots never overlap.
  // Register the operands and the stage enables in the slot before each
  // first stage, so that neither the slot decode nor the operand choice lies
  // in front of the multiplier.
  y1_t                  y1_q;
  t1_t                  u1_d;
  y1_t                  y1_d;
  t2_t                  u2_d;
  y2_t                  y2_d;
  su1_sum_t             su1_sum;
  yu2_sum_t             yu2_sum;
  logic                 t1_load;
  logic                 su1_load;
  logic                 my1_load;
  logic                 yu2_load;
  logic                 muy2_load;
  logic                 operand_en;
  logic                 part_next;
  logic                 join_next;
  logic                 mul_part_en_q;
  logic                 mul_join_en_q;
  mul_a_t               mul_a_d;
  mul_b_t               mul_b_d;
  mul_a_t               mul_a_q;
  mul_b_t               mul_b_q;
  logic     [MUL_W-1:0] mul_prod;

  assign u1_d = t1_t'(negate(t2_t'(mul_prod[T1_W-1:0])));
  assign su1_sum = su1_sum_t'(mul_prod[SU1_W-1:0]) + Y1_HALF;
  assign y1_d = su1_sum[Y1_SHIFT+:Y1_W];
  assign u2_d = negate(mul_prod[T2_SHIFT+:T2_W]);
  assign yu2_sum = yu2_sum_t'(mul_prod[YU2_W-1:0]) + Y2_HALF;
  assign y2_d = yu2_sum[Y2_SHIFT+:Y2_W];

  // Pick the operands in the slot before each first stage, decoded one slot
  // earlier still
  logic t1_load_q;
  logic su1_load_q;
  logic my1_load_q;
  logic yu2_load_q;
  logic muy2_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_load_q   <= 1'b0;
      su1_load_q  <= 1'b0;
      my1_load_q  <= 1'b0;
      yu2_load_q  <= 1'b0;
      muy2_load_q <= 1'b0;
    end else begin
      t1_load_q   <= (slot_i == slot_ahead(T1_PART_SLOT - slot_t'(1)));
      su1_load_q  <= (slot_i == slot_ahead(SU1_PART_SLOT - slot_t'(1)));
      my1_load_q  <= (slot_i == slot_ahead(MY1_PART_SLOT - slot_t'(1)));
      yu2_load_q  <= (slot_i == slot_ahead(YU2_PART_SLOT - slot_t'(1)));
      muy2_load_q <= (slot_i == slot_ahead(MUY2_PART_SLOT - slot_t'(1)));
    end
  end

  assign t1_load = t1_load_q;
  assign su1_load = su1_load_q;
  assign my1_load = my1_load_q;
  assign yu2_load = yu2_load_q;
  assign muy2_load = muy2_load_q;
  assign operand_en = t1_load | su1_load | my1_load | yu2_load | muy2_load;
  assign part_next = operand_en;
  assign join_next = (slot_i == T1_JOIN_SLOT - slot_t'(1)) |
                     (slot_i == SU1_JOIN_SLOT - slot_t'(1)) |
                     (slot_i == MY1_JOIN_SLOT - slot_t'(1)) |
                     (slot_i == YU2_JOIN_SLOT - slot_t'(1)) |
                     (slot_i == MUY2_JOIN_SLOT - slot_t'(1));

  always_comb begin
    mul_a_d = '0;
    mul_b_d = '0;
    if (t1_load) begin
      mul_a_d = mul_a_t'(norm_q[NORM_TOP:NORM_DROP]);
      mul_b_d = mul_b_t'(seed);
    end
    if (su1_load) begin
      mul_a_d = mul_a_t'(u1_d);
      mul_b_d = mul_b_t'(seed_q);
    end
    if (my1_load) begin
      mul_a_d = mul_a_t'(norm_q);
      mul_b_d = y1_d;
    end
    if (yu2_load) begin
      mul_a_d = u2_d;
      mul_b_d = y1_q;
    end
    if (muy2_load) begin
      mul_a_d = mul_a_t'(y2_d);
      mul_b_d = mul_b_t'(mu_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_a_q <= '0;
      mul_b_q <= '0;
    end else if (operand_en) begin
      mul_a_q <= mul_a_d;
      mul_b_q <= mul_b_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_part_en_q <= 1'b0;
      mul_join_en_q <= 1'b0;
    end else begin
      mul_part_en_q <= part_next;
      mul_join_en_q <= join_next;
    end
  end

  mz_staged_mul #(
      .A_W     (MUL_A_W),
      .B_W     (MUL_B_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(mul_part_en_q),
      .join_en_i(mul_join_en_q),
      .a_i      (mul_a_q),
      .b_i      (mul_b_q),
      .prod_o   (mul_prod)
  );

  // First result, y1 = (s u1 + 2^16) >> 17, where u1 = 2^26 - (mn >> 8) s
  // and 2^26 wraps to zero. It feeds two products.
  logic y1_en;

  assign y1_en = y1_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y1_q <= '0;
    end else if (y1_en) begin
      y1_q <= y1_d;
    end
  end

  // Gain G = mu y2 2^11, or mu y2 2^2 with the decision source, whose P
  // has an LSB of 2^-22 in place of 2^-31
  full_t full;
  logic  decision_q;
  logic  decision_en;

  // Copy the error source in slot 19. The state moves inside a frame only
  // when a pair reset starts, and the reset clears the gain in slot 20.
  assign decision_en = (slot_i == slot_ahead(GAIN_SLOT));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= 1'b0;
    end else if (decision_en) begin
      decision_q <= decision_i;
    end
  end

  assign full = decision_q ? {DECISION_DROP'(0), mul_prod[MUY2_W-1:0], DECISION_GAIN_SHIFT'(0)} :
                             {mul_prod[MUY2_W-1:0], GAIN_SHIFT'(0)};

  // Shift by p with rounding and saturate in slot 20. The bit shifted out
  // last is the rounding bit, so (G + 2^(p-1)) >> p needs no wide adder.
  shifted_t shifted;
  full_t    rounded;
  gain_t    gain_d;
  gain_t    gain_q;
  logic     gain_en;

  assign shifted = {full, 1'b0} >> lead_q;
  assign rounded = shifted[SHIFTED_W-1:1] + full_t'(shifted[0]);
  assign gain_d  = in_reset_i ? '0 : ((|rounded[FULL_W-1:GAIN_W]) ? GAIN_MAX : rounded[GAIN_W-1:0]);
  assign gain_en = in_reset_i | gain_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else if (gain_en) begin
      gain_q <= gain_d;
    end
  end

  assign gain_o = gain_q;

  // Drop the product bits that no step uses
  logic unused_bits;

  assign unused_bits = ^{
    su1_sum[SU1_W:Y1_SHIFT+Y1_W],
    su1_sum[Y1_SHIFT-1:0],
    yu2_sum[YU2_W:Y2_SHIFT+Y2_W],
    yu2_sum[Y2_SHIFT-1:0],
    mul_prod[T2_SHIFT-1:0]
  };

endmodule
