// Testbench environment and per-cycle reference

localparam int unsigned DAC_WRITE_FIRST_SLOT = 28;
localparam int unsigned DAC_WRITE_LAST_SLOT = 31;
localparam int unsigned BEAT_LAST_SLOT = 31;
localparam int unsigned ADC_DRAIN1_SLOT = 8;
localparam int unsigned ADC_DRAIN0_SLOT = 20;
localparam int unsigned SATURATION_LOAD_SLOT = 4;

class mz_tb_env;
  virtual mz_tb_if vif;
  mz_tb_apb apb;
  mz_tb_strobes strobes;
  mz_tb_payload payload;
  mz_tb_pair_ref pairs[TB_PAIRS];
  mz_tb_regs regs;
  mz_tb_timing_ref timing;

  // Cycle in progress and its place in the frame
  longint unsigned cycle;
  int slot;
  longint unsigned frame;
  bit in_global_reset;
  bit release_pending;
  longint unsigned budget;
  int unsigned progress_frames = 2000;
  longint unsigned global_resets;
  longint unsigned frame0_cycle;
  longint unsigned irq_checks;
  mz_tb_apb_req access_seen;
  mz_tb_apb_req snap_wait_req;
  mz_tb_apb_req snap_wait_seen;
  int snap_wait_pair;
  longint unsigned snap_wait_frame;
  longint unsigned snap_waits_done;

  function new(virtual mz_tb_if vif);
    this.vif = vif;
    apb = new(vif);
    strobes = new(vif);
    payload = new(vif);
    for (int p = 0; p < TB_PAIRS; p++) pairs[p] = new(p);
    regs   = new(pairs);
    timing = new(pairs, regs);
  endfunction

  // Inputs at the falling edge
  function void drive();
    if (release_pending) begin
      vif.rst_ni = 1'b1;
      release_pending = 0;
    end
    strobes.drive(cycle);
    payload.drive();
    apb.drive();
  endfunction

  // Everything that happens in the cycle that ends at this rising edge
  function void sample ();
    if (vif.rst_ni !== 1'b1) begin
      reset_cycle();
      return;
    end
    in_global_reset = 0;
    if (budget != 0 && cycle > budget) begin
      $display("TEST FAILED: %s (watchdog: cycle budget of %0d cycles used up)", tb_test_name,
               budget);
      $fatal(1, "watchdog");
    end
    regs.frame = frame;
    regs.slot  = slot;
    regs.cycle = cycle;

    for (int p = 0; p < TB_PAIRS; p++) begin
      check_pair_outputs(p);
      pairs[p].rx.observe(vif, frame, slot, pairs[p].in_reset);
      observe_decisions(p);
    end
    check_irq();
    check_chip_outputs();
    follow_echo_access();
    check_apb();
    apb.sample(cycle);

    for (int p = 0; p < TB_PAIRS; p++) datapath_cycle(p);
    regs.apply();
    for (int p = 0; p < TB_PAIRS; p++) payload.sample(p, frame + 1);
    if (slot == TB_SLOTS - 1) begin
      for (int p = 0; p < TB_PAIRS; p++) receive_pass(p);
      boundary();
    end
    for (int p = 0; p < TB_PAIRS; p++) begin
      pairs[p].push_history();
      strobes.channel[p].running = !pairs[p].in_reset;
      strobes.channel[p].dac_started = pairs[p].dac.started && pairs[p].dac.reads >= 2;
      if (pairs[p].in_reset) strobes.channel[p].offset_set = 0;
      strobes.channel[p].next_index = pairs[p].adc.written;
    end

    cycle++;
    slot++;
    if (slot == TB_SLOTS) begin
      slot = 0;
      frame++;
      if (progress_frames != 0 && frame % progress_frames == 0) progress();
    end
  endfunction

  // Global reset: the frame timer holds slot 0 and every pair is in reset
  function void reset_cycle();
    if (vif.dac_data_o !== '0 || vif.tx_payload_ready_o !== '0 ||
        vif.tx_payload_bits_o !== '0 || vif.rx_payload_valid_o !== '0 ||
        vif.irq_o !== 1'b0 || vif.pll_phase_o !== '0 || vif.pll_ref_hold_o !== 1'b0 ||
        vif.pll_ref_pair_o !== '0) begin
      tb_error($sformatf(
               "outputs in reset: dac %h ready %b bits %h rx_valid %b",
               vif.dac_data_o,
               vif.tx_payload_ready_o,
               vif.tx_payload_bits_o,
               vif.rx_payload_valid_o
               ));
      tb_error($sformatf(
               "outputs in reset: irq %b phase %h hold %b ref %h",
               vif.irq_o,
               vif.pll_phase_o,
               vif.pll_ref_hold_o,
               vif.pll_ref_pair_o
               ));
    end
    if (!in_global_reset) begin
      global_resets++;
      mz_model_init(TB_PAIRS);
      for (int p = 0; p < TB_PAIRS; p++) begin
        pairs[p].global_reset();
        pairs[p].tx.role = 0;
      end
      regs.reset();
      timing.reset();
      apb.abort();
      payload.reset();
    end
    in_global_reset = 1;
    for (int p = 0; p < TB_PAIRS; p++) pairs[p].push_history();
    slot  = 0;
    frame = 0;
    cycle++;
    frame0_cycle = cycle;
  endfunction

  function int slot_of(longint unsigned at);
    return int'((at - frame0_cycle) % TB_SLOTS);
  endfunction

  function longint unsigned frame_of(longint unsigned at);
    return (at - frame0_cycle) / TB_SLOTS;
  endfunction

  function void check_pair_outputs(int p);
    mz_tb_pair_ref pr = pairs[p];
    int dac_expected = pr.in_reset ? (pr.dac_hold ? pr.dac_hold_value : 0) : pr.dac.port;
    bit ready_expected = expected_ready(p);

    if (vif.dac_data_o[p] !== 16'(dac_expected)) begin
      tb_error($sformatf(
               "pair %0d: dac_data_o %0d, expected %0d (DAC sample %0d, frame %0d slot %0d)",
               p,
               sext16(
                   vif.dac_data_o[p]
               ),
               dac_expected,
               pr.dac.reads,
               frame,
               slot
               ));
    end
    pr.dac_hold = 0;
    if (pr.dac_check_pending) begin
      pr.samples++;
      pr.dac_check_pending = 0;
      strobes.channel[p].dac_sample(sext16(vif.dac_data_o[p]));
    end

    if (vif.tx_payload_ready_o[p] !== ready_expected) begin
      tb_error($sformatf(
               "pair %0d: tx_payload_ready_o %b, expected %b (frame %0d slot %0d, state %0d)",
               p,
               vif.tx_payload_ready_o[p],
               ready_expected,
               frame,
               slot,
               pr.state_act
               ));
    end
    if (vif.tx_payload_ready_o[p] === 1'b1) begin
      if (vif.tx_payload_bits_o[p] !== 3'(pr.bits_next)) begin
        tb_error($sformatf(
                 "pair %0d: tx_payload_bits_o %0d, expected %0d (frame %0d slot %0d)",
                 p,
                 vif.tx_payload_bits_o[p],
                 pr.bits_next,
                 frame,
                 slot
                 ));
      end
    end else if (vif.tx_payload_bits_o[p] !== 3'd0) begin
      tb_error($sformatf(
               "pair %0d: tx_payload_bits_o %0d while ready is low (frame %0d slot %0d)",
               p,
               vif.tx_payload_bits_o[p],
               frame,
               slot
               ));
    end

    if (pr.in_reset && vif.rx_payload_valid_o[p] !== 1'b0) begin
      tb_error($sformatf("pair %0d: rx_payload_valid_o high in reset", p));
    end
    if ((pr.in_reset || (pr.state_act == ST_IDLE && pr.state_prev == ST_IDLE)) &&
        vif.pll_phase_o[p] !== (pr.phase_hold ? pr.phase_prev : 16'd0)) begin
      tb_error($sformatf(
               "pair %0d: pll_phase_o 0x%04h while the timing loop is off", p, vif.pll_phase_o[p]));
    end
  endfunction

  function bit expected_ready(int p);
    mz_tb_pair_ref pr = pairs[p];
    return !pr.in_reset && pr.data_next && slot <= BEAT_LAST_SLOT && !pr.beat_taken;
  endfunction

  // irq_o follows IRQ_SUMMARY one cycle later
  function void check_irq();
    bit expected = 0;
    for (int p = 0; p < TB_PAIRS; p++) expected |= pairs[p].req_prev;
    irq_checks++;
    if (vif.irq_o !== expected) begin
      tb_error($sformatf(
               "irq_o %b, expected %b (frame %0d slot %0d)", vif.irq_o, expected, frame, slot));
    end
  endfunction

  function void check_chip_outputs();
    timing.frame0_cycle = frame0_cycle;
    timing.cycle(cycle, frame, slot, vif.pll_ref_pair_o, vif.pll_ref_hold_o);
  endfunction

  // Read of a held FFE or DFE set, from its first access cycle on
  function bit snapshot_wait(bit first);
    int p;
    int set;
    int unsigned offset;
    if (vif.apb_pwrite_i !== 1'b0 || vif.apb_paddr_i < PAIR_STRIDE) return 0;
    p = int'(vif.apb_paddr_i / PAIR_STRIDE) - 1;
    if (p >= TB_PAIRS) return 0;
    offset = vif.apb_paddr_i % PAIR_STRIDE;
    if (mz_tb_regs::window_index(offset, WIN_FFE, FFE_WORDS) >= 0) set = SNAP_FFE;
    else if (mz_tb_regs::window_index(offset, WIN_DFE, DFE_WORDS) >= 0) set = SNAP_DFE;
    else return 0;
    if (first) begin
      snap_wait_req   = pairs[p].snap_waits(set) ? apb.active : null;
      snap_wait_pair  = p;
      snap_wait_frame = frame;
    end
    return snap_wait_req != null && snap_wait_req == apb.active;
  endfunction

  // A waiting read completes in the first cycle of the hold, or at once in a pair reset
  function void snapshot_wait_done();
    mz_tb_pair_ref pr = pairs[snap_wait_pair];
    snap_waits_done++;
    if (pr.in_reset) return;
    if (frame != snap_wait_frame + 1 || slot != 0 || !pr.snap_force) begin
      tb_error($sformatf(
               "pair %0d: read of a held set issued in frame %0d completed in frame %0d slot %0d, expected slot 0 of the next frame",
               snap_wait_pair,
               snap_wait_frame,
               frame,
               slot
               ));
    end
  endfunction

  // Access phase: no wait states outside the echo window, then the reference check
  function void check_apb();
    bit in_echo;
    bit held;
    if (vif.apb_psel_i !== 1'b1 || vif.apb_penable_i !== 1'b1) return;
    in_echo = vif.apb_paddr_i >= PAIR_STRIDE && vif.apb_paddr_i < PAIR_STRIDE * (TB_PAIRS + 1) &&
        mz_tb_regs::window_index(vif.apb_paddr_i % PAIR_STRIDE, WIN_EC, EC_WORDS) >= 0;
    held = snapshot_wait(apb.active != snap_wait_seen);
    snap_wait_seen = apb.active;
    if (held && vif.apb_pready_o === 1'b1) snapshot_wait_done();
    if (vif.apb_pready_o !== 1'b1) begin
      if (!in_echo && !held) begin
        tb_error($sformatf(
                 "APB access to 0x%04h did not complete in its first access cycle", vif.apb_paddr_i
                 ));
      end
      return;
    end
    if (in_echo && apb.active != null) begin
      pairs[int'(vif.apb_paddr_i/PAIR_STRIDE)-1].rx.complete_access(
          apb.active, cycle, vif.apb_pslverr_o, vif.apb_prdata_o);
    end
    regs.complete(vif.apb_pwrite_i, vif.apb_paddr_i, vif.apb_pwdata_i, vif.apb_pstrb_i,
                  vif.apb_pslverr_o, vif.apb_prdata_o);
  endfunction

  // First access cycle of an echo window access to a running pair
  function void follow_echo_access();
    int p;
    int index;
    if (vif.apb_psel_i !== 1'b1 || vif.apb_penable_i !== 1'b1 || apb.active == null) return;
    if (apb.active == access_seen) return;
    access_seen = apb.active;
    if (vif.apb_paddr_i < PAIR_STRIDE || vif.apb_paddr_i[1:0] != 2'b00) return;
    p = int'(vif.apb_paddr_i / PAIR_STRIDE) - 1;
    if (p >= TB_PAIRS) return;
    index = mz_tb_regs::window_index(vif.apb_paddr_i % PAIR_STRIDE, WIN_EC, EC_WORDS);
    if (index < 0 || pairs[p].in_reset) return;
    if (vif.apb_pwrite_i && vif.apb_pstrb_i != 4'hF) return;
    void'(pairs[p].rx.start_access(
        apb.active, index, cycle, frame, slot, !vif.apb_pwrite_i && pairs[p].snap_waits(SNAP_EC)
    ));
  endfunction

  // Receive pass of the frame that ends, after every window access it serves
  function void receive_pass(int p);
    mz_tb_pair_ref pr = pairs[p];
    int tap;
    int value;
    if (pr.in_reset) return;
    pr.rx.model_pass(frame, pr.state_act, pr.state_prev, pr.adc.started ? pr.d1 : 0,
                     pr.adc.started ? pr.d0 : 0, pr.adc.started, mz_model_seq_guard(p),
                     pr.snap_force && pr.snap_sets[SNAP_EC]);

    // Run the decision side with the sequencer's equalizer start, the
    // snapshots and the timing reference in force
    mz_model_rxd_set_reference(p, int'(timing.loop_ref == p));
    pr.rxd.model_symbol(frame, mz_model_seq_status(p) [SEQ_FFE_ON],
                        pr.snap_force && pr.snap_sets[SNAP_FFE],
                        pr.snap_force && pr.snap_sets[SNAP_DFE], pr.rx_act);

    // Follow the deframer's writes into the precoder staging bank
    if (pr.rxd.enabled && mz_model_rxd_pre_wr(p, tap, value) != 0) begin
      pr.pre_stage[tap-1] = value;
      mz_model_write_pre_stage(p, tap, value);
    end
    pr.d1 = 0;
    pr.d0 = 0;
    if (pr.rx.last_saturations != 0) begin
      pr.saturation_pend  = 1;
      pr.saturation_frame = frame + 1;
    end
  endfunction

  function void observe_decisions(int p);
    mz_tb_rxd_obs_t obs;
    if (!pairs[p].rxd.enabled) return;
    obs.z = vif.obs_z[p];
    obs.dec = vif.obs_dec[p];
    obs.err = vif.obs_err[p];
    obs.xf = vif.obs_xf[p];
    obs.pre_wr = vif.obs_pre_wr[p];
    obs.dfe_export = vif.obs_dfe_export[p];
    obs.status = vif.obs_tcs_status[p];
    obs.event_pulse = vif.obs_tcs_event[p];
    // Compare the first reset cycle's held phase word above, not here
    obs.phase = pairs[p].phase_hold ? 16'd0 : vif.pll_phase_o[p];
    obs.rx_valid = vif.rx_payload_valid_o[p];
    obs.rx_data = vif.rx_payload_data_o[p];
    obs.rx_bits = vif.rx_payload_bits_o[p];
    obs.rx_ready = vif.rx_payload_ready_i[p];
    pairs[p].rxd.observe(obs, frame, slot, pairs[p].in_reset);
    pairs[p].phase_hold = 0;
    pairs[p].phase_prev = vif.pll_phase_o[p];
  endfunction

  function void datapath_cycle(int p);
    mz_tb_pair_ref pr = pairs[p];
    bit ready_expected = expected_ready(p);
    bit under;
    bit over;
    bit drain;

    if (pr.in_reset) return;

    // DAC strobe, then the shaper write of the same cycle
    if (vif.dac_strobe_i[p] && pr.dac.started) begin
      if (pr.dac.strobe()) pr.raise(IRQ_DAC_UNDER, CNT_DAC_UNDER);
      pr.dac_check_pending = 1;
    end
    if (pr.dac_valid && slot >= DAC_WRITE_FIRST_SLOT && slot <= DAC_WRITE_LAST_SLOT) begin
      if (pr.dac.write(pr.dac_sym[slot-DAC_WRITE_FIRST_SLOT])) begin
        pr.raise(IRQ_DAC_UNDER, CNT_DAC_UNDER);
      end
    end
    pr.dac.end_of_cycle();

    // Payload beat of the symbol formed in this frame
    if (ready_expected && vif.tx_payload_ready_o[p] === 1'b1 &&
        vif.tx_payload_valid_i[p] === 1'b1) begin
      pr.beat_taken = 1;
      pr.beat = int'(vif.tx_payload_data_i[p]);
      pr.beats++;
    end
    // Flag and count one cycle after the underrun
    if (slot == BEAT_LAST_SLOT && pr.data_next && !pr.beat_taken) begin
      pr.underrun_pend = 1;
      pr.underrun_edge = 1;
      pr.underruns++;
    end
    if (slot == BEAT_LAST_SLOT + 1 && pr.underrun_pend) begin
      pr.raise(IRQ_TX_UNDERRUN, CNT_TX_UNDERRUN);
      pr.underrun_pend = 0;
    end

    // Receive beat of this frame, dropped if the FIFO is full with no pop
    if (slot == RXD_BEAT_SLOT && pr.rxd.enter_beat(pr.state_act, pr.state_prev)) begin
      pr.raise(IRQ_RX_OVERRUN, CNT_RX_OVERRUN);
    end

    // Saturation counts of the last pass
    if (slot == SATURATION_LOAD_SLOT && pr.saturation_pend && frame == pr.saturation_frame) begin
      pr.raise_flag(IRQ_SATURATION);
      pr.saturation_pend = 0;
    end

    // ADC FIFO
    drain = pr.adc.started && (slot == ADC_DRAIN1_SLOT || slot == ADC_DRAIN0_SLOT);
    pr.adc.cycle(vif.adc_strobe_i[p], int'(vif.adc_data_i[p]), drain, under, over);
    if (drain && slot == ADC_DRAIN1_SLOT) pr.d1 = sext16(pr.adc.drained);
    if (drain && slot == ADC_DRAIN0_SLOT) pr.d0 = sext16(pr.adc.drained);
    if (under) pr.raise(IRQ_ADC_UNDER, CNT_ADC_UNDER);
    if (over) pr.raise(IRQ_ADC_OVER, CNT_ADC_OVER);
    if (slot == TB_SLOTS - 1) pr.adc_strobe_last_slot = vif.adc_strobe_i[p];
  endfunction

  // Frame boundary: symbol frame+1 is shaped from here on
  function void boundary();
    for (int p = 0; p < TB_PAIRS; p++) boundary_pair(p);
    regs.check_seq_reads(frame);

    // The role changes after every symbol formed under the old one
    if (regs.role_stage != regs.role_act) begin
      regs.role_act = regs.role_stage;
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_model_set_role(p, int'(regs.role_act));
        pairs[p].tx.role = int'(regs.role_act);
      end
    end

    for (int p = 0; p < TB_PAIRS; p++) begin
      plan_next(p);
      if (!pairs[p].in_reset) pairs[p].adc.boundary(pairs[p].adc_strobe_last_slot);
    end
  endfunction

  function void boundary_pair(int p);
    mz_tb_pair_ref pr = pairs[p];
    int new_state;
    int forced = -1;
    int events;
    bit manual_next = pr.manual_act;
    bit committed = 0;
    bit tx_data_sent = pr.last_kind == KIND_DATA;
    bit ack_pulse = pr.last_kind == KIND_EXPORT && pr.header_ack &&
        pr.last_export_pos == EXPORT_FRAME_SYMBOLS - 1;
    bit rx_data;
    int flags;

    if (pr.in_reset) begin
      pr.dac_valid = 0;
      pr.boundary_seq();
      if (pr.reset_end_frame != frame) return;

      // First frame out of reset: the transmitter starts in IDLE
      pr.in_reset = 0;
      mz_model_pair_reset(p);
      pr.tx.reset();
      call_model(p, ST_IDLE, pr.tx_act, 0, 0, 1);
      pr.record_frame(frame + 1);
      return;
    end

    pr.bank ^= int'(pr.swap_pend);
    pr.swap_pend = 0;
    call_model(p, pr.state_act, pr.bits_next, pr.beat_taken, pr.beat, 0);

    if (pr.preload_pend) begin
      mz_model_pre_load(p);
      pr.pre_act = pr.pre_stage;
      pr.preload_pend = 0;
    end

    pr.boundary_adaptive();
    if (pr.commit_pend) begin
      pr.commit_pend = 0;
      committed = 1;
      pr.commit_adaptive();
      if (pr.manual_stage) forced = pr.state_stage;
      manual_next = pr.manual_stage;
      pr.tx_act = pr.tx_stage;
      pr.rx_act = pr.rx_stage;
      pr.rate_known = 1;
      pr.cai_tx_pend = 0;
      pr.cai_rx_pend = 0;
    end

    // ACK_SENT from the end of the frame that sent the last symbol of an
    // acknowledging export frame
    if (ack_pulse) pr.ack_sent = 1;
    if (pr.ack_sent) pr.rxd.set_ack_sent(frame);

    // Sequencer and monitors with the results of the symbol that ends
    if (pr.rxd.enabled) begin
      rx_data = pr.rxd.rx_data != 0;
      flags   = pr.rxd.flags;
    end else begin
      rx_data = pr.rx_data_mode;
      flags   = 0;
    end
    mz_model_seq_symbol(p, int'(regs.role_act), int'(pr.manual_act), int'(manual_next), forced,
                        pr.rx.last_dg0, pr.rx.last_res0, pr.rxd.e, pr.rxd.growth_before_valid,
                        pr.rxd.growth_before, int'(rx_data), flags & 1, (flags >> 1) & 1,
                        (flags >> 2) & 1, int'(pr.ack_sent), int'(tx_data_sent), new_state, events);
    pr.seq_symbols++;
    for (int m = 0; m < MONITORS; m++) pr.mon_rec[frame][m] = mz_model_seq_monitor(p, m);
    pr.energy_rec[frame] = mz_model_seq_status(p) >> SEQ_ENERGY & 1;
    if (committed) pr.commit_seq();
    pr.manual_act = manual_next;
    pr.boundary_seq();
    pr.boundary_snapshot();

    if (events & SEQ_EVENT_FAIL) pr.irq_status[IRQ_FAIL] = 1;
    if (events & SEQ_EVENT_SIGNAL_LOST) pr.raise(IRQ_SIGNAL_LOST, CNT_SIGNAL_LOST);
    if (events & SEQ_EVENT_EXPORT_ENTRY) pr.load_export_bank();
    if (events & SEQ_EVENT_SWITCH_ENTRY) begin
      mz_model_pre_load(p);
      pr.pre_act = pr.pre_stage;
    end
    if (new_state != pr.state_act) begin
      pr.irq_status[IRQ_STATE_CHANGE] = 1;
      pr.state_since = frame + 1;
      pr.state_changes++;
      pr.state_log.push_back(new_state);
      tb_info($sformatf("pair %0d: state %0d from frame %0d", p, new_state, frame + 1));
    end
    pr.state_prev2 = pr.state_prev;
    pr.state_prev  = pr.state_act;
    pr.state_act   = new_state;

    // Receive data mode: from the first manual DATA frame until the pair leaves the
    // export, switch-over and data states
    if (!(new_state inside {ST_DFE_EXPORT, ST_SWITCHOVER, ST_DATA})) begin
      pr.rx_data_mode = 0;
    end else if (new_state == ST_DATA && manual_next && !pr.rx_data_mode) begin
      pr.rx_data_mode  = 1;
      pr.rx_data_frame = frame + 1;
      pr.growth_seen   = 1;
    end
    if (new_state inside {ST_DFE_EXPORT, ST_SWITCHOVER}) pr.export_seen = 1;
    if (new_state == ST_DFE_EXPORT && pr.state_prev != ST_DFE_EXPORT) pr.ack_sent = 0;
    if (new_state inside {ST_FAR_TRAIN, ST_DUPLEX_TRAIN}) pr.dfe_known = 0;
    if (pr.rx_data_mode && pr.cai_rx_pend && 32'(frame + 1 - pr.rx_data_frame) == pr.cai_index)
    begin
      pr.rx_act = pr.cai_rx_bits;
      pr.cai_rx_pend = 0;
      pr.cai_rx_frame = frame + 1;
      pr.rate_settle_frame = frame + 3;
    end
    pr.record_frame(frame + 1);
    if (pr.seq_status_rec[frame+1][SEQ_FFE_ON]) pr.ffe_known = 0;
  endfunction

  // Form symbol frame+1 in the model and queue its DAC samples
  function void call_model(int p, int state, int bits, bit beat_valid, int unsigned beat,
                           bit fresh);
    mz_tb_pair_ref pr = pairs[p];
    int x;
    int dac[4];
    int tx_data;
    int export_ack;
    int unsigned used_beat = beat_valid ? (beat & ((1 << bits) - 1)) : 0;
    int kind;

    // The header's acknowledge is HOLD_FAR as it is when the first sync bit is formed
    export_ack = pr.rxd.enabled ? pr.rxd.flags & 1 : 0;
    mz_model_tx_symbol(p, state, bits, export_ack, int'(beat_valid), int'(used_beat), pr.bank, x,
                       dac[0], dac[1], dac[2], dac[3], tx_data);
    kind = mz_model_tx_kind(p);
    if (kind == KIND_EXPORT && mz_model_export_pos(p) == 0) pr.header_ack = export_ack != 0;
    if (!fresh && tx_data != int'(pr.data_next)) begin
      tb_error($sformatf(
               "pair %0d symbol %0d: model DATA=%0d, rules give %0d (state %0d)",
               p,
               frame + 1,
               tx_data,
               pr.data_next,
               state
               ));
    end
    if (fresh && (dac[0] != 0 || dac[1] != 0 || dac[2] != 0 || dac[3] != 0)) begin
      tb_error($sformatf("pair %0d: model gives nonzero samples after a reset", p));
    end

    pr.tx.observe(kind, x, bits, beat_valid, used_beat, pr.pre_act, mz_model_tx_level(p));
    if (pr.tx.last_hit && pr.boundary_identity) begin
      pr.boundary_samples++;
      if (dac[0] != -32768) begin
        tb_error($sformatf(
                 "pair %0d symbol %0d: modulo boundary gives sample %0d, expected -32768",
                 p,
                 frame + 1,
                 dac[0]
                 ));
      end
    end
    pr.last_kind = kind;
    pr.last_marker_pos = mz_model_marker_pos(p);
    pr.last_export_pos = mz_model_export_pos(p);
    pr.last_data_index = mz_model_tx_data_index(p);
    if (!fresh && tx_data != 0 && pr.last_data_index != pr.tx_index) begin
      tb_error($sformatf(
               "testbench: pair %0d symbol %0d has model index %0d, TX_DATA_INDEX gave %0d",
               p,
               frame + 1,
               pr.last_data_index,
               pr.tx_index
               ));
    end
    pr.dac_sym   = dac;
    pr.dac_valid = 1;
    pr.rx.expect_symbol(frame + 1, x, kind != KIND_ZERO);

    pr.symbols++;
    pr.kinds[kind]++;
    if (tx_data != 0) begin
      pr.data_symbols++;
      if (pr.data_at_bits[bits] == 0) pr.first_index_at_bits[bits] = pr.last_data_index;
      pr.data_at_bits[bits]++;
    end
  endfunction

  // Rate and DATA flag of the symbol formed in the frame that starts
  function void plan_next(int p);
    mz_tb_pair_ref pr = pairs[p];
    bit data;
    int index;

    pr.beat_taken = 0;
    if (pr.in_reset) begin
      pr.data_next = 0;
      pr.bits_next = 0;
      pr.tx_index  = 0;
      return;
    end
    data = pr.state_act == ST_DATA ||
        (pr.state_act == ST_SWITCHOVER && pr.state_prev == ST_SWITCHOVER &&
         (pr.last_kind == KIND_DATA ||
          (pr.last_kind == KIND_MARKER && pr.last_marker_pos == MARKER_LAST)));
    index = pr.last_kind == KIND_DATA ? pr.last_data_index + 1 : 0;
    pr.tx_index = data ? index : 0;
    if (data && pr.cai_tx_pend) begin
      if (32'(index) == pr.cai_index) begin
        pr.tx_act = pr.cai_tx_bits;
        pr.cai_tx_pend = 0;
        pr.rate_settle_frame = frame + 3;
      end
    end
    pr.data_next = data;
    pr.bits_next = pr.tx_act;
  endfunction

  function void progress();
    string line = $sformatf("frame %0d:", frame);
    for (int p = 0; p < TB_PAIRS; p++) begin
      line = {
        line,
        $sformatf(" pair %0d %0d samples %0d DATA", p, pairs[p].samples, pairs[p].data_symbols)
      };
      if (p != TB_PAIRS - 1) line = {line, ","};
    end
    tb_info(line);
  endfunction

  function void report();
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_pair_ref pr = pairs[p];
      tb_info($sformatf(
              "pair %0d: %0d symbols, %0d DATA, %0d training, %0d export, %0d marker",
              p,
              pr.symbols,
              pr.data_symbols,
              pr.kinds[KIND_TRAIN],
              pr.kinds[KIND_EXPORT],
              pr.kinds[KIND_MARKER]
              ));
      tb_info($sformatf(
              "pair %0d: %0d DAC samples compared, %0d DATA symbols checked by formula",
              p,
              pr.samples,
              pr.tx.checked
              ));
      tb_info($sformatf(
              "pair %0d: %0d beats, %0d underruns, DAC %0d under, ADC %0d under %0d over",
              p,
              pr.beats,
              pr.underruns,
              pr.dac.underflows,
              pr.adc.underflows,
              pr.adc.overflows
              ));
      tb_info($sformatf("pair %0d: %0d receive beats taken", p, payload.rx_beats[p]));
    end
    tb_info($sformatf(
            "APB: %0d accesses, %0d reads and %0d writes checked, %0d errors expected",
            apb.accesses,
            regs.reads_checked,
            regs.writes_checked,
            regs.errors_expected
            ));
    tb_info($sformatf(
            "%0d accesses unchecked, irq_o checked in %0d cycles, %0d global resets",
            regs.unchecked,
            irq_checks,
            global_resets
            ));
    tb_info($sformatf(
            "pll_ref_pair_o and pll_ref_hold_o compared in %0d master and %0d slave cycles",
            timing.master_cycles,
            timing.slave_cycles
            ));
    for (int p = 0; p < TB_PAIRS; p++) pairs[p].rx.report();
    for (int p = 0; p < TB_PAIRS; p++) pairs[p].rxd.report();
    if (mz_model_error_count() != 0) begin
      tb_error($sformatf("the model refused %0d calls", mz_model_error_count()));
    end
  endfunction
endclass
