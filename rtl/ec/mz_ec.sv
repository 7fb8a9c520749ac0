// Echo canceller
module mz_ec
  import mz_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  frame_t        frame_i,
    input  pair_ctl_t     ctl_cfg_i,
    input  adapt_cfg_t    cfg_i,
    input  tx_sym_t       sym_i,
    input  rx_xf_t        xf_i,
    input  nlms_ec_step_t step_i,
    output ec_echo_t      echo_o,
    output ec_count_t     count_o,
    output ec_xf_t        pass_xf_o,
    input  coef_req_t     coef_req_i,
    output coef_rsp_t     coef_rsp_o
);

  // Row layout, one field group per lane
  localparam int unsigned X_OLD_W = SYM_W;
  localparam int unsigned XF_OLD_W = XF_W;
  localparam int unsigned FIELD_W = EC_COEF_W + X_OLD_W + XF_OLD_W;
  localparam int unsigned COEF_LSB = 0;
  localparam int unsigned X_OLD_LSB = COEF_LSB + EC_COEF_W;
  localparam int unsigned XF_OLD_LSB = X_OLD_LSB + X_OLD_W;
  localparam int unsigned ROW_W = FIELD_W * LANES;

  // Reduction and estimate
  localparam int unsigned LEVELS = 4;
  localparam int unsigned SUM_W = EC_ACC_W + LEVELS;
  localparam int unsigned ECHO_SHIFT = 16;

  // Fixed slots
  localparam slot_t HALF_ROWS = slot_t'(EC_ROWS_PER_PHASE);
  localparam slot_t PHASE0_FIRST_ROW = slot_t'(0);
  localparam slot_t PHASE0_LAST_ROW = slot_t'(EC_ROWS_PER_PHASE - 1);
  localparam slot_t PHASE1_FIRST_ROW = slot_t'(EC_ROWS_PER_PHASE);
  localparam slot_t PHASE1_LAST_ROW = slot_t'(EC_ROWS - 1);
  localparam slot_t PASS_START_SLOT = slot_t'(0);
  localparam slot_t DELTA0_LOAD_SLOT = slot_t'(1);

  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);

  typedef logic signed [EC_COEF_W-1:0] coef_t;
  typedef logic signed [EC_ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PASS_COUNT_W-1:0] count_t;
  typedef logic [LANE_COUNT_W-1:0] lane_count_t;

  typedef struct packed {
    slot_t row;
    logic  phase;
    logic  first;
    logic  last;
    logic  clear;
  } row_ctl_t;

  localparam count_t ROW_PRODUCTS = count_t'(LANES);

  logic  in_reset;
  slot_t slot;

  assign in_reset = ctl_cfg_i.in_reset;
  assign slot     = frame_i.slot;

  // Slot before a given one. The early decodes rely on the timer stepping by
  // one and wrapping from 47 to 0.
  function automatic slot_t slot_ahead(slot_t target);
    return (target == '0) ? slot_t'(LAST_SLOT) : target - slot_t'(1);
  endfunction

  // Decode the pass strobes one slot ahead
  logic pass_start_q;
  logic pass_flags_q;

  // The timer leaves reset in slot 0, so the slot-0 strobe resets high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_start_q <= 1'b1;
      pass_flags_q <= 1'b0;
    end else begin
      pass_start_q <= (slot == slot_ahead(PASS_START_SLOT));
      pass_flags_q <= (slot == slot_ahead(DELTA0_LOAD_SLOT));
    end
  end

  // Mark the clearing pass, which starts with the pair in reset
  logic pass_start;
  logic pass_clear_q;
  logic pass_clear_now;
  logic pass_hold_q;

  assign pass_start = pass_start_q;
  assign pass_clear_now = pass_start ? in_reset : pass_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_clear_q <= 1'b0;
      pass_hold_q  <= 1'b0;
    end else if (pass_start) begin
      pass_clear_q <= in_reset;
      pass_hold_q  <= cfg_i.snap_ec;
    end
  end

  // Take the update flags of the pass with the phase-0 delta
  logic pass_flags_en;
  logic pass_update_q;
  logic pass_decision_q;

  assign pass_flags_en = pass_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_update_q   <= 1'b0;
      pass_decision_q <= 1'b0;
    end else if (pass_flags_en) begin
      pass_update_q   <= step_i.load0 & step_i.update & ~pass_hold_q & ~pass_clear_q & ~in_reset;
      pass_decision_q <= step_i.load0 & step_i.decision;
    end
  end

  // Load the delta of each lane, cleared in reset. The phase-0 delta is
  // loaded at the end of slot 1 and the phase-1 delta at the end of slot 25,
  // just before the first multiply of their halves, so one register per lane
  // always holds the delta of the half being multiplied. A copy per lane keeps
  // the fan-out off the multipliers.
  (* keep *) delta_t [LANES-1:0] lane_delta_q;
  logic delta_en;

  assign delta_en = in_reset | step_i.load0 | step_i.load1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_delta_q <= '0;
    end else if (delta_en) begin
      lane_delta_q <= {LANES{in_reset ? '0 : step_i.delta}};
    end
  end

  // Capture the filtered symbols of the frame
  xf_t  xf_cap0_q;
  xf_t  xf_cap1_q;
  xf_t  xf_cap0_d;
  xf_t  xf_cap1_d;
  logic xf_cap_en;

  assign xf_cap_en = in_reset | xf_i.valid;
  assign xf_cap0_d = in_reset ? '0 : (xf_i.valid ? xf_i.xf0 : xf_cap0_q);
  assign xf_cap1_d = in_reset ? '0 : (xf_i.valid ? xf_i.xf1 : xf_cap1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xf_cap0_q <= '0;
      xf_cap1_q <= '0;
    end else if (xf_cap_en) begin
      xf_cap0_q <= xf_cap0_d;
      xf_cap1_q <= xf_cap1_d;
    end
  end

  // Hand the pass xf_0(n-1) and xf_1(n-2), the newest values of its rows
  xf_t  xf0_new_q;
  xf_t  xf1_mid_q;
  xf_t  xf1_new_q;
  logic xf_new_en;

  assign xf_new_en = in_reset | frame_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xf0_new_q <= '0;
      xf1_mid_q <= '0;
      xf1_new_q <= '0;
    end else if (xf_new_en) begin
      xf0_new_q <= xf_cap0_d;
      xf1_mid_q <= xf_cap1_d;
      xf1_new_q <= in_reset ? '0 : xf1_mid_q;
    end
  end

  assign pass_xf_o.xf0 = xf0_new_q;
  assign pass_xf_o.xf1 = xf1_new_q;

  // Read row t in slot t
  row_ctl_t row_ctl_s0_d;
  logic     ram_rd_en;
  slot_t    ram_rd_addr;
  row_t     ram_rd_data;

  assign ram_rd_en = 1'b1;
  assign ram_rd_addr = slot;

  assign row_ctl_s0_d.row = slot;
  assign row_ctl_s0_d.phase = (slot >= HALF_ROWS);
  assign row_ctl_s0_d.first = (slot == PHASE0_FIRST_ROW) | (slot == PHASE1_FIRST_ROW);
  assign row_ctl_s0_d.last = (slot == PHASE0_LAST_ROW) | (slot == PHASE1_LAST_ROW);
  assign row_ctl_s0_d.clear = pass_clear_now;

  // Pipeline the row controls
  logic     row_valid_s0;
  logic     row_valid_s1;
  logic     row_valid_s2;
  logic     row_valid_s3;
  logic     row_valid_s4;
  row_ctl_t row_ctl_s0;
  row_ctl_t row_ctl_s1;
  row_ctl_t row_ctl_s2;
  row_ctl_t row_ctl_s3;
  row_ctl_t row_ctl_s4;
  logic     row_update_s2;
  logic     row_update_s3;
  logic     row_update_d;

  assign row_update_d = pass_update_q & ~row_ctl_s1.clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_s0 <= 1'b0;
      row_valid_s1 <= 1'b0;
      row_valid_s2 <= 1'b0;
      row_valid_s3 <= 1'b0;
      row_valid_s4 <= 1'b0;
    end else begin
      row_valid_s0 <= 1'b1;
      row_valid_s1 <= row_valid_s0;
      row_valid_s2 <= row_valid_s1;
      row_valid_s3 <= row_valid_s2;
      row_valid_s4 <= row_valid_s3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_ctl_s0 <= '0;
      row_ctl_s1 <= '0;
      row_ctl_s2 <= '0;
      row_ctl_s3 <= '0;
      row_ctl_s4 <= '0;
      row_update_s2 <= 1'b0;
      row_update_s3 <= 1'b0;
    end else begin
      row_ctl_s0 <= row_ctl_s0_d;
      row_ctl_s1 <= row_ctl_s0;
      row_ctl_s2 <= row_ctl_s1;
      row_ctl_s3 <= row_ctl_s2;
      row_ctl_s4 <= row_ctl_s3;
      row_update_s2 <= row_update_d;
      row_update_s3 <= row_update_s2;
    end
  end

  // Copy the stage-0 row controls for each lane. The copies are kept apart
  // in synthesis, because one register driving the operand choice of every
  // lane costs a buffer tree behind the macro output.
  typedef struct packed {
    logic phase;
    logic first;
    logic clear;
  } lane_ctl_t;

  lane_ctl_t row_lane_ctl_d;
  (* keep *) lane_ctl_t [LANES-1:0] lane_row_ctl_s0;

  assign row_lane_ctl_d = '{
          phase: row_ctl_s0_d.phase,
          first: row_ctl_s0_d.first,
          clear: row_ctl_s0_d.clear
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_row_ctl_s0 <= '0;
    end else begin
      lane_row_ctl_s0 <= {LANES{row_lane_ctl_d}};
    end
  end

  // Split the row at the macro output and zero it in the clearing pass. The
  // macro output feeds only this selection and the operand registers, which
  // fits the slot after its access time.
  coef_t [LANES-1:0] rd_coef_s1;
  coef_t [LANES-1:0] row_coef_s1;
  sym_t  [LANES-1:0] row_x_s1;
  xf_t   [LANES-1:0] row_xf_s1;
  logic  [LANES-1:0] row_keep_s1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_field
    localparam int unsigned BASE = FIELD_W * lane;

    assign row_keep_s1[lane] = ~lane_row_ctl_s0[lane].clear;
    assign rd_coef_s1[lane] = coef_t'(ram_rd_data[BASE+COEF_LSB+:EC_COEF_W]);
    assign row_coef_s1[lane] = row_keep_s1[lane] ? rd_coef_s1[lane] : '0;
    assign row_x_s1[lane] = row_keep_s1[lane] ? sym_t'(ram_rd_data[BASE+X_OLD_LSB+:X_OLD_W]) : '0;
    assign row_xf_s1[lane] = row_keep_s1[lane] ? xf_t'(ram_rd_data[BASE+XF_OLD_LSB+:XF_OLD_W]) : '0;
  end

  // Bring in the newest values at the first row of a half
  sym_t new_x_s1;
  xf_t  new_xf_s1;

  assign new_x_s1  = row_keep_s1[0] ? sym_i.x : '0;
  assign new_xf_s1 = !row_keep_s1[0] ? '0 : (lane_row_ctl_s0[0].phase ? xf1_new_q : xf0_new_q);

  // Take the source of the pass as it is loaded. Row 0 is selected in the
  // slot of the flag load, so it bypasses the flag register.
  logic row_decision_s1;

  assign row_decision_s1 = pass_flags_en ? (step_i.load0 & step_i.decision) : pass_decision_q;

  // Keep the oldest values of the row for the next row's first lane
  sym_t carry_x_q;
  xf_t  carry_xf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_x_q  <= '0;
      carry_xf_q <= '0;
    end else if (row_valid_s0) begin
      carry_x_q  <= row_x_s1[LANES-1];
      carry_xf_q <= row_xf_s1[LANES-1];
    end
  end

  // Shift the delay lines by one lane
  sym_t [LANES-1:0] shift_x_s1;
  xf_t  [LANES-1:0] shift_xf_s1;
  xf_t  [LANES-1:0] mult_s1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_shift
    if (lane == 0) begin : g_head
      assign shift_x_s1[lane]  = lane_row_ctl_s0[lane].first ? new_x_s1 : carry_x_q;
      assign shift_xf_s1[lane] = lane_row_ctl_s0[lane].first ? new_xf_s1 : carry_xf_q;
    end else begin : g_body
      assign shift_x_s1[lane]  = row_x_s1[lane-1];
      assign shift_xf_s1[lane] = row_xf_s1[lane-1];
    end

    // The residual source takes the lane's own x_old, the decision source
    // the shifted xf
    assign mult_s1[lane] = row_decision_s1 ? shift_xf_s1[lane] : xf_t'(row_x_s1[lane]);
  end

  // Carry the shifted fields to the write-back
  sym_t [LANES-1:0] hold_x_s1;
  xf_t  [LANES-1:0] hold_xf_s1;
  sym_t [LANES-1:0] hold_x_s2;
  xf_t  [LANES-1:0] hold_xf_s2;
  sym_t [LANES-1:0] hold_x_s3;
  xf_t  [LANES-1:0] hold_xf_s3;
  sym_t [LANES-1:0] wr_x_s4;
  xf_t  [LANES-1:0] wr_xf_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_x_s1  <= '0;
      hold_xf_s1 <= '0;
    end else if (row_valid_s0) begin
      hold_x_s1  <= shift_x_s1;
      hold_xf_s1 <= shift_xf_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_x_s2  <= '0;
      hold_xf_s2 <= '0;
    end else if (row_valid_s1) begin
      hold_x_s2  <= hold_x_s1;
      hold_xf_s2 <= hold_xf_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_x_s3  <= '0;
      hold_xf_s3 <= '0;
    end else if (row_valid_s2) begin
      hold_x_s3  <= hold_x_s2;
      hold_xf_s3 <= hold_xf_s2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_x_s4  <= '0;
      wr_xf_s4 <= '0;
    end else if (row_valid_s3) begin
      wr_x_s4  <= hold_x_s3;
      wr_xf_s4 <= hold_xf_s3;
    end
  end

  // Serve coefficient accesses on the pass
  logic  [LANES-1:0] replace_s4;
  coef_t             replace_coef_s4;

  mz_ec_access #(
      .LANES(LANES)
  ) u_access (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_i           (slot),
      .in_reset_i       (in_reset),
      .coef_req_i       (coef_req_i),
      .coef_rsp_o       (coef_rsp_o),
      .rd_coef_s1_i     (rd_coef_s1),
      .replace_s4_o     (replace_s4),
      .replace_coef_s4_o(replace_coef_s4)
  );

  // Filter and update lanes
  acc_t  [LANES-1:0] lane_acc;
  coef_t [LANES-1:0] lane_coef_wr;
  logic  [LANES-1:0] lane_acc_sat;
  logic  [LANES-1:0] lane_coef_sat;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    mz_ec_lane u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .step1_en_i       (row_valid_s0),
        .step2_en_i       (row_valid_s1),
        .step3_en_i       (row_valid_s2),
        .step4_en_i       (row_valid_s3),
        .coef_s1_i        (row_coef_s1[lane]),
        .sym_s1_i         (shift_x_s1[lane]),
        .mult_s1_i        (mult_s1[lane]),
        .delta_i          (lane_delta_q[lane]),
        .acc_load_s4_i    (row_ctl_s3.first),
        .update_s4_i      (row_update_s3),
        .replace_s4_i     (replace_s4[lane]),
        .replace_coef_s4_i(replace_coef_s4),
        .acc_o            (lane_acc[lane]),
        .acc_sat_o        (lane_acc_sat[lane]),
        .coef_wr_o        (lane_coef_wr[lane]),
        .coef_sat_o       (lane_coef_sat[lane])
    );
  end

  // Write the row back in slot t + 5
  logic  ram_wr_en;
  slot_t ram_wr_addr;
  row_t  ram_wr_data;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pack
    localparam int unsigned BASE = FIELD_W * lane;

    assign ram_wr_data[BASE+COEF_LSB+:EC_COEF_W]  = lane_coef_wr[lane];
    assign ram_wr_data[BASE+X_OLD_LSB+:X_OLD_W]   = wr_x_s4[lane];
    assign ram_wr_data[BASE+XF_OLD_LSB+:XF_OLD_W] = wr_xf_s4[lane];
  end

  assign ram_wr_en   = row_valid_s4;
  assign ram_wr_addr = row_ctl_s4.row;

  mz_ram_2p #(
      .WORDS(EC_ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  // Reduce the lanes after the last row of a half
  logic [LEVELS-1:0] level_en;
  logic [LEVELS-1:0] level_valid_q;
  logic [LEVELS-1:0] level_sat_q;
  logic [LEVELS-1:0] level_phase_q;
  logic              half_sat_q;
  logic              half_sat_d;
  logic              half_done;
  sum_t              reduce_sum;

  assign half_done  = row_valid_s4 & row_ctl_s4.last;
  assign level_en   = {level_valid_q[LEVELS-2:0], half_done};

  // Collect the lane saturations of the half
  assign half_sat_d = (row_ctl_s3.first ? 1'b0 : half_sat_q) | (|lane_acc_sat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_sat_q <= 1'b0;
    end else if (row_valid_s3) begin
      half_sat_q <= half_sat_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_valid_q <= '0;
      level_sat_q   <= '0;
      level_phase_q <= '0;
    end else begin
      level_valid_q <= level_en;
      level_sat_q   <= {level_sat_q[LEVELS-2:0], half_sat_q};
      level_phase_q <= {level_phase_q[LEVELS-2:0], row_ctl_s4.phase};
    end
  end

  mz_ec_reduce #(
      .LANES(LANES)
  ) u_reduce (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .level_en_i(level_en),
      .acc_i     (lane_acc),
      .sum_o     (reduce_sum)
  );

  // Round and saturate the estimate
  logic   round_en;
  arith_t round_value;
  res_t   round_echo;
  logic   round_over;

  assign round_en    = level_valid_q[LEVELS-1];
  assign round_value = round_half_up(arith_t'(reduce_sum), SUM_W, ECHO_SHIFT);
  assign round_echo  = res_t'(saturate(round_value, RES_W));
  assign round_over  = ~in_range(round_value, RES_W);

  logic echo_valid_q;
  logic echo_phase_q;
  res_t echo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_valid_q <= 1'b0;
    end else begin
      echo_valid_q <= round_en;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_phase_q <= 1'b0;
      echo_q       <= '0;
    end else if (round_en) begin
      echo_phase_q <= level_phase_q[LEVELS-1];
      echo_q       <= round_echo;
    end
  end

  // Drop every estimate during a pair reset
  assign echo_o.valid = echo_valid_q & ~in_reset;
  assign echo_o.phase = echo_phase_q;
  assign echo_o.echo  = echo_q;

  // Count saturated halves until the next count pulse. The phase-1 estimate
  // is rounded after that pass's pulse, so it is counted with the next pass.
  logic [1:0] acc_sat_count_q;
  logic [1:0] acc_sat_count_d;
  logic       acc_sat_count_en;
  logic       half_sat_event;
  logic       pass_done;

  assign pass_done = row_valid_s3 & (row_ctl_s3.row == PHASE1_LAST_ROW);
  assign half_sat_event = round_en & (level_sat_q[LEVELS-1] | round_over);
  assign acc_sat_count_en = in_reset | pass_done | half_sat_event;

  always_comb begin
    if (in_reset || pass_done) begin
      acc_sat_count_d = '0;
    end else begin
      acc_sat_count_d = acc_sat_count_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sat_count_q <= '0;
    end else if (acc_sat_count_en) begin
      acc_sat_count_q <= acc_sat_count_d;
    end
  end

  // Count the work of each row at its accumulation step
  lane_count_t lane_coef_sat_count;
  count_t      row_products;
  count_t      row_updates;
  count_t      row_coef_sat;
  logic        row_counts;

  always_comb begin
    lane_coef_sat_count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_coef_sat_count = lane_coef_sat_count + lane_count_t'(lane_coef_sat[lane]);
    end
  end

  assign row_counts   = row_valid_s3 & ~in_reset;
  assign row_products = (row_counts & ~row_ctl_s3.clear) ? ROW_PRODUCTS : '0;
  assign row_updates  = (row_counts & row_update_s3) ? ROW_PRODUCTS - count_t'(|replace_s4) : '0;
  assign row_coef_sat = row_counts ? count_t'(lane_coef_sat_count) : '0;

  count_t pass_products_q;
  count_t pass_updates_q;
  count_t pass_coef_sat_q;
  count_t pass_products_d;
  count_t pass_updates_d;
  count_t pass_coef_sat_d;
  logic   pass_first_row;

  assign pass_first_row  = (row_ctl_s3.row == PHASE0_FIRST_ROW);
  assign pass_products_d = (pass_first_row ? '0 : pass_products_q) + row_products;
  assign pass_updates_d  = (pass_first_row ? '0 : pass_updates_q) + row_updates;
  assign pass_coef_sat_d = (pass_first_row ? '0 : pass_coef_sat_q) + row_coef_sat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_products_q <= '0;
      pass_updates_q  <= '0;
      pass_coef_sat_q <= '0;
    end else if (row_valid_s3) begin
      pass_products_q <= pass_products_d;
      pass_updates_q  <= pass_updates_d;
      pass_coef_sat_q <= pass_coef_sat_d;
    end
  end

  // Report the pass in slot 4 of the next frame, after its last write
  logic count_valid_q;
  count_t count_products_q;
  count_t count_updates_q;
  count_t count_coef_sat_q;
  logic [1:0] count_acc_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= pass_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_products_q <= '0;
      count_updates_q  <= '0;
      count_coef_sat_q <= '0;
      count_acc_sat_q  <= '0;
    end else if (pass_done) begin
      count_products_q <= pass_products_d;
      count_updates_q  <= pass_updates_d;
      count_coef_sat_q <= pass_coef_sat_d;
      count_acc_sat_q  <= acc_sat_count_q;
    end
  end

  assign count_o.valid    = count_valid_q & ~in_reset;
  assign count_o.products = count_products_q;
  assign count_o.updates  = count_updates_q;
  assign count_o.acc_sat  = count_acc_sat_q;
  assign count_o.coef_sat = count_coef_sat_q;

  // Tie off unused inputs
  logic unused_inputs;

  assign unused_inputs = ^{
    ctl_cfg_i.state,
    ctl_cfg_i.role,
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.shp_swap_req,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_load,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    ctl_cfg_i.in_reset_next,
    cfg_i.freeze,
    cfg_i.guard,
    cfg_i.leak_shift,
    cfg_i.eps,
    cfg_i.mu_track,
    cfg_i.mu_gear,
    cfg_i.gear_len,
    cfg_i.rx_gain,
    cfg_i.dc_shift,
    sym_i.on,
    row_ctl_s4.first,
    row_ctl_s4.clear
  };

endmodule
