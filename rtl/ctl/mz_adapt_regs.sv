// Adaptive unit registers of one pair
module mz_adapt_regs
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         boundary_i,
    input  offset_t      offset_i,
    input  word_t        wdata_i,
    input  logic         wr_i,
    input  logic         commit_i,
    input  pair_state_e  state_i,
    input  logic         in_reset_i,
    input  logic         count_clear_i,
    input  ec_count_t    ec_count_i,
    input  nlms_status_t nlms_status_i,
    input  logic         guard_i,
    input  logic         snap_ec_i,
    output logic         mapped_o,
    output logic         ro_o,
    output logic         wr_err_o,
    output word_t        rdata_o,
    output adapt_cfg_t   cfg_o
);

  // Fields loaded by a commit
  typedef struct packed {
    logic [LEAK_W-1:0]                leak_shift;
    logic [EPS_W-1:0]                 eps;
    logic [MU_W-1:0]                  mu_track;
    logic [GEARS-1:0][MU_W-1:0]       mu_gear;
    logic [GEARS-2:0][GEAR_LEN_W-1:0] gear_len;
    logic [DC_SHIFT_W-1:0]            dc_shift;
  } staged_t;

  localparam staged_t STAGED_RESET = '{
      leak_shift: LEAK_W'(NLMS_LEAK_RESET),
      eps: EPS_W'(NLMS_EPS_RESET),
      mu_track: MU_W'(NLMS_MU_TRACK_RESET),
      mu_gear: NLMS_MU_GEAR_RESET,
      gear_len: NLMS_GEAR_LEN_RESET,
      dc_shift: DC_SHIFT_W'(RX_DC_SHIFT_RESET)
  };

  staged_t                   stage_q;
  staged_t                   active_q;
  logic                      freeze_q;
  logic                      freeze_active_q;
  logic    [  RX_GAIN_W-1:0] rx_gain_q;
  logic    [  RX_GAIN_W-1:0] rx_gain_active_q;
  count_t  [EC_COUNTERS-1:0] count_q;

  offset_t                   offset;
  word_t                     wdata;
  logic    [     LEAK_W-1:0] wdata_leak;
  logic    [      EPS_W-1:0] wdata_eps;
  logic    [       MU_W-1:0] wdata_mu;
  logic    [ GEAR_LEN_W-1:0] wdata_gear_len;
  logic    [  RX_GAIN_W-1:0] wdata_rx_gain;
  logic    [ DC_SHIFT_W-1:0] wdata_dc_shift;

  logic                      ec_ctrl_sel;
  logic                      rx_gain_sel;
  logic                      staged_sel;
  logic    [      GEARS-1:0] mu_gear_sel;
  logic    [      GEARS-2:0] gear_len_sel;
  logic                      gain_state_ok;
  word_t                     ec_status_word;
  staged_t                   stage_write;
  logic                      stage_wr;
  logic                      freeze_wr;
  logic                      rx_gain_wr;
  logic                      pass_done;
  count_t  [EC_COUNTERS-1:0] count_add;
  logic    [EC_COUNTERS-1:0] count_load;

  assign offset         = offset_i;
  assign wdata          = wdata_i;

  // Fields of the write data
  assign wdata_leak     = wdata[NLMS_LEAK_LSB+:LEAK_W];
  assign wdata_eps      = wdata[EPS_W-1:0];
  assign wdata_mu       = wdata[MU_W-1:0];
  assign wdata_gear_len = wdata[GEAR_LEN_W-1:0];
  assign wdata_rx_gain  = wdata[RX_GAIN_W-1:0];
  assign wdata_dc_shift = wdata[RX_DC_SHIFT_LSB+:DC_SHIFT_W];

  // Select the gear registers
  always_comb begin
    for (int g = 0; g < GEARS; g++) begin
      mu_gear_sel[g] = (offset == OFS_NLMS_MU_GEAR0 + offset_t'(WORD_BYTES * g));
    end
    for (int g = 0; g < GEARS - 1; g++) begin
      gear_len_sel[g] = (offset == OFS_NLMS_GEAR_LEN0 + offset_t'(WORD_BYTES * g));
    end
  end

  assign ec_ctrl_sel = (offset == OFS_EC_CTRL);
  assign rx_gain_sel = (offset == OFS_RX_GAIN);
  assign staged_sel = (offset == OFS_NLMS_LEAK) | (offset == OFS_NLMS_EPS) |
                      (offset == OFS_NLMS_MU_TRACK) | (offset == OFS_RX_DC) |
                      (|mu_gear_sel) | (|gear_len_sel);

  // The gain scales the learned echo, so it moves only while nothing adapts
  assign gain_state_ok = (state_i == ST_IDLE) | (state_i == ST_SILENCE) | (state_i == ST_FAIL);

  // Show the pass status, which the step control loads after each pass
  always_comb begin
    ec_status_word = '0;
    ec_status_word[EC_STATUS_GEAR_LSB+:EC_STATUS_GEAR_W] = nlms_status_i.gear;
    ec_status_word[EC_STATUS_DECISION_BIT] = nlms_status_i.decision;
    ec_status_word[EC_STATUS_UPDATING_BIT] = nlms_status_i.updating;
    ec_status_word[EC_STATUS_TX_ON_LSB+:TX_ON_W] = nlms_status_i.tx_on;
  end

  // Decode
  always_comb begin
    mapped_o = 1'b1;
    ro_o     = 1'b1;
    wr_err_o = 1'b0;
    rdata_o  = '0;
    case (offset)
      OFS_CNT_EC_ACC_SAT:  rdata_o = count_q[EC_COUNT_ACC_SAT];
      OFS_CNT_EC_COEF_SAT: rdata_o = count_q[EC_COUNT_COEF_SAT];
      OFS_EC_PROD_LAST:    rdata_o = count_q[EC_COUNT_PROD_LAST];
      OFS_EC_UPD_LAST:     rdata_o = count_q[EC_COUNT_UPD_LAST];
      OFS_EC_PROD_TOTAL:   rdata_o = count_q[EC_COUNT_PROD_TOTAL];
      OFS_EC_UPD_TOTAL:    rdata_o = count_q[EC_COUNT_UPD_TOTAL];
      OFS_EC_STATUS:       rdata_o = ec_status_word;
      OFS_NLMS_P:          rdata_o = word_t'(nlms_status_i.power);
      OFS_NLMS_G:          rdata_o = word_t'(nlms_status_i.gain);
      OFS_EC_CTRL: begin
        ro_o = 1'b0;
        rdata_o[EC_CTRL_FREEZE_BIT] = freeze_q;
      end
      OFS_NLMS_LEAK: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_leak < LEAK_W'(NLMS_LEAK_MIN)) | (wdata_leak > LEAK_W'(NLMS_LEAK_MAX));
        rdata_o[NLMS_LEAK_LSB+:LEAK_W] = stage_q.leak_shift;
      end
      OFS_NLMS_EPS: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_eps < EPS_W'(NLMS_EPS_MIN));
        rdata_o = word_t'(stage_q.eps);
      end
      OFS_NLMS_MU_TRACK: begin
        ro_o = 1'b0;
        rdata_o = word_t'(stage_q.mu_track);
      end
      OFS_RX_GAIN: begin
        ro_o = 1'b0;
        wr_err_o = ~gain_state_ok;
        rdata_o = word_t'(rx_gain_q);
      end
      OFS_RX_DC: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_dc_shift < DC_SHIFT_W'(RX_DC_SHIFT_MIN)) |
                   (wdata_dc_shift > DC_SHIFT_W'(RX_DC_SHIFT_MAX));
        rdata_o[RX_DC_SHIFT_LSB+:DC_SHIFT_W] = stage_q.dc_shift;
      end
      default: begin
        mapped_o = 1'b0;
        for (int g = 0; g < GEARS; g++) begin
          if (mu_gear_sel[g]) begin
            mapped_o = 1'b1;
            ro_o     = 1'b0;
            rdata_o  = word_t'(stage_q.mu_gear[g]);
          end
        end
        for (int g = 0; g < GEARS - 1; g++) begin
          if (gear_len_sel[g]) begin
            mapped_o = 1'b1;
            ro_o     = 1'b0;
            rdata_o  = word_t'(stage_q.gear_len[g]);
          end
        end
      end
    endcase
  end

  // Merge a write into the staged copy
  always_comb begin
    stage_write = stage_q;
    if (offset == OFS_NLMS_LEAK) stage_write.leak_shift = wdata_leak;
    if (offset == OFS_NLMS_EPS) stage_write.eps = wdata_eps;
    if (offset == OFS_NLMS_MU_TRACK) stage_write.mu_track = wdata_mu;
    if (offset == OFS_RX_DC) stage_write.dc_shift = wdata_dc_shift;
    for (int g = 0; g < GEARS; g++) begin
      if (mu_gear_sel[g]) stage_write.mu_gear[g] = wdata_mu;
    end
    for (int g = 0; g < GEARS - 1; g++) begin
      if (gear_len_sel[g]) stage_write.gear_len[g] = wdata_gear_len;
    end
  end

  assign stage_wr   = wr_i & staged_sel;
  assign freeze_wr  = wr_i & ec_ctrl_sel;
  assign rx_gain_wr = wr_i & rx_gain_sel;

  // Load the staged copy at a commit, kept through a pair reset
  mz_staged_reg #(
      .WIDTH($bits(staged_t)),
      .RESET(STAGED_RESET)
  ) u_staged (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wr_i    (stage_wr),
      .wdata_i (stage_write),
      .load_i  (commit_i),
      .stage_o (stage_q),
      .active_o(active_q)
  );

  // Apply FREEZE and the gain at the frame boundary
  mz_staged_reg #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_freeze (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wr_i    (freeze_wr),
      .wdata_i (wdata[EC_CTRL_FREEZE_BIT]),
      .load_i  (boundary_i),
      .stage_o (freeze_q),
      .active_o(freeze_active_q)
  );

  mz_staged_reg #(
      .WIDTH(RX_GAIN_W),
      .RESET(RX_GAIN_W'(RX_GAIN_RESET))
  ) u_rx_gain (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wr_i    (rx_gain_wr),
      .wdata_i (wdata_rx_gain),
      .load_i  (boundary_i),
      .stage_o (rx_gain_q),
      .active_o(rx_gain_active_q)
  );

  // Take the counts of each pass
  assign pass_done = ec_count_i.valid & ~in_reset_i;

  always_comb begin
    count_add                       = '0;
    count_add[EC_COUNT_ACC_SAT]     = count_q[EC_COUNT_ACC_SAT] + count_t'(ec_count_i.acc_sat);
    count_add[EC_COUNT_COEF_SAT]    = count_q[EC_COUNT_COEF_SAT] + count_t'(ec_count_i.coef_sat);
    count_add[EC_COUNT_PROD_LAST]   = count_t'(ec_count_i.products);
    count_add[EC_COUNT_UPD_LAST]    = count_t'(ec_count_i.updates);
    count_add[EC_COUNT_PROD_TOTAL]  = count_q[EC_COUNT_PROD_TOTAL] + count_t'(ec_count_i.products);
    count_add[EC_COUNT_UPD_TOTAL]   = count_q[EC_COUNT_UPD_TOTAL] + count_t'(ec_count_i.updates);

    count_load                      = '0;
    count_load[EC_COUNT_ACC_SAT]    = pass_done & (ec_count_i.acc_sat != '0);
    count_load[EC_COUNT_COEF_SAT]   = pass_done & (ec_count_i.coef_sat != '0);
    count_load[EC_COUNT_PROD_LAST]  = pass_done;
    count_load[EC_COUNT_UPD_LAST]   = pass_done;
    count_load[EC_COUNT_PROD_TOTAL] = pass_done;
    count_load[EC_COUNT_UPD_TOTAL]  = pass_done;
  end

  // Count, a clear wins over a pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < EC_COUNTERS; c++) begin
        if (count_clear_i) begin
          count_q[c] <= '0;
        end else if (count_load[c]) begin
          count_q[c] <= count_add[c];
        end
      end
    end
  end

  // Drive the adaptive units
  assign cfg_o.freeze     = freeze_active_q;
  assign cfg_o.guard      = guard_i;
  assign cfg_o.snap_ec    = snap_ec_i;
  assign cfg_o.leak_shift = active_q.leak_shift;
  assign cfg_o.eps        = active_q.eps;
  assign cfg_o.mu_track   = active_q.mu_track;
  assign cfg_o.mu_gear    = active_q.mu_gear;
  assign cfg_o.gear_len   = active_q.gear_len;
  assign cfg_o.rx_gain    = rx_gain_active_q;
  assign cfg_o.dc_shift   = active_q.dc_shift;

endmodule
