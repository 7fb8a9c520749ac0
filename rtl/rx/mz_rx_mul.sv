// Two-stage signed multiplier
module mz_rx_mul #(
    parameter int unsigned A_W = 20,
    parameter int unsigned B_W = 24
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      s1_en_i,
    input  logic                      s2_en_i,
    input  logic signed [    A_W-1:0] a_i,
    input  logic signed [    B_W-1:0] b_i,
    output logic signed [A_W+B_W-1:0] product_s2_o
);

  localparam int unsigned LO_W = B_W / 2;
  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned PART_HI_W = A_W + HI_W;
  localparam int unsigned PART_LO_W = A_W + LO_W + 1;
  localparam int unsigned PROD_W = A_W + B_W;

  typedef logic signed [PART_HI_W-1:0] part_hi_t;
  typedef logic signed [PART_LO_W-1:0] part_lo_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // Form the partial products of the upper, signed and lower, unsigned halves of b
  part_hi_t mul_part_hi_s1;
  part_lo_t mul_part_lo_s1;
  part_hi_t part_hi_d;
  part_lo_t part_lo_d;

  assign part_hi_d = part_hi_t'(a_i) * part_hi_t'($signed(b_i[B_W-1:LO_W]));
  assign part_lo_d = part_lo_t'(a_i) * part_lo_t'($signed({1'b0, b_i[LO_W-1:0]}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_part_hi_s1 <= '0;
      mul_part_lo_s1 <= '0;
    end else if (s1_en_i) begin
      mul_part_hi_s1 <= part_hi_d;
      mul_part_lo_s1 <= part_lo_d;
    end
  end

  // Join them
  prod_t mul_prod_s2;
  prod_t prod_d;

  assign prod_d = (prod_t'(mul_part_hi_s1) <<< LO_W) + prod_t'(mul_part_lo_s1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_prod_s2 <= '0;
    end else if (s2_en_i) begin
      mul_prod_s2 <= prod_d;
    end
  end

  assign product_s2_o = mul_prod_s2;

endmodule
