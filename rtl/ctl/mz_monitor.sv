// Pair power and path-metric monitors
module mz_monitor
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  frame_t                         frame_i,
    input  logic                           in_reset_i,
    input  rx_residual_t                   residual_i,
    input  tcs_err_t                       err_i,
    input  logic                           growth_valid_i,
    input  logic         [PM_GROWTH_W-1:0] growth_i,
    input  logic                           rx_data_i,
    input  logic         [MON_SHIFT_W-1:0] mon_shift_i,
    input  logic         [MON_SHIFT_W-1:0] ed_shift_i,
    output mon_t                           mon_o
);

  // The error arrives in slot 40 and its square is ready in the value slot
  localparam slot_t VALUE_SLOT = slot_t'(42);
  localparam slot_t STEP_SLOT = slot_t'(43);
  localparam slot_t UPDATE_SLOT = slot_t'(44);
  localparam int unsigned SQ_RES_W = 2 * RES_W;
  localparam int unsigned SQ_ERR_W = 2 * ERR_W;
  localparam int unsigned SQ_SHIFT = 6;
  localparam int unsigned DIFF_W = POWER_W + 1;
  localparam int unsigned POWERS = 4;
  localparam int unsigned PWR_D = 0;
  localparam int unsigned PWR_R = 1;
  localparam int unsigned PWR_E = 2;
  localparam int unsigned PWR_ED = 3;
  localparam int unsigned GROWTH_SCALE = 8;
  localparam int unsigned GROWTH_DIFF_W = GROWTH_AVG_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [GROWTH_DIFF_W-1:0] growth_diff_t;

  logic                           value_en_q;
  logic                           step_en_q;
  logic                           update_en_q;

  res_t                           dg_q;
  res_t                           residual_q;
  err_t                           err_operand;
  logic         [PM_GROWTH_W-1:0] growth_q;
  logic                           growth_seen_q;
  logic                           data_prev_q;

  logic         [   SQ_RES_W-1:0] dg_square;
  logic         [   SQ_RES_W-1:0] residual_square;
  logic         [   SQ_ERR_W-1:0] err_square;
  power_t       [     POWERS-1:0] value;
  power_t       [     POWERS-1:0] value_q;
  power_t       [     POWERS-1:0] power_q;
  diff_t        [     POWERS-1:0] step_q;
  diff_t        [     POWERS-1:0] diff;
  growth_avg_t                    growth_avg_q;

  logic                           take;
  logic                           growth_take;
  logic         [PM_GROWTH_W-1:0] growth;
  growth_avg_t                    growth_base;
  growth_diff_t                   growth_diff;
  growth_diff_t                   growth_step;
  logic                           unused_bits;

  // Decode the value, step and update slots one slot ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_en_q  <= 1'b0;
      step_en_q   <= 1'b0;
      update_en_q <= 1'b0;
    end else begin
      value_en_q  <= (frame_i.slot == VALUE_SLOT - 1'b1);
      step_en_q   <= (frame_i.slot == STEP_SLOT - 1'b1);
      update_en_q <= (frame_i.slot == UPDATE_SLOT - 1'b1);
    end
  end

  // Take the phase-0 values of the symbol. A value that is not given before
  // the update counts as zero.
  assign take = in_reset_i | update_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dg_q       <= '0;
      residual_q <= '0;
    end else if (take) begin
      dg_q       <= '0;
      residual_q <= '0;
    end else if (residual_i.valid && !residual_i.phase) begin
      dg_q       <= residual_i.dg;
      residual_q <= residual_i.residual;
    end
  end

  // Square the error straight from the decision unit's flops, so that it is
  // ready in the value slot. It is zero in every other cycle.
  assign err_operand = err_i.valid ? err_i.e : '0;

  // Square from the flops in two stages
  mz_nlms_mul #(
      .A_W     (RES_W),
      .B_W     (RES_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .PROD_W  (SQ_RES_W)
  ) u_dg_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(1'b1),
      .join_en_i(1'b1),
      .a_i      (dg_q),
      .b_i      (dg_q),
      .prod_o   (dg_square)
  );

  mz_nlms_mul #(
      .A_W     (RES_W),
      .B_W     (RES_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .PROD_W  (SQ_RES_W)
  ) u_residual_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(1'b1),
      .join_en_i(1'b1),
      .a_i      (residual_q),
      .b_i      (residual_q),
      .prod_o   (residual_square)
  );

  mz_nlms_mul #(
      .A_W     (ERR_W),
      .B_W     (ERR_W),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1),
      .PROD_W  (SQ_ERR_W)
  ) u_err_square (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(1'b1),
      .join_en_i(1'b1),
      .a_i      (err_operand),
      .b_i      (err_operand),
      .prod_o   (err_square)
  );

  // Scale the squares to Q2.30, saturating
  function automatic power_t scale_square(logic [SQ_RES_W-SQ_SHIFT-1:0] scaled);
    if (scaled[SQ_RES_W-SQ_SHIFT-1:POWER_W] != '0) return '1;
    return scaled[POWER_W-1:0];
  endfunction

  assign value[PWR_D] = scale_square(dg_square[SQ_RES_W-1:SQ_SHIFT]);
  assign value[PWR_R] = scale_square(residual_square[SQ_RES_W-1:SQ_SHIFT]);
  assign value[PWR_E] = power_t'(err_square);
  assign value[PWR_ED] = value[PWR_R];
  assign unused_bits = ^{dg_square[SQ_SHIFT-1:0], residual_square[SQ_SHIFT-1:0],
                         growth_step[GROWTH_AVG_W], frame_i.last};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else if (value_en_q) begin
      value_q <= value;
    end
  end

  // Leak towards the new value with a rounding-down shift, the step a slot
  // ahead of the update
  always_comb begin
    for (int i = 0; i < POWERS; i++) begin
      diff[i] = diff_t'({1'b0, value_q[i]}) - diff_t'({1'b0, power_q[i]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (step_en_q) begin
      for (int i = 0; i < POWERS; i++) begin
        step_q[i] <= diff[i] >>> ((i == PWR_ED) ? ed_shift_i : mon_shift_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= '0;
    end else if (in_reset_i) begin
      power_q <= '0;
    end else if (update_en_q) begin
      for (int i = 0; i < POWERS; i++) begin
        power_q[i] <= power_q[i] + step_q[i][POWER_W-1:0];
      end
    end
  end

  // Keep the growth of the last DATA symbol until the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      growth_q      <= '0;
      growth_seen_q <= 1'b0;
    end else if (take) begin
      growth_q      <= '0;
      growth_seen_q <= 1'b0;
    end else if (growth_valid_i) begin
      growth_q      <= growth_i;
      growth_seen_q <= 1'b1;
    end
  end

  // Average the growth in data mode, from zero at receive DATA symbol 0
  assign growth_take = rx_data_i & (growth_seen_q | growth_valid_i);
  assign growth = growth_valid_i ? growth_i : growth_q;
  assign growth_base = data_prev_q ? growth_avg_q : '0;
  assign growth_diff = growth_diff_t'({growth, GROWTH_SCALE'(0)}) -
                       growth_diff_t'({1'b0, growth_base});
  assign growth_step = growth_diff >>> mon_shift_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      growth_avg_q <= '0;
      data_prev_q  <= 1'b0;
    end else if (in_reset_i) begin
      growth_avg_q <= '0;
      data_prev_q  <= 1'b0;
    end else if (update_en_q) begin
      data_prev_q <= rx_data_i;
      if (growth_take) begin
        growth_avg_q <= growth_base + growth_step[GROWTH_AVG_W-1:0];
      end else if (rx_data_i) begin
        growth_avg_q <= growth_base;
      end
    end
  end

  assign mon_o.pwr_d  = power_q[PWR_D];
  assign mon_o.pwr_r  = power_q[PWR_R];
  assign mon_o.pwr_e  = power_q[PWR_E];
  assign mon_o.pwr_ed = power_q[PWR_ED];
  assign mon_o.growth = growth_avg_q;

endmodule
