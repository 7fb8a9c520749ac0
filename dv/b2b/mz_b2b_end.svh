// One end of a back-to-back link

typedef struct {
  int data;
  int bits;
} b2b_beat_t;

class mz_b2b_end;
  int chip;
  int pair;
  string label;

  // State in force, and a change committed for a later frame
  int state = ST_IDLE;
  longint unsigned state_since;
  int pending_state = -1;
  longint unsigned pending_frame;

  // Receive settings as programmed, with an RX_GAIN write waiting for its boundary
  int gain = RX_GAIN_RESET;
  int gain_pending = -1;
  longint unsigned gain_frame;
  int ref_tap = 10;
  int ref_value = 'h040000;
  int ffe_mu = 10;
  int dfe_mu = 10;
  int ffe_start = 4096;
  int guard = 1024;
  int mon_shift = 10;
  int rx_bits = 6;
  bit with_next;
  longint tau;
  int noise_seed;

  // Derived schedule of the symbol in progress
  bit ffe_on;
  bit data_mode;
  longint unsigned data_frame;
  longint unsigned rx_symbols;
  int model_pair = -1;

  // ADC FIFO reference, components of every sample written
  longint unsigned adc_written;
  bit adc_started;
  int fifo_value[$];
  longint fifo_echo[$];
  longint fifo_other[$];
  int d1;
  int d0;
  int x;
  bit x_on;
  real model_e;

  // Fixed-point model of the ends it holds: transmitter, front end, echo
  // canceller, equalizers and decision unit
  bit tx_beat_valid;
  int tx_beat;
  int tx_bits = 6;
  longint unsigned preload_frame = '1;
  int model_x;
  int model_z;
  int model_y;
  int model_a;
  int model_e_fixed;
  int model_res[2];
  int model_dg[2];
  int model_xf[2];
  int model_theta;
  bit z_seen;
  int z_value;
  bit xf_seen;
  int xf_value[2];
  int residual_dg[2];
  longint unsigned compared[string];
  longint unsigned mismatched[string];
  longint drained_echo[$];
  longint drained_other[$];

  // Sequencer run: the model's sequencer sets the state, the design's is
  // compared with it at every boundary
  bit auto_seq;
  bit seq_enable_pending;
  longint unsigned seq_enable_frame;
  int design_state = ST_IDLE;
  int design_seen = -1;
  int model_tx_data;
  bit ack_sent;
  int transitions[$];
  longint unsigned transition_frames[$];
  longint unsigned state_errors;
  longint unsigned fails;
  longint unsigned signal_losts;
  longint unsigned exports_good;
  longint unsigned exports_bad;
  bit fail_expected;
  bit reset_pending;
  longint unsigned reset_frame;
  bit in_pair_reset;
  bit drop_on;
  bit mute_far;
  bit map_hold_far;
  int drop_frame = -1;
  bit drop_marker;
  int sent_kind[longint unsigned];
  int sent_pos[longint unsigned];
  int sent_frame[longint unsigned];
  int export_frames_sent;
  int last_growth_valid;
  int snap_select;
  longint unsigned snap_first = '1;
  longint unsigned snap_last = '1;
  int last_growth;
  longint tx_rate_index = -1;
  int tx_rate_bits;
  longint rx_rate_index = -1;
  int rx_rate_bits;
  longint unsigned drops_made;
  int decision_lag = -1;
  bit dropped[longint unsigned];
  longint unsigned drop_hits;

  // Model decisions against the far end's symbols, at every lag
  bit sent_high[B2B_AGREE_HISTORY];
  longint unsigned agree[B2B_AGREE_LAGS];
  longint unsigned agree_symbols;
  real response[2][B2B_AGREE_LAGS];
  real residual_power;

  // Observations of the frame in progress
  bit residual_seen[2];
  int residual[2];
  bit dec_seen;
  int dec_y;
  int dec_a;
  int dec_e;
  longint unsigned missing_residual;
  longint unsigned missing_dec;
  longint unsigned extra_dec;

  // Echo updates by the canceller's update conditions: F(n), and the running
  // count of updating symbols at the ends of the last three frames
  int tx_fill;
  longint unsigned update_counts[$];
  longint unsigned update_frame;

  // Measurement windows
  bit mse_on;
  real mse_design;
  real mse_float;
  real mse_model;
  longint unsigned mse_symbols;
  real mon_float;
  bit erle_on;
  real erle_echo;
  real erle_rest;
  longint unsigned erle_samples;
  longint frame_echo0;
  longint frame_other0;
  real model_erle_echo;
  real model_erle_rest;
  bit power_on;
  real power_sum;
  longint unsigned power_symbols;
  real power_windows[$];
  int power_window = 500;
  bit phase_on;
  // On pll_ref_pair_o in slot 42 of this frame
  bit loop_ref;
  int phases[$];

  // Payload: beats sent by this end, received, and expected from the decoder
  b2b_beat_t tx_beats[$];
  bit tx_window;
  bit tx_taken;
  int tx_window_bits;
  b2b_beat_t rx_beats[$];
  b2b_beat_t late_pops[$];
  b2b_beat_t expected[$];
  int fifo_level;
  int max_level;
  longint unsigned drops;
  longint unsigned beat_errors;
  longint unsigned beats_compared;

  function new(int chip, int pair);
    this.chip = chip;
    this.pair = pair;
    label = $sformatf("%s pair %0d", chip == 0 ? "master" : "slave", pair);
  endfunction

  // Check name of this end, such as payload.s3
  function string tag(string check_name);
    return $sformatf("%s.%s%0d", check_name, chip == 0 ? "m" : "s", pair);
  endfunction

  function void global_reset();
    state = ST_IDLE;
    gain = RX_GAIN_RESET;
    gain_pending = -1;
    last_growth_valid = 0;
    pending_state = -1;
    ffe_on = 0;
    data_mode = 0;
    adc_written = 0;
    adc_started = 0;
    fifo_value.delete();
    fifo_echo.delete();
    fifo_other.delete();
    d1 = 0;
    d0 = 0;
    drained_echo.delete();
    drained_other.delete();
    residual_seen = '{0, 0};
    dec_seen = 0;
    tx_window = 0;
    tx_taken = 0;
    fifo_level = 0;
    late_pops.delete();
    mz_b2b_float_reset(chip, pair);
    z_seen = 0;
    xf_seen = 0;
    tx_beat_valid = 0;
    preload_frame = '1;
    tx_fill = 0;
    update_counts.delete();
    if (model_pair >= 0) begin
      mz_model_float_reset(model_pair);
      mz_model_set_role(model_pair, chip);
      mz_model_rxd_enable(model_pair, 1);
    end
  endfunction

  // One value against the fixed-point model, counted by name
  function void compare(string what, longint unsigned n, int seen, int expected);
    if (!compared.exists(what)) begin
      compared[what]   = 0;
      mismatched[what] = 0;
    end
    compared[what]++;
    if (seen == expected) return;
    mismatched[what]++;
    if (mismatched[what] > B2B_REPORT_LIMIT) return;
    b2b_error(tag("model"), $sformatf(
              "%s symbol %0d: %s %0d, the model gives %0d", label, n, what, seen, expected));
  endfunction

  // Symbol n + 1 of the model's transmitter, formed at the boundary that
  // ends frame n with the state of frame n and the beat taken in it
  function void model_transmit(longint unsigned n);
    int dac[4];
    int tx_data;
    int beat;
    if (model_pair < 0) return;
    if (n == 0 || (reset_pending && n == reset_frame + 1)) begin
      mz_model_pair_reset(model_pair);
      mz_model_tx_symbol(model_pair, ST_IDLE, tx_bits, 0, 0, 0, 0, model_x, dac[0], dac[1], dac[2],
                         dac[3], tx_data);
      model_tx_data = 0;
      return;
    end
    if (in_pair_reset) return;

    // Take an indexed rate from its transmit DATA symbol on
    if (tx_rate_index >= 0 && mz_model_tx_data_index(
            model_pair
        ) >= 0 && longint'(mz_model_tx_data_index(
            model_pair
        )) + 1 >= tx_rate_index) begin
      tx_bits = tx_rate_bits;
      tx_rate_index = -1;
    end
    beat = tx_beat_valid ? tx_beat & ((1 << tx_bits) - 1) : 0;
    mz_model_tx_symbol(model_pair, state, tx_bits, int'(map_hold_far), int'(tx_beat_valid), beat, 0,
                       model_x, dac[0], dac[1], dac[2], dac[3], tx_data);
    if (tx_data != 0 && model_tx_data == 0) begin
      tb_info($sformatf("%s: model sends DATA symbols from symbol %0d", label, n + 1));
    end
    model_tx_data = tx_data;
    sent_high[n%B2B_AGREE_HISTORY] = model_x >= 0;
    if (preload_frame == n) mz_model_pre_load(model_pair);

    // Keep what frame n + 1 sends, for a drop at the far end
    sent_kind[n+1] = mz_model_tx_kind(model_pair);
    sent_pos[n+1] = sent_kind[n+1] == KIND_EXPORT ? mz_model_export_pos(model_pair) :
        mz_model_marker_pos(model_pair);
    if (sent_kind[n+1] == KIND_EXPORT && sent_pos[n+1] == 0) export_frames_sent++;
    sent_frame[n+1] = export_frames_sent - 1;
    if (sent_kind.exists(n - B2B_DROP_KEEP)) begin
      sent_kind.delete(n - B2B_DROP_KEEP);
      sent_pos.delete(n - B2B_DROP_KEEP);
      sent_frame.delete(n - B2B_DROP_KEEP);
    end
  endfunction

  // Receive pass and decision of symbol n in the model, against the design
  function void model_receive(longint unsigned n);
    int echo[2];
    int delta[2];
    int g;
    int power;
    int products;
    int updates;
    int acc_sat;
    int coef_sat;
    int integ;
    int rx_data;
    if (model_pair < 0 || n == 0 || in_pair_reset) return;

    compare("x(n)", n, x, model_x);

    // Take an indexed rate from its receive DATA symbol on
    if (rx_rate_index >= 0 && mz_model_rxd_data_index(
            model_pair
        ) >= 0 && longint'(mz_model_rxd_data_index(
            model_pair
        )) + 1 >= rx_rate_index) begin
      rx_bits = rx_rate_bits;
      rx_rate_index = -1;
    end
    mz_model_rx_symbol(model_pair, state, d1, d0, int'(adc_started), 0, int'(in_guard(n)),
                       int'(snapped(n, B2B_SNAP_EC)), echo[0], echo[1], model_res[0], model_res[1],
                       model_dg[0], model_dg[1], delta[0], delta[1], g, power, products, updates,
                       acc_sat, coef_sat);
    mz_model_rxd_set_reference(model_pair, int'(loop_ref));
    mz_model_rxd_symbol(model_pair, int'(ffe_on), int'(snapped(n, B2B_SNAP_FFE)), int'(snapped(
                        n, B2B_SNAP_DFE)), rx_bits, model_z, model_y, model_a, model_e_fixed,
                        model_xf[0], model_xf[1], model_theta, integ, rx_data);
    if (state == ST_IDLE) return;

    // Accumulate the ERLE of the model's residual_0 on the same sample
    if (erle_on && adc_started) begin
      real scale = real'(gain) / 1024.0 / real'(longint'(1) << (B2B_TABLE_SHIFT + B2B_ADC_SHIFT));
      real echo_part = real'(frame_echo0) * scale;
      real rest = real'(model_res[0]) - real'(frame_other0) * scale;
      model_erle_echo += echo_part * echo_part;
      model_erle_rest += rest * rest;
    end

    for (int q = 0; q < 2; q++) begin
      if (!residual_seen[q]) continue;
      compare($sformatf("residual_%0d", q), n, residual[q], model_res[q]);
      compare($sformatf("dg_%0d", q), n, residual_dg[q], model_dg[q]);
    end
    if (z_seen) compare("z", n, z_value, model_z);
    if (dec_seen) begin
      compare("y", n, dec_y, model_y);
      compare("a", n, dec_a, model_a);
      compare("e", n, dec_e, model_e_fixed);
    end
    if (xf_seen) begin
      compare("xf_0", n, xf_value[0], model_xf[0]);
      compare("xf_1", n, xf_value[1], model_xf[1]);
    end
  endfunction

  function void report_model();
    foreach (compared[what]) begin
      tb_info($sformatf(
              "%s: %s compared with the fixed-point model in %0d symbols, %0d differ",
              label,
              what,
              compared[what],
              mismatched[what]
              ));
      if (mismatched[what] > B2B_REPORT_LIMIT) begin
        b2b_error(tag("model"), $sformatf(
                  "%s: %0d differences in %s beyond the first %0d shown",
                  label,
                  mismatched[what] - B2B_REPORT_LIMIT,
                  what,
                  B2B_REPORT_LIMIT
                  ));
      end
    end
  endfunction

  function bit training_state(int s);
    return s == ST_ECHO_TRAIN || s == ST_FAR_TRAIN || s == ST_DUPLEX_TRAIN;
  endfunction

  function bit receiving(int s);
    return s >= ST_ECHO_TRAIN && s <= ST_DATA;
  endfunction

  // Adaptation flags of symbol n, from the receiver and startup specifications
  function bit in_guard(longint unsigned n);
    return training_state(state) && n - state_since < longint'(guard);
  endfunction

  function bit ffe_adapts(longint unsigned n);
    return ffe_on && state >= ST_FAR_TRAIN && state <= ST_DATA && !in_guard(n);
  endfunction

  function bit dfe_adapts(longint unsigned n);
    return ffe_on && (state == ST_FAR_TRAIN || state == ST_DUPLEX_TRAIN) && !in_guard(n) &&
        !data_mode;
  endfunction

  // Frame boundary: the state of frame n + 1
  function void boundary(longint unsigned next_frame);
    int next_state = -1;
    int events = 0;
    if (auto_seq) begin
      track_ack();
      decide(next_frame - 1, next_state, events);
    end
    model_transmit(next_frame - 1);
    if (auto_seq) enter(next_frame, next_state, events);
    take_gain(next_frame);
    if (reset_pending && next_frame == reset_frame + 2) begin
      reset_pending = 0;
      in_pair_reset = 0;
      state = ST_IDLE;
      state_since = next_frame;
      design_state = ST_IDLE;
    end
    if (pending_state >= 0 && pending_frame == next_frame) begin
      state = pending_state;
      state_since = next_frame;
      pending_state = -1;
      tb_info($sformatf("%s: %s from frame %0d", label, b2b_state_name(state), next_frame));
    end
    if (state == ST_IDLE || state == ST_SILENCE || state == ST_FAIL) ffe_on = 0;
    if (state == ST_FAR_TRAIN && next_frame - state_since == longint'(ffe_start)) begin
      ffe_on = 1;
      tb_info($sformatf("%s: equalizer starts at frame %0d", label, next_frame));
    end
    if (auto_seq && model_pair >= 0) begin
      bit model_data = mz_model_rxd_data_index(model_pair) >= 0;
      if (model_data && !data_mode) begin
        data_frame = next_frame;
        rx_symbols = 0;
        tb_info($sformatf("%s: model receiver in data mode from symbol %0d", label, next_frame - 1
                ));
      end
      data_mode = model_data;
    end else if (state == ST_DATA && !data_mode) begin
      data_mode  = 1;
      data_frame = next_frame;
      rx_symbols = 0;
    end else if (state != ST_DATA && data_mode) begin
      data_mode = 0;
    end
    if (!adc_started && adc_written >= 4) adc_started = 1;
  endfunction

  // RX_GAIN is not staged, so the model takes it at the boundary after the
  // write, and the float chain takes a new copy of the settings
  function void take_gain(longint unsigned next_frame);
    if (gain_pending < 0 || next_frame != gain_frame + 1) return;
    gain = gain_pending;
    gain_pending = -1;
    if (model_pair < 0) return;
    mz_model_rx_set_gain(model_pair, gain);
    mz_model_float_config(model_pair);
  endfunction

  // Sequencer of a model pair at the boundary that ends frame n, fed with the
  // model receiver's results of symbol n
  function void decide(longint unsigned n, output int next_state, output int events);
    int exp;
    int growth;
    int growth_valid;
    int index;
    next_state = -1;
    events = 0;
    if (model_pair < 0 || in_pair_reset || n == 0) return;
    if (seq_enable_pending && seq_enable_frame + 1 == n) begin
      mz_model_seq_set(model_pair, int'(REG_SEQ_CTRL), 1);
      seq_enable_pending = 0;
    end
    exp   = mz_model_rxd_export_status(model_pair);
    index = mz_model_rxd_data_index(model_pair);

    // The growth monitor of frame n takes the growth of symbol n - 1, which
    // the decision unit gives after the update of its own frame
    mz_model_seq_symbol(model_pair, chip, 0, 0, -1, model_dg[0], model_res[0], model_e_fixed,
                        last_growth_valid, last_growth, int'(index >= 0), exp & 1, (exp >> 1) & 1,
                        (exp >> 2) & 1, int'(ack_sent), model_tx_data, next_state, events);
    growth_valid = mz_model_rxd_growth(model_pair, growth);
    last_growth_valid = growth_valid;
    last_growth = growth;
  endfunction

  // Entry loads and the state of frame n + 1 from the model's sequencer
  function void enter(longint unsigned next_frame, int next_state, int events);
    if (model_pair < 0 || next_state < 0) return;
    if (events & SEQ_EVENT_FAIL) begin
      fails++;
      if (fail_expected)
        tb_info($sformatf(
                "%s: the sequencer model fails at frame %0d with SEQ_STATUS 0x%03h, as the test expects",
                label,
                next_frame,
                mz_model_seq_status(
                    model_pair
                )
                ));
      else
        b2b_error(tag("fail"), $sformatf(
                  "%s: the sequencer model fails at frame %0d with SEQ_STATUS 0x%03h, MON_PWR_D 0x%08h, MON_PWR_R 0x%08h, MON_PWR_E 0x%08h",
                  label,
                  next_frame,
                  mz_model_seq_status(
                      model_pair
                  ),
                  mz_model_seq_monitor(
                      model_pair, 0
                  ),
                  mz_model_seq_monitor(
                      model_pair, 1
                  ),
                  mz_model_seq_monitor(
                      model_pair, 2
                  )
                  ));
    end
    if (events & SEQ_EVENT_SIGNAL_LOST) signal_losts++;
    if (events & SEQ_EVENT_EXPORT_ENTRY) begin
      for (int k = 1; k <= B2B_DFE_TAPS; k++) begin
        mz_model_write_export(model_pair, k, mz_model_rxd_export_tap(model_pair, k));
      end
    end
    if (next_state == ST_DFE_EXPORT && state != ST_DFE_EXPORT) ack_sent = 0;
    if (events & SEQ_EVENT_SWITCH_ENTRY) mz_model_pre_load(model_pair);
    if (next_state != state) begin
      real d = real'(longint'(unsigned'(mz_model_seq_monitor(model_pair, 0))));
      real r = real'(longint'(unsigned'(mz_model_seq_monitor(model_pair, 1))));
      real e = real'(longint'(unsigned'(mz_model_seq_monitor(model_pair, 2))));
      tb_info($sformatf(
              "%s: leaving %s, monitor ERLE %.2f dB, slicer MSE %.2f dB",
              label,
              b2b_state_name(
                  state
              ),
              r > 0.0 ? b2b_db(
                  d / r
              ) : 999.0,
              b2b_db(
                  e / B2B_MON_ONE
              )
              ));
      pending_state = next_state;
      pending_frame = next_frame;
    end
  endfunction

  // ACK_SENT from the last symbol of an acknowledged export frame sent in
  // the frame that ends
  function void track_ack();
    if (model_pair < 0) return;
    if (mz_model_tx_kind(
            model_pair
        ) == KIND_EXPORT && mz_model_export_pos(
            model_pair
        ) == B2B_EXPORT_LAST && (mz_model_export_header(
            model_pair
        ) & B2B_HEADER_ACK) != 0) begin
      ack_sent = 1;
    end
  endfunction

  // The design's state of frame n against the model's, and its transitions
  function void check_state(longint unsigned n);
    if (!auto_seq || in_pair_reset || design_seen < 0) return;
    if (design_seen != design_state) begin
      tb_info($sformatf(
              "%s: the design enters %s in frame %0d", label, b2b_state_name(design_seen), n));
      if (!legal_move(design_state, design_seen)) begin
        b2b_error(tag("order"), $sformatf(
                  "%s: the design moves from %s to %s in frame %0d, which the startup order never does",
                  label,
                  b2b_state_name(
                      design_state
                  ),
                  b2b_state_name(
                      design_seen
                  ),
                  n
                  ));
      end
      transitions.push_back(design_seen);
      transition_frames.push_back(n);
      if (design_seen == ST_FAIL) fails++;
      design_state = design_seen;
    end
    if (model_pair < 0) begin
      if (state != design_seen) begin
        state = design_seen;
        state_since = n;
      end
    end else if (design_seen != state) begin
      state_errors++;
      if (state_errors <= 4) begin
        b2b_error(tag("model"), $sformatf(
                  "%s: state %s in frame %0d, the sequencer model gives %s",
                  label,
                  b2b_state_name(
                      design_seen
                  ),
                  n,
                  b2b_state_name(
                      state
                  )
                  ));
      end
    end
    design_seen = -1;
  endfunction

  // Whether a snapshot of one set is in force in frame n
  function bit snapped(longint unsigned n, int set);
    return (snap_select & set) != 0 && n >= snap_first && n <= snap_last;
  endfunction

  // Moves of the startup order, for pairs that the model does not follow
  function bit legal_move(int from, int to);
    case (from)
      ST_IDLE: return to == ST_SILENCE;
      ST_SILENCE: return to == ST_ECHO_TRAIN || to == ST_FAR_TRAIN || to == ST_FAIL;
      ST_ECHO_TRAIN: return to == ST_FAR_TRAIN || to == ST_DUPLEX_TRAIN || to == ST_FAIL;
      ST_FAR_TRAIN: return to == ST_ECHO_TRAIN || to == ST_DUPLEX_TRAIN || to == ST_SILENCE;
      ST_DUPLEX_TRAIN:
      return to == ST_DFE_EXPORT || to == ST_FAIL || (chip == 0 && to == ST_SILENCE);
      ST_DFE_EXPORT: return to == ST_SWITCHOVER || to == ST_FAIL;
      ST_SWITCHOVER: return to == ST_DATA || to == ST_FAIL;
      ST_DATA: return to == ST_SILENCE;
      default: return 0;
    endcase
  endfunction

  // Report how many 2-PAM decisions of the model match the far end's
  // symbols at the best lag. Training can only converge from an open eye,
  // so a low count here explains a link that never finds an export frame.
  function void track_agreement(mz_b2b_end far, longint unsigned n);
    int best = 0;
    if (model_pair < 0 || far.model_pair < 0 || in_pair_reset || n < B2B_AGREE_HISTORY) return;
    if (!(state inside {ST_FAR_TRAIN, ST_DUPLEX_TRAIN, ST_DFE_EXPORT}) || data_mode) begin
      agree = '{default: 0};
      agree_symbols = 0;
      return;
    end

    // Count matches at every lag
    for (int lag = 0; lag < B2B_AGREE_LAGS; lag++) begin
      real sign = far.sent_high[(n-lag)%B2B_AGREE_HISTORY] ? 1.0 : -1.0;
      if ((model_a >= 0) == far.sent_high[(n-lag)%B2B_AGREE_HISTORY]) agree[lag]++;
      for (int q = 0; q < 2; q++) response[q][lag] += sign * real'(model_res[q]);
    end
    residual_power += real'(model_res[0]) * real'(model_res[0]);
    agree_symbols++;
    if (agree_symbols < B2B_AGREE_WINDOW) return;

    // Report the best lag of the window. The decision of symbol n matches
    // sent_high[n - lag], which holds far-end symbol n - lag + 1.
    foreach (agree[lag]) if (agree[lag] > agree[best]) best = lag;
    decision_lag = best - 1;
    tb_info($sformatf(
            "%s: %s, %0d of %0d model decisions match the far end's symbols %0d frames back",
            label,
            b2b_state_name(
                state
            ),
            agree[best],
            agree_symbols,
            best
            ));
    if ($test$plusargs("SHOW_RESPONSE")) begin
      string line = $sformatf(
          "%s: residual rms %.0f, response by lag (phase 0/1):",
          label,
          $sqrt(
              residual_power / agree_symbols
          )
      );
      for (int lag = 0; lag < B2B_AGREE_LAGS; lag++) begin
        line = {
          line,
          $sformatf(
              " %0d:%.0f/%.0f",
              lag,
              response[0][lag] / agree_symbols,
              response[1][lag] / agree_symbols
          )
        };
      end
      tb_info(line);
    end
    response = '{default: 0.0};
    residual_power = 0.0;
    agree = '{default: 0};
    agree_symbols = 0;
  endfunction

  // Deframer writes of the precoder staging bank, and the rate load
  function void follow_deframer(longint unsigned n);
    int tap;
    int value;
    int events;
    if (model_pair < 0 || n == 0 || in_pair_reset) return;
    if (mz_model_rxd_pre_wr(model_pair, tap, value) != 0) begin
      mz_model_write_pre_stage(model_pair, tap, value);
    end
    events = mz_model_rxd_events(model_pair);
    if (events & 1) exports_good++;
    if (events & 2) exports_bad++;
    if (events & 4) rx_bits = (mz_model_rxd_export_status(model_pair) >> 8) & 7;
  endfunction

  // Corrupt frame m at this end when the far end sent a chosen symbol about
  // one loop delay before
  function void plan_drop(mz_b2b_end far, longint unsigned m);
    longint unsigned f = m - B2B_DROP_DELAY;
    int kind;
    int pos;
    drop_on = 0;
    if (m < B2B_DROP_DELAY || !far.sent_kind.exists(f)) return;
    kind = far.sent_kind[f];
    pos  = far.sent_pos[f];
    if (drop_frame >= 0 && kind == KIND_EXPORT && far.sent_frame[f] == drop_frame) begin
      drop_on = pos >= B2B_DROP_FIRST && pos < B2B_DROP_FIRST + B2B_DROP_SYMBOLS;
    end
    if (drop_marker && kind == KIND_MARKER) begin
      drop_on = pos >= B2B_MARKER_FIRST && (pos - B2B_MARKER_FIRST) % B2B_MARKER_STRIDE == 0 &&
          (pos - B2B_MARKER_FIRST) / B2B_MARKER_STRIDE < B2B_MARKER_ERRORS;
    end
    if (drop_on) begin
      drops_made++;
      dropped[f] = 1;
    end
  endfunction

  // Model decision of a far-end symbol whose samples a drop inverted,
  // against the symbol sent, at the lag of the agreement report
  function void track_drop(mz_b2b_end far, longint unsigned n);
    longint unsigned f;
    if (model_pair < 0 || far.model_pair < 0 || decision_lag < 0 || n <= decision_lag) return;
    f = n - decision_lag;
    if (!dropped.exists(f)) return;
    dropped.delete(f);
    if ((model_a >= 0) != far.sent_high[(f-1)%B2B_AGREE_HISTORY]) drop_hits++;
  endfunction

  // Pair reset written in frame n: in reset through frame n + 1
  function void pair_reset(longint unsigned n);
    reset_pending = 1;
    reset_frame   = n;
    in_pair_reset = 1;
    adc_written   = 0;
    adc_started   = 0;
    fifo_value.delete();
    fifo_echo.delete();
    fifo_other.delete();
    drained_echo.delete();
    drained_other.delete();
    ack_sent = 0;
    last_growth_valid = 0;
    ffe_on = 0;
    data_mode = 0;
    tx_fill = 0;
    fifo_level = 0;
    expected.delete();
    late_pops.delete();
    z_seen = 0;
    xf_seen = 0;
    dec_seen = 0;
    residual_seen = '{0, 0};
  endfunction

  // Every ADC sample written, with the parts the channel formed it from
  function void adc_write(int value, longint echo, longint other);
    if (in_pair_reset) return;
    adc_written++;
    fifo_value.push_back(value);
    fifo_echo.push_back(echo);
    fifo_other.push_back(other);
  endfunction

  function void adc_drain(bit newer);
    int value = 0;
    longint echo = 0;
    longint other = 0;
    if (fifo_echo.size() != 0) begin
      value = fifo_value.pop_front();
      echo  = fifo_echo.pop_front();
      other = fifo_other.pop_front();
    end
    if (newer) begin
      d0 = value;
      frame_echo0 = echo;
      frame_other0 = other;
    end else begin
      d1 = value;
    end
    if (newer) begin
      drained_echo.push_back(echo);
      drained_other.push_back(other);
    end
  endfunction

  // residual_0 against the echo and the rest of its sample, both in dg units
  function void residual0(int value);
    real scale = real'(gain) / 1024.0 / real'(longint'(1) << (B2B_TABLE_SHIFT + B2B_ADC_SHIFT));
    real echo;
    real rest;
    if (drained_echo.size() == 0) return;
    echo = real'(drained_echo.pop_front()) * scale;
    rest = real'(value) - real'(drained_other.pop_front()) * scale;
    if (erle_on) begin
      erle_echo += echo * echo;
      erle_rest += rest * rest;
      erle_samples++;
    end
  endfunction

  function void observe(int slot, tx_sym_t sym, rx_residual_t res, tcs_dec_t dec, rx_z_t z,
                        rx_xf_t xf, pair_state_e pair_state);
    if (slot == B2B_STATE_SLOT) design_seen = int'(pair_state);
    if (z.valid === 1'b1) begin
      z_seen  = 1;
      z_value = int'(z.z);
    end
    if (xf.valid === 1'b1) begin
      xf_seen = 1;
      xf_value[0] = int'(xf.xf0);
      xf_value[1] = int'(xf.xf1);
    end
    if (slot == B2B_SYM_SLOT) begin
      x = int'(sym.x);
      x_on = sym.on === 1'b1;
    end
    if (res.valid === 1'b1) begin
      residual_seen[res.phase] = 1;
      residual[res.phase] = int'(res.residual);
      residual_dg[res.phase] = int'(res.dg);
      if (res.phase == 1'b0) residual0(int'(res.residual));
    end
    if (dec.valid === 1'b1) begin
      if (dec_seen) extra_dec++;
      dec_seen = 1;
      dec_y = int'(dec.y);
      dec_a = int'(dec.a);
      dec_e = int'(dec.e);
    end
  endfunction

  // Slot 47 of frame n: the float model, the decoder and the measurements
  function void end_of_frame(longint unsigned n, int phase_word);
    real e_design;
    real e_float;
    real model_y;
    int  beat;
    int  beat_bits;

    // Keep HOLD_FAR as the transmitter's map slot sees it, before the bit of
    // symbol n is deframed. The move into DFE_EXPORT has cleared it already,
    // while the model clears it only with the first symbol of DFE_EXPORT.
    map_hold_far = 0;
    if (model_pair >= 0 && !(state == ST_DFE_EXPORT && state_since == n)) begin
      map_hold_far = mz_model_rxd_export_status(model_pair) & 1;
    end

    // Run the fixed-point model, then its float chain on the same samples and
    // the model transmitter's x(n)
    model_receive(n);
    follow_deframer(n);
    check_state(n);
    count_update(n);
    if (model_pair >= 0 && n != 0 && !in_pair_reset) begin
      mz_model_float_symbol(model_pair, state, d1, d0, int'(adc_started), model_x, int'(x_on),
                            int'(in_guard(n)), int'(ffe_on), rx_bits, int'(data_mode), model_y,
                            model_e);
    end
    d1 = 0;
    d0 = 0;

    if (receiving(state) && adc_started) begin
      if (!residual_seen[0] || !residual_seen[1]) missing_residual++;
      if (!dec_seen) missing_dec++;
      mz_b2b_float_symbol(chip, pair, residual[0], residual[1], ref_tap, ref_value, int'(ffe_adapts(
                          n)), ffe_mu, int'(dfe_adapts(n)), dfe_mu, int'(data_mode), rx_bits);
      // Take the model's floating-point chain where the model runs the end
      e_design = real'(dec_e) / B2B_SLICER_ONE;
      e_float  = model_pair >= 0 ? model_e : mz_b2b_float_e(chip, pair);
      mon_float += (e_float * e_float - mon_float) / real'(1 << mon_shift);
      if (mse_on) begin
        mse_design += e_design * e_design;
        mse_float += e_float * e_float;
        mse_model += (real'(model_e_fixed) / B2B_SLICER_ONE) ** 2;
        mse_symbols++;
      end
      if (power_on) begin
        power_sum += (real'(dec_y) / B2B_SLICER_ONE) ** 2;
        power_symbols++;
        if (power_symbols % power_window == 0) begin
          power_windows.push_back(power_sum / power_window);
          power_sum = 0.0;
        end
      end
    end
    if (phase_on) phases.push_back(phase_word);
    if (model_pair >= 0 && state != ST_IDLE && n != 0 && !in_pair_reset) begin
      compare("pll_phase_o", n, phase_word, int'(model_theta >>> 16) & 'hFFFF);
    end

    // Enter the model's beat of slot 45 ahead of the pops of slots 46 and 47
    if (model_pair >= 0 && n != 0 && !in_pair_reset) begin
      if (mz_model_rxd_beat(model_pair, beat, beat_bits) != 0) beat_entry('{beat, beat_bits});
    end
    foreach (late_pops[i]) beat_out(late_pops[i].data, late_pops[i].bits);
    late_pops.delete();
    if (data_mode) rx_symbols++;

    residual_seen = '{0, 0};
    dec_seen = 0;
    z_seen = 0;
    xf_seen = 0;
  endfunction

  // Whether pass n + 1 updates the echo coefficients, from the state, F(n)
  // and the guard of symbol n. EC_CTRL.FREEZE and echo snapshots are left
  // out, because the test that reads the work counters uses neither.
  function void count_update(longint unsigned n);
    bit source = state inside {ST_ECHO_TRAIN, ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_SWITCHOVER,
                               ST_DATA};
    longint unsigned count = update_counts.size() != 0 ? update_counts[$] : 0;
    if (in_pair_reset || !x_on) tx_fill = 0;
    else if (tx_fill < B2B_EC_HALF) tx_fill++;
    if (!in_pair_reset && source && tx_fill == B2B_EC_HALF && !in_guard(n)) count++;
    update_counts.push_back(count);
    if (update_counts.size() > 3) void'(update_counts.pop_front());
    update_frame = n;
  endfunction

  // Updating passes up to pass f - 1, which a read after slot 4 of frame f
  // finds in EC_UPD_TOTAL, and whether pass f - 1 updated
  function bit updating_passes(longint unsigned f, output longint unsigned count,
                               output bit last_updates);
    count = 0;
    last_updates = 0;
    if (update_counts.size() < 3 || update_frame + 1 != f) return 0;
    count = update_counts[1];
    last_updates = update_counts[1] != update_counts[0];
    return 1;
  endfunction

  // A decoded beat that enters the receive FIFO, or is dropped when it is full
  function void beat_entry(b2b_beat_t beat);
    if (fifo_level >= B2B_RX_FIFO_DEPTH) begin
      drops++;
    end else begin
      expected.push_back(beat);
      fifo_level++;
      if (fifo_level > max_level) max_level = fifo_level;
    end
  endfunction

  function void beat_out(int data, int bits);
    b2b_beat_t beat = '{data, bits};
    rx_beats.push_back(beat);
    fifo_level--;
    if (model_pair < 0) return;
    beats_compared++;
    if (expected.size() == 0) begin
      beat_errors++;
      b2b_error(tag("model"), $sformatf(
                "%s: receive beat 0x%02h (%0d bits) with none expected", label, data, bits));
      return;
    end
    if (expected[0].data != data || expected[0].bits != bits) begin
      beat_errors++;
      b2b_error(tag("model"), $sformatf(
                "%s: receive beat %0d is 0x%02h with %0d bits, the decoder gives 0x%02h with %0d",
                label,
                rx_beats.size() - 1,
                data,
                bits,
                expected[0].data,
                expected[0].bits
                ));
    end
    void'(expected.pop_front());
  endfunction

  function void start_mse();
    mse_on = 1;
    mse_design = 0.0;
    mse_float = 0.0;
    mse_model = 0.0;
    mse_symbols = 0;
  endfunction

  function void start_erle();
    erle_on = 1;
    erle_echo = 0.0;
    erle_rest = 0.0;
    model_erle_echo = 0.0;
    model_erle_rest = 0.0;
    erle_samples = 0;
  endfunction

  function real erle_db();
    if (erle_samples == 0 || erle_rest <= 0.0) return B2B_NO_ERLE_DB;
    return b2b_db(erle_echo / erle_rest);
  endfunction

  function real model_erle_db();
    if (model_erle_rest <= 0.0) return B2B_NO_ERLE_DB;
    return b2b_db(model_erle_echo / model_erle_rest);
  endfunction

  function real mse_design_db();
    if (mse_symbols == 0) return 999.0;
    return b2b_db(mse_design / mse_symbols);
  endfunction

  function real mse_model_db();
    if (mse_symbols == 0) return 999.0;
    return b2b_db(mse_model / mse_symbols);
  endfunction

  function real mse_float_db();
    if (mse_symbols == 0) return 999.0;
    return b2b_db(mse_float / mse_symbols);
  endfunction
endclass
