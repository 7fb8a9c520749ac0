// Pair registers and coefficient window
module mz_pair_regs
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned LANES        = 16,
    parameter space_mask_t SPACES_BUILT = COEF_SPACES_BUILT
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  frame_t       frame_i,
    input  role_e        role_i,
    input  pair_req_t    req_i,
    output reg_rsp_t     rsp_o,
    output pair_ctl_t    cfg_o,
    output pair_state_e  state_next_o,
    output coef_req_t    coef_req_o,
    input  coef_rsp_t    coef_rsp_i,
    input  tx_status_t   tx_status_i,
    input  shp_status_t  shp_status_i,
    input  fifo_status_t fifo_status_i,
    input  pair_event_t  event_i,
    input  ec_count_t    ec_count_i,
    input  nlms_status_t nlms_status_i,
    input  rx_status_t   rx_status_i,
    input  tcs_status_t  tcs_status_i,
    input  tcs_event_t   tcs_event_i,
    input  rx_residual_t residual_i,
    input  tcs_err_t     err_i,
    output adapt_cfg_t   adapt_cfg_o,
    output rx_cfg_t      rx_cfg_o,
    output logic         irq_o
);

  // Staged copies
  logic                          manual_stage_q;
  pair_state_e                   state_stage_q;
  bits_t                         tx_bits_stage_q;
  bits_t                         rx_bits_stage_q;
  data_index_t                   commit_index_q;
  data_index_t                   commit_index_prev_q;
  logic                          commit_index_zero_q;
  irq_t                          irq_enable_q;

  // Active copies, pending requests and reset
  logic                          manual_q;
  pair_state_e                   state_q;
  bits_t                         tx_bits_q;
  bits_t                         rx_bits_q;
  logic                          commit_pending_q;
  logic                          tx_index_pending_q;
  logic                          rx_index_pending_q;
  logic                          reset_pending_q;
  logic                          in_reset_q;
  logic                          tx_data_sent_q;
  marker_count_t                 marker_count_q;
  irq_t                          irq_status_q;
  count_t        [ COUNTERS-1:0] count_q;

  // Register decode
  offset_t                       offset;
  logic                          coef_sel;
  logic                          reg_mapped;
  logic                          reg_ro;
  logic                          reg_range_err;
  logic                          reg_err;
  word_t                         reg_rdata;
  logic                          reg_wr;
  logic                          mode_wr;
  logic                          rate_wr;
  logic                          cmd_wr;
  logic                          commit_index_wr;
  logic                          irq_status_wr;
  logic                          irq_enable_wr;
  cmd_t                          cmd_wdata;
  cmd_t                          cmd;
  logic          [  STATE_W-1:0] wdata_state;
  bits_t                         wdata_tx_bits;
  bits_t                         wdata_rx_bits;
  word_t                         status_word;
  word_t                         cmd_word;

  // Values seen by a commit at this edge
  logic                          manual_stage_d;
  pair_state_e                   state_stage_d;
  bits_t                         tx_bits_stage_d;
  bits_t                         rx_bits_stage_d;

  logic                          boundary;
  logic                          commit_now;
  logic                          manual_commit;
  logic                          in_reset_d;
  pair_state_e                   state_d;
  logic                          state_change;
  logic                          tx_next_data;
  logic                          rate_load;
  data_index_t                   rx_data_index;
  irq_t                          irq_event;
  logic                          count_clear;

  // Coefficient windows
  pair_req_t                     coef_window_req;
  logic                          coef_ready;
  logic                          coef_err;
  word_t                         coef_rdata;

  // Adaptive unit registers
  logic                          adapt_mapped;
  logic                          adapt_ro;
  logic                          adapt_wr_err;
  word_t                         adapt_rdata;

  // Sequencer, snapshot and monitor registers
  logic                          seq_mapped;
  logic                          seq_ro;
  logic                          seq_wr_err;
  word_t                         seq_rdata;
  logic                          seq_move;
  pair_state_e                   seq_state;
  logic                          seq_fail;
  logic                          seq_lost;
  logic                          seq_export_load;
  logic                          seq_pre_load;
  logic                          seq_guard;
  snap_sel_t                     snap_hold;
  snap_sel_t                     snap_wait;
  logic                          snap_in_force;
  logic                          snap_req_pending;
  logic                          snap_release_pending;
  logic          [FFE_TAP_W-1:0] ffe_ref_tap;

  assign offset = req_i.offset;
  assign boundary = frame_i.last;
  assign rx_data_index = tcs_status_i.rx_data_index;

  // Split the window, registers below the first coefficient window
  assign coef_sel = (offset >= coef_base(CS_PRE_STAGE));

  // Fields of the write data
  assign wdata_state = req_i.wdata[MODE_STATE_LSB+:STATE_W];
  assign wdata_tx_bits = req_i.wdata[RATE_TX_LSB+:BITS_W];
  assign wdata_rx_bits = req_i.wdata[RATE_RX_LSB+:BITS_W];
  assign cmd_wdata = req_i.wdata[CMD_W-1:0];

  // Assemble STATUS and the pending flags
  always_comb begin
    status_word = '0;
    status_word[STATUS_STATE_LSB+:STATE_W] = state_q;
    status_word[STATUS_TX_BITS_LSB+:BITS_W] = tx_bits_q;
    status_word[STATUS_RX_BITS_LSB+:BITS_W] = rx_bits_q;
    status_word[STATUS_SHP_BANK_BIT] = shp_status_i.bank;
    status_word[STATUS_IN_RESET_BIT] = in_reset_q;
    status_word[STATUS_SNAP_IN_FORCE_BIT] = snap_in_force;
    status_word[STATUS_DAC_STARTED_BIT] = fifo_status_i.dac_started;
    status_word[STATUS_ADC_STARTED_BIT] = fifo_status_i.adc_started;
    status_word[STATUS_TX_DATA_BIT] = tx_data_sent_q;

    cmd_word = '0;
    cmd_word[CMD_COMMIT] = commit_pending_q;
    cmd_word[CMD_COMMIT_AT_INDEX] = tx_index_pending_q | rx_index_pending_q;
    cmd_word[CMD_SHP_SWAP] = shp_status_i.swap_pending & ~in_reset_q;
    cmd_word[CMD_PRE_LOAD] = tx_status_i.pre_load_pending & ~in_reset_q;
    cmd_word[CMD_RESET] = reset_pending_q;
    cmd_word[CMD_SNAP_REQ] = snap_req_pending;
    cmd_word[CMD_SNAP_RELEASE] = snap_release_pending;
  end

  // Decode registers
  always_comb begin
    reg_mapped    = 1'b1;
    reg_ro        = 1'b1;
    reg_range_err = 1'b0;
    reg_rdata     = '0;
    case (offset)
      OFS_MODE: begin
        reg_ro = 1'b0;
        reg_range_err = (wdata_state > STATE_W'(ST_FAIL));
        reg_rdata[MODE_MANUAL_BIT] = manual_stage_q;
        reg_rdata[MODE_STATE_LSB+:STATE_W] = state_stage_q;
      end
      OFS_RATE: begin
        reg_ro = 1'b0;
        reg_range_err = (wdata_tx_bits < bits_t'(MIN_BITS)) | (wdata_tx_bits > bits_t'(MAX_BITS)) |
                        (wdata_rx_bits < bits_t'(MIN_BITS)) | (wdata_rx_bits > bits_t'(MAX_BITS));
        reg_rdata[RATE_TX_LSB+:BITS_W] = tx_bits_stage_q;
        reg_rdata[RATE_RX_LSB+:BITS_W] = rx_bits_stage_q;
      end
      OFS_PAIR_CMD: begin
        reg_ro        = 1'b0;
        reg_range_err = in_reset_q & |(cmd_wdata & ~CMD_IN_RESET_ALLOWED);
        reg_rdata     = cmd_word;
      end
      OFS_COMMIT_INDEX: begin
        reg_ro    = 1'b0;
        reg_rdata = commit_index_q;
      end
      OFS_STATUS:          reg_rdata = status_word;
      OFS_IRQ_STATUS: begin
        reg_ro    = 1'b0;
        reg_rdata = word_t'(irq_status_q);
      end
      OFS_IRQ_ENABLE: begin
        reg_ro    = 1'b0;
        reg_rdata = word_t'(irq_enable_q);
      end
      OFS_TX_DATA_INDEX:   reg_rdata = tx_status_i.tx_data_index;
      OFS_RX_DATA_INDEX:   reg_rdata = rx_data_index;
      OFS_CNT_TX_UNDERRUN: reg_rdata = count_q[COUNT_TX_UNDERRUN];
      OFS_CNT_RX_OVERRUN:  reg_rdata = count_q[COUNT_RX_OVERRUN];
      OFS_CNT_DAC_UNDER:   reg_rdata = count_q[COUNT_DAC_UNDER];
      OFS_CNT_ADC_OVER:    reg_rdata = count_q[COUNT_ADC_OVER];
      OFS_CNT_ADC_UNDER:   reg_rdata = count_q[COUNT_ADC_UNDER];
      default: begin
        if (adapt_mapped) begin
          reg_ro        = adapt_ro;
          reg_range_err = adapt_wr_err;
          reg_rdata     = adapt_rdata;
        end else begin
          reg_mapped    = seq_mapped;
          reg_ro        = seq_ro;
          reg_range_err = seq_wr_err;
          reg_rdata     = seq_rdata;
        end
      end
    endcase
  end

  assign reg_err         = ~reg_mapped | (req_i.write & (reg_ro | reg_range_err));

  // Register writes complete in their first access cycle
  assign reg_wr          = req_i.valid & req_i.write & ~coef_sel & ~reg_err;
  assign mode_wr         = reg_wr & (offset == OFS_MODE);
  assign rate_wr         = reg_wr & (offset == OFS_RATE);
  assign cmd_wr          = reg_wr & (offset == OFS_PAIR_CMD);
  assign commit_index_wr = reg_wr & (offset == OFS_COMMIT_INDEX);
  assign irq_status_wr   = reg_wr & (offset == OFS_IRQ_STATUS);
  assign irq_enable_wr   = reg_wr & (offset == OFS_IRQ_ENABLE);

  // Take commands. A pair in reset takes none, and RESET drops the other
  // bits of its write.
  always_comb begin
    cmd = '0;
    if (cmd_wr && !in_reset_q) begin
      cmd = cmd_wdata[CMD_RESET] ? CMD_RESET_ONLY : cmd_wdata;
    end
  end

  // Write staged copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      manual_stage_q <= 1'b0;
      state_stage_q  <= ST_IDLE;
    end else if (mode_wr) begin
      manual_stage_q <= req_i.wdata[MODE_MANUAL_BIT];
      state_stage_q  <= pair_state_e'(wdata_state);
    end
  end

  // The first good export frame writes both copies of RX_BITS, over an
  // APB write of RATE in the same cycle. The active copy takes it at the
  // next frame boundary, because active rates change only there.
  assign rate_load = tcs_event_i.rate_load & ~in_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_bits_stage_q <= BITS_RESET;
    end else if (rate_wr) begin
      tx_bits_stage_q <= wdata_tx_bits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_bits_stage_q <= BITS_RESET;
    end else if (rate_load) begin
      rx_bits_stage_q <= tcs_status_i.far_bits;
    end else if (rate_wr) begin
      rx_bits_stage_q <= wdata_rx_bits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_index_q      <= '0;
      commit_index_prev_q <= '1;
      commit_index_zero_q <= 1'b1;
    end else if (commit_index_wr) begin
      commit_index_q      <= req_i.wdata;
      commit_index_prev_q <= req_i.wdata - 1'b1;
      commit_index_zero_q <= (req_i.wdata == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (irq_enable_wr) begin
      irq_enable_q <= req_i.wdata[IRQ_W-1:0];
    end
  end

  // Forward a write in the boundary cycle into the commit
  assign manual_stage_d = mode_wr ? req_i.wdata[MODE_MANUAL_BIT] : manual_stage_q;
  assign state_stage_d = mode_wr ? pair_state_e'(wdata_state) : state_stage_q;
  assign tx_bits_stage_d = rate_wr ? wdata_tx_bits : tx_bits_stage_q;
  assign rx_bits_stage_d = rate_load ? tcs_status_i.far_bits :
                           rate_wr ? wdata_rx_bits : rx_bits_stage_q;

  mz_pair_state u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boundary_i      (boundary),
      .cmd_i           (cmd),
      .manual_stage_d_i(manual_stage_d),
      .state_stage_d_i (state_stage_d),
      .seq_move_i      (seq_move),
      .seq_state_i     (seq_state),
      .reset_pending_o (reset_pending_q),
      .in_reset_o      (in_reset_q),
      .in_reset_d_o    (in_reset_d),
      .commit_pending_o(commit_pending_q),
      .commit_now_o    (commit_now),
      .manual_o        (manual_q),
      .manual_commit_o (manual_commit),
      .state_o         (state_q),
      .state_d_o       (state_d),
      .state_change_o  (state_change)
  );

  mz_pair_rates u_rates (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary),
      .cmd_i              (cmd),
      .commit_now_i       (commit_now),
      .in_reset_i         (in_reset_q),
      .in_reset_d_i       (in_reset_d),
      .state_i            (state_q),
      .state_d_i          (state_d),
      .tx_bits_stage_i    (tx_bits_stage_q),
      .rx_bits_stage_i    (rx_bits_stage_q),
      .tx_bits_stage_d_i  (tx_bits_stage_d),
      .rx_bits_stage_d_i  (rx_bits_stage_d),
      .rate_load_i        (rate_load),
      .far_bits_i         (tcs_status_i.far_bits),
      .commit_index_i     (commit_index_q),
      .commit_index_prev_i(commit_index_prev_q),
      .commit_index_zero_i(commit_index_zero_q),
      .tx_status_i        (tx_status_i),
      .rx_data_index_i    (rx_data_index),
      .tx_bits_o          (tx_bits_q),
      .rx_bits_o          (rx_bits_q),
      .tx_index_pending_o (tx_index_pending_q),
      .rx_index_pending_o (rx_index_pending_q),
      .marker_count_o     (marker_count_q),
      .tx_next_data_o     (tx_next_data),
      .tx_data_sent_o     (tx_data_sent_q)
  );

  // Clear the counters in a pair reset and on CLEAR_COUNTERS
  assign count_clear = in_reset_d | cmd[CMD_CLEAR_COUNTERS];

  mz_pair_events u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_reset_i    (in_reset_q),
      .in_reset_d_i  (in_reset_d),
      .count_clear_i (count_clear),
      .event_i       (event_i),
      .fail_i        (seq_fail),
      .lost_i        (seq_lost),
      .state_change_i(state_change),
      .irq_clear_wr_i(irq_status_wr),
      .irq_clear_i   (req_i.wdata[IRQ_W-1:0]),
      .irq_enable_i  (irq_enable_q),
      .irq_event_o   (irq_event),
      .irq_status_o  (irq_status_q),
      .count_o       (count_q),
      .irq_o         (irq_o)
  );

  mz_adapt_regs u_adapt_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (boundary),
      .offset_i     (offset),
      .wdata_i      (req_i.wdata),
      .wr_i         (reg_wr),
      .commit_i     (commit_now),
      .state_i      (state_q),
      .in_reset_i   (in_reset_q),
      .count_clear_i(count_clear),
      .ec_count_i   (ec_count_i),
      .nlms_status_i(nlms_status_i),
      .guard_i      (seq_guard),
      .snap_ec_i    (snap_hold[SNAP_EC_BIT]),
      .mapped_o     (adapt_mapped),
      .ro_o         (adapt_ro),
      .wr_err_o     (adapt_wr_err),
      .rdata_o      (adapt_rdata),
      .cfg_o        (adapt_cfg_o)
  );

  mz_seq_regs u_seq_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .frame_i               (frame_i),
      .offset_i              (offset),
      .wdata_i               (req_i.wdata),
      .wr_i                  (reg_wr),
      .commit_i              (commit_now),
      .count_clear_i         (count_clear),
      .in_reset_i            (in_reset_q),
      .in_reset_d_i          (in_reset_d),
      .override_i            (in_reset_d | manual_commit),
      .role_i                (role_i),
      .manual_i              (manual_q),
      .state_i               (state_q),
      .state_d_i             (state_d),
      .snap_req_i            (cmd[CMD_SNAP_REQ]),
      .snap_release_i        (cmd[CMD_SNAP_RELEASE]),
      .tx_data_i             (tx_data_sent_q),
      .ack_sent_i            (event_i.ack_sent & ~in_reset_q),
      .rx_status_i           (rx_status_i),
      .tcs_status_i          (tcs_status_i),
      .tcs_event_i           (tcs_event_i),
      .residual_i            (residual_i),
      .err_i                 (err_i),
      .mapped_o              (seq_mapped),
      .ro_o                  (seq_ro),
      .wr_err_o              (seq_wr_err),
      .rdata_o               (seq_rdata),
      .move_o                (seq_move),
      .move_state_o          (seq_state),
      .fail_o                (seq_fail),
      .lost_o                (seq_lost),
      .export_load_o         (seq_export_load),
      .pre_load_o            (seq_pre_load),
      .guard_o               (seq_guard),
      .snap_hold_o           (snap_hold),
      .snap_wait_o           (snap_wait),
      .snap_in_force_o       (snap_in_force),
      .snap_req_pending_o    (snap_req_pending),
      .snap_release_pending_o(snap_release_pending),
      .ffe_ref_tap_o         (ffe_ref_tap),
      .rx_cfg_o              (rx_cfg_o)
  );

  // Pass coefficient accesses to the units
  assign coef_window_req.valid  = req_i.valid & coef_sel;
  assign coef_window_req.write  = req_i.write;
  assign coef_window_req.offset = req_i.offset;
  assign coef_window_req.wdata  = req_i.wdata;

  mz_coef_window #(
      .LANES       (LANES),
      .SPACES_BUILT(SPACES_BUILT)
  ) u_coef_window (
      .req_i        (coef_window_req),
      .in_reset_i   (in_reset_q),
      .snap_wait_i  (snap_wait),
      .ffe_ref_tap_i(ffe_ref_tap),
      .coef_req_o   (coef_req_o),
      .coef_rsp_i   (coef_rsp_i),
      .ready_o      (coef_ready),
      .err_o        (coef_err),
      .rdata_o      (coef_rdata)
  );

  // Respond
  always_comb begin
    rsp_o = '0;
    if (req_i.valid) begin
      if (coef_sel) begin
        rsp_o.ready = coef_ready;
        rsp_o.err   = coef_err;
        rsp_o.rdata = coef_rdata;
      end else begin
        rsp_o.ready = 1'b1;
        rsp_o.err   = reg_err;
        rsp_o.rdata = reg_rdata;
      end
    end
  end

  // Keep the marker count and the events for the bound checkers
  logic unused_checked;

  assign unused_checked      = ^{marker_count_q, irq_event};

  // Drive the pair
  assign cfg_o.state         = state_q;
  assign cfg_o.role          = role_i;
  assign cfg_o.tx_bits       = tx_bits_q;
  assign cfg_o.rx_bits       = rx_bits_q;
  assign cfg_o.in_reset      = in_reset_q;
  assign cfg_o.in_reset_next = in_reset_d;
  assign cfg_o.shp_swap_req  = cmd[CMD_SHP_SWAP];
  assign cfg_o.pre_load_req  = cmd[CMD_PRE_LOAD] | seq_pre_load;
  assign cfg_o.export_load   = seq_export_load;
  assign cfg_o.export_ack    = tcs_status_i.hold_far;
  assign cfg_o.tx_data_next  = tx_next_data;

  assign state_next_o        = state_d;

endmodule
