// Slicer input, decision and error
module mz_tcs_slicer
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clear_i,
    input  rx_z_t    z_i,
    input  logic     data_i,
    input  dfe_fb_t  feedback_i,
    input  bits_t    bits_i,
    input  logic     first_i,
    output vit_sym_t vit_sym_o,
    output tcs_dec_t dec_o,
    output tcs_err_t err_o,
    output tcs_bit_t bit_o
);

  localparam int unsigned Y_WIDE_W = DFE_FB_W + 1;
  localparam int unsigned E_WIDE_W = RES_W + 1;

  typedef logic signed [Y_WIDE_W-1:0] y_wide_t;
  typedef logic signed [E_WIDE_W-1:0] e_wide_t;

  localparam y_wide_t Y_MAX = y_wide_t'({1'b0, {(RES_W - 1) {1'b1}}});
  localparam y_wide_t Y_MIN = -Y_MAX - y_wide_t'(1);
  localparam e_wide_t E_MAX = e_wide_t'({1'b0, {(ERR_W - 1) {1'b1}}});
  localparam e_wide_t E_MIN = -E_MAX - e_wide_t'(1);
  localparam int unsigned SHIFT_W = 4;
  localparam logic [SHIFT_W-1:0] H_SHIFT = SHIFT_W'(Y_FRAC - 1);

  // Subtract the rounded feedback sum in training, pass z in data mode
  y_wide_t y_train;
  res_t    y_d;

  assign y_train = y_wide_t'(z_i.z) - y_wide_t'(feedback_i);

  always_comb begin
    if (data_i) begin
      y_d = z_i.z;
    end else if (y_train > Y_MAX) begin
      y_d = res_t'(Y_MAX);
    end else if (y_train < Y_MIN) begin
      y_d = res_t'(Y_MIN);
    end else begin
      y_d = res_t'(y_train);
    end
  end

  // Stage 1, y(n) in slot 39
  logic slc_valid_s1;
  logic slc_data_s1;
  res_t slc_y_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slc_valid_s1 <= 1'b0;
      slc_data_s1  <= 1'b0;
    end else if (clear_i) begin
      slc_valid_s1 <= 1'b0;
      slc_data_s1  <= 1'b0;
    end else begin
      slc_valid_s1 <= z_i.valid;
      slc_data_s1  <= data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slc_y_s1 <= '0;
    end else if (clear_i) begin
      slc_y_s1 <= '0;
    end else if (z_i.valid) begin
      slc_y_s1 <= y_d;
    end
  end

  // The trellis decoder takes y(n) in slot 39
  assign vit_sym_o = '{
          valid: slc_valid_s1 && slc_data_s1,
          first: first_i,
          bits: bits_i,
          y: slc_y_s1
      };

  // Decide on 2-PAM in training
  res_t    a_train;
  e_wide_t e_train_wide;
  err_t    e_train;

  assign a_train = slc_y_s1[RES_W-1] ? A_MINUS_HALF : A_PLUS_HALF;
  assign e_train_wide = e_wide_t'(slc_y_s1) - e_wide_t'(a_train);

  always_comb begin
    if (e_train_wide > E_MAX) begin
      e_train = err_t'(E_MAX);
    end else if (e_train_wide < E_MIN) begin
      e_train = err_t'(E_MIN);
    end else begin
      e_train = err_t'(e_train_wide);
    end
  end

  // Take the nearest odd multiple of h = 2^(14 - b) in data mode, which
  // keeps the bits above 2h and sets the bit of h
  res_t keep_mask;
  res_t h_bit;
  res_t a_data;
  res_t e_data_wide;
  err_t e_data;

  assign h_bit = res_t'(1) << (H_SHIFT - SHIFT_W'(bits_i));
  assign keep_mask = ~((h_bit << 1) - res_t'(1));
  assign a_data = (slc_y_s1 & keep_mask) | h_bit;
  assign e_data_wide = slc_y_s1 - a_data;
  assign e_data = err_t'(e_data_wide);

  // e lies in [-h, h), so the top bits only repeat the sign
  logic unused_e_data;

  assign unused_e_data = ^e_data_wide[RES_W-1:ERR_W];

  // Stage 2, decision and error in slot 40
  logic slc_valid_s2;
  logic slc_data_s2;
  res_t slc_y_s2;
  res_t slc_a_s2;
  err_t slc_e_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slc_valid_s2 <= 1'b0;
      slc_data_s2  <= 1'b0;
    end else if (clear_i) begin
      slc_valid_s2 <= 1'b0;
      slc_data_s2  <= 1'b0;
    end else begin
      slc_valid_s2 <= slc_valid_s1;
      slc_data_s2  <= slc_data_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slc_y_s2 <= '0;
      slc_a_s2 <= '0;
      slc_e_s2 <= '0;
    end else if (clear_i) begin
      slc_y_s2 <= '0;
      slc_a_s2 <= '0;
      slc_e_s2 <= '0;
    end else if (slc_valid_s1) begin
      slc_y_s2 <= slc_y_s1;
      slc_a_s2 <= slc_data_s1 ? a_data : a_train;
      slc_e_s2 <= slc_data_s1 ? e_data : e_train;
    end
  end

  assign dec_o = '{valid: slc_valid_s2, y: slc_y_s2, a: slc_a_s2, e: slc_e_s2};
  assign err_o = '{valid: slc_valid_s2, e: slc_e_s2};
  assign bit_o = '{valid: slc_valid_s2, data: slc_data_s2, plus: !slc_a_s2[RES_W-1]};

endmodule
