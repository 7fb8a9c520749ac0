// Two-stage carry-save multiplier
module mz_staged_mul #(
    parameter int unsigned A_W      = 16,
    parameter int unsigned B_W      = 16,
    parameter bit          A_SIGNED = 1'b1,
    parameter bit          B_SIGNED = 1'b1,
    parameter int unsigned PROD_W   = A_W + B_W,
    parameter int unsigned LO_W     = PROD_W / 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              part_en_i,
    input  logic              join_en_i,
    input  logic [   A_W-1:0] a_i,
    input  logic [   B_W-1:0] b_i,
    output logic [PROD_W-1:0] prod_o
);

  localparam int unsigned A_EXT_W = A_SIGNED ? A_W : A_W + 1;
  localparam int unsigned B_EXT_W = B_SIGNED ? B_W : B_W + 1;
  localparam int unsigned FULL_W = A_EXT_W + B_EXT_W;
  localparam int unsigned HI_W = PROD_W - LO_W;

  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [HI_W-1:0] hi_t;

  if (FULL_W < PROD_W || LO_W == 0 || LO_W >= PROD_W) begin : g_width_check
    $error("mz_staged_mul: PROD_W or LO_W out of range");
  end

  // Extend an unsigned operand by a zero
  logic signed [A_EXT_W-1:0] a_ext;
  logic signed [B_EXT_W-1:0] b_ext;

  if (A_SIGNED) begin : g_a_signed
    assign a_ext = a_i;
  end else begin : g_a_unsigned
    assign a_ext = {1'b0, a_i};
  end

  if (B_SIGNED) begin : g_b_signed
    assign b_ext = b_i;
  end else begin : g_b_unsigned
    assign b_ext = {1'b0, b_i};
  end

  // Reduce the rows to a sum and a carry row. The product is taken modulo
  // 2^PROD_W, so the rows are cut to that width.
  logic [FULL_W-1:0] row_sum;
  logic [FULL_W-1:0] row_carry;

  mz_csa_mul #(
      .A_W(A_EXT_W),
      .B_W(B_EXT_W)
  ) u_csa (
      .a_i    (a_ext),
      .b_i    (b_ext),
      .sum_o  (row_sum),
      .carry_o(row_carry)
  );

  // Add the low part of the rows behind the row tree, where the first stage
  // still has time, and keep the high part as two rows
  logic [LO_W:0] lo_total;
  lo_t           mul_lo_s1;
  logic          mul_lo_carry_s1;
  hi_t           mul_sum_hi_s1;
  hi_t           mul_carry_hi_s1;

  assign lo_total = {1'b0, row_sum[LO_W-1:0]} + {1'b0, row_carry[LO_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_lo_s1       <= '0;
      mul_lo_carry_s1 <= 1'b0;
      mul_sum_hi_s1   <= '0;
      mul_carry_hi_s1 <= '0;
    end else if (part_en_i) begin
      mul_lo_s1       <= lo_total[LO_W-1:0];
      mul_lo_carry_s1 <= lo_total[LO_W];
      mul_sum_hi_s1   <= row_sum[PROD_W-1:LO_W];
      mul_carry_hi_s1 <= row_carry[PROD_W-1:LO_W];
    end
  end

  // Add the high part with the carry of the low
  prod_t mul_prod_s2;
  hi_t   hi_total;

  assign hi_total = mul_sum_hi_s1 + mul_carry_hi_s1 + hi_t'(mul_lo_carry_s1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_prod_s2 <= '0;
    end else if (join_en_i) begin
      mul_prod_s2 <= {hi_total, mul_lo_s1};
    end
  end

  assign prod_o = mul_prod_s2;

  // Tie off the row bits above the product
  logic unused_rows;

  if (FULL_W > PROD_W) begin : g_unused
    assign unused_rows = ^{row_sum[FULL_W-1:PROD_W], row_carry[FULL_W-1:PROD_W]};
  end else begin : g_none
    assign unused_rows = 1'b0;
  end

endmodule
