// Timing detector and loop
module mz_rx_timing
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  rx_loop_strobe_t                   strobe_i,
    input  logic                              in_reset_i,
    input  pair_state_e                       state_i,
    input  logic                              guard_i,
    input  logic            [LOOP_GAIN_W-1:0] kp_i,
    input  logic            [LOOP_GAIN_W-1:0] ki_i,
    input  logic                              i_en_i,
    input  tcs_dec_t                          dec_i,
    output phase_t                            phase_o,
    output rx_status_t                        status_o
);

  localparam int unsigned PROD_W = 2 * RES_W;
  localparam int unsigned DIFF_W = PROD_W + 1;
  localparam int unsigned DET_WIDE_W = DIFF_W - DET_SHIFT;
  localparam int unsigned LOOP_W = THETA_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [DET_WIDE_W-1:0] det_wide_t;
  typedef logic signed [LOOP_W-1:0] loop_t;
  typedef logic signed [THETA_W-1:0] integ_t;
  typedef logic [THETA_W-1:0] theta_t;

  localparam diff_t DET_HALF = diff_t'(1) <<< (DET_SHIFT - 1);
  localparam det_wide_t DET_MAX = det_wide_t'({1'b0, {(DET_W - 1) {1'b1}}});
  localparam det_wide_t DET_MIN = -DET_MAX - det_wide_t'(1);
  localparam loop_t INTEG_MAX = loop_t'({1'b0, {(THETA_W - 1) {1'b1}}});
  localparam loop_t INTEG_MIN = -INTEG_MAX - loop_t'(1);

  // Take y(n) and a(n) off the decision bus in slot 40. The bus leaves the
  // decision unit's flops, so the products start there without a register.
  // The products take the bus ungated, which keeps the valid flag's fan-out
  // off them, and m(n) is cleared in slot 42 when no pulse came.
  res_t dec_y;
  res_t dec_a;
  res_t y_prev_q;
  res_t a_prev_q;
  logic dec_valid_q;
  logic prev_en;

  assign dec_y   = dec_i.valid ? dec_i.y : '0;
  assign dec_a   = dec_i.valid ? dec_i.a : '0;
  assign prev_en = in_reset_i | strobe_i.dec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_prev_q    <= '0;
      a_prev_q    <= '0;
      dec_valid_q <= 1'b0;
    end else if (prev_en) begin
      y_prev_q    <= in_reset_i ? '0 : dec_y;
      a_prev_q    <= in_reset_i ? '0 : dec_a;
      dec_valid_q <= ~in_reset_i & dec_i.valid;
    end
  end

  // Form a(n - 1) y(n) and a(n) y(n - 1) in slots 40 and 41
  prod_t late_prod_s2;
  prod_t early_prod_s2;

  mz_rx_mul #(
      .A_W(RES_W),
      .B_W(RES_W)
  ) u_late_mul (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s1_en_i     (strobe_i.dec),
      .s2_en_i     (strobe_i.mul2),
      .a_i         (a_prev_q),
      .b_i         (dec_i.y),
      .product_s2_o(late_prod_s2)
  );

  mz_rx_mul #(
      .A_W(RES_W),
      .B_W(RES_W)
  ) u_early_mul (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s1_en_i     (strobe_i.dec),
      .s2_en_i     (strobe_i.mul2),
      .a_i         (y_prev_q),
      .b_i         (dec_i.a),
      .product_s2_o(early_prod_s2)
  );

  // Subtract, round and saturate m(n) in slot 42
  diff_t     det_diff;
  det_wide_t det_wide;
  det_t      det_sat;
  det_t      det_m_q;
  logic      det_en;
  logic      unused_det_low;

  assign det_diff = diff_t'(late_prod_s2) - diff_t'(early_prod_s2) + DET_HALF;
  assign det_wide = det_wide_t'(det_diff >>> DET_SHIFT);
  assign unused_det_low = ^det_diff[DET_SHIFT-1:0];

  always_comb begin
    if (det_wide > DET_MAX) begin
      det_sat = det_t'(DET_MAX);
    end else if (det_wide < DET_MIN) begin
      det_sat = det_t'(DET_MIN);
    end else begin
      det_sat = det_t'(det_wide);
    end
  end

  assign det_en = in_reset_i | strobe_i.sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_m_q <= '0;
    end else if (det_en) begin
      det_m_q <= (in_reset_i || !dec_valid_q) ? '0 : det_sat;
    end
  end

  // Decide per state whether the loop runs, holds or clears
  logic loop_run;
  logic loop_clear;

  always_comb begin
    case (state_i)
      ST_FAR_TRAIN, ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_SWITCHOVER, ST_DATA: begin
        loop_run   = ~guard_i;
        loop_clear = 1'b0;
      end
      ST_ECHO_TRAIN: begin
        loop_run   = 1'b0;
        loop_clear = 1'b0;
      end
      default: begin
        loop_run   = 1'b0;
        loop_clear = 1'b1;
      end
    endcase
  end

  // Copy the loop gains with m(n) in slot 42. The active settings change
  // only at a frame boundary, so the copy equals them in slot 43.
  logic [LOOP_GAIN_W-1:0] kp_q;
  logic [LOOP_GAIN_W-1:0] ki_q;
  logic                   i_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_q   <= '0;
      ki_q   <= '0;
      i_en_q <= 1'b0;
    end else if (det_en) begin
      kp_q   <= kp_i;
      ki_q   <= ki_i;
      i_en_q <= i_en_i;
    end
  end

  // Step I and Theta in slot 43
  integ_t integ_q;
  integ_t integ_d;
  theta_t theta_q;
  theta_t theta_d;
  loop_t  integ_sum;
  integ_t prop_step;
  integ_t integ_step;
  logic   integ_high;
  logic   integ_low;
  logic   loop_en;

  assign integ_step = integ_t'(det_m_q) <<< ki_q;
  assign prop_step  = integ_t'(det_m_q) <<< kp_q;
  assign integ_sum  = loop_t'(integ_q) + loop_t'(integ_step);
  assign integ_high = ~integ_sum[LOOP_W-1] & integ_sum[LOOP_W-2];
  assign integ_low  = integ_sum[LOOP_W-1] & ~integ_sum[LOOP_W-2];

  always_comb begin
    if (!i_en_q) begin
      integ_d = '0;
    end else if (integ_high) begin
      integ_d = integ_t'(INTEG_MAX);
    end else if (integ_low) begin
      integ_d = integ_t'(INTEG_MIN);
    end else begin
      integ_d = integ_t'(integ_sum);
    end
  end

  // Form Theta for each outcome of the integrator alongside it. The sum
  // with I(n - 1) and the step is kept in carry-save form, so the
  // saturation only selects and never feeds an adder.
  theta_t theta_prop;
  theta_t theta_high;
  theta_t theta_low;
  theta_t theta_free;
  theta_t save_sum;
  theta_t save_carry;
  theta_t free_sum;
  theta_t free_carry;
  theta_t high_sum;
  theta_t high_carry;

  assign save_sum = theta_q ^ theta_t'(prop_step) ^ theta_t'(integ_q);
  assign save_carry = ((theta_q & theta_t'(prop_step)) | (theta_q & theta_t'(integ_q)) |
                       (theta_t'(prop_step) & theta_t'(integ_q))) << 1;
  assign free_sum = save_sum ^ save_carry ^ theta_t'(integ_step);
  assign free_carry = ((save_sum & save_carry) | (save_sum & theta_t'(integ_step)) |
                       (save_carry & theta_t'(integ_step))) << 1;
  assign theta_free = free_sum + free_carry;

  assign high_sum = theta_q ^ theta_t'(prop_step) ^ theta_t'(INTEG_MAX);
  assign high_carry = ((theta_q & theta_t'(prop_step)) | (theta_q & theta_t'(INTEG_MAX)) |
                       (theta_t'(prop_step) & theta_t'(INTEG_MAX))) << 1;
  assign theta_high = high_sum + high_carry;

  assign theta_prop = theta_q + theta_t'(prop_step);
  assign theta_low = theta_prop ^ theta_t'(INTEG_MIN);

  always_comb begin
    if (!i_en_q) begin
      theta_d = theta_prop;
    end else if (integ_high) begin
      theta_d = theta_high;
    end else if (integ_low) begin
      theta_d = theta_low;
    end else begin
      theta_d = theta_free;
    end
  end

  assign loop_en = in_reset_i | (strobe_i.loop & (loop_run | loop_clear));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      theta_q <= '0;
    end else if (loop_en) begin
      integ_q <= (in_reset_i || loop_clear) ? '0 : integ_d;
      theta_q <= (in_reset_i || loop_clear) ? '0 : theta_d;
    end
  end

  assign status_o.theta = theta_q;
  assign status_o.integ = $unsigned(integ_q);

  // Show the phase word from slot 45
  phase_t rx_pll_phase_q;
  logic   phase_en;

  assign phase_en = in_reset_i | strobe_i.phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_pll_phase_q <= '0;
    end else if (phase_en) begin
      rx_pll_phase_q <= in_reset_i ? '0 : theta_q[THETA_W-1:THETA_W-PHASE_W];
    end
  end

  assign phase_o = rx_pll_phase_q;

  logic unused_e;

  assign unused_e = ^dec_i.e;

endmodule
