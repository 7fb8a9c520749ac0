// Decision-side tests on the echo channel

localparam int RXD_ECHO_SYMBOLS = 6000;
localparam int RXD_DUPLEX_SYMBOLS = 3000;
localparam int RXD_DATA_SYMBOLS = 3000;
localparam int RXD_READ_EVERY = 97;

// Every pair trains its echo canceller, then runs DUPLEX_TRAIN and DATA on
// its own echo residual. With no far end, the decisions follow the residual
// noise, which still drives every loop of the decision side.
class mz_tb_rx_decision_echo extends mz_tb_ec_test;
  longint unsigned symbols = RXD_DATA_SYMBOLS;

  function new(mz_tb_env env);
    super.new("rx_decision_echo", env);
    void'($value$plusargs("SYMBOLS=%d", symbols));
    budget = (RXD_ECHO_SYMBOLS + RXD_DUPLEX_SYMBOLS + symbols + 400) * TB_SLOTS + 400000;
  endfunction

  // Read one random FFE or DFE tap of a pair; the register reference hands it to the scoreboard
  task read_window(int p);
    logic [31:0] data;
    longint unsigned frame;
    int slot;
    bit dfe = urand_range(0, 1) == 1;
    int tap = dfe ? urand_range(1, DFE_TAPS) : urand_range(0, FFE_TAPS - 1);
    int unsigned offset = dfe ? WIN_DFE + 4 * (tap - 1) : WIN_FFE + 4 * tap;
    read_at(pair_addr(p, offset), data, frame, slot);
  endtask

  task run_reading(longint unsigned count);
    longint unsigned last = env.frame + count;
    while (env.frame < last) begin
      frames(RXD_READ_EVERY);
      for (int p = 0; p < TB_PAIRS; p++) read_window(p);
    end
  endtask

  task body();
    longint unsigned data_start;

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) configure(p, 'h2000);

    enter_all(ST_ECHO_TRAIN);
    tb_info($sformatf("ECHO_TRAIN from frame %0d for %0d symbols", state_frame[0], RXD_ECHO_SYMBOLS
            ));
    run_reading(RXD_ECHO_SYMBOLS);

    enter_all(ST_DUPLEX_TRAIN);
    tb_info($sformatf(
            "DUPLEX_TRAIN from frame %0d for %0d symbols", state_frame[0], RXD_DUPLEX_SYMBOLS));
    run_reading(RXD_DUPLEX_SYMBOLS);

    for (int p = 0; p < TB_PAIRS; p++) set_rate(p, 3 + p, 3 + p);
    enter_all(ST_DATA);
    data_start = state_frame[0];
    tb_info($sformatf("DATA from frame %0d for %0d symbols", data_start, symbols));
    run_reading(symbols);

    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      longint unsigned frames_run = env.frame - 2;
      check(rxd.compared[RXD_STREAM_DEC] + RXD_BACKLOG_LIMIT >= frames_run, $sformatf(
            "pair %0d: only %0d decisions compared over %0d frames",
            p,
            rxd.compared[RXD_STREAM_DEC],
            frames_run
            ));
      check(rxd.compared[RXD_STREAM_GROWTH] + RXD_BACKLOG_LIMIT >= symbols, $sformatf(
            "pair %0d: only %0d metric growths compared over %0d DATA symbols",
            p,
            rxd.compared[RXD_STREAM_GROWTH],
            symbols
            ));
      check(rxd.compared[RXD_STREAM_BEAT] + 2 * RXD_FIFO_DEPTH >= symbols - 48, $sformatf(
            "pair %0d: only %0d payload beats compared", p, rxd.compared[RXD_STREAM_BEAT]));
      check(rxd.reads_checked > 0, $sformatf("pair %0d: no window read checked", p));
      check(rxd.mismatches == 0, $sformatf(
            "pair %0d: %0d decision-side values differ from the model", p, rxd.mismatches));
    end
  endtask
endclass

localparam int RXD_DATA_RUN = 200;
localparam int RXD_OVER_HOLD = 40;
localparam int RXD_NOISE_SD = 6000;
localparam int RXD_METRIC_SYMBOLS = 3000;
localparam int RXD_TIE_SYMBOLS = 300;
localparam int RXD_ACS_TIES_MIN = 100;
localparam int RXD_BEST_TIES_MIN = 10;
localparam int RXD_WRAPS_MIN = 10;
localparam int RXD_FFE_START = 64;
localparam int RXD_SNAP_ECHO = 1000;
localparam int RXD_SNAP_FAR = 200;
localparam int RXD_SNAP_DUPLEX = 600;
localparam int RXD_SNAP_SETS = (1 << SNAP_FFE) | (1 << SNAP_DFE);

// Manual DATA on the echo channel, with the sink holding the receive payload
// FIFO up to and past its depth
class mz_tb_rx_payload_backpressure extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("rx_payload_backpressure", env);
    budget = (4 * RXD_DATA_RUN + 2 * RXD_OVER_HOLD + 600) * TB_SLOTS + 400000;
  endfunction

  // Wait for an empty FIFO on every pair, then hold every sink for some frames
  task hold_sinks(int count, bit read_drops = 0);
    bit empty;
    longint unsigned first;
    do begin
      frames(1);
      to_slot(RXD_BEAT_SLOT - 4);
      empty = 1;
      for (int p = 0; p < TB_PAIRS; p++) if (env.pairs[p].rxd.fifo_level != 0) empty = 0;
    end while (!empty);
    to_slot(RXD_BEAT_SLOT - 1);
    for (int p = 0; p < TB_PAIRS; p++) env.payload.rx_hold[p] = 1;
    first = env.frame;
    tb_info($sformatf("sinks held from frame %0d for %0d frames", first, count));
    if (read_drops) begin
      for (longint unsigned f = first + 1; f < first + count; f++) read_around_drop(f, f - first);
    end
    while (env.frame < first + count) sync();
    to_slot(RXD_BEAT_SLOT - 2);
  endtask

  // Counter, flag and IRQ_SUMMARY reads in slots 44 to 47, where a full FIFO
  // drops the frame's beat at the edge that ends slot 45. Held frame 16 is
  // the first to drop.
  task read_around_drop(longint unsigned frame, longint unsigned held);
    int p = urand_range(0, TB_PAIRS - 1);
    mz_tb_apb_req count = make_req(0, pair_addr(p, REG_CNT_RX_OVERRUN), '0, 4'h0, 0);
    mz_tb_apb_req flag = make_req(0, pair_addr(p, REG_IRQ_STATUS), '0, 4'h0, 0);
    mz_tb_apb_req summary = make_req(0, REG_IRQ_SUMMARY, '0, 4'h0, 0);
    case (held % 4)
      0: xfer_two_in(frame, RXD_BEAT_SLOT - 1, count, RXD_BEAT_SLOT + 1, summary, "overrun reads");
      1: xfer_two_in(frame, RXD_BEAT_SLOT, summary, RXD_BEAT_SLOT + 2, count, "overrun reads");
      2: xfer_two_in(frame, RXD_BEAT_SLOT - 1, flag, RXD_BEAT_SLOT + 1, count, "overrun reads");
      default: xfer_two_in(frame, RXD_BEAT_SLOT, count, RXD_BEAT_SLOT + 2, flag, "overrun reads");
    endcase
  endtask

  task release_sinks();
    for (int p = 0; p < TB_PAIRS; p++) env.payload.rx_hold[p] = 0;
  endtask

  task body();
    longint unsigned overruns[TB_PAIRS];

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) begin
      configure(p, 'h2000);
      write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_RX_OVERRUN);
      set_rate(p, 3 + p, 3 + p);
    end
    enter_all(ST_DATA);
    tb_info($sformatf("DATA from frame %0d", state_frame[0]));
    frames(RXD_DATA_RUN);

    // Hold for exactly the depth: the FIFO fills and nothing is lost
    hold_sinks(RXD_FIFO_DEPTH);
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      check(
          rxd.fifo_level == RXD_FIFO_DEPTH, $sformatf(
          "pair %0d: %0d beats in the FIFO after %0d held frames", p, rxd.fifo_level, RXD_FIFO_DEPTH
          ));
      check(rxd.overruns == 0, $sformatf("pair %0d: %0d overruns at the depth", p, rxd.overruns));
    end
    release_sinks();
    frames(1);
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_expect(pair_addr(p, REG_CNT_RX_OVERRUN), 32'(env.pairs[p].rxd.overruns));
      overruns[p] = env.pairs[p].rxd.overruns;
    end
    frames(RXD_DATA_RUN);

    // Hold past the depth: every further beat is dropped and counted
    hold_sinks(RXD_OVER_HOLD, 1);
    release_sinks();
    frames(4);
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      check(rxd.overruns >= overruns[p] + RXD_OVER_HOLD - RXD_FIFO_DEPTH - 1, $sformatf(
            "pair %0d: only %0d overruns in the reference after a hold of %0d frames",
            p,
            rxd.overruns - overruns[p],
            RXD_OVER_HOLD
            ));
      read_expect(pair_addr(p, REG_CNT_RX_OVERRUN), 32'(rxd.overruns));
      read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_RX_OVERRUN, 1 << IRQ_RX_OVERRUN);
    end
    check(env.vif.irq_o === 1'b1, "irq_o low with RX_OVERRUN set and enabled");

    // Clear the flags and run on with the random sink
    for (int p = 0; p < TB_PAIRS; p++) write_ok(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_RX_OVERRUN);
    frames(RXD_DATA_RUN);
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      tb_info($sformatf(
              "pair %0d: %0d beats compared, %0d overruns, peak level %0d",
              p,
              rxd.compared[RXD_STREAM_BEAT],
              rxd.overruns,
              rxd.fifo_peak
              ));
      check(rxd.mismatches == 0, $sformatf(
            "pair %0d: %0d decision-side values differ from the model", p, rxd.mismatches));
      check(rxd.compared[RXD_STREAM_BEAT] + RXD_FIFO_DEPTH + RXD_OVER_HOLD >= 3 * RXD_DATA_RUN - 48,
            $sformatf("pair %0d: only %0d payload beats compared", p, rxd.compared[RXD_STREAM_BEAT]
            ));
    end
  endtask
endclass

// Manual DATA twice. First with RX_GAIN zero and the echo canceller frozen,
// so that y(n) stays zero, midway between the subsets, and path metrics tie.
// Then with loud noise at the ADC, so that y falls anywhere and the best
// metric wraps many times.
class mz_tb_rx_path_metrics extends mz_tb_ec_test;
  longint unsigned symbols = RXD_METRIC_SYMBOLS;

  function new(mz_tb_env env);
    super.new("rx_path_metrics", env);
    void'($value$plusargs("SYMBOLS=%d", symbols));
    budget = (symbols + RXD_TIE_SYMBOLS + 600) * TB_SLOTS + 600000;
  endfunction

  task body();
    longint unsigned acs [TB_PAIRS];
    longint unsigned best[TB_PAIRS];

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) begin
      configure(p, 0);
      write_ok(pair_addr(p, REG_EC_CTRL), 1);
      set_rate(p, 3 + p, 3 + p);
    end
    enter_all(ST_DATA);
    tb_info($sformatf(
            "DATA with y at zero from frame %0d for %0d symbols", state_frame[0], RXD_TIE_SYMBOLS));
    frames(RXD_TIE_SYMBOLS);
    for (int p = 0; p < TB_PAIRS; p++) begin
      acs[p]  = env.pairs[p].rxd.acs_ties;
      best[p] = env.pairs[p].rxd.best_tie_symbols;
    end

    // Back through IDLE for the gain, then loud noise
    enter_all(ST_IDLE);
    for (int p = 0; p < TB_PAIRS; p++) begin
      write_ok(pair_addr(p, REG_RX_GAIN), 'h2000);
      env.strobes.channel[p].set_noise(RXD_NOISE_SD, int'($urandom()) + 104729 * p);
    end
    enter_all(ST_DATA);
    tb_info($sformatf("DATA with noise from frame %0d for %0d symbols", state_frame[0], symbols));
    frames(symbols);

    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      longint unsigned wraps = rxd.growth_sum >> 17;
      tb_info($sformatf(
              "pair %0d: %0d tied add-compare-selects and %0d symbols with a tied best state at y zero, %0d and %0d with noise, best metric wrapped %0d times",
              p,
              acs[p],
              best[p],
              rxd.acs_ties - acs[p],
              rxd.best_tie_symbols - best[p],
              wraps
              ));
      check(rxd.compared[RXD_STREAM_GROWTH] + RXD_BACKLOG_LIMIT >= symbols + RXD_TIE_SYMBOLS,
            $sformatf(
            "pair %0d: only %0d metric growths compared", p, rxd.compared[RXD_STREAM_GROWTH]));
      check(rxd.acs_ties >= RXD_ACS_TIES_MIN, $sformatf(
            "pair %0d: only %0d tied add-compare-selects", p, rxd.acs_ties));
      check(rxd.best_tie_symbols >= RXD_BEST_TIES_MIN, $sformatf(
            "pair %0d: only %0d symbols with a tied best state", p, rxd.best_tie_symbols));
      check(wraps >= RXD_WRAPS_MIN, $sformatf("pair %0d: best metric wrapped %0d times", p, wraps));
      check(rxd.mismatches == 0, $sformatf(
            "pair %0d: %0d decision-side values differ from the model", p, rxd.mismatches));
    end
  endtask
endclass

// Snapshots of the running equalizer and feedback equalizer, requested in
// every slot and read at once, in the held frame and after the release. The
// equalizer starts 64 symbols into FAR_TRAIN.
class mz_tb_rx_snapshot_loops extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("rx_snapshot_loops", env);
    budget = (RXD_SNAP_ECHO + RXD_SNAP_FAR + RXD_SNAP_DUPLEX + 8 * TB_SLOTS + 400) * TB_SLOTS + 600000;
  endfunction

  function logic [15:0] tap_addr(int p, bit dfe);
    return dfe ? pair_addr(p, WIN_DFE + 4 * urand_range(0, DFE_WORDS - 1)) :
        pair_addr(p, WIN_FFE + 4 * urand_range(0, FFE_WORDS - 1));
  endfunction

  // Request in a slot, read both sets at once, read again later in the hold
  task request_and_read(int p, int request_slot);
    bit err;
    logic [31:0] data;
    write_at_slot(request_slot, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SNAP_REQ, err);
    check(!err, "SNAP_REQ completed with PSLVERR");
    read_ok(tap_addr(p, request_slot % 2 == 1), data, 0);
    read_ok(tap_addr(p, request_slot % 2 == 0), data, 0);
    to_slot(urand_range(0, TB_SLOTS - 1));
    read_ok(tap_addr(p, 0), data);
    read_ok(tap_addr(p, 1), data);
    pair_cmd(p, 1 << CMD_SNAP_RELEASE);
    read_ok(tap_addr(p, urand_range(0, 1)), data, 0);
    frames(1);
    read_ok(tap_addr(p, urand_range(0, 1)), data);
  endtask

  task body();
    int p = 0;
    longint unsigned waits;
    longint unsigned checked;

    ec_start("short");
    for (int q = 0; q < TB_PAIRS; q++) begin
      configure(q, 'h2000);
      write_ok(pair_addr(q, REG_RX_FFE_CTRL),
               RXD_FFE_START << 16 | env.pairs[q].seq_stage[REG_RX_FFE_CTRL][15:0]);
    end
    write_ok(pair_addr(p, REG_SNAP_SEL), RXD_SNAP_SETS);
    enter_all(ST_ECHO_TRAIN);
    frames(RXD_SNAP_ECHO);
    enter_all(ST_FAR_TRAIN);
    frames(RXD_SNAP_FAR);
    enter_all(ST_DUPLEX_TRAIN);
    frames(RXD_SNAP_DUPLEX);
    check(mz_model_seq_status(p) [SEQ_FFE_ON] == 1, "the equalizer has not started");

    tb_info("snapshot of the FFE and DFE sets requested in every slot, read at once");
    waits   = env.snap_waits_done;
    checked = env.pairs[p].rxd.reads_checked;
    for (int s = 0; s < TB_SLOTS; s++) request_and_read(p, s);
    tb_info($sformatf(
            "%0d reads waited for the hold, %0d window reads checked",
            env.snap_waits_done - waits,
            env.pairs[p].rxd.reads_checked - checked
            ));
    check(env.snap_waits_done - waits >= TB_SLOTS - 4, $sformatf(
          "only %0d reads waited for the snapshot", env.snap_waits_done - waits));
    check(env.pairs[p].rxd.reads_checked - checked >= 3 * TB_SLOTS, $sformatf(
          "only %0d window reads checked", env.pairs[p].rxd.reads_checked - checked));
    check(env.pairs[p].rxd.mismatches == 0, $sformatf(
          "%0d decision-side values differ from the model", env.pairs[p].rxd.mismatches));
  endtask
endclass
