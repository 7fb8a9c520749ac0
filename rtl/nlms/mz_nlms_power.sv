// Transmit power and divisor of the step control
module mz_nlms_power
  import mz_pkg::*;
#(
    parameter int unsigned DIV_W = 24
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  slot_t                slot_i,
    input  logic                 in_reset_i,
    input  sym_t                 sym_x_i,
    input  logic                 decision_i,
    input  ec_xf_t               pass_xf_i,
    input  logic   [ LEAK_W-1:0] leak_shift_i,
    input  logic   [  EPS_W-1:0] eps_i,
    output logic   [POWER_W-1:0] power_o,
    output logic   [  DIV_W-1:0] divisor_o
);

  localparam int unsigned PROD_W = 2 * SYM_W;
  localparam int unsigned SQUARE_W = PROD_W - 1;
  localparam int unsigned SQUARE_SHIFT = POWER_W - SQUARE_W;
  localparam int unsigned DIFF_W = POWER_W + 1;
  localparam int unsigned POWER_DROP = POWER_W - DIV_W;
  localparam int unsigned XF_PROD_W = 2 * XF_W;
  localparam int unsigned XF_SQUARE_W = XF_PROD_W - 1;

  localparam slot_t SQUARE_PART_SLOT = slot_t'(0);
  localparam slot_t SQUARE_JOIN_SLOT = slot_t'(1);
  localparam slot_t POWER_SLOT = slot_t'(2);
  localparam slot_t DIVISOR_SLOT = slot_t'(3);

  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [DIV_W-1:0] divisor_t;

  // Slot before a given one, for the strobes decoded one slot ahead
  function automatic slot_t slot_ahead(slot_t target);
    return (target == '0) ? slot_t'(LAST_SLOT) : target - slot_t'(1);
  endfunction

  // Decode the slot strobes one slot ahead. The timer leaves reset in slot 0,
  // so a slot-0 strobe resets high.
  logic square_part_q;
  logic square_join_q;
  logic power_slot_q;
  logic divisor_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_part_q  <= 1'b1;
      square_join_q  <= 1'b0;
      power_slot_q   <= 1'b0;
      divisor_slot_q <= 1'b0;
    end else begin
      square_part_q  <= (slot_i == slot_ahead(SQUARE_PART_SLOT));
      square_join_q  <= (slot_i == slot_ahead(SQUARE_JOIN_SLOT));
      power_slot_q   <= (slot_i == slot_ahead(POWER_SLOT));
      divisor_slot_q <= (slot_i == slot_ahead(DIVISOR_SLOT));
    end
  end

  // Square x(n), xf_0(n-1) and xf_1(n-2) in slots 0 and 1
  logic [   PROD_W-1:0] square_prod;
  logic [XF_PROD_W-1:0] xf0_square_prod;
  logic [XF_PROD_W-1:0] xf1_square_prod;
  logic                 square_part_en;
  logic                 square_join_en;

  assign square_part_en = square_part_q;
  assign square_join_en = square_join_q;

  mz_staged_mul #(
      .A_W     (SYM_W),
      .B_W     (SYM_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .PROD_W  (PROD_W)
  ) u_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(square_part_en),
      .join_en_i(square_join_en),
      .a_i      (sym_x_i),
      .b_i      (sym_x_i),
      .prod_o   (square_prod)
  );

  mz_staged_mul #(
      .A_W     (XF_W),
      .B_W     (XF_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .PROD_W  (XF_PROD_W)
  ) u_xf0_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(square_part_en),
      .join_en_i(square_join_en),
      .a_i      (pass_xf_i.xf0),
      .b_i      (pass_xf_i.xf0),
      .prod_o   (xf0_square_prod)
  );

  mz_staged_mul #(
      .A_W     (XF_W),
      .B_W     (XF_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .PROD_W  (XF_PROD_W)
  ) u_xf1_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(square_part_en),
      .join_en_i(square_join_en),
      .a_i      (pass_xf_i.xf1),
      .b_i      (pass_xf_i.xf1),
      .prod_o   (xf1_square_prod)
  );

  // Copy the error source and the leak shift in slot 1. The shift changes
  // only at a frame boundary, and the state moves inside a frame only when a
  // pair reset starts, which clears P in slot 2.
  logic              decision_q;
  logic [LEAK_W-1:0] leak_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q   <= 1'b0;
      leak_shift_q <= '0;
    end else if (square_join_en) begin
      decision_q   <= decision_i;
      leak_shift_q <= leak_shift_i;
    end
  end

  // Take the mean square of the filtered symbols with the decision source.
  // Each square is at most 2^30, so the halved sum fits P.
  logic   [XF_SQUARE_W:0] xf_square_sum;
  power_t                 power_target;

  assign xf_square_sum = {1'b0, xf0_square_prod[XF_SQUARE_W-1:0]} +
                         {1'b0, xf1_square_prod[XF_SQUARE_W-1:0]};
  assign power_target = decision_q ? power_t'(xf_square_sum[XF_SQUARE_W:1]) :
                                     {square_prod[SQUARE_W-1:0], SQUARE_SHIFT'(0)};

  // Move P toward X. The shift rounds down, so P never passes X.
  power_t power_q;
  diff_t  power_diff;
  diff_t  power_step;
  power_t power_d;
  logic   power_en;
  logic   unused_signs;

  assign power_diff = diff_t'({1'b0, power_target}) - diff_t'({1'b0, power_q});
  assign power_step = power_diff >>> leak_shift_q;
  assign power_en = in_reset_i | power_slot_q;
  assign power_d = in_reset_i ? '0 : power_q + power_t'(power_step);

  // Drop the signs of the squares and the step, the sum stays in [0, 2^31]
  assign unused_signs = ^{
    square_prod[PROD_W-1],
    xf0_square_prod[XF_PROD_W-1],
    xf1_square_prod[XF_PROD_W-1],
    xf_square_sum[0],
    power_step[DIFF_W-1]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= '0;
    end else if (power_en) begin
      power_q <= power_d;
    end
  end

  // Form D = (P >> 8) + eps in slot 3
  divisor_t divisor_q;
  divisor_t divisor_d;
  logic     divisor_en;
  logic     unused_power_low;

  assign unused_power_low = ^power_q[POWER_DROP-1:0];
  assign divisor_en = divisor_slot_q;
  assign divisor_d = power_q[POWER_W-1:POWER_DROP] + divisor_t'(eps_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divisor_q <= '0;
    end else if (divisor_en) begin
      divisor_q <= divisor_d;
    end
  end

  assign power_o   = power_q;
  assign divisor_o = divisor_q;

endmodule
