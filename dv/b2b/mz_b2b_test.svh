// Back-to-back test base

typedef struct {
  string loop;
  string channel;
  bit with_next;
  int gain;
  int rx_bits;
  int quiet;
  int seg2;
  int seg3;
  int seg4;
  int seg5;
  int hold;
  int guard;
  int ffe_start;
  int ffe_mu;
  int dfe_mu;
} b2b_plan_t;

// Step settings of the echo canceller, tuned on the model for the loop tests,
// with gear lengths shortened to the shortened echo training
localparam int B2B_MU_GEAR[NLMS_GEARS] = '{43690, 21845, 10923, 2731};
localparam int B2B_GEAR_LEN[NLMS_GEAR_LENS] = '{1536, 1536, 1536};
localparam real B2B_REF_SHARE = 1.0;
localparam real B2B_MSE_TOLERANCE_DB = 0.5;
localparam int B2B_ERLE_WINDOW = 2000;
localparam real B2B_ERLE_TOLERANCE_DB = 0.1;
localparam int B2B_ERROR_LIMIT = 1000;

virtual class mz_b2b_test;
  mz_b2b_env env;
  string name;
  longint unsigned budget = 100000;
  b2b_plan_t plan;
  longint unsigned final_echo_frame[B2B_CHIPS];

  function new(string name, mz_b2b_env env);
    this.name = name;
    this.env = env;

    // Run on past the expected failures of a known failure, so that the
    // comparison with the model and the closing checks still report. Each
    // kind of datapath difference is printed at most a few times per end.
    tb_error_limit = B2B_ERROR_LIMIT;
  endfunction

  pure virtual task body();

  task run();
    tb_test_name = name;
    env.budget   = budget;
    void'($value$plusargs("ERROR_LIMIT=%d", tb_error_limit));
    tb_info($sformatf("test %s: start, cycle budget %0d", name, budget));
    body();
    cycles(4);
    env.report();
    if (tb_errors == 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", name, tb_errors);
      $fatal(1, "test failed");
    end
  endtask

  // Time steps, each ending just after a falling edge
  task sync();
    @(negedge env.vif[0].clk_i);
    #1;
  endtask

  task cycles(int unsigned count);
    repeat (count) sync();
  endtask

  task to_slot(int target);
    do sync(); while (env.slot != target);
  endtask

  task frames(longint unsigned count);
    longint unsigned last = env.frame + count;
    while (env.frame < last) sync();
  endtask

  function void check(string check_name, bit condition, string msg);
    if (!condition) b2b_error(check_name, msg);
  endfunction

  // APB transfers on one chip
  task xfer(int c, mz_tb_apb_req req);
    env.apb[c].enqueue(req);
    do sync(); while (!req.done);
  endtask

  task write_ok(int c, logic [15:0] addr, logic [31:0] data);
    longint unsigned done_cycle;
    write_at(c, addr, data, done_cycle);
  endtask

  // Write that gives the cycle in which it completed
  task write_at(int c, logic [15:0] addr, logic [31:0] data, output longint unsigned done_cycle);
    mz_tb_apb_req req = new();
    req.write = 1;
    req.addr  = addr;
    req.wdata = data;
    req.strb  = 4'hF;
    req.gap   = env.apb[c].draw_gap();
    xfer(c, req);
    done_cycle = req.done_cycle;
    if (req.err) begin
      b2b_error("apb", $sformatf(
                "chip %0d: write of 0x%08h to 0x%04h completed with PSLVERR", c, data, addr));
    end
  endtask

  task read_ok(int c, logic [15:0] addr, output logic [31:0] data);
    mz_tb_apb_req req = new();
    req.write = 0;
    req.addr  = addr;
    req.strb  = 4'h0;
    req.gap   = env.apb[c].draw_gap();
    xfer(c, req);
    data = req.rdata;
    if (req.err)
      b2b_error("apb", $sformatf("chip %0d: read of 0x%04h completed with PSLVERR", c, addr));
  endtask

  // Global reset of both chips, with the strobe grids placed from frame 0.
  // ADC strobes stay clear of slot 47 so that every FIFO start is certain.
  task start();
    sync();
    env.vif[0].rst_ni = 1'b0;
    env.vif[1].rst_ni = 1'b0;
    cycles(urand_range(3, 12));
    env.release_pending = 1;
    sync();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        longint base = longint'(env.frame0_cycle);
        env.strobes[c].dac[p].place(longint'(env.cycle), base + 2 + longint'($urandom_range(
                                    B2B_DAC_PERIOD - 1, 0)));
        env.strobes[c].adc[p].place(longint'(env.cycle), base + TB_SLOTS + longint'($urandom_range(
                                    21, 1)));
      end
    end
    frames(1);
  endtask

  // Channel tables of the plan's loop
  task load_channel();
    string folder = {B2B_CASES, "/", plan.loop};
    string channel = {B2B_CASES, "/", plan.channel, "/channel.mem"};
    check("setup", mz_b2b_table_load(B2B_TABLE_ECHO, {folder, "/echo.mem"}) == B2B_TABLE_STEPS,
          "echo table not loaded");
    check("setup", mz_b2b_table_load(B2B_TABLE_CHANNEL, channel) == B2B_TABLE_STEPS,
          "channel table not loaded");
    for (int p = 0; p < TB_PAIRS; p++) begin
      for (int q = 0; q < TB_PAIRS; q++) begin
        if (q == p) continue;
        check("setup", mz_b2b_table_load(
              B2B_TABLE_NEXT + TB_PAIRS * p + q, $sformatf("%s/next_%0d%0d.mem", folder, p, q)
              ) == B2B_TABLE_STEPS, $sformatf("NEXT table %0d%0d not loaded", p, q));
      end
    end
    tb_info($sformatf(
            "%s loop, channel %s, NEXT %s, largest echo and channel step in the first two symbols %0d and %0d",
            plan.loop,
            plan.channel,
            plan.with_next ? "on" : "off",
            mz_b2b_table_peak_before(
                B2B_TABLE_ECHO, 512
            ),
            mz_b2b_table_peak_before(
                B2B_TABLE_CHANNEL, 512
            )
            ));
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.ends[c][p].with_next = plan.with_next;
    end
    env.channel_on = 1;
  endtask

  // Reference tap value that puts the cursor at the transmit level with the
  // other taps still at zero. The peak is taken through the test shaper,
  // because a symbol held over four DAC samples has more than twice its peak
  // on the short loop and leaves the cursor near a quarter of the level.
  function int reference_value();
    int shaper[$];
    real peak;
    real value;
    int fixed;
    real share = B2B_REF_SHARE;
    void'($value$plusargs("REF_SHARE=%f", share));
    read_case(B2B_SHAPER, shaper);
    foreach (shaper[j]) mz_b2b_shaper_tap(j, shaper[j]);
    peak  = real'(mz_b2b_table_symbol_peak(B2B_TABLE_CHANNEL)) / B2B_TABLE_ONE;
    value = share / (real'(plan.gain) / 8192.0 * peak);
    fixed = int'(value * B2B_FFE_ONE);
    if (fixed > 'h7FFFFF) fixed = 'h7FFFFF;
    tb_info($sformatf(
            "symbol response peak %.5f of full scale, reference tap %.3f",
            peak,
            real'(fixed) / B2B_FFE_ONE
            ));
    return fixed;
  endfunction

  function void read_case(string path, output int values[$]);
    int fd = $fopen(path, "r");
    string line;
    int value;
    values.delete();
    if (fd == 0) begin
      b2b_error("setup", $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d", value) == 1) values.push_back(value);
    end
    $fclose(fd);
  endfunction

  // Registers of one chip: role, test shaper, echo steps and receiver settings
  task configure_chip(int c, int ref_value);
    int shaper[$];
    logic [31:0] data;

    read_case(B2B_SHAPER, shaper);
    check("setup", shaper.size() == SHP_WORDS, "test shaper not read");
    if (c == 1) write_ok(c, REG_CHIP_CTRL, CHIP_CTRL_RESET | 32'h1);

    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_b2b_end e = env.ends[c][p];

      // Load the test shaper in both banks
      foreach (shaper[j]) write_ok(c, pair_addr(p, B2B_SHP_BANK1 + 4 * j), 32'(shaper[j]));
      write_ok(c, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP);
    end
    frames(2);
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_b2b_end e = env.ends[c][p];
      foreach (shaper[j]) write_ok(c, pair_addr(p, B2B_SHP_BANK0 + 4 * j), 32'(shaper[j]));

      // Set the gain and the echo canceller steps
      set_gain(c, p, plan.gain);
      for (int i = 0; i < NLMS_GEARS; i++) begin
        write_ok(c, pair_addr(p, REG_NLMS_MU_GEAR0 + 4 * i), 32'(B2B_MU_GEAR[i]));
      end
      for (int i = 0; i < NLMS_GEAR_LENS; i++) begin
        write_ok(c, pair_addr(p, REG_NLMS_GEAR_LEN0 + 4 * i), 32'(B2B_GEAR_LEN[i]));
      end

      // Set the receiver and decision unit
      void'($value$plusargs("REF_TAP=%d", e.ref_tap));
      write_ok(c, pair_addr(p, REG_RX_FFE_CTRL), {
               16'(plan.ffe_start), 3'b0, 5'(plan.ffe_mu), 3'b0, 5'(e.ref_tap)});
      write_ok(c, pair_addr(p, REG_RX_FFE_REF), 32'(ref_value));
      write_ok(c, pair_addr(p, REG_RX_DFE_CTRL), 32'(plan.dfe_mu));
      write_ok(c, pair_addr(p, REG_SEQ_GUARD), 32'(plan.guard));
      write_ok(c, pair_addr(p, REG_RATE), {21'h0, 3'(plan.rx_bits), 5'h0, 3'(plan.rx_bits)});
      e.ref_value = ref_value;
      e.ffe_mu = plan.ffe_mu;
      e.dfe_mu = plan.dfe_mu;
      e.ffe_start = plan.ffe_start;
      e.guard = plan.guard;
      e.rx_bits = plan.rx_bits;
      e.tx_bits = plan.rx_bits;
    end
    read_ok(c, REG_CHIP_CTRL, data);
    check("setup", data[0] == c[0], $sformatf("chip %0d: CHIP_CTRL.ROLE reads %0d", c, data[0]));
  endtask

  // RX_GAIN of one pair, which the model takes at the boundary after the write
  task set_gain(int c, int p, int value);
    longint unsigned done_cycle;
    write_at(c, pair_addr(p, REG_RX_GAIN), 32'(value), done_cycle);
    env.ends[c][p].gain_pending = value;
    env.ends[c][p].gain_frame   = frame_of(done_cycle);
  endtask

  // Measurement window at the end of a segment: 2,000 symbols, or half of a
  // segment shortened below 4,000 by a plusarg
  function int window(int segment);
    return segment >= 2 * B2B_ERLE_WINDOW ? B2B_ERLE_WINDOW : segment / 2;
  endfunction

  function longint unsigned frame_of(longint unsigned cycle);
    return (cycle - env.frame0_cycle) / TB_SLOTS;
  endfunction

  // Manual state of every pair of one chip, committed in one frame
  task commit_chip(int c, int state, output longint unsigned frame);
    longint unsigned done_cycle;
    longint unsigned first;
    for (int p = 0; p < TB_PAIRS; p++) begin
      write_ok(c, pair_addr(p, REG_MODE), {24'h0, 4'(state), 3'h0, 1'b1});
    end
    for (int p = 0; p < TB_PAIRS; p++) begin
      write_at(c, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, done_cycle);
      if (p == 0) first = frame_of(done_cycle);
    end
    frame = frame_of(done_cycle);
    check("testbench", first == frame, $sformatf(
          "testbench: chip %0d commits spread over frames %0d to %0d", c, first, frame));
    for (int p = 0; p < TB_PAIRS; p++) begin
      env.ends[c][p].pending_state = state;
      env.ends[c][p].pending_frame = frame + 1;
    end
  endtask

  // Both chips' commits in the same frame, started early in it
  task commit_both(int master_state, int slave_state);
    longint unsigned frame[B2B_CHIPS];
    to_slot(1);
    fork
      commit_chip(0, master_state, frame[0]);
      commit_chip(1, slave_state, frame[1]);
    join
    check("testbench", frame[0] == frame[1], $sformatf(
          "testbench: commits landed in frames %0d and %0d", frame[0], frame[1]));
    frames(1);
  endtask

  // Precoder of each end from the far end's feedback taps, through the
  // staging bank and PRE_LOAD
  task load_precoders();
    logic [31:0] data;
    longint unsigned done_cycle;
    int b;
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        for (int k = 1; k <= B2B_DFE_TAPS; k++) begin
          read_ok(1 - c, pair_addr(p, WIN_DFE + 4 * (k - 1)), data);
          b = int'(signed'(data[23:0]));
          b = (b + 128) >>> 8;
          if (b > 32767) b = 32767;
          if (b < -32768) b = -32768;
          write_ok(c, pair_addr(p, WIN_PRE_STAGE + 4 * (k - 1)), 32'(b));
          if (env.ends[c][p].model_pair >= 0)
            mz_model_write_pre_stage(env.ends[c][p].model_pair, k, b);
        end
        write_at(c, pair_addr(p, REG_PAIR_CMD), 1 << CMD_PRE_LOAD, done_cycle);
        env.ends[c][p].preload_frame = frame_of(done_cycle);
      end
    end
  endtask

  // The settings of every end that the model follows, before the first commit
  function void configure_model();
    int shaper[$];
    read_case(B2B_SHAPER, shaper);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        int mp = e.model_pair;
        if (mp < 0) continue;
        for (int j = 0; j < SHP_WORDS; j++) begin
          mz_model_write_shp(mp, 0, j, shaper[j]);
          mz_model_write_shp(mp, 1, j, shaper[j]);
        end
        for (int i = 0; i < NLMS_GEARS; i++) mz_model_ec_set_mu_gear(mp, i, B2B_MU_GEAR[i]);
        for (int i = 0; i < NLMS_GEAR_LENS; i++) mz_model_ec_set_gear_len(mp, i, B2B_GEAR_LEN[i]);
        mz_model_rxd_set_ffe(mp, e.ref_tap, e.ref_value, e.ffe_mu);
        mz_model_rxd_set_dfe(mp, e.dfe_mu);
        mz_model_float_config(mp);
      end
    end
  endfunction

  // Segments 1 to 5 of the startup specification in manual mode
  task bring_up_training();
    int ref_value;
    longint unsigned frame;

    map_model_pairs();
    start();
    load_channel();
    ref_value = reference_value();
    fork
      configure_chip(0, ref_value);
      configure_chip(1, ref_value);
    join
    configure_model();

    tb_info($sformatf(
            "segments shortened to %0d, %0d, %0d and %0d symbols, guard %0d, equalizer start %0d",
            plan.seg2,
            plan.seg3,
            plan.seg4,
            plan.seg5,
            plan.guard,
            plan.ffe_start
            ));
    commit_both(ST_SILENCE, ST_SILENCE);
    frames(plan.quiet);
    commit_both(ST_ECHO_TRAIN, ST_FAR_TRAIN);
    frames(plan.seg2);
    commit_both(ST_FAR_TRAIN, ST_ECHO_TRAIN);
    final_echo_frame[1] = env.frame;
    frames(plan.seg3 - window(plan.seg3));
    for (int p = 0; p < TB_PAIRS; p++) env.ends[1][p].start_erle();
    frames(window(plan.seg3));
    for (int p = 0; p < TB_PAIRS; p++) env.ends[1][p].erle_on = 0;
    commit_both(ST_ECHO_TRAIN, ST_FAR_TRAIN);
    final_echo_frame[0] = env.frame;
    frames(plan.seg4 - window(plan.seg4));
    for (int p = 0; p < TB_PAIRS; p++) env.ends[0][p].start_erle();
    frames(window(plan.seg4));
    for (int p = 0; p < TB_PAIRS; p++) env.ends[0][p].erle_on = 0;
    commit_both(ST_DUPLEX_TRAIN, ST_DUPLEX_TRAIN);
  endtask

  // Segment 6 with the precoders loaded by the bus, then DATA at one boundary
  task bring_up_data();
    commit_both(ST_DFE_EXPORT, ST_DFE_EXPORT);
    load_precoders();
    frames(plan.hold);
    commit_both(ST_DATA, ST_DATA);
  endtask

  function void map_model_pairs();
    int next = 0;
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS && p < B2B_MODEL_PAIRS / B2B_CHIPS; p++) begin
        env.ends[c][p].model_pair = next++;
      end
    end
  endfunction

  // ERLE of the final echo training of every end, printed
  function void report_training_erle(output real erle[B2B_CHIPS][TB_PAIRS]);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        erle[c][p] = e.erle_db();
        tb_info($sformatf(
                "%s: ERLE %.2f dB over the last %0d symbols of echo training",
                e.label,
                erle[c][p],
                e.erle_samples
                ));
        if (e.model_pair >= 0) begin
          real model = e.model_erle_db();
          tb_info($sformatf("%s: ERLE of the fixed-point model %.2f dB", e.label, model));
          check(e.tag("model"),
                erle[c][p] - model <= B2B_ERLE_TOLERANCE_DB &&
                model - erle[c][p] <= B2B_ERLE_TOLERANCE_DB,
                $sformatf(
                "%s: echo training ERLE %.2f dB, the model gives %.2f dB",
                e.label,
                erle[c][p],
                model
                ));
        end
      end
    end
  endfunction

  // Slicer MSE against the float model over the window that ends now
  function void check_mse(string what);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        real measured = e.mse_design_db();
        real model = e.mse_float_db();
        e.mse_on = 0;
        tb_info($sformatf(
                "%s: %s slicer MSE %.2f dB, float model %.2f dB (%s), over %0d symbols",
                e.label,
                what,
                measured,
                model,
                e.model_pair >= 0 ? "the model's chain" : "the testbench's equalizer",
                e.mse_symbols
                ));
        if (e.model_pair >= 0) begin
          tb_info(
              $sformatf(
              "%s: %s slicer MSE of the fixed-point model %.2f dB", e.label, what, e.mse_model_db()
              ));
        end
        check(e.tag("mse_window"), e.mse_symbols > 0, $sformatf(
              "%s: no %s symbols measured", e.label, what));
        check(e.tag("float_mse"),
              measured - model <= B2B_MSE_TOLERANCE_DB && model - measured <= B2B_MSE_TOLERANCE_DB,
              $sformatf(
              "%s: %s slicer MSE %.2f dB, float model %.2f dB, tolerance %.1f dB",
              e.label,
              what,
              measured,
              model,
              B2B_MSE_TOLERANCE_DB
              ));
      end
    end
  endfunction

  function bit same_beat(b2b_beat_t sent, b2b_beat_t received);
    return sent.data == received.data && sent.bits == received.bits;
  endfunction

  // Received beats against the far end's payload, at the one offset that
  // lines them up after the decoder has settled
  function void check_payload(int c, int p, int settle);
    mz_b2b_end e = env.ends[c][p];
    mz_b2b_end far = env.ends[1-c][p];
    int best = -1;
    int best_errors = 1 << 30;
    int errors = 0;
    int bit_errors = 0;
    int compared = 0;

    for (int offset = -B2B_TRACEBACK; offset <= 2 * B2B_TRACEBACK; offset++) begin
      int mismatches = 0;
      for (int i = settle; i < settle + 200 && i < e.rx_beats.size(); i++) begin
        int j = i - offset;
        if (j < 0 || j >= far.tx_beats.size() || !same_beat(far.tx_beats[j], e.rx_beats[i])) begin
          mismatches++;
        end
      end
      if (mismatches < best_errors) begin
        best_errors = mismatches;
        best = offset;
      end
    end
    for (int i = settle; i < e.rx_beats.size(); i++) begin
      int j = i - best;
      if (j < 0 || j >= far.tx_beats.size()) break;
      compared++;
      if (!same_beat(far.tx_beats[j], e.rx_beats[i])) begin
        errors++;
        bit_errors += $countones((far.tx_beats[j].data ^ e.rx_beats[i].data) & 'h3F);
      end
    end
    tb_info($sformatf(
            "%s: %0d beats against the far end's payload at offset %0d, %0d beats and %0d bits wrong",
            e.label,
            compared,
            best,
            errors,
            bit_errors
            ));
    check(e.tag("payload_none"), compared > 0, $sformatf(
          "%s: no received beat lined up with the payload", e.label));
    check(e.tag("payload"), compared >= e.rx_beats.size() - settle - 2 * B2B_TRACEBACK, $sformatf(
          "%s: only %0d of %0d received beats lined up with the payload",
          e.label,
          compared,
          e.rx_beats.size()
          ));
    check(e.tag("payload"), errors == 0, $sformatf(
          "%s: %0d received beats differ from the payload sent", e.label, errors));
  endfunction

  // Peak-to-peak phase word over the kept frames, unwrapped
  function void check_wander(int limit);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        longint unwrapped = 0;
        longint low = 0;
        longint high = 0;
        int moves = 0;
        for (int i = 1; i < e.phases.size(); i++) begin
          int step = int'(signed'(16'(e.phases[i] - e.phases[i-1])));
          if (step != 0) moves++;
          unwrapped += step;
          if (unwrapped < low) low = unwrapped;
          if (unwrapped > high) high = unwrapped;
        end
        tb_info($sformatf(
                "%s: phase word %0d at the start, wander %0d peak to peak over %0d symbols (limit %0d)",
                e.label,
                e.phases.size() != 0 ? e.phases[0] : -1,
                high - low,
                e.phases.size(),
                limit
                ));
        check(e.tag("timing"), e.phases.size() > 0, $sformatf("%s: no phase words kept", e.label));
        check(e.tag("timing"), moves > 0, $sformatf(
              "%s: phase word stays at %0d, the timing loop does not run",
              e.label,
              e.phases.size() != 0 ? e.phases[0] : -1
              ));
        check(e.tag("wander"), high - low <= limit, $sformatf(
              "%s: phase word wanders %0d, limit %0d", e.label, high - low, limit));
        e.phase_on = 0;
      end
    end
  endfunction

  // Decoded beats against the model's decoder
  function void check_decoder(int minimum);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        if (e.model_pair < 0) continue;
        tb_info($sformatf(
                "%s: %0d beats compared with the model's decoder, %0d wrong",
                e.label,
                e.beats_compared,
                e.beat_errors
                ));
        check(e.tag("beats"), e.beats_compared >= minimum, $sformatf(
              "%s: only %0d beats compared with the model's decoder, at least %0d expected",
              e.label,
              e.beats_compared,
              minimum
              ));
        check(e.tag("model"), e.beat_errors == 0, $sformatf(
              "%s: %0d decoded beats differ from the model's decoder", e.label, e.beat_errors));
      end
    end
  endfunction
endclass
