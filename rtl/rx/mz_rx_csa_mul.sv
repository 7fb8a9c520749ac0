// Two-stage carry-save signed multiplier
module mz_rx_csa_mul #(
    parameter  int unsigned A_W    = 20,
    parameter  int unsigned B_W    = 16,
    localparam int unsigned PROD_W = A_W + B_W
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     s1_en_i,
    input  logic                     s2_en_i,
    input  logic signed [   A_W-1:0] a_i,
    input  logic signed [   B_W-1:0] b_i,
    output logic signed [PROD_W-1:0] product_s2_o
);

  localparam int unsigned LO_W = PROD_W * 2 / 5;
  localparam int unsigned HI_W = PROD_W - LO_W;

  typedef logic [PROD_W-1:0] row_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [HI_W-1:0] hi_t;

  // Reduce the rows to a sum and a carry row
  row_t row_sum;
  row_t row_carry;

  mz_csa_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_csa (
      .a_i    (a_i),
      .b_i    (b_i),
      .sum_o  (row_sum),
      .carry_o(row_carry)
  );

  // Add the lower two fifths of the rows in the first stage, behind the row
  // tree, and the rest in the second. Neither stage then holds the whole
  // carry chain.
  logic [LO_W:0] lo_total;

  assign lo_total = {1'b0, row_sum[LO_W-1:0]} + {1'b0, row_carry[LO_W-1:0]};

  lo_t  mul_lo_s1;
  logic mul_lo_carry_s1;
  hi_t  mul_sum_hi_s1;
  hi_t  mul_carry_hi_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_lo_s1       <= '0;
      mul_lo_carry_s1 <= 1'b0;
      mul_sum_hi_s1   <= '0;
      mul_carry_hi_s1 <= '0;
    end else if (s1_en_i) begin
      mul_lo_s1       <= lo_total[LO_W-1:0];
      mul_lo_carry_s1 <= lo_total[LO_W];
      mul_sum_hi_s1   <= row_sum[PROD_W-1:LO_W];
      mul_carry_hi_s1 <= row_carry[PROD_W-1:LO_W];
    end
  end

  // Add the upper parts with the carry of the lower
  logic signed [PROD_W-1:0] mul_prod_s2;
  hi_t                      hi_total;

  assign hi_total = mul_sum_hi_s1 + mul_carry_hi_s1 + hi_t'(mul_lo_carry_s1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_prod_s2 <= '0;
    end else if (s2_en_i) begin
      mul_prod_s2 <= {hi_total, mul_lo_s1};
    end
  end

  assign product_s2_o = mul_prod_s2;

endmodule
