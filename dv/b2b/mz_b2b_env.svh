// Back-to-back environment

class mz_b2b_env;
  virtual mz_tb_if vif[B2B_CHIPS];
  mz_tb_apb apb[B2B_CHIPS];
  mz_tb_strobes strobes[B2B_CHIPS];
  mz_tb_payload payload[B2B_CHIPS];
  mz_b2b_end ends[B2B_CHIPS][TB_PAIRS];

  longint unsigned cycle;
  int slot;
  longint unsigned frame;
  longint unsigned frame0_cycle;
  bit in_global_reset;
  bit release_pending;
  longint unsigned budget;
  int unsigned progress_frames = 2000;

  // Channel state
  bit channel_on;
  bit dac_pending[B2B_CHIPS][TB_PAIRS];
  longint dac_nominal_drive[B2B_CHIPS][TB_PAIRS];
  longint dac_nominal[B2B_CHIPS][TB_PAIRS];
  longint adc_echo_drive[B2B_CHIPS][TB_PAIRS];
  longint adc_other_drive[B2B_CHIPS][TB_PAIRS];
  longint unsigned adc_samples;
  longint unsigned adc_saturated;

  // Slave clock offset, and the reference word as the slave's PLL took it
  real ppm;
  bit pll_on;
  int pll_shift;
  int pll_ref[$];
  int pll_word[$];
  bit pll_hold[$];
  longint unsigned pll_first_frame;

  // Receive sink control
  bit rx_hold[B2B_CHIPS][TB_PAIRS];

  function new(virtual mz_tb_if master_if, virtual mz_tb_if slave_if, int unsigned seed);
    vif[0] = master_if;
    vif[1] = slave_if;
    for (int c = 0; c < B2B_CHIPS; c++) begin
      apb[c] = new(vif[c]);
      apb[c].max_gap = 1;
      apb[c].long_gap_percent = 0;
      strobes[c] = new(vif[c]);
      payload[c] = new(vif[c]);
      for (int p = 0; p < TB_PAIRS; p++) begin
        ends[c][p] = new(c, p);
        ends[c][p].noise_seed = int'(seed) * 17 + 1009 * (4 * c + p) + 1;
        ends[c][p].tau = longint'($urandom_range(B2B_UNITS_PER_SYMBOL / 2 - 1, 0));
      end
    end
    ppm = 0.0;
    void'($value$plusargs("PPM=%f", ppm));
    pll_shift = B2B_PLL_SHIFT;
    void'($value$plusargs("PLL_SHIFT=%d", pll_shift));
    pll_on = ppm != 0.0 || $test$plusargs("PLL");
    mz_b2b_clock_offset(0, 0.0, pll_shift);
    mz_b2b_clock_offset(B2B_SLAVE, ppm, pll_shift);
    if (pll_on) begin
      tb_info($sformatf("slave clock offset %.1f ppm through its PLL, gain 2^-%0d", ppm, pll_shift
              ));
    end
  endfunction

  // Inputs at the falling edge
  function void drive();
    longint echo;
    longint far;
    longint next;
    longint v;
    int noise;

    for (int c = 0; c < B2B_CHIPS; c++) begin
      if (release_pending) vif[c].rst_ni = 1'b1;
      strobes[c].drive(cycle);
      payload[c].drive();
      apb[c].drive();
    end
    release_pending = 0;

    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = ends[c][p];

        // Take the nominal instants of the strobes driven now
        if (vif[c].dac_strobe_i[p]) begin
          dac_nominal_drive[c][p] = strobes[c].dac[p].next_nominal - B2B_DAC_PERIOD;
        end
        if (vif[c].adc_strobe_i[p]) begin
          longint nominal = strobes[c].adc[p].next_nominal - B2B_ADC_PERIOD;
          longint offset = e.tau + B2B_UNITS_PER_THETA * longint'(vif[c].pll_phase_o[p]);
          echo = 0;
          far  = 0;
          next = 0;
          if (channel_on) mz_b2b_adc(c, p, nominal, offset, int'(e.with_next), echo, far, next);
          if (channel_on) far += mz_b2b_flip_far(c, p, nominal, offset);
          if (e.drop_on) far = -far;
          if (e.mute_far) far = 0;

          // Add noise at the ADC input, then round and saturate
          noise = $dist_normal(e.noise_seed, 0, B2B_NOISE_SD);
          v = ((echo + far + next) >>> B2B_TABLE_SHIFT) + noise;
          v = (v + (1 << (B2B_ADC_SHIFT - 1))) >>> B2B_ADC_SHIFT;
          adc_samples++;
          if (v > 32767 || v < -32768) adc_saturated++;
          if (v > 32767) v = 32767;
          if (v < -32768) v = -32768;
          vif[c].adc_data_i[p]  = 16'(v);
          adc_echo_drive[c][p]  = echo;
          adc_other_drive[c][p] = far + next;
        end

        // Keep the beat entry edge free of pops, and hold the sink for a test
        if (rx_hold[c][p] || slot == B2B_BEAT_ENTRY_SLOT) vif[c].rx_payload_ready_i[p] = 1'b0;
      end
    end
  endfunction

  // Everything that happens in the cycle that ends at this rising edge
  function void sample ();
    if (vif[0].rst_ni !== 1'b1) begin
      reset_cycle();
      return;
    end
    in_global_reset = 0;
    if (budget != 0 && cycle > budget) begin
      $display("TEST FAILED: %s (watchdog: cycle budget of %0d cycles used up)", tb_test_name,
               budget);
      $fatal(1, "watchdog");
    end

    for (int c = 0; c < B2B_CHIPS; c++) begin
      apb[c].sample(cycle);
      for (int p = 0; p < TB_PAIRS; p++) sample_pair(c, p);
      for (int p = 0; p < TB_PAIRS; p++) payload[c].sample(p, frame + 1);
    end

    // Take the reference of each integrator step, in the slot of the gain copy
    if (slot == RX_LOOP_GAIN_SLOT) begin
      for (int c = 0; c < B2B_CHIPS; c++) begin
        for (int p = 0; p < TB_PAIRS; p++) begin
          ends[c][p].loop_ref = vif[c].pll_ref_pair_o === 2'(p);
        end
      end
    end

    // Step the slave's PLL on its reference word
    if (pll_on && slot == B2B_PLL_SLOT) pll_step();

    if (slot == TB_SLOTS - 1) begin
      for (int c = 0; c < B2B_CHIPS; c++) begin
        for (int p = 0; p < TB_PAIRS; p++) begin
          ends[c][p].end_of_frame(frame, int'(vif[c].pll_phase_o[p]));
          ends[c][p].boundary(frame + 1);
        end
      end
      for (int c = 0; c < B2B_CHIPS; c++) begin
        for (int p = 0; p < TB_PAIRS; p++) begin
          ends[c][p].plan_drop(ends[1-c][p], frame + 1);
          ends[c][p].track_agreement(ends[1-c][p], frame);
          ends[c][p].track_drop(ends[1-c][p], frame);
        end
      end
    end

    cycle++;
    slot++;
    if (slot == TB_SLOTS) begin
      slot = 0;
      frame++;
      if (progress_frames != 0 && frame % progress_frames == 0) progress();
    end
  endfunction

  function void sample_pair(int c, int p);
    mz_b2b_end e = ends[c][p];
    bit popped;

    // Record the DAC sample shown after the last cycle's strobe
    if (dac_pending[c][p]) begin
      mz_b2b_dac(c, p, dac_nominal[c][p], sext16(vif[c].dac_data_o[p]));
      dac_pending[c][p] = 0;
    end
    if (vif[c].dac_strobe_i[p] === 1'b1) begin
      dac_pending[c][p] = 1;
      dac_nominal[c][p] = dac_nominal_drive[c][p];
    end

    // Follow the ADC FIFO order from frame 1, when the pair runs
    if (frame >= 1) begin
      if (e.adc_started && slot == mz_tb_pkg::ADC_DRAIN1_SLOT) e.adc_drain(0);
      if (e.adc_started && slot == mz_tb_pkg::ADC_DRAIN0_SLOT) e.adc_drain(1);
      if (vif[c].adc_strobe_i[p] === 1'b1) begin
        e.adc_write(sext16(vif[c].adc_data_i[p]), adc_echo_drive[c][p], adc_other_drive[c][p]);
      end
    end

    e.observe(slot, vif[c].obs_sym[p], vif[c].obs_residual[p], vif[c].obs_dec[p], vif[c].obs_z[p],
              vif[c].obs_xf[p], vif[c].obs_state[p]);

    // Record the transmit beats in DATA symbol order, zero for an underrun
    if (slot == 0) begin
      e.tx_window = 0;
      e.tx_taken = 0;
      e.tx_beat_valid = 0;
    end
    if (vif[c].tx_payload_ready_o[p] === 1'b1) begin
      int bits = int'(vif[c].tx_payload_bits_o[p]);
      e.tx_window = 1;
      e.tx_window_bits = bits;
      if (vif[c].tx_payload_valid_i[p] === 1'b1) begin
        e.tx_beats.push_back('{int'(vif[c].tx_payload_data_i[p]) & ((1 << bits) - 1), bits});
        e.tx_taken = 1;
        e.tx_beat_valid = 1;
        e.tx_beat = int'(vif[c].tx_payload_data_i[p]);
      end
    end
    if (slot == BEAT_LAST_SLOT && e.tx_window && !e.tx_taken) begin
      e.tx_beats.push_back('{0, e.tx_window_bits});
    end

    // Compare receive beats, and defer those taken after the entry slot
    popped = vif[c].rx_payload_valid_o[p] === 1'b1 && vif[c].rx_payload_ready_i[p] === 1'b1;
    if (popped && slot > B2B_BEAT_ENTRY_SLOT) begin
      e.late_pops.push_back('{int'(vif[c].rx_payload_data_o[p]), int'(vif[c].rx_payload_bits_o[p])
                            });
    end else if (popped) begin
      e.beat_out(int'(vif[c].rx_payload_data_o[p]), int'(vif[c].rx_payload_bits_o[p]));
    end
  endfunction

  function void pll_step();
    int ref_pair = int'(vif[B2B_SLAVE].pll_ref_pair_o);
    int word = int'(vif[B2B_SLAVE].pll_phase_o[ref_pair]);
    bit hold = vif[B2B_SLAVE].pll_ref_hold_o === 1'b1;
    if ($isunknown(
            vif[B2B_SLAVE].pll_ref_pair_o
        ) || $isunknown(
            vif[B2B_SLAVE].pll_ref_hold_o
        ) || $isunknown(
            vif[B2B_SLAVE].pll_phase_o[ref_pair]
        )) begin
      b2b_error("unknown", $sformatf(
                "frame %0d: the slave's reference, hold or phase word is unknown", frame));
      return;
    end
    mz_b2b_pll_frame(B2B_SLAVE, longint'(cycle), ref_pair, word, int'(hold));
    if (pll_ref.size() == 0) pll_first_frame = frame;
    pll_ref.push_back(ref_pair);
    pll_word.push_back(word);
    pll_hold.push_back(hold);
  endfunction

  // Global reset: the frame timer holds slot 0
  function void reset_cycle();
    if (!in_global_reset) begin
      mz_model_init(B2B_MODEL_PAIRS);
      mz_b2b_channel_reset();
      for (int c = 0; c < B2B_CHIPS; c++) begin
        apb[c].abort();
        payload[c].reset();
        for (int p = 0; p < TB_PAIRS; p++) begin
          ends[c][p].global_reset();
          dac_pending[c][p] = 0;
        end
      end
    end
    in_global_reset = 1;
    slot = 0;
    frame = 0;
    cycle++;
    frame0_cycle = cycle;
  endfunction

  function void progress();
    string line = $sformatf("frame %0d:", frame);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = ends[c][p];
        line = {line, $sformatf(" %0d%0d %s", c, p, b2b_state_name(e.state))};
        if (e.model_pair >= 0 && e.state >= ST_DFE_EXPORT && e.state <= ST_DATA) begin
          line = {line, $sformatf(" (export 0x%03h)", mz_model_rxd_export_status(e.model_pair))};
        end
      end
    end
    line = {
      line,
      $sformatf(
          ", slave PLL error %.0f, slave time %.0f words",
          mz_b2b_pll_error(
              B2B_SLAVE
          ),
          mz_b2b_clock_shift(
              B2B_SLAVE, longint'(cycle)
          )
      )
    };
    tb_info(line);
  endfunction

  function void report();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = ends[c][p];
        tb_info($sformatf(
                "%s: %0d beats sent, %0d received, %0d compared with the decoder, %0d dropped",
                e.label,
                e.tx_beats.size(),
                e.rx_beats.size(),
                e.beats_compared,
                e.drops
                ));
        if (e.missing_residual != 0 || e.missing_dec != 0 || e.extra_dec != 0) begin
          b2b_error(e.tag("pulses"), $sformatf(
                    "%s: %0d frames without both residuals, %0d without a slicer pulse, %0d extra pulses",
                    e.label,
                    e.missing_residual,
                    e.missing_dec,
                    e.extra_dec
                    ));
        end
        e.report_model();
        if (mz_b2b_dac_gaps(c, p) != 0) begin
          b2b_error(e.tag("dac_grid"), $sformatf(
                    "%s: %0d DAC strobes off the nominal grid", e.label, mz_b2b_dac_gaps(c, p)));
        end
      end
    end
    tb_info($sformatf("channel: %0d ADC samples formed, %0d saturated", adc_samples, adc_saturated
            ));
    tb_info($sformatf(
            "slave clock: offset %.1f ppm, PLL error %.0f words, time against the master %.0f words",
            ppm,
            mz_b2b_pll_error(
                B2B_SLAVE
            ),
            mz_b2b_clock_shift(
                B2B_SLAVE, longint'(cycle)
            )
            ));
    if (mz_b2b_causal_misses() != 0) begin
      b2b_error("channel", $sformatf(
                "the channel was asked %0d times for a sample it could not yet hold",
                mz_b2b_causal_misses()
                ));
    end
    if (mz_b2b_channel_errors() != 0) begin
      b2b_error("channel", $sformatf("the channel refused %0d calls", mz_b2b_channel_errors()));
    end
    if (mz_model_error_count() != 0) begin
      b2b_error("model_calls", $sformatf("the model refused %0d calls", mz_model_error_count()));
    end
  endfunction
endclass
