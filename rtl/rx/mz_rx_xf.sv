// Filtered symbols for the echo canceller
module mz_rx_xf
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  rx_xf_strobe_t       strobe_i,
    input  logic                in_reset_i,
    input  tx_sym_t             sym_i,
    input  ffe_coef_t     [1:0] pair_coef_i,
    output rx_xf_t              xf_o
);

  localparam int unsigned PHASES = 2;
  localparam int unsigned PROD_W = FFE_COEF_W + SYM_W;
  localparam int unsigned ACC_W = PROD_W + HIST_W;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Keep x(n - 1) to x(n - 15); x(n) itself stays on sym_i for the frame
  sym_t [SYM_HIST_LEN-1:0] sym_hist_q;
  logic                    sym_hist_en;

  assign sym_hist_en = in_reset_i | strobe_i.frame_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_hist_q <= '0;
    end else if (sym_hist_en) begin
      sym_hist_q <= in_reset_i ? '0 : {sym_hist_q[SYM_HIST_LEN-2:0], sym_i.x};
    end
  end

  // Take x(n - i) with the coefficients of tap pair i
  sym_t [HIST_LEN-1:0] sym_view;
  sym_t                sym_op_q;
  logic                sym_op_en;

  assign sym_view  = {sym_hist_q, sym_i.x};
  assign sym_op_en = in_reset_i | strobe_i.pair.read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_op_q <= '0;
    end else if (sym_op_en) begin
      sym_op_q <= in_reset_i ? '0 : sym_view[strobe_i.pair.index];
    end
  end

  // Multiply and accumulate each phase
  prod_t [PHASES-1:0] xf_prod_s2;
  acc_t  [PHASES-1:0] xf_acc_q;
  logic               xf_acc_en;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_lane
    mz_rx_mul #(
        .A_W(FFE_COEF_W),
        .B_W(SYM_W)
    ) u_mul (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .s1_en_i     (strobe_i.pair.mul1),
        .s2_en_i     (strobe_i.pair.mul2),
        .a_i         (pair_coef_i[phase]),
        .b_i         (sym_op_q),
        .product_s2_o(xf_prod_s2[phase])
    );
  end

  assign xf_acc_en = in_reset_i | strobe_i.pair.acc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xf_acc_q <= '0;
    end else if (xf_acc_en) begin
      for (int unsigned phase = 0; phase < PHASES; phase++) begin
        if (in_reset_i) begin
          xf_acc_q[phase] <= '0;
        end else if (strobe_i.pair.first) begin
          xf_acc_q[phase] <= acc_t'(xf_prod_s2[phase]);
        end else begin
          xf_acc_q[phase] <= xf_acc_q[phase] + acc_t'(xf_prod_s2[phase]);
        end
      end
    end
  end

  // Round and saturate in slot 30
  xf_t  [PHASES-1:0] xf_sat;
  xf_t  [PHASES-1:0] rx_ec_xf_q;
  logic              rx_ec_valid_q;
  logic              xf_en;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_round
    assign xf_sat[phase] = xf_t'(round_sat(arith_t'(xf_acc_q[phase]), ACC_W, XF_FRAC_SHIFT, XF_W));
  end

  assign xf_en = in_reset_i | strobe_i.round;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ec_xf_q <= '0;
    end else if (xf_en) begin
      rx_ec_xf_q <= in_reset_i ? '0 : xf_sat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ec_valid_q <= 1'b0;
    end else begin
      rx_ec_valid_q <= strobe_i.round & ~in_reset_i;
    end
  end

  assign xf_o.valid = rx_ec_valid_q;
  assign xf_o.xf0   = rx_ec_xf_q[0];
  assign xf_o.xf1   = rx_ec_xf_q[1];

  logic unused_on;

  assign unused_on = sym_i.on;

endmodule
