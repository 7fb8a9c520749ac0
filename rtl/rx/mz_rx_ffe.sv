// Feed-forward equalizer
module mz_rx_ffe
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  rx_ffe_strobe_t                strobe_i,
    input  logic                          in_reset_i,
    input  pair_state_e                   state_i,
    input  logic                          guard_i,
    input  rx_cfg_t                       rx_cfg_i,
    input  rx_residual_t                  residual_i,
    input  tcs_dec_t                      dec_i,
    output rx_z_t                         z_o,
    output ffe_coef_t      [         1:0] pair_coef_o,
    output logic           [FFE_TAPS-1:0] lms_write_o,
    input  coef_req_t                     coef_req_i,
    output coef_rsp_t                     coef_rsp_o
);

  localparam int unsigned PROD_W = RES_W + FFE_COEF_W;
  localparam int unsigned ACC_W = PROD_W + HIST_W;
  localparam int unsigned ACC_LO_W = ACC_W / 2;
  localparam int unsigned ACC_HI_W = ACC_W - ACC_LO_W;
  localparam int unsigned SUM_W = ACC_W + 1;
  localparam int unsigned UPD_PROD_W = RES_W + ERR_W;
  localparam int unsigned STEP_W = UPD_PROD_W - UPD_ROUND_BASE - MU_SHIFT_MIN;
  localparam int unsigned COEF_WIDE_W = FFE_COEF_W + 1;
  localparam int unsigned PHASES = 2;
  localparam int unsigned MU_VALUES = 2 ** MU_SHIFT_W;

  typedef logic [FFE_TAP_W-1:0] tap_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [UPD_PROD_W-1:0] upd_prod_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [STEP_W:0] step_wide_t;
  typedef logic signed [COEF_WIDE_W-1:0] coef_wide_t;
  typedef logic [MU_VALUES-1:0] mu_select_t;

  localparam coef_wide_t COEF_MAX = coef_wide_t'({1'b0, {(FFE_COEF_W - 1) {1'b1}}});
  localparam coef_wide_t COEF_MIN = -COEF_MAX - coef_wide_t'(1);
  localparam mu_select_t MU_SELECT_ZERO = mu_select_t'(1);

  function automatic logic adapts(pair_state_e state);
    case (state)
      ST_FAR_TRAIN, ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_SWITCHOVER, ST_DATA: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Hold r_1(n) from slot 14 until r_0(n) arrives in slot 34, then shift both
  // histories together, so that they hold u(n) from slot 35 to slot 33 of the
  // next frame.
  res_t                r1_new_q;
  res_t [HIST_LEN-1:0] r0_hist_q;
  res_t [HIST_LEN-1:0] r1_hist_q;
  logic                r1_new_en;
  logic                hist_en;

  assign r1_new_en = in_reset_i | (residual_i.valid & residual_i.phase);
  assign hist_en   = in_reset_i | (residual_i.valid & ~residual_i.phase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_new_q <= '0;
    end else if (r1_new_en) begin
      r1_new_q <= in_reset_i ? '0 : residual_i.residual;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_hist_q <= '0;
      r1_hist_q <= '0;
    end else if (hist_en) begin
      if (in_reset_i) begin
        r0_hist_q <= '0;
        r1_hist_q <= '0;
      end else begin
        r0_hist_q <= {r0_hist_q[HIST_LEN-2:0], residual_i.residual};
        r1_hist_q <= {r1_hist_q[HIST_LEN-2:0], r1_new_q};
      end
    end
  end

  // Hold the coefficients
  ffe_coef_t coef_q[FFE_TAPS];

  // Decode the window request
  logic win_hit;
  logic win_index_ok;
  logic win_err;
  logic win_write;
  tap_t win_tap;

  assign win_hit = coef_req_i.valid & (coef_req_i.space == CS_FFE);
  assign win_index_ok = (coef_req_i.index < COEF_INDEX_W'(FFE_TAPS));
  assign win_tap = tap_t'(coef_req_i.index);
  assign win_err = win_hit & (in_reset_i | ~win_index_ok |
                              (coef_req_i.write & (win_tap == rx_cfg_i.ffe_ref_tap)));
  assign win_write = win_hit & coef_req_i.write & ~win_err;

  // Answer in the same cycle
  ffe_coef_t win_value;
  logic      win_read;

  assign win_value = (win_tap == rx_cfg_i.ffe_ref_tap) ? rx_cfg_i.ffe_ref_value : coef_q[win_tap];
  assign win_read = win_hit & ~coef_req_i.write & ~win_err;

  assign coef_rsp_o.done = win_hit;
  assign coef_rsp_o.err = win_err;
  assign coef_rsp_o.rdata = win_read ? $unsigned(DATA_W'(win_value)) : '0;

  // Take e(n) in slot 40, zero in a frame without a decision
  err_t e_q;
  logic e_en;

  assign e_en = in_reset_i | strobe_i.dec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_q <= '0;
    end else if (e_en) begin
      e_q <= (in_reset_i || !dec_i.valid) ? '0 : dec_i.e;
    end
  end

  // Take the update conditions of frame n in slot 47. The step shift is held
  // one-hot, so that the rounding stage picks one of the fixed shifts and no
  // shift decode lies in front of upd_delta_q.
  logic       adapt_q;
  mu_select_t mu_select_q;
  logic       adapt_en;

  assign adapt_en = in_reset_i | strobe_i.frame_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adapt_q     <= 1'b0;
      mu_select_q <= MU_SELECT_ZERO;
    end else if (adapt_en) begin
      adapt_q     <= ~in_reset_i & adapts(state_i) & rx_cfg_i.ffe_on & ~guard_i;
      mu_select_q <= in_reset_i ? MU_SELECT_ZERO : MU_SELECT_ZERO << rx_cfg_i.ffe_mu_shift;
    end
  end

  // Hold the update while a snapshot is in force in frame n + 1
  logic snap_q;
  logic snap_en;

  assign snap_en = in_reset_i | strobe_i.frame_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= 1'b0;
    end else if (snap_en) begin
      snap_q <= ~in_reset_i & rx_cfg_i.snap_ffe;
    end
  end

  // Take u_j(n) for the update lanes, tap 4k + lane at step k
  res_t [UPD_LANES-1:0] upd_op_q;
  logic                 upd_op_en;

  assign upd_op_en = in_reset_i | strobe_i.upd_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_op_q <= '0;
    end else if (upd_op_en) begin
      for (int unsigned lane = 0; lane < UPD_LANES; lane++) begin
        if (in_reset_i) begin
          upd_op_q[lane] <= '0;
        end else if (lane % 2 == 0) begin
          upd_op_q[lane] <= r0_hist_q[{strobe_i.upd_read_step, 1'(lane/2)}];
        end else begin
          upd_op_q[lane] <= r1_hist_q[{strobe_i.upd_read_step, 1'(lane/2)}];
        end
      end
    end
  end

  // Multiply by e(n) and round to the step
  upd_prod_t [UPD_LANES-1:0] upd_prod_s2;
  step_t     [UPD_LANES-1:0] upd_delta_q;
  logic                      upd_delta_en;

  for (genvar lane = 0; lane < UPD_LANES; lane++) begin : g_upd_lane
    mz_staged_mul #(
        .A_W(RES_W),
        .B_W(ERR_W)
    ) u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .part_en_i(strobe_i.upd_mul1),
        .join_en_i(strobe_i.upd_mul2),
        .a_i      (upd_op_q[lane]),
        .b_i      (e_q),
        .prod_o   (upd_prod_s2[lane])
    );
  end

  // Round at 2^(14 + mu) as floor((floor(p / 2^(14 + mu)) + 1) / 2), which
  // equals the specified (p + 2^(14 + mu)) >> (15 + mu) and needs no wide
  // rounding constant.
  function automatic step_t round_step(upd_prod_t product, mu_select_t mu_select);
    step_wide_t shifted;
    step_wide_t halved;
    shifted = '0;
    for (int unsigned mu = 0; mu < MU_VALUES; mu++) begin
      if (mu_select[mu]) shifted = shifted | step_wide_t'(product >>> (UPD_ROUND_BASE + mu));
    end
    halved = shifted + step_wide_t'(1);
    return step_t'(halved >>> 1);
  endfunction

  assign upd_delta_en = in_reset_i | strobe_i.upd_delta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_delta_q <= '0;
    end else if (upd_delta_en) begin
      for (int unsigned lane = 0; lane < UPD_LANES; lane++) begin
        upd_delta_q[lane] <= in_reset_i ? '0 : round_step(upd_prod_s2[lane], mu_select_q);
      end
    end
  end

  // Subtract the step from the coefficient as it stands in the write slot, so
  // that a window write in an earlier slot is kept
  ffe_coef_t [UPD_LANES-1:0] lms_value;

  always_comb begin
    for (int unsigned lane = 0; lane < UPD_LANES; lane++) begin
      coef_wide_t difference;
      difference = coef_wide_t'(coef_q[{strobe_i.upd_write_step, UPD_LANE_W'(lane)}]) -
                   coef_wide_t'(upd_delta_q[lane]);
      if (difference > COEF_MAX) begin
        lms_value[lane] = ffe_coef_t'(COEF_MAX);
      end else if (difference < COEF_MIN) begin
        lms_value[lane] = ffe_coef_t'(COEF_MIN);
      end else begin
        lms_value[lane] = ffe_coef_t'(difference);
      end
    end
  end

  // Write the coefficients, a window write before the update of its tap
  logic [FFE_TAPS-1:0] lms_write;
  logic [FFE_TAPS-1:0] win_write_tap;
  logic                lms_allowed;

  assign lms_allowed = strobe_i.upd_write & adapt_q & ~snap_q & ~in_reset_i;

  always_comb begin
    for (int unsigned tap = 0; tap < FFE_TAPS; tap++) begin
      win_write_tap[tap] = win_write & (win_tap == tap_t'(tap));
      lms_write[tap] = lms_allowed & ~win_write_tap[tap] &
                       (strobe_i.upd_write_step == UPD_STEP_W'(tap / UPD_LANES)) &
                       (rx_cfg_i.ffe_ref_tap != tap_t'(tap));
    end
  end

  ffe_coef_t                coef_d  [FFE_TAPS];
  logic      [FFE_TAPS-1:0] coef_en;

  always_comb begin
    for (int unsigned tap = 0; tap < FFE_TAPS; tap++) begin
      coef_en[tap] = in_reset_i | win_write_tap[tap] | lms_write[tap];
      if (in_reset_i) begin
        coef_d[tap] = '0;
      end else if (win_write_tap[tap]) begin
        coef_d[tap] = ffe_coef_t'(coef_req_i.wdata[FFE_COEF_W-1:0]);
      end else begin
        coef_d[tap] = lms_value[tap%UPD_LANES];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '{default: '0};
    end else begin
      for (int unsigned tap = 0; tap < FFE_TAPS; tap++) begin
        if (coef_en[tap]) coef_q[tap] <= coef_d[tap];
      end
    end
  end

  assign lms_write_o = lms_write;

  // Read tap pair i for the filter and the filtered symbols in slot 26 - i.
  // Tap 0 has a multiplier of its own because r_0(n) arrives only in slot 34.
  ffe_coef_t [PHASES-1:0] pair_coef_q;
  res_t      [PHASES-1:0] pair_res_q;
  logic                   pair_en;
  logic      [HIST_W-1:0] pair_index;
  logic      [HIST_W-1:0] pair_older;
  logic                   pair_newest;
  ffe_coef_t [PHASES-1:0] pair_value;

  assign pair_en     = in_reset_i | strobe_i.pair.read;
  assign pair_index  = strobe_i.pair.index;
  assign pair_older  = pair_index - HIST_W'(1);
  assign pair_newest = (pair_index == '0);

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_pair_value
    tap_t tap;
    assign tap = {pair_index, 1'(phase)};
    assign pair_value[phase] = (tap == rx_cfg_i.ffe_ref_tap) ? rx_cfg_i.ffe_ref_value : coef_q[tap];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_coef_q <= '0;
      pair_res_q  <= '0;
    end else if (pair_en) begin
      if (in_reset_i) begin
        pair_coef_q <= '0;
        pair_res_q  <= '0;
      end else begin
        pair_coef_q   <= pair_value;
        pair_res_q[0] <= pair_newest ? '0 : r0_hist_q[pair_older];
        pair_res_q[1] <= pair_newest ? r1_new_q : r1_hist_q[pair_older];
      end
    end
  end

  assign pair_coef_o = pair_coef_q;

  // Multiply and accumulate each phase
  prod_t [PHASES-1:0] pair_prod_s2;
  acc_t  [PHASES-1:0] pair_acc_q;
  logic               pair_acc_en;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_pair_lane
    mz_staged_mul #(
        .A_W(RES_W),
        .B_W(FFE_COEF_W)
    ) u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .part_en_i(strobe_i.pair.mul1),
        .join_en_i(strobe_i.pair.mul2),
        .a_i      (pair_res_q[phase]),
        .b_i      (pair_coef_q[phase]),
        .prod_o   (pair_prod_s2[phase])
    );
  end

  // Form the high half of each sum for both carries of the low half, and
  // pick it by that carry, to keep the accumulation loop short
  acc_t [PHASES-1:0] pair_acc_sum;

  for (genvar phase = 0; phase < PHASES; phase++) begin : g_pair_acc
    acc_t                prod_ext;
    logic [  ACC_LO_W:0] lo_total;
    logic [ACC_HI_W-1:0] hi_total [2];

    assign prod_ext = acc_t'(pair_prod_s2[phase]);
    assign lo_total = {1'b0, pair_acc_q[phase][ACC_LO_W-1:0]} + {1'b0, prod_ext[ACC_LO_W-1:0]};

    for (genvar carry = 0; carry < 2; carry++) begin : g_carry
      assign hi_total[carry] = pair_acc_q[phase][ACC_W-1:ACC_LO_W] + prod_ext[ACC_W-1:ACC_LO_W] +
                               ACC_HI_W'(carry);
    end

    assign pair_acc_sum[phase] = {hi_total[lo_total[ACC_LO_W]], lo_total[ACC_LO_W-1:0]};
  end

  assign pair_acc_en = in_reset_i | strobe_i.pair.acc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_acc_q <= '0;
    end else if (pair_acc_en) begin
      for (int unsigned phase = 0; phase < PHASES; phase++) begin
        if (in_reset_i) begin
          pair_acc_q[phase] <= '0;
        end else if (strobe_i.pair.first) begin
          pair_acc_q[phase] <= acc_t'(pair_prod_s2[phase]);
        end else begin
          pair_acc_q[phase] <= pair_acc_sum[phase];
        end
      end
    end
  end

  // Multiply tap 0 in slots 34 and 35. Its coefficient stays in the even
  // pair register from the last read in slot 26.
  prod_t tap0_prod_s2;

  mz_staged_mul #(
      .A_W(RES_W),
      .B_W(FFE_COEF_W)
  ) u_tap0_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(strobe_i.tap0_mul1),
      .join_en_i(strobe_i.tap0_mul2),
      .a_i      (residual_i.residual),
      .b_i      (pair_coef_q[0]),
      .prod_o   (tap0_prod_s2)
  );

  // Add the three parts in slot 36
  sum_t z_sum_q;
  logic z_sum_en;

  assign z_sum_en = in_reset_i | strobe_i.z_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_sum_q <= '0;
    end else if (z_sum_en) begin
      z_sum_q <= in_reset_i ? '0 :
                 sum_t'(pair_acc_q[0]) + sum_t'(pair_acc_q[1]) + sum_t'(tap0_prod_s2);
    end
  end

  // Round and saturate z(n) in slot 37
  res_t z_sat;
  res_t rx_tcs_z_q;
  logic rx_tcs_valid_q;
  logic z_en;

  assign z_sat = res_t'(round_sat(arith_t'(z_sum_q), SUM_W, FFE_FRAC_SHIFT, RES_W));

  assign z_en  = in_reset_i | strobe_i.z_round;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_tcs_z_q <= '0;
    end else if (z_en) begin
      rx_tcs_z_q <= in_reset_i ? '0 : z_sat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_tcs_valid_q <= 1'b0;
    end else begin
      rx_tcs_valid_q <= strobe_i.z_round & ~in_reset_i;
    end
  end

  assign z_o.valid = rx_tcs_valid_q;
  assign z_o.z     = rx_tcs_z_q;

  // Tie off what the equalizer does not use
  logic unused_inputs;

  assign unused_inputs = ^{
    coef_req_i.wdata[DATA_W-1:FFE_COEF_W],
    residual_i.dg,
    dec_i.y,
    dec_i.a,
    rx_cfg_i.dfe_mu_shift,
    rx_cfg_i.snap_dfe,
    rx_cfg_i.kp,
    rx_cfg_i.ki,
    rx_cfg_i.i_en
  };

endmodule
