// Shaper multiply-accumulate lane
module mz_shp_lane
  import mz_pkg::*;
#(
    parameter int unsigned ACC_W = SHP_COEF_W + SYM_W + $clog2(SHP_TAPS_PER_PHASE)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    part_en_i,
    input  logic                    prod_en_i,
    input  logic                    acc_en_i,
    input  logic                    acc_load_i,
    input  shp_coef_t               coef_s1_i,
    input  sym_t                    sym_s1_i,
    output logic signed [ACC_W-1:0] acc_o
);

  localparam int unsigned SYM_LO_W = SYM_W / 2;
  localparam int unsigned SYM_HI_W = SYM_W - SYM_LO_W;
  localparam int unsigned PART_W = SHP_COEF_W + SYM_HI_W;
  localparam int unsigned PROD_W = SHP_COEF_W + SYM_W;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;


  part_t mul_part_hi_s2;
  part_t mul_part_lo_s2;
  part_t mul_part_hi_d;
  part_t mul_part_lo_d;
  prod_t mul_acc_prod_s3;
  prod_t mul_acc_prod_d;
  acc_t  acc_q;
  acc_t  acc_d;

  // Split the symbol so that each half-width product fits one stage
  assign mul_part_hi_d = part_t'(coef_s1_i) * part_t'($signed(sym_s1_i[SYM_W-1:SYM_LO_W]));
  assign mul_part_lo_d = part_t'(coef_s1_i) * part_t'($signed({1'b0, sym_s1_i[SYM_LO_W-1:0]}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_part_hi_s2 <= '0;
      mul_part_lo_s2 <= '0;
    end else if (part_en_i) begin
      mul_part_hi_s2 <= mul_part_hi_d;
      mul_part_lo_s2 <= mul_part_lo_d;
    end
  end

  // Join the partial products
  assign mul_acc_prod_d = (prod_t'(mul_part_hi_s2) <<< SYM_LO_W) + prod_t'(mul_part_lo_s2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_acc_prod_s3 <= '0;
    end else if (prod_en_i) begin
      mul_acc_prod_s3 <= mul_acc_prod_d;
    end
  end

  // Accumulate, restarting at tap zero. The restart clears the accumulator
  // operand, so no choice follows the adder.
  acc_t acc_base;

  assign acc_base = acc_load_i ? '0 : acc_q;
  assign acc_d    = acc_base + acc_t'(mul_acc_prod_s3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (acc_en_i) begin
      acc_q <= acc_d;
    end
  end

  assign acc_o = acc_q;

endmodule
