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

  // The error arrives in slot 40 and its square is ready in the value slot.
  // The leak of each power is formed early in the frame, once a commit at
  // the boundary has set the shifts.
  localparam slot_t POWER_SHIFT_SLOT = slot_t'(1);
  localparam slot_t LEAK_LOW_SLOT = slot_t'(2);
  localparam slot_t LEAK_HIGH_SLOT = slot_t'(3);
  localparam slot_t GROWTH_DIFF_SLOT = slot_t'(41);
  localparam slot_t VALUE_SLOT = slot_t'(42);
  localparam slot_t STEP_SLOT = slot_t'(43);
  localparam slot_t UPDATE_SLOT = slot_t'(44);
  localparam int unsigned SQ_RES_W = 2 * RES_W;
  localparam int unsigned SQ_ERR_W = 2 * ERR_W;
  localparam int unsigned SQ_SHIFT = 6;
  localparam int unsigned HALF_W = POWER_W / 2;
  localparam int unsigned POWERS = 4;
  localparam int unsigned PWR_D = 0;
  localparam int unsigned PWR_R = 1;
  localparam int unsigned PWR_E = 2;
  localparam int unsigned PWR_ED = 3;
  localparam int unsigned GROWTH_SCALE = 8;
  localparam int unsigned GROWTH_DIFF_W = GROWTH_AVG_W + 1;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic signed [GROWTH_DIFF_W-1:0] growth_diff_t;

  logic                           power_shift_en_q;
  logic                           leak_low_en_q;
  logic                           leak_high_en_q;
  logic                           growth_diff_en_q;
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
  logic         [MON_SHIFT_W-1:0] shift_q          [POWERS];
  half_t        [     POWERS-1:0] low_mask;
  power_t       [     POWERS-1:0] value;
  power_t       [     POWERS-1:0] power_q;
  power_t       [     POWERS-1:0] power_shifted_q;
  power_t       [     POWERS-1:0] value_shifted_q;
  power_t       [     POWERS-1:0] leak_q;
  logic         [     POWERS-1:0] leak_carry_q;
  logic         [     POWERS-1:0] borrow_q;
  half_t        [     POWERS-1:0] sum_low_q;
  logic         [     POWERS-1:0] sum_carry_q;
  growth_avg_t                    growth_avg_q;

  logic                           take;
  logic                           growth_take;
  growth_avg_t                    growth_base;
  growth_diff_t                   growth_diff_q;
  growth_diff_t                   growth_step_q;
  growth_avg_t                    growth_next_q;
  logic                           unused_bits;

  // Decode the update slots one slot ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_shift_en_q <= 1'b0;
      leak_low_en_q    <= 1'b0;
      leak_high_en_q   <= 1'b0;
      growth_diff_en_q <= 1'b0;
      value_en_q       <= 1'b0;
      step_en_q        <= 1'b0;
      update_en_q      <= 1'b0;
    end else begin
      power_shift_en_q <= (frame_i.slot == POWER_SHIFT_SLOT - 1'b1);
      leak_low_en_q    <= (frame_i.slot == LEAK_LOW_SLOT - 1'b1);
      leak_high_en_q   <= (frame_i.slot == LEAK_HIGH_SLOT - 1'b1);
      growth_diff_en_q <= (frame_i.slot == GROWTH_DIFF_SLOT - 1'b1);
      value_en_q       <= (frame_i.slot == VALUE_SLOT - 1'b1);
      step_en_q        <= (frame_i.slot == STEP_SLOT - 1'b1);
      update_en_q      <= (frame_i.slot == UPDATE_SLOT - 1'b1);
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
  mz_staged_mul #(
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

  mz_staged_mul #(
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

  mz_staged_mul #(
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
                         growth_step_q[GROWTH_AVG_W], frame_i.last};

  // Copy the leak shift of each power. The shifts change only at a frame
  // boundary and are first used in slot 1, so the copy a cycle late is
  // exact, and it keeps the fan-out of the shifters off the register file.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '{default: '0};
    end else begin
      for (int i = 0; i < POWERS; i++) begin
        shift_q[i] <= (i == PWR_ED) ? ed_shift_i : mon_shift_i;
      end
    end
  end

  // The update PWR + ((V - PWR) >>> K) is formed as
  // (PWR - (PWR >> K) - 1) + (V >> K) + 1, less one where the bits that the
  // shift drops are smaller in V than in PWR. Every shift has a slot of its
  // own, and no carry runs over more than half a word in one cycle.

  // Mark the bits that the shift drops. A legal shift drops at most
  // MON_SHIFT_MAX bits, all of them in the low half.
  always_comb begin
    for (int i = 0; i < POWERS; i++) begin
      for (int b = 0; b < HALF_W; b++) begin
        low_mask[i][b] = (MON_SHIFT_W'(b) < shift_q[i]);
      end
    end
  end

  // Shift the old power, then form the leak PWR - (PWR >> K) - 1, low half
  // first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_shifted_q <= '0;
    end else if (power_shift_en_q) begin
      for (int i = 0; i < POWERS; i++) begin
        power_shifted_q[i] <= power_q[i] >> shift_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_q       <= '0;
      leak_carry_q <= '0;
    end else begin
      for (int i = 0; i < POWERS; i++) begin
        if (leak_low_en_q) begin
          {leak_carry_q[i], leak_q[i][HALF_W-1:0]} <=
              {1'b0, power_q[i][HALF_W-1:0]} + {1'b0, ~power_shifted_q[i][HALF_W-1:0]};
        end
        if (leak_high_en_q) begin
          leak_q[i][POWER_W-1:HALF_W] <= power_q[i][POWER_W-1:HALF_W] +
              ~power_shifted_q[i][POWER_W-1:HALF_W] + half_t'(leak_carry_q[i]);
        end
      end
    end
  end

  // Shift the value and compare the bits that the shift drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_shifted_q <= '0;
      borrow_q        <= '0;
    end else if (value_en_q) begin
      for (int i = 0; i < POWERS; i++) begin
        value_shifted_q[i] <= value[i] >> shift_q[i];
        borrow_q[i] <= ((value[i][HALF_W-1:0] & low_mask[i]) <
                        (power_q[i][HALF_W-1:0] & low_mask[i]));
      end
    end
  end

  // Add the low half of the shifted value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_low_q   <= '0;
      sum_carry_q <= '0;
    end else if (step_en_q) begin
      for (int i = 0; i < POWERS; i++) begin
        {sum_carry_q[i], sum_low_q[i]} <= {1'b0, leak_q[i][HALF_W-1:0]} +
            {1'b0, value_shifted_q[i][HALF_W-1:0]} + (HALF_W + 1)'(!borrow_q[i]);
      end
    end
  end

  // Add the high half and update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= '0;
    end else if (in_reset_i) begin
      power_q <= '0;
    end else if (update_en_q) begin
      for (int i = 0; i < POWERS; i++) begin
        power_q[i] <= {
          leak_q[i][POWER_W-1:HALF_W] + value_shifted_q[i][POWER_W-1:HALF_W] +
              half_t'(sum_carry_q[i]),
          sum_low_q[i]
        };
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

  // Form the next average ahead of the update, one operation a slot. The
  // decision unit gives the growth in slot 45, after the update, so the
  // kept growth and the average hold from then to the update.
  assign growth_base = data_prev_q ? growth_avg_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      growth_diff_q <= '0;
      growth_step_q <= '0;
      growth_next_q <= '0;
    end else begin
      if (growth_diff_en_q) begin
        growth_diff_q <= growth_diff_t'({growth_q, GROWTH_SCALE'(0)}) -
                         growth_diff_t'({1'b0, growth_base});
      end
      if (value_en_q) begin
        growth_step_q <= growth_diff_q >>> shift_q[PWR_D];
      end
      if (step_en_q) begin
        growth_next_q <= growth_base + growth_step_q[GROWTH_AVG_W-1:0];
      end
    end
  end

  // Average the growth in data mode, from zero at receive DATA symbol 0
  assign growth_take = rx_data_i & growth_seen_q;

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
        growth_avg_q <= growth_next_q;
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
