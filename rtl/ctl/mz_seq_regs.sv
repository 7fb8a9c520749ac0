// Sequencer, receiver, snapshot and monitor registers of one pair
module mz_seq_regs
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  frame_t                       frame_i,
    input  offset_t                      offset_i,
    input  word_t                        wdata_i,
    input  logic                         wr_i,
    input  logic                         commit_i,
    input  logic                         count_clear_i,
    input  logic                         in_reset_i,
    input  logic                         in_reset_d_i,
    input  logic                         override_i,
    input  role_e                        role_i,
    input  logic                         manual_i,
    input  pair_state_e                  state_i,
    input  pair_state_e                  state_d_i,
    input  logic                         snap_req_i,
    input  logic                         snap_release_i,
    input  logic                         tx_data_i,
    input  logic                         ack_sent_i,
    input  rx_status_t                   rx_status_i,
    input  tcs_status_t                  tcs_status_i,
    input  tcs_event_t                   tcs_event_i,
    input  rx_residual_t                 residual_i,
    input  tcs_err_t                     err_i,
    output logic                         mapped_o,
    output logic                         ro_o,
    output logic                         wr_err_o,
    output word_t                        rdata_o,
    output logic                         move_o,
    output pair_state_e                  move_state_o,
    output logic                         fail_o,
    output logic                         lost_o,
    output logic                         export_load_o,
    output logic                         pre_load_o,
    output logic                         guard_o,
    output snap_sel_t                    snap_hold_o,
    output snap_sel_t                    snap_wait_o,
    output logic                         snap_in_force_o,
    output logic                         snap_req_pending_o,
    output logic                         snap_release_pending_o,
    output logic         [FFE_TAP_W-1:0] ffe_ref_tap_o,
    output rx_cfg_t                      rx_cfg_o
);

  localparam int unsigned SEQ_COUNTERS = 3;
  localparam int unsigned COUNT_EXPORT_GOOD = 0;
  localparam int unsigned COUNT_EXPORT_BAD = 1;
  localparam int unsigned COUNT_SIGNAL_LOST = 2;
  localparam int unsigned SEG_LENS = 4;

  seq_cfg_t                          stage_q;
  seq_cfg_t                          active_q;
  logic                              enable_q;
  logic                              enable_active_q;
  snap_sel_t                         snap_sel_q;
  count_t      [   SEQ_COUNTERS-1:0] count_q;

  offset_t                           offset;
  word_t                             wdata;
  seq_cfg_t                          stage_write;
  logic                              staged_sel;
  logic                              stage_wr;
  logic                              enable_wr;
  logic                              snap_sel_wr;
  logic        [       SEG_LENS-1:0] seg_len_sel;
  logic        [      SEQ_LEN_W-1:0] wdata_len;
  logic        [     MU_SHIFT_W-1:0] wdata_ffe_mu;
  logic        [     MU_SHIFT_W-1:0] wdata_dfe_mu;
  logic        [    LOOP_GAIN_W-1:0] wdata_kp;
  logic        [    LOOP_GAIN_W-1:0] wdata_ki;
  logic        [    MON_SHIFT_W-1:0] wdata_mon_shift;
  logic        [    MON_SHIFT_W-1:0] wdata_ed_shift;
  logic        [SEQ_LOS_COUNT_W-1:0] wdata_los_count;
  word_t                             seq_status_word;
  word_t                             export_status_word;
  logic        [   SEQ_COUNTERS-1:0] count_event;

  mon_t                              mon;
  logic                              seq_guard;
  logic                              seq_ffe_on;
  logic                              seq_ack_sent;
  logic                              seq_energy;
  logic                              seq_onset_wait;
  logic        [      SEGMENT_W-1:0] seq_segment;
  fail_cause_e                       seq_fail_cause;
  seq_len_t                          seq_count;
  logic                              unused_event;

  assign offset          = offset_i;
  assign wdata           = wdata_i;
  assign unused_event    = ^{tcs_event_i.rate_load};

  // Fields of the write data
  assign wdata_len       = wdata[SEQ_LEN_W-1:0];
  assign wdata_ffe_mu    = wdata[RX_FFE_MU_LSB+:MU_SHIFT_W];
  assign wdata_dfe_mu    = wdata[RX_DFE_MU_LSB+:MU_SHIFT_W];
  assign wdata_kp        = wdata[RX_TIMING_KP_LSB+:LOOP_GAIN_W];
  assign wdata_ki        = wdata[RX_TIMING_KI_LSB+:LOOP_GAIN_W];
  assign wdata_mon_shift = wdata[MON_SHIFT_LSB+:MON_SHIFT_W];
  assign wdata_ed_shift  = wdata[MON_ED_SHIFT_LSB+:MON_SHIFT_W];
  assign wdata_los_count = wdata[SEQ_LOS_COUNT_W-1:0];

  // Select the segment lengths
  always_comb begin
    for (int s = 0; s < SEG_LENS; s++) begin
      seg_len_sel[s] = (offset == OFS_SEQ_SEG2 + offset_t'(WORD_BYTES * s));
    end
  end

  assign staged_sel = (offset inside {OFS_RX_FFE_CTRL, OFS_RX_FFE_REF, OFS_RX_DFE_CTRL,
                                      OFS_RX_TIMING, OFS_MON_CTRL, OFS_SEQ_QUIET, OFS_SEQ_GUARD,
                                      OFS_SEQ_EXPORT_TIMEOUT, OFS_SEQ_SILENCE_TIMEOUT,
                                      OFS_SEQ_ED_LEVEL, OFS_SEQ_ERLE_MIN, OFS_SEQ_MSE_MAX,
                                      OFS_SEQ_LOS_METRIC, OFS_SEQ_LOS_COUNT}) | (|seg_len_sel);

  // Assemble the status words
  always_comb begin
    seq_status_word = '0;
    seq_status_word[SEQ_STATUS_SEGMENT_LSB+:SEGMENT_W] = seq_segment;
    seq_status_word[SEQ_STATUS_ONSET_WAIT_BIT] = seq_onset_wait;
    seq_status_word[SEQ_STATUS_ENERGY_BIT] = seq_energy;
    seq_status_word[SEQ_STATUS_GUARD_BIT] = seq_guard;
    seq_status_word[SEQ_STATUS_RX_DATA_BIT] = tcs_status_i.rx_data;
    seq_status_word[SEQ_STATUS_FAIL_CAUSE_LSB+:CAUSE_W] = seq_fail_cause;
    seq_status_word[SEQ_STATUS_FFE_ON_BIT] = seq_ffe_on;

    export_status_word = '0;
    export_status_word[EXPORT_HOLD_FAR_BIT] = tcs_status_i.hold_far;
    export_status_word[EXPORT_FAR_ACK_BIT] = tcs_status_i.far_ack;
    export_status_word[EXPORT_FAR_MARKER_BIT] = tcs_status_i.far_marker;
    export_status_word[EXPORT_ACK_SENT_BIT] = seq_ack_sent;
    export_status_word[EXPORT_LOCKED_BIT] = tcs_status_i.locked;
    export_status_word[EXPORT_DEFRAMER_LSB+:EXPORT_DEFRAMER_W] = tcs_status_i.deframer;
    export_status_word[EXPORT_FAR_BITS_LSB+:BITS_W] = tcs_status_i.far_bits;
  end

  // Decode
  always_comb begin
    mapped_o = 1'b1;
    ro_o     = 1'b1;
    wr_err_o = 1'b0;
    rdata_o  = '0;
    case (offset)
      OFS_SEQ_CTRL: begin
        ro_o = 1'b0;
        rdata_o[SEQ_CTRL_ENABLE_BIT] = enable_q;
      end
      OFS_SNAP_SEL: begin
        ro_o = 1'b0;
        rdata_o = word_t'(snap_sel_q);
      end
      OFS_SEQ_STATUS:      rdata_o = seq_status_word;
      OFS_SEQ_COUNT:       rdata_o = word_t'(seq_count);
      OFS_CNT_EXPORT_GOOD: rdata_o = count_q[COUNT_EXPORT_GOOD];
      OFS_CNT_EXPORT_BAD:  rdata_o = count_q[COUNT_EXPORT_BAD];
      OFS_CNT_SIGNAL_LOST: rdata_o = count_q[COUNT_SIGNAL_LOST];
      OFS_EXPORT_STATUS:   rdata_o = export_status_word;
      OFS_RX_PHASE:        rdata_o = word_t'(rx_status_i.theta);
      OFS_RX_TIMING_INT:   rdata_o = word_t'(rx_status_i.integ);
      OFS_MON_PWR_D:       rdata_o = mon.pwr_d;
      OFS_MON_PWR_R:       rdata_o = mon.pwr_r;
      OFS_MON_PWR_E:       rdata_o = mon.pwr_e;
      OFS_MON_PWR_ED:      rdata_o = mon.pwr_ed;
      OFS_MON_PM_GROWTH:   rdata_o = word_t'(mon.growth);
      OFS_RX_FFE_CTRL: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_ffe_mu < MU_SHIFT_W'(RX_FFE_MU_MIN)) |
                   (wdata_ffe_mu > MU_SHIFT_W'(RX_FFE_MU_MAX));
        rdata_o[RX_FFE_REF_TAP_LSB+:FFE_TAP_W] = stage_q.ffe_ref_tap;
        rdata_o[RX_FFE_MU_LSB+:MU_SHIFT_W] = stage_q.ffe_mu_shift;
        rdata_o[RX_FFE_START_LSB+:FFE_START_W] = stage_q.ffe_start;
      end
      OFS_RX_FFE_REF: begin
        ro_o = 1'b0;
        rdata_o = word_t'(unsigned'(stage_q.ffe_ref_value));
      end
      OFS_RX_DFE_CTRL: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_dfe_mu < MU_SHIFT_W'(RX_DFE_MU_MIN)) |
                   (wdata_dfe_mu > MU_SHIFT_W'(RX_DFE_MU_MAX));
        rdata_o[RX_DFE_MU_LSB+:MU_SHIFT_W] = stage_q.dfe_mu_shift;
      end
      OFS_RX_TIMING: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_kp > LOOP_GAIN_W'(RX_LOOP_GAIN_MAX)) |
                   (wdata_ki > LOOP_GAIN_W'(RX_LOOP_GAIN_MAX));
        rdata_o[RX_TIMING_KP_LSB+:LOOP_GAIN_W] = stage_q.kp;
        rdata_o[RX_TIMING_KI_LSB+:LOOP_GAIN_W] = stage_q.ki;
        rdata_o[RX_TIMING_I_EN_BIT] = stage_q.i_en;
      end
      OFS_MON_CTRL: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_mon_shift < MON_SHIFT_W'(MON_SHIFT_MIN)) |
                   (wdata_mon_shift > MON_SHIFT_W'(MON_SHIFT_MAX)) |
                   (wdata_ed_shift < MON_SHIFT_W'(MON_ED_SHIFT_MIN)) |
                   (wdata_ed_shift > MON_SHIFT_W'(MON_ED_SHIFT_MAX));
        rdata_o[MON_SHIFT_LSB+:MON_SHIFT_W] = stage_q.mon_shift;
        rdata_o[MON_ED_SHIFT_LSB+:MON_SHIFT_W] = stage_q.ed_shift;
      end
      OFS_SEQ_QUIET: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_len == '0);
        rdata_o = word_t'(stage_q.quiet);
      end
      OFS_SEQ_GUARD: begin
        ro_o = 1'b0;
        rdata_o = word_t'(stage_q.guard);
      end
      OFS_SEQ_EXPORT_TIMEOUT: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_len == '0);
        rdata_o = word_t'(stage_q.export_timeout);
      end
      OFS_SEQ_SILENCE_TIMEOUT: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_len == '0);
        rdata_o = word_t'(stage_q.silence_timeout);
      end
      OFS_SEQ_ED_LEVEL: begin
        ro_o = 1'b0;
        rdata_o = stage_q.ed_level;
      end
      OFS_SEQ_ERLE_MIN: begin
        ro_o = 1'b0;
        rdata_o = word_t'(stage_q.erle_min);
      end
      OFS_SEQ_MSE_MAX: begin
        ro_o = 1'b0;
        rdata_o = stage_q.mse_max;
      end
      OFS_SEQ_LOS_METRIC: begin
        ro_o = 1'b0;
        rdata_o = word_t'(stage_q.los_metric);
      end
      OFS_SEQ_LOS_COUNT: begin
        ro_o = 1'b0;
        wr_err_o = (wdata_los_count == '0);
        rdata_o = word_t'(stage_q.los_count);
      end
      default: begin
        mapped_o = 1'b0;
        for (int s = 0; s < SEG_LENS; s++) begin
          if (seg_len_sel[s]) begin
            mapped_o = 1'b1;
            ro_o     = 1'b0;
            wr_err_o = (wdata_len == '0);
            rdata_o  = word_t'(stage_q.seg_len[s]);
          end
        end
      end
    endcase
  end

  // Merge a write into the staged copy
  always_comb begin
    stage_write = stage_q;
    case (offset)
      OFS_RX_FFE_CTRL: begin
        stage_write.ffe_ref_tap  = wdata[RX_FFE_REF_TAP_LSB+:FFE_TAP_W];
        stage_write.ffe_mu_shift = wdata_ffe_mu;
        stage_write.ffe_start    = wdata[RX_FFE_START_LSB+:FFE_START_W];
      end
      OFS_RX_FFE_REF:          stage_write.ffe_ref_value = wdata[FFE_COEF_W-1:0];
      OFS_RX_DFE_CTRL:         stage_write.dfe_mu_shift = wdata_dfe_mu;
      OFS_RX_TIMING: begin
        stage_write.kp   = wdata_kp;
        stage_write.ki   = wdata_ki;
        stage_write.i_en = wdata[RX_TIMING_I_EN_BIT];
      end
      OFS_MON_CTRL: begin
        stage_write.mon_shift = wdata_mon_shift;
        stage_write.ed_shift  = wdata_ed_shift;
      end
      OFS_SEQ_QUIET:           stage_write.quiet = wdata_len;
      OFS_SEQ_GUARD:           stage_write.guard = wdata[SEQ_GUARD_W-1:0];
      OFS_SEQ_EXPORT_TIMEOUT:  stage_write.export_timeout = wdata_len;
      OFS_SEQ_SILENCE_TIMEOUT: stage_write.silence_timeout = wdata_len;
      OFS_SEQ_ED_LEVEL:        stage_write.ed_level = wdata;
      OFS_SEQ_ERLE_MIN:        stage_write.erle_min = wdata[ERLE_MIN_W-1:0];
      OFS_SEQ_MSE_MAX:         stage_write.mse_max = wdata;
      OFS_SEQ_LOS_METRIC:      stage_write.los_metric = wdata[GROWTH_AVG_W-1:0];
      OFS_SEQ_LOS_COUNT:       stage_write.los_count = wdata_los_count;
      default: begin
        for (int s = 0; s < SEG_LENS; s++) begin
          if (seg_len_sel[s]) stage_write.seg_len[s] = wdata_len;
        end
      end
    endcase
  end

  assign stage_wr    = wr_i & staged_sel;
  assign enable_wr   = wr_i & (offset == OFS_SEQ_CTRL);
  assign snap_sel_wr = wr_i & (offset == OFS_SNAP_SEL);

  // Load the settings at a commit, kept through a pair reset
  mz_staged_reg #(
      .WIDTH($bits(seq_cfg_t)),
      .RESET(SEQ_CFG_RESET)
  ) u_staged (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wr_i    (stage_wr),
      .wdata_i (stage_write),
      .load_i  (commit_i),
      .stage_o (stage_q),
      .active_o(active_q)
  );

  // Apply ENABLE at the frame boundary
  mz_staged_reg #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_enable (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wr_i    (enable_wr),
      .wdata_i (wdata[SEQ_CTRL_ENABLE_BIT]),
      .load_i  (frame_i.last),
      .stage_o (enable_q),
      .active_o(enable_active_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_sel_q <= '0;
    end else if (snap_sel_wr) begin
      snap_sel_q <= wdata[SNAP_SETS-1:0];
    end
  end

  // Count export frames and losses, a clear wins over an event
  assign count_event[COUNT_EXPORT_GOOD] = tcs_event_i.export_good & ~in_reset_i;
  assign count_event[COUNT_EXPORT_BAD]  = tcs_event_i.export_bad & ~in_reset_i;
  assign count_event[COUNT_SIGNAL_LOST] = lost_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < SEQ_COUNTERS; c++) begin
        if (count_clear_i) begin
          count_q[c] <= '0;
        end else if (count_event[c]) begin
          count_q[c] <= count_q[c] + 1'b1;
        end
      end
    end
  end

  mz_monitor u_monitor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame_i),
      .in_reset_i    (in_reset_i),
      .residual_i    (residual_i),
      .err_i         (err_i),
      .growth_valid_i(tcs_event_i.growth_valid),
      .growth_i      (tcs_event_i.growth),
      .rx_data_i     (tcs_status_i.rx_data),
      .mon_shift_i   (active_q.mon_shift),
      .ed_shift_i    (active_q.ed_shift),
      .mon_o         (mon)
  );

  mz_seq u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_i      (frame_i),
      .role_i       (role_i),
      .enable_i     (enable_active_q),
      .manual_i     (manual_i),
      .in_reset_i   (in_reset_i),
      .in_reset_d_i (in_reset_d_i),
      .override_i   (override_i),
      .state_i      (state_i),
      .state_d_i    (state_d_i),
      .cfg_i        (active_q),
      .mon_i        (mon),
      .tcs_status_i (tcs_status_i),
      .tx_data_i    (tx_data_i),
      .ack_sent_i   (ack_sent_i),
      .move_o       (move_o),
      .move_state_o (move_state_o),
      .fail_o       (fail_o),
      .lost_o       (lost_o),
      .export_load_o(export_load_o),
      .pre_load_o   (pre_load_o),
      .guard_o      (seq_guard),
      .ffe_on_o     (seq_ffe_on),
      .ack_sent_o   (seq_ack_sent),
      .energy_o     (seq_energy),
      .onset_wait_o (seq_onset_wait),
      .segment_o    (seq_segment),
      .fail_cause_o (seq_fail_cause),
      .count_o      (seq_count)
  );

  mz_snapshot u_snapshot (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .boundary_i       (frame_i.last),
      .in_reset_d_i     (in_reset_d_i),
      .req_i            (snap_req_i),
      .release_i        (snap_release_i),
      .sel_i            (snap_sel_q),
      .hold_o           (snap_hold_o),
      .wait_o           (snap_wait_o),
      .in_force_o       (snap_in_force_o),
      .req_pending_o    (snap_req_pending_o),
      .release_pending_o(snap_release_pending_o)
  );

  // Drive the receiver and decision unit
  assign rx_cfg_o.ffe_ref_tap   = active_q.ffe_ref_tap;
  assign rx_cfg_o.ffe_ref_value = active_q.ffe_ref_value;
  assign rx_cfg_o.ffe_mu_shift  = active_q.ffe_mu_shift;
  assign rx_cfg_o.ffe_on        = seq_ffe_on;
  assign rx_cfg_o.snap_ffe      = snap_hold_o[SNAP_FFE_BIT];
  assign rx_cfg_o.dfe_mu_shift  = active_q.dfe_mu_shift;
  assign rx_cfg_o.snap_dfe      = snap_hold_o[SNAP_DFE_BIT];
  assign rx_cfg_o.kp            = active_q.kp;
  assign rx_cfg_o.ki            = active_q.ki;
  assign rx_cfg_o.i_en          = active_q.i_en;

  assign guard_o                = seq_guard;
  assign ffe_ref_tap_o          = active_q.ffe_ref_tap;

endmodule
