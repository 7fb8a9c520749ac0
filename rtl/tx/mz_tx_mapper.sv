// Set-partitioned PAM mapper
module mz_tx_mapper
  import mz_pkg::*;
  import mz_tx_pkg::*;
(
    input  bits_t              tx_bits_i,
    input  logic  [BEAT_W-1:1] code_i,
    input  logic  [       1:0] subset_i,
    output sym_t               level_o
);

  localparam logic [SYM_W-1:0] SIGN_FLIP = {1'b1, {(SYM_W - 1) {1'b0}}};

  logic [SYM_W-1:0] point;

  // Place {i, 1} left-aligned, which is (2i + 1) * 2^(10-b)
  always_comb begin
    case (tx_bits_i)
      BITS_PAM16: point = {code_i[2:1], subset_i, 1'b1, 7'b0};
      BITS_PAM32: point = {code_i[3:1], subset_i, 1'b1, 6'b0};
      BITS_PAM64: point = {code_i[4:1], subset_i, 1'b1, 5'b0};
      default:    point = {code_i[5:1], subset_i, 1'b1, 4'b0};
    endcase
  end

  // Subtract M * 2^(10-b), which is always 2^11
  assign level_o = sym_t'(point ^ SIGN_FLIP);

endmodule
