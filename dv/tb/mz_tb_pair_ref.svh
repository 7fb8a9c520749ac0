// Reference state of one pair

class mz_tb_pair_ref;
  int pair;

  // Staged and active control
  bit manual_stage;
  int state_stage;
  int tx_stage;
  int rx_stage;
  logic [31:0] commit_index;
  int state_act;
  int state_prev;
  int state_prev2;
  longint unsigned state_since;
  int tx_act;
  int rx_act;
  bit rate_known;
  longint unsigned rate_settle_frame;

  // Requests waiting for a boundary or an index
  bit commit_pend;
  bit swap_pend;
  bit preload_pend;
  bit cai_tx_pend;
  bit cai_rx_pend;
  int cai_tx_bits;
  int cai_rx_bits;
  longint unsigned cai_rx_frame;
  logic [31:0] cai_index;

  // Shaper bank and reset
  int bank;
  bit in_reset;
  longint unsigned reset_end_frame;

  // Interrupt and counters
  bit [IRQ_W-1:0] irq_status;
  bit [IRQ_W-1:0] irq_enable;
  int unsigned cnt[COUNTERS];
  bit [COUNTERS-1:0] cnt_open;

  // Events and clears of the cycle in progress
  bit [IRQ_W-1:0] raised_now;
  bit clear_now;
  bit underrun_pend;
  bit underrun_edge;
  bit saturation_pend;
  longint unsigned saturation_frame;

  // Coefficient banks
  int shp[2][SHP_WORDS];
  int pre_stage[PRE_WORDS];
  int pre_act[PRE_WORDS];
  int export_bank[PRE_WORDS];
  int export_loads;

  // Symbol formed in this frame
  bit data_next;
  int bits_next;
  bit beat_taken;
  int unsigned beat;

  // Symbol transmitted in this frame
  bit dac_valid;
  int dac_sym[4];
  int last_kind;
  int last_marker_pos;
  int last_export_pos;
  int last_data_index;
  int tx_index;

  // Converters
  mz_tb_dac_fifo dac;
  mz_tb_adc_fifo adc;
  bit dac_check_pending;
  // The DAC port is a flop, so it shows its last sample in the first reset cycle
  bit dac_hold;
  int dac_hold_value;
  // So is the phase word, which keeps the word of the cycle before
  bit phase_hold;
  bit [15:0] phase_prev;
  bit adc_strobe_last_slot;

  // Transmitter formulas
  mz_tb_tx_ref tx;

  // Receive side: samples drained in this frame and the scoreboards
  mz_tb_rx_ref rx;
  mz_tb_rxd_ref rxd;
  bit rxd_on = 1;
  int d1;
  int d0;

  // Adaptive registers: staged copies, and the values written now in force later
  int nlms_leak;
  int nlms_eps;
  int nlms_mu_track;
  int nlms_mu_gear[NLMS_GEARS];
  int nlms_gear_len[NLMS_GEAR_LENS];
  int rx_dc;
  int rx_gain;
  bit ec_freeze;
  bit boundary_regs_pend;

  // Sequencer, receiver and monitor settings: staged or written copy, and active copy
  logic [31:0] seq_stage[int unsigned];
  logic [31:0] seq_act[int unsigned];
  bit seq_ctrl_pend;
  bit manual_act;

  // Sequencer values of each frame: status and count from its start, the
  // monitors after the update at the end of slot 44
  int unsigned seq_status_rec[longint unsigned];
  int unsigned seq_count_rec[longint unsigned];
  int unsigned mon_rec[longint unsigned][MONITORS];
  bit energy_rec[longint unsigned];
  longint unsigned seq_first_frame;
  bit rx_data_rec[longint unsigned];
  bit rx_data_mode;
  longint unsigned rx_data_frame;
  bit growth_seen;
  bit export_seen;
  // Acknowledge bit of the export frame being sent, and ACK_SENT
  bit header_ack;
  bit ack_sent;
  bit timing_clear_rec[longint unsigned];
  bit timing_zero;
  longint unsigned seq_symbols;
  longint unsigned seq_reads_checked;
  longint unsigned mon_reads_checked;
  int state_changes;
  int state_log[$];

  // Snapshot: requested sets, pending commands and the hold
  logic [2:0] snap_sets;
  bit snap_req_pend;
  bit snap_rel_pend;
  bit snap_force;

  // Equalizer and feedback windows while no loop has changed them
  int ffe[FFE_WORDS];
  int dfe[DFE_WORDS];
  bit ffe_known;
  bit dfe_known;

  // Register values seen in the next cycle, and the request of the cycle before
  bit req_now;
  bit req_prev;
  bit dac_started_view;
  bit adc_started_view;
  int tx_index_view;
  bit tx_index_open;
  bit reset_written;
  bit reset_in_last_slot;

  // Phase 0 of the shaper passes x(n) through unscaled
  bit boundary_identity;
  longint unsigned boundary_samples;

  // Statistics
  longint unsigned symbols;
  longint unsigned data_symbols;
  longint unsigned data_at_bits[7];
  longint unsigned samples;
  longint unsigned beats;
  longint unsigned underruns;
  longint unsigned kinds[5];
  int first_index_at_bits[7];

  function new(int pair);
    this.pair = pair;
    dac = new();
    adc = new();
    tx = new(pair);
    rx = new(pair);
    rxd = new(pair);
    global_reset();
  endfunction

  // Reset values after the global reset
  function void global_reset();
    manual_stage = 0;
    state_stage = ST_IDLE;
    tx_stage = 6;
    rx_stage = 6;
    commit_index = '0;
    irq_enable = '0;
    tx_act = 6;
    rx_act = 6;
    rate_known = 1;
    rate_settle_frame = 0;
    nlms_leak = NLMS_LEAK_RESET;
    nlms_eps = NLMS_EPS_RESET;
    nlms_mu_track = NLMS_MU_TRACK_RESET;
    nlms_mu_gear = NLMS_MU_GEAR_RESET;
    nlms_gear_len = NLMS_GEAR_LEN_RESET;
    rx_dc = RX_DC_RESET;
    rx_gain = RX_GAIN_RESET;
    ec_freeze = 0;
    boundary_regs_pend = 0;
    foreach (SEQ_REG_LIST[i]) begin
      seq_stage[SEQ_REG_LIST[i].offset] = SEQ_REG_LIST[i].reset;
      seq_act[SEQ_REG_LIST[i].offset]   = SEQ_REG_LIST[i].reset;
    end
    seq_ctrl_pend = 0;
    manual_act = 0;
    datapath_reset();
    in_reset = 1;
    reset_end_frame = 0;
    seq_first_frame = 1;
    rx.reset(1);
    rxd.reset(1);
    if (rxd_on) rxd.enable();
  endfunction

  // Staged adaptive registers into the model at a commit
  function void commit_adaptive();
    mz_model_ec_set_leak(pair, nlms_leak);
    mz_model_ec_set_eps(pair, nlms_eps);
    mz_model_ec_set_mu_track(pair, nlms_mu_track);
    for (int i = 0; i < NLMS_GEARS; i++) mz_model_ec_set_mu_gear(pair, i, nlms_mu_gear[i]);
    for (int i = 0; i < NLMS_GEAR_LENS; i++) mz_model_ec_set_gear_len(pair, i, nlms_gear_len[i]);
    mz_model_rx_set_dc_shift(pair, rx_dc);
  endfunction

  // Staged sequencer settings into the active copy and the model
  function void commit_seq();
    foreach (SEQ_REG_LIST[i]) begin
      if (SEQ_REG_LIST[i].take == TAKE_COMMIT) begin
        seq_act[SEQ_REG_LIST[i].offset] = seq_stage[SEQ_REG_LIST[i].offset];
      end
    end
    push_seq();
  endfunction

  function void push_seq();
    foreach (SEQ_REG_LIST[i]) begin
      int unsigned offset = SEQ_REG_LIST[i].offset;
      if (offset == REG_SNAP_SEL || offset inside {[REG_RX_FFE_REF : REG_RX_TIMING]}) continue;
      mz_model_seq_set(pair, int'(offset), seq_act[offset]);
    end

    // Receiver settings in force
    mz_model_rxd_set_ffe(pair, int'(seq_act[REG_RX_FFE_CTRL][4:0]), sext24(
                         seq_act[REG_RX_FFE_REF][23:0]), int'(seq_act[REG_RX_FFE_CTRL][12:8]));
    mz_model_rxd_set_dfe(pair, int'(seq_act[REG_RX_DFE_CTRL][4:0]));
    mz_model_rxd_set_timing(pair, int'(seq_act[REG_RX_TIMING][4:0]),
                            int'(seq_act[REG_RX_TIMING][12:8]), int'(seq_act[REG_RX_TIMING][16]));
  endfunction

  // SEQ_CTRL into the model at the boundary after its write
  function void boundary_seq();
    if (!seq_ctrl_pend) return;
    seq_ctrl_pend = 0;
    seq_act[REG_SEQ_CTRL] = seq_stage[REG_SEQ_CTRL];
    mz_model_seq_set(pair, int'(REG_SEQ_CTRL), seq_act[REG_SEQ_CTRL]);
  endfunction

  // Snapshot hold from the boundary after the request, release at the boundary after it
  function void boundary_snapshot();
    if (snap_rel_pend) snap_force = 0;
    else if (snap_req_pend) snap_force = 1;
    snap_req_pend = 0;
    snap_rel_pend = 0;
  endfunction

  function bit snap_waits(int set);
    return snap_req_pend && snap_sets[set];
  endfunction

  // Start a frame's records: status, count and data mode in force in it
  function void record_frame(longint unsigned frame);
    seq_status_rec[frame] = mz_model_seq_status(pair);
    seq_count_rec[frame] = mz_model_seq_count(pair);
    rx_data_rec[frame] = rx_data_mode;
    if (state_act inside {ST_IDLE, ST_SILENCE, ST_FAIL}) timing_zero = 1;
    else if (state_act != ST_ECHO_TRAIN) timing_zero = 0;
    timing_clear_rec[frame] = timing_zero;
    if (seq_status_rec.exists(frame - 64)) begin
      seq_status_rec.delete(frame - 64);
      seq_count_rec.delete(frame - 64);
      rx_data_rec.delete(frame - 64);
      timing_clear_rec.delete(frame - 64);
    end
    if (mon_rec.exists(frame - 64)) begin
      mon_rec.delete(frame - 64);
      energy_rec.delete(frame - 64);
    end
  endfunction

  // RX_GAIN and EC_CTRL into the model at the boundary after their write
  function void boundary_adaptive();
    if (!boundary_regs_pend) return;
    boundary_regs_pend = 0;
    mz_model_rx_set_gain(pair, rx_gain);
    mz_model_ec_set_freeze(pair, int'(ec_freeze));
  endfunction

  // What a pair reset clears; MODE, RATE and the other registers stay
  function void datapath_reset();
    state_act = ST_IDLE;
    state_prev = ST_IDLE;
    state_prev2 = ST_IDLE;
    commit_pend = 0;
    swap_pend = 0;
    preload_pend = 0;
    cai_tx_pend = 0;
    cai_rx_pend = 0;
    bank = 0;
    irq_status = '0;
    foreach (cnt[i]) cnt[i] = 0;
    cnt_open = '0;
    raised_now = '0;
    clear_now = 0;
    underrun_pend = 0;
    underrun_edge = 0;
    saturation_pend = 0;
    reset_written = 0;
    foreach (shp[b, j]) shp[b][j] = 0;
    foreach (pre_stage[k]) begin
      pre_stage[k] = 0;
      pre_act[k] = 0;
      export_bank[k] = 0;
    end
    data_next = 0;
    bits_next = 0;
    beat_taken = 0;
    dac_valid = 0;
    last_kind = KIND_ZERO;
    last_marker_pos = -1;
    last_export_pos = -1;
    last_data_index = -1;
    tx_index = 0;
    dac.reset();
    adc.reset();
    d1 = 0;
    d0 = 0;
    dac_check_pending = 0;
    adc_strobe_last_slot = 0;
    tx.reset();
    seq_status_rec.delete();
    seq_count_rec.delete();
    mon_rec.delete();
    energy_rec.delete();
    rx_data_rec.delete();
    timing_clear_rec.delete();
    rx_data_mode = 0;
    timing_zero = 1;
    growth_seen = 0;
    export_seen = 0;
    header_ack = 0;
    ack_sent = 0;
    snap_sets = '0;
    snap_req_pend = 0;
    snap_rel_pend = 0;
    snap_force = 0;
    foreach (ffe[j]) ffe[j] = 0;
    foreach (dfe[k]) dfe[k] = 0;
    ffe_known = 1;
    dfe_known = 1;
  endfunction

  // Pair reset from the cycle after the write
  function void pair_reset(longint unsigned frame, int slot);
    dac_hold = 1;
    dac_hold_value = dac.port;
    phase_hold = 1;
    datapath_reset();
    in_reset = 1;
    reset_end_frame = frame + 1;
    seq_first_frame = frame + 2;
    rate_known = 0;
    mz_model_pair_reset(pair);
    rx.reset(frame + 2);
    reset_written = 1;
    reset_in_last_slot = slot == TB_SLOTS - 1;
    rxd.reset(frame + 2);
  endfunction

  // Export bank at the sequencer's move into DFE_EXPORT, from the feedback
  // taps that the export bus shows in slot 46 of the frame that ends
  function void load_export_bank();
    foreach (export_bank[k]) begin
      export_bank[k] = mz_model_rxd_export_tap(pair, k + 1);
      mz_model_write_export(pair, k + 1, export_bank[k]);
    end
    export_loads++;
  endfunction

  // Event at the edge that ends this cycle. At that edge the flag wins over a write of one
  // and CLEAR_COUNTERS wins over the count.
  function void raise(int irq_bit, counter_e counter);
    raise_flag(irq_bit);
    if (!clear_now) cnt[counter]++;
  endfunction

  function void raise_flag(int irq_bit);
    irq_status[irq_bit] = 1;
    raised_now[irq_bit] = 1;
  endfunction

  // Write of one to IRQ_STATUS
  function void clear_flags(bit [IRQ_W-1:0] bits);
    irq_status &= ~(bits & ~raised_now);
  endfunction

  function void clear_counters();
    foreach (cnt[i]) cnt[i] = 0;
    cnt_open  = '0;
    clear_now = 1;
    // A clear between the underrun's event and its count leaves that count open
    if (underrun_edge) cnt_open[CNT_TX_UNDERRUN] = 1;
  endfunction

  function bit request();
    return (irq_status & irq_enable) != '0;
  endfunction

  // End of a cycle: register values of the next one
  function void push_history();
    req_prev = req_now;
    req_now = request();
    tx_index_open = 0;
    if (reset_written) begin
      // Start flags and index keep their value for one cycle after the reset write
      reset_written = 0;
      tx_index_open = reset_in_last_slot;
    end else begin
      dac_started_view = dac.started;
      adc_started_view = adc.started;
      tx_index_view = tx_index;
    end
    raised_now = '0;
    clear_now  = 0;
    if (!underrun_pend) underrun_edge = 0;
  endfunction

  // Whether the export bank is being sent, and whether that is certain
  function bit export_busy(output bit known);
    bit sending = last_kind == KIND_EXPORT;
    bit forming = state_act == ST_DFE_EXPORT ||
        (state_act == ST_SWITCHOVER && last_kind == KIND_EXPORT &&
         last_export_pos != EXPORT_FRAME_SYMBOLS - 1) ||
        (state_act == ST_SWITCHOVER && state_prev == ST_DFE_EXPORT &&
         last_export_pos != EXPORT_FRAME_SYMBOLS - 1);
    known = sending == forming;
    return sending || forming;
  endfunction
endclass
