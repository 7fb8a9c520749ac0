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

  localparam int unsigned MARKER_COUNT_W = $clog2(MARKER_BITS + 1);
  typedef logic [MARKER_COUNT_W-1:0] marker_count_t;
  localparam marker_count_t MARKER_LAST = marker_count_t'(MARKER_BITS - 1);

  // Staged copies
  logic                          manual_stage_q;
  pair_state_e                   state_stage_q;
  bits_t                         tx_bits_stage_q;
  bits_t                         rx_bits_stage_q;
  data_index_t                   commit_index_q;
  data_index_t                   commit_index_prev_q;
  logic                          commit_index_zero_q;
  irq_t                          irq_enable_q;

  // Active copies
  logic                          manual_q;
  pair_state_e                   state_q;
  bits_t                         tx_bits_q;
  bits_t                         rx_bits_q;

  // Pending requests and reset
  logic                          commit_pending_q;
  logic                          tx_index_pending_q;
  logic                          rx_index_pending_q;
  logic                          reset_pending_q;
  logic                          in_reset_q;

  irq_t                          irq_status_q;
  count_t        [ COUNTERS-1:0] count_q;
  count_t        [ COUNTERS-1:0] count_next_q;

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
  pair_state_e                   state_d;

  logic                          boundary;
  logic                          commit_now;
  logic                          tx_next_data;
  logic                          tx_data_sent_q;
  data_index_t                   index_target_q;
  data_index_t                   index_target_prev_q;
  logic                          index_target_zero_q;
  bits_t                         index_tx_bits_q;
  bits_t                         index_rx_bits_q;
  logic                          tx_commit_index_hit;
  logic                          tx_target_hit;
  logic                          rx_commit_index_hit;
  logic                          rx_target_hit;
  bits_t                         index_tx_bits;
  bits_t                         index_rx_bits;
  logic                          tx_index_req;
  logic                          rx_index_req;
  marker_count_t                 marker_count_q;
  logic                          marker_frame;
  logic                          marker_last;
  logic                          tx_index_hit;
  logic                          rx_index_hit;
  logic                          reset_req;
  logic                          in_reset_d;
  logic                          state_change;
  logic                          manual_commit;
  logic                          rate_load;
  logic                          rate_load_due;
  logic                          rate_load_pending_q;
  bits_t                         far_bits_q;
  bits_t                         far_bits;
  data_index_t                   rx_data_index;

  irq_t                          irq_event;
  logic          [ COUNTERS-1:0] count_event;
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
  assign rate_load_due = rate_load | rate_load_pending_q;
  assign far_bits = rate_load ? tcs_status_i.far_bits : far_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_load_pending_q <= 1'b0;
    end else if (in_reset_d || boundary) begin
      rate_load_pending_q <= 1'b0;
    end else if (rate_load) begin
      rate_load_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_bits_q <= BITS_RESET;
    end else if (rate_load) begin
      far_bits_q <= tcs_status_i.far_bits;
    end
  end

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

  // Hold the pair in reset from the write until the clearing frame ends.
  // Frame 0 after the global reset is a clearing frame.
  assign reset_req = reset_pending_q | cmd[CMD_RESET];
  assign in_reset_d = boundary ? reset_req : (in_reset_q | cmd[CMD_RESET]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_pending_q <= 1'b0;
    end else if (boundary | cmd[CMD_RESET]) begin
      reset_pending_q <= ~boundary;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= in_reset_d;
    end
  end

  // Keep COMMIT until the frame boundary, a pair reset cancels it
  assign commit_now = boundary & (commit_pending_q | cmd[CMD_COMMIT]) & ~cmd[CMD_RESET];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
    end else if (boundary | cmd[CMD_COMMIT] | cmd[CMD_RESET]) begin
      commit_pending_q <= ~boundary & ~cmd[CMD_RESET];
    end
  end

  // Load MANUAL with the commit, kept through a pair reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      manual_q <= 1'b0;
    end else if (commit_now) begin
      manual_q <= manual_stage_d;
    end
  end

  // Set the state. A commit with MANUAL set forces it, otherwise the
  // sequencer moves it.
  assign manual_commit = commit_now & manual_stage_d;

  always_comb begin
    state_d = state_q;
    if (in_reset_d) begin
      state_d = ST_IDLE;
    end else if (manual_commit) begin
      state_d = state_stage_d;
    end else if (seq_move) begin
      state_d = seq_state;
    end
  end

  assign state_change = (state_d != state_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else if (state_change) begin
      state_q <= state_d;
    end
  end

  // Take the index and rates of an indexed commit with its request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_target_q      <= '0;
      index_target_prev_q <= '1;
      index_target_zero_q <= 1'b1;
      index_tx_bits_q     <= BITS_RESET;
      index_rx_bits_q     <= BITS_RESET;
    end else if (cmd[CMD_COMMIT_AT_INDEX]) begin
      index_target_q      <= commit_index_q;
      index_target_prev_q <= commit_index_prev_q;
      index_target_zero_q <= commit_index_zero_q;
      index_tx_bits_q     <= tx_bits_stage_q;
      index_rx_bits_q     <= rx_bits_stage_q;
    end
  end

  // Count the marker symbols of a SWITCHOVER run as the transmitter does,
  // to know when its first DATA symbol follows. A SWITCHOVER frame that
  // sends neither export nor DATA symbols sends the marker.
  assign marker_frame = (state_q == ST_SWITCHOVER) & ~tx_status_i.export_busy &
                        ~tx_status_i.tx_data & ~in_reset_q;
  assign marker_last = marker_frame & (marker_count_q == MARKER_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_count_q <= '0;
    end else if (in_reset_q) begin
      marker_count_q <= '0;
    end else if (boundary) begin
      if (state_q != ST_SWITCHOVER) begin
        marker_count_q <= '0;
      end else if (marker_frame) begin
        marker_count_q <= marker_count_q + 1'b1;
      end
    end
  end

  // Find the DATA symbol formed in the next frame. The transmitter shows
  // the index of the symbol it forms in this frame, so a run goes on with
  // the next index or starts from zero. The transmitter takes the same
  // flag to end its index with the run.
  assign tx_next_data = ~in_reset_d & ((state_d == ST_DATA) |
                        ((state_d == ST_SWITCHOVER) & (state_q == ST_SWITCHOVER) &
                         (tx_status_i.tx_data | marker_last)));

  // Note whether the symbol sent in this frame is a DATA symbol. The
  // transmitter flags the symbol it forms for the next frame, and both
  // STATUS.TX_DATA and the move to DATA take the one that is sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_data_sent_q <= 1'b0;
    end else if (in_reset_q) begin
      tx_data_sent_q <= 1'b0;
    end else if (boundary) begin
      tx_data_sent_q <= tx_status_i.tx_data;
    end
  end

  // Load each half of an indexed commit for its DATA symbol, a request in
  // the boundary cycle included. The receiver shows the index of its next
  // DATA symbol, which is zero outside data mode.
  //
  // The next index is the shown one plus one, or zero. Compare the shown
  // index with the target less one, kept in registers, so that no increment
  // lies on the path from the transmitter. Both targets are compared, and the
  // request picks the result.
  assign tx_commit_index_hit = tx_status_i.tx_data ?
      (tx_status_i.tx_data_index == commit_index_prev_q) : commit_index_zero_q;
  assign tx_target_hit = tx_status_i.tx_data ?
      (tx_status_i.tx_data_index == index_target_prev_q) : index_target_zero_q;
  assign rx_commit_index_hit = (rx_data_index == commit_index_q);
  assign rx_target_hit = (rx_data_index == index_target_q);
  assign index_tx_bits = cmd[CMD_COMMIT_AT_INDEX] ? tx_bits_stage_q : index_tx_bits_q;
  assign index_rx_bits = cmd[CMD_COMMIT_AT_INDEX] ? rx_bits_stage_q : index_rx_bits_q;
  assign tx_index_req = tx_index_pending_q | cmd[CMD_COMMIT_AT_INDEX];
  assign rx_index_req = rx_index_pending_q | cmd[CMD_COMMIT_AT_INDEX];
  assign tx_index_hit = boundary & tx_index_req & tx_next_data &
                        (cmd[CMD_COMMIT_AT_INDEX] ? tx_commit_index_hit : tx_target_hit);
  assign rx_index_hit = boundary & rx_index_req & ~cmd[CMD_RESET] &
                        (cmd[CMD_COMMIT_AT_INDEX] ? rx_commit_index_hit : rx_target_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_index_pending_q <= 1'b0;
      rx_index_pending_q <= 1'b0;
    end else if (cmd[CMD_RESET] | commit_now) begin
      tx_index_pending_q <= 1'b0;
      rx_index_pending_q <= 1'b0;
    end else begin
      tx_index_pending_q <= tx_index_req & ~tx_index_hit;
      rx_index_pending_q <= rx_index_req & ~rx_index_hit;
    end
  end

  // Load the active rates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_bits_q <= BITS_RESET;
    end else if (commit_now) begin
      tx_bits_q <= tx_bits_stage_d;
    end else if (tx_index_hit) begin
      tx_bits_q <= index_tx_bits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_bits_q <= BITS_RESET;
    end else if (boundary && rate_load_due && !in_reset_d) begin
      rx_bits_q <= far_bits;
    end else if (commit_now) begin
      rx_bits_q <= rx_bits_stage_d;
    end else if (rx_index_hit) begin
      rx_bits_q <= index_rx_bits;
    end
  end

  // Collect events, none while in reset
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_ADC_OVER] = event_i.adc_over & ~in_reset_q;
    irq_event[IRQ_ADC_UNDER] = event_i.adc_under & ~in_reset_q;
    irq_event[IRQ_DAC_UNDER] = event_i.dac_under & ~in_reset_q;
    irq_event[IRQ_TX_UNDERRUN] = event_i.tx_underrun & ~in_reset_q;
    irq_event[IRQ_RX_OVERRUN] = event_i.rx_overrun & ~in_reset_q;
    irq_event[IRQ_FAIL] = seq_fail;
    irq_event[IRQ_SIGNAL_LOST] = seq_lost;
    irq_event[IRQ_STATE_CHANGE] = state_change;
    irq_event[IRQ_SATURATION] = event_i.saturation & ~in_reset_q;

    count_event = '0;
    count_event[COUNT_TX_UNDERRUN] = irq_event[IRQ_TX_UNDERRUN];
    count_event[COUNT_RX_OVERRUN] = irq_event[IRQ_RX_OVERRUN];
    count_event[COUNT_DAC_UNDER] = irq_event[IRQ_DAC_UNDER];
    count_event[COUNT_ADC_OVER] = irq_event[IRQ_ADC_OVER];
    count_event[COUNT_ADC_UNDER] = irq_event[IRQ_ADC_UNDER];
  end

  // Update sticky flags, an event wins over its clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (in_reset_d) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~(irq_status_wr ? req_i.wdata[IRQ_W-1:0] : '0)) | irq_event;
    end
  end

  // Count events, a clear wins over an event. Each counter keeps its next
  // value beside it, so that a late event only picks between registers.
  assign count_clear = in_reset_d | cmd[CMD_CLEAR_COUNTERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      count_next_q <= {COUNTERS{count_t'(1)}};
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (count_clear) begin
          count_q[c]      <= '0;
          count_next_q[c] <= count_t'(1);
        end else if (count_event[c]) begin
          count_q[c]      <= count_next_q[c];
          count_next_q[c] <= count_next_q[c] + 1'b1;
        end
      end
    end
  end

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

  // Drive the pair
  assign cfg_o.state        = state_q;
  assign cfg_o.role         = role_i;
  assign cfg_o.tx_bits      = tx_bits_q;
  assign cfg_o.rx_bits      = rx_bits_q;
  assign cfg_o.in_reset     = in_reset_q;
  assign cfg_o.shp_swap_req = cmd[CMD_SHP_SWAP];
  assign cfg_o.pre_load_req = cmd[CMD_PRE_LOAD] | seq_pre_load;
  assign cfg_o.export_load  = seq_export_load;
  assign cfg_o.export_ack   = tcs_status_i.hold_far;
  assign cfg_o.tx_data_next = tx_next_data;

  assign state_next_o       = state_d;

  assign irq_o              = |(irq_status_q & irq_enable_q);

endmodule
