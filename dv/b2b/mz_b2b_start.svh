// Sequencer startup tests

// Shortened startup. Each segment stays inside the range of its register,
// and the checks are relaxed to what the shortened echo training reaches.
localparam int B2B_SEQ_QUIET = 64;
localparam int B2B_SEQ_SEG2 = 300;
localparam int B2B_SEQ_SEG3 = 3000;
localparam int B2B_SEQ_SEG4 = 3000;
localparam int B2B_SEQ_SEG5 = 2000;
localparam int B2B_SEQ_EXPORT_TIMEOUT = 12000;
localparam int B2B_SEQ_SILENCE_TIMEOUT = 4096;
localparam int B2B_SEQ_ERLE_MIN = 1;
localparam int B2B_SEQ_MSE_MAX = 'h0400_0000;
localparam int B2B_SEQ_LOS_COUNT = 64;
localparam int B2B_SEQ_DATA_SYMBOLS = 600;
localparam int B2B_SEQ_SETTLE = 6000;

localparam int B2B_FFE_TAPS = 32;
localparam int B2B_SNAP_EC_TAPS = 16;

// Use case 1 runs 2,000 DATA symbols in CI, and the required 40,000 with +FULL
localparam int B2B_UC1_SYMBOLS = 40000;
localparam int B2B_UC1_CI_SYMBOLS = 2000;
localparam int B2B_UC1_READ_SLOT = 6;
localparam int unsigned B2B_UC1_COUNTERS[3] = '{
    REG_CNT_DAC_UNDER,
    REG_CNT_ADC_OVER,
    REG_CNT_ADC_UNDER
};

class mz_b2b_startup extends mz_b2b_test;
  int seg5[B2B_CHIPS];
  int data_symbols = B2B_SEQ_DATA_SYMBOLS;
  int drop_to = -1;
  int drop_frame = -1;
  bit drop_marker;
  longint unsigned data_frame;
  int erle_min = B2B_SEQ_ERLE_MIN;
  int mse_max = B2B_SEQ_MSE_MAX;
  int ed_level = -1;
  int export_timeout = B2B_SEQ_EXPORT_TIMEOUT;
  // Pairs whose sequencer a test starts late or never
  bit held[B2B_CHIPS][TB_PAIRS];

  function new(string name, mz_b2b_env env);
    int late_chip;
    int late_by;
    super.new(name, env);
    late_chip = -1;
    late_by = 0;
    plan = b2b_default_plan("short", $test$plusargs("NEXT"), 3);
    plan.quiet = B2B_SEQ_QUIET;
    plan.seg2 = B2B_SEQ_SEG2;
    plan.seg3 = B2B_SEQ_SEG3;
    plan.seg4 = B2B_SEQ_SEG4;
    plan.seg5 = B2B_SEQ_SEG5;
    void'($value$plusargs("SEG2=%d", plan.seg2));
    void'($value$plusargs("SEG3=%d", plan.seg3));
    void'($value$plusargs("SEG4=%d", plan.seg4));
    void'($value$plusargs("SEG5=%d", plan.seg5));
    void'($value$plusargs("FFE_MU=%d", plan.ffe_mu));
    void'($value$plusargs("DFE_MU=%d", plan.dfe_mu));
    void'($value$plusargs("DATA_SYMBOLS=%d", data_symbols));
    void'($value$plusargs("ERLE_MIN=%d", erle_min));
    void'($value$plusargs("MSE_MAX=%h", mse_max));
    void'($value$plusargs("ED_LEVEL=%h", ed_level));
    void'($value$plusargs("DROP_TO=%d", drop_to));
    void'($value$plusargs("DROP_FRAME=%d", drop_frame));
    drop_marker = $test$plusargs("DROP_MARKER");
    void'($value$plusargs("LATE=%d", late_chip));
    void'($value$plusargs("LATE_BY=%d", late_by));
    for (int c = 0; c < B2B_CHIPS; c++) seg5[c] = plan.seg5 + (c == late_chip ? late_by : 0);
    budget = longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + late_by + plan.seg5 +
                      B2B_SEQ_SETTLE + data_symbols + 400) * TB_SLOTS;
  endfunction

  // Sequencer registers of one pair, in the design and in the model
  task set_sequencer(int c, int p);
    int mp = env.ends[c][p].model_pair;
    int unsigned values[int unsigned];
    values[REG_SEQ_QUIET] = plan.quiet;
    values[REG_SEQ_SEG2] = plan.seg2;
    values[REG_SEQ_SEG3] = plan.seg3;
    values[REG_SEQ_SEG4] = plan.seg4;
    values[REG_SEQ_SEG5] = seg5[c];
    values[REG_SEQ_GUARD] = plan.guard;
    values[REG_SEQ_EXPORT_TIMEOUT] = export_timeout;
    // A slave restarted in the master's segment 2 must still reach its guard
    values[REG_SEQ_SILENCE_TIMEOUT] = B2B_SEQ_SILENCE_TIMEOUT + plan.seg2 + 2 * plan.quiet;
    values[REG_SEQ_ERLE_MIN] = erle_min;
    values[REG_SEQ_MSE_MAX] = mse_max;
    values[REG_SEQ_LOS_COUNT] = B2B_SEQ_LOS_COUNT;
    if (ed_level >= 0) values[REG_SEQ_ED_LEVEL] = ed_level;
    foreach (values[offset]) begin
      write_ok(c, pair_addr(p, offset), 32'(values[offset]));
      if (mp >= 0) mz_model_seq_set(mp, int'(offset), values[offset]);
    end
    if (mp >= 0) begin
      mz_model_seq_set(mp, int'(REG_RX_FFE_CTRL), {
                       16'(plan.ffe_start), 3'b0, 5'(plan.ffe_mu), 3'b0, 5'(env.ends[c][p].ref_tap)
                       });
    end

    // Stop the timing loop or its integrator for a run by hand
    if ($test$plusargs("NO_TIMING")) begin
      write_ok(c, pair_addr(p, REG_RX_TIMING), 32'h0);
      if (mp >= 0) mz_model_rxd_set_timing(mp, 0, 0, 0);
    end else if ($test$plusargs("NO_INTEG")) begin
      write_ok(c, pair_addr(p, REG_RX_TIMING), 32'h0000_040C);
      if (mp >= 0) mz_model_rxd_set_timing(mp, 12, 4, 0);
    end

    // Commit with MODE.MANUAL clear, which also brings in the receive settings
    write_ok(c, pair_addr(p, REG_MODE), 32'h0);
    write_ok(c, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT);
  endtask

  // Both shaper banks of one pair again, in the design and the model, after
  // the pair reset has cleared them. Bank 0 is in use after the reset and
  // refuses writes, so bank 1 is loaded and swapped in before bank 0.
  task reload_shaper(int c, int p);
    int shaper[$];
    logic [31:0] data;
    read_case(B2B_SHAPER, shaper);

    // Load the idle bank and swap it in
    foreach (shaper[j]) write_ok(c, pair_addr(p, B2B_SHP_BANK1 + 4 * j), 32'(shaper[j]));
    write_ok(c, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP);
    frames(2);
    read_ok(c, pair_addr(p, REG_STATUS), data);
    check(env.ends[c][p].tag("shaper"), data[STATUS_SHP_BANK], $sformatf(
          "%s: STATUS.SHP_BANK reads 0 after the swap", env.ends[c][p].label));

    // Load bank 0, now idle
    foreach (shaper[j]) write_ok(c, pair_addr(p, B2B_SHP_BANK0 + 4 * j), 32'(shaper[j]));
    if (env.ends[c][p].model_pair >= 0) begin
      foreach (shaper[j]) begin
        mz_model_write_shp(env.ends[c][p].model_pair, 0, j, shaper[j]);
        mz_model_write_shp(env.ends[c][p].model_pair, 1, j, shaper[j]);
      end
    end
  endtask

  // SEQ_CTRL.ENABLE on one pair, and on every pair of one chip not held back
  task enable_pair(int c, int p);
    longint unsigned done_cycle;
    write_at(c, pair_addr(p, REG_SEQ_CTRL), 32'h1, done_cycle);
    env.ends[c][p].seq_enable_pending = 1;
    env.ends[c][p].seq_enable_frame   = frame_of(done_cycle);
  endtask

  task enable_chip(int c);
    for (int p = 0; p < TB_PAIRS; p++) begin
      if (!held[c][p]) enable_pair(c, p);
    end
  endtask

  // Global reset, channel, settings, and the sequencers started together
  task start_sequencers();
    int ref_value;
    env.progress_frames = 500;
    map_model_pairs();
    start();
    load_channel();
    ref_value = reference_value();
    fork
      configure_chip(0, ref_value);
      configure_chip(1, ref_value);
    join
    configure_model();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) set_sequencer(c, p);
    end
    frames(2);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.ends[c][p].auto_seq = 1;
    end
    if (drop_to >= 0) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        env.ends[drop_to][p].drop_frame  = drop_frame;
        env.ends[drop_to][p].drop_marker = drop_marker;
      end
      tb_info($sformatf(
              "dropping %s on the way to the %s",
              drop_marker ? "the marker" : $sformatf(
                  "export frame %0d", drop_frame
              ),
              drop_to == 0 ? "master" : "slave"
              ));
    end
    tb_info($sformatf(
            "sequencer segments %0d, %0d, %0d and %0d/%0d symbols, quiet %0d, guard %0d, ERLE_MIN %0d, MSE_MAX 0x%08h, LOS_COUNT %0d",
            plan.seg2,
            plan.seg3,
            plan.seg4,
            seg5[0],
            seg5[1],
            plan.quiet,
            plan.guard,
            erle_min,
            mse_max,
            B2B_SEQ_LOS_COUNT
            ));
    to_slot(1);
    fork
      enable_chip(0);
      enable_chip(1);
    join
  endtask

  function bit all_in(int state);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        if (held[c][p]) continue;
        if (env.ends[c][p].design_state != state) return 0;
        if (env.ends[c][p].model_pair >= 0 && env.ends[c][p].state != state) return 0;
      end
    end
    return 1;
  endfunction

  // Frames until every pair of both chips is in DATA, or the limit
  task wait_data(longint unsigned limit);
    longint unsigned last = env.frame + limit;
    while (!all_in(ST_DATA) && env.frame < last) frames(1);
    data_frame = env.frame;
    if (all_in(ST_DATA)) begin
      tb_info($sformatf("every pair in DATA at frame %0d", data_frame));
      return;
    end

    // Name every end that is not there
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        if (held[c][p]) continue;
        check(e.tag("to_data"),
              e.design_state == ST_DATA && (e.model_pair < 0 || e.state == ST_DATA), $sformatf(
              "%s: in %s after %0d frames, not every pair is in DATA",
              e.label,
              b2b_state_name(
                  e.design_state
              ),
              limit
              ));
      end
    end
  endtask

  // Transitions of every pair, failures and the model's verdict
  function void report_startup();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        string line = "";
        foreach (e.transitions[i]) begin
          line = {
            line, $sformatf(" %s@%0d", b2b_state_name(e.transitions[i]), e.transition_frames[i])
          };
        end
        tb_info($sformatf("%s: states%s", e.label, line));
        if (e.model_pair >= 0) begin
          tb_info($sformatf(
                  "%s: %0d state differences from the sequencer model, %0d good and %0d bad export frames received, %0d frames corrupted",
                  e.label,
                  e.state_errors,
                  e.exports_good,
                  e.exports_bad,
                  e.drops_made
                  ));
        end
        check(e.tag("fail"), e.fails == 0, $sformatf("%s: FAIL entered", e.label));
        check(
            e.tag("model"), e.state_errors == 0, $sformatf(
            "%s: %0d frames with a state other than the sequencer model's", e.label, e.state_errors
            ));
      end
    end
  endfunction

  // Counters of the receive side against the model's counts
  task check_export_counts();
    logic [31:0] data;
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        if (held[c][p]) continue;
        read_ok(c, pair_addr(p, REG_SEQ_STATUS), data);
        check(e.tag("fail"), data[10:8] == 0, $sformatf(
              "%s: SEQ_STATUS.FAIL_CAUSE %0d", e.label, data[10:8]));
        if (e.model_pair < 0) continue;
        read_ok(c, pair_addr(p, REG_CNT_EXPORT_GOOD), data);
        check(e.tag("model"), data == e.exports_good, $sformatf(
              "%s: CNT_EXPORT_GOOD %0d, the model received %0d", e.label, data, e.exports_good));
        read_ok(c, pair_addr(p, REG_CNT_EXPORT_BAD), data);
        check(e.tag("model"), data == e.exports_bad, $sformatf(
              "%s: CNT_EXPORT_BAD %0d, the model received %0d", e.label, data, e.exports_bad));
      end
    end
  endtask

  task check_drop();
    longint unsigned made = 0;
    if (drop_to < 0) return;
    for (int p = 0; p < TB_PAIRS; p++) made += env.ends[drop_to][p].drops_made;
    check("drop", made > 0, "the planned drop never took place, so the test shows nothing");
    if (drop_marker) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[drop_to][p];
        if (e.model_pair < 0) continue;
        tb_info($sformatf(
                "%s: %0d of %0d corrupted marker symbols decided wrongly, %0d frames from sending",
                e.label,
                e.drop_hits,
                e.drops_made,
                e.decision_lag
                ));
        check(e.tag("drop"), e.drop_hits > 0, $sformatf(
              "%s: the drop turned no marker decision, so the test shows nothing", e.label));
      end
    end else begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[drop_to][p];
        if (e.model_pair >= 0) begin
          check(e.tag("drop"), e.exports_bad > 0, $sformatf(
                "%s: the dropped export frame was not received as bad", e.label));
        end
      end
    end
  endtask

  task body();
    start_sequencers();
    wait_data(
        longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + seg5[0] + seg5[1] -
                       plan.seg5 + B2B_SEQ_SETTLE));
    frames(data_symbols);
    frames(B2B_TRACEBACK + 4);
    report_startup();
    check_export_counts();
    check_drop();
    check_decoder(data_symbols / 2);
  endtask
endclass

// Loss of pair 0 in DATA: a pair reset of one end, restarted at once or
// late, or a one-way dropout. Both ends return to SILENCE and train again
// to DATA, while the other pairs keep their traffic.
localparam int B2B_LOS_QUIET = 512;
localparam int B2B_LOS_ED_LEVEL = 'h0010_0000;
localparam int B2B_LOS_LATE = 3000;
localparam int B2B_LOS_DROPOUT = 1000;

class mz_b2b_loss extends mz_b2b_startup;
  int reset_chip;
  int reset_pair = 0;
  int late = 0;
  int dropout_to = -1;
  longint unsigned reset_write_frame;
  longint unsigned hold_frame;
  longint unsigned back_frame;
  longint unsigned beats_before[B2B_CHIPS][TB_PAIRS];
  bit ref_ok = 1;
  int ref_seen[$];
  int hold_seen[$];

  // The guard must exceed the detection time of this shortened setup (about
  // 240 symbols at this level) plus a round trip, so SEQ_QUIET is raised.
  // The level lies between the residual of the shortened echo training and
  // the far-end power, as the firmware procedure of the startup
  // specification would set it.
  function new(string name, mz_b2b_env env, int reset_chip, int late = 0, int dropout_to = -1);
    super.new(name, env);
    this.reset_chip = reset_chip;
    this.late = late;
    this.dropout_to = dropout_to;
    plan.quiet = B2B_LOS_QUIET;
    if (ed_level < 0) ed_level = B2B_LOS_ED_LEVEL;
    void'($value$plusargs("LATE_RESTART=%d", this.late));
    budget += longint'(6 * B2B_LOS_QUIET + 2 * (plan.seg2 + plan.seg3) + plan.seg4 + plan.seg5 +
                       B2B_SEQ_SETTLE + 2 * B2B_SEQ_LOS_COUNT + this.late + B2B_LOS_DROPOUT +
                       600) * TB_SLOTS;
  endfunction

  // Slave chip reference and hold in slot 40 of every frame
  task watch_reference();
    forever begin
      to_slot(40);
      ref_seen.push_back(int'(env.vif[1].pll_ref_pair_o));
      hold_seen.push_back(int'(env.vif[1].pll_ref_hold_o));
    end
  endtask

  // The reference of the slave chip against the CHIP_CTRL rules. The hold
  // rises in frame hold_frame, the reference moves to the lowest pair in
  // DATA one frame later with the hold still high, the hold falls one frame
  // after that, and the reference returns after the first frame of the
  // reset pair in DATA.
  function void check_reference(longint unsigned first, longint unsigned last);
    int moved_to = reset_pair == 0 ? 1 : 0;
    longint unsigned window_end = back_frame + 1;
    bit all_data = 1;
    string line = "";

    // Follow the rules until the reset pair is usable again, and only while
    // the other pairs of the slave chip stay usable
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_b2b_end e = env.ends[1][p];
      if (e.design_state != ST_DATA) all_data = 0;
      if (p == reset_pair) continue;
      foreach (e.transitions[i]) begin
        if (e.transition_frames[i] > first && e.transition_frames[i] <= window_end &&
            !(e.transitions[i] inside {ST_FAR_TRAIN, ST_DUPLEX_TRAIN, ST_DFE_EXPORT,
                                       ST_SWITCHOVER, ST_DATA})) begin
          window_end = e.transition_frames[i] - 1;
        end
      end
    end

    // Print the first frames from the hold on
    for (longint unsigned f = hold_frame - 1; f <= hold_frame + 4 && f <= last; f++) begin
      if (f < first || f - first >= ref_seen.size()) continue;
      line = {line, $sformatf(" %0d:%0d/%0d", f, ref_seen[f-first], hold_seen[f-first])};
    end
    tb_info($sformatf("slave chip: reference/hold by frame from the hold:%s", line));
    for (longint unsigned f = first; f <= last; f++) begin
      int index = int'(f - first);
      int ref_expected;
      int hold_expected;
      if (f > window_end && !(f == last && all_data)) continue;
      if (f < hold_frame) begin
        ref_expected  = reset_pair;
        hold_expected = 0;
      end else if (f == hold_frame) begin
        ref_expected  = reset_pair;
        hold_expected = 1;
      end else if (f == hold_frame + 1) begin
        ref_expected  = moved_to;
        hold_expected = 1;
      end else if (f <= back_frame) begin
        ref_expected  = moved_to;
        hold_expected = 0;
      end else begin
        ref_expected  = reset_pair;
        hold_expected = 0;
      end
      if (index >= ref_seen.size()) break;
      if (ref_seen[index] != ref_expected || hold_seen[index] != hold_expected) begin
        if (ref_ok) begin
          b2b_error("reference", $sformatf(
                    "slave chip: frame %0d shows reference %0d and hold %0d, expected %0d and %0d",
                    f,
                    ref_seen[index],
                    hold_seen[index],
                    ref_expected,
                    hold_expected
                    ));
        end
        ref_ok = 0;
      end
    end
    tb_info($sformatf(
            "slave chip: hold from frame %0d, reference back on pair %0d after frame %0d, checked to frame %0d%s, %s",
            hold_frame,
            reset_pair,
            back_frame,
            window_end,
            all_data ? " and at the end" : "",
            ref_ok ? "as the CHIP_CTRL rules give" : "differs from the CHIP_CTRL rules"
            ));
  endfunction

  task body();
    longint unsigned done_cycle;
    longint unsigned watch_first;
    logic [31:0] ed_level_read;
    logic [31:0] los_metric;
    logic [31:0] ed_power;
    logic [31:0] growth;
    mz_b2b_end far;
    mz_b2b_end own;
    mz_b2b_end slave_end;

    start_sequencers();
    wait_data(
        longint'(2 * plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 + B2B_SEQ_SETTLE));
    if (!all_in(ST_DATA)) begin
      tb_info("the link never came up, so no pair is reset");
      report_startup();
      return;
    end
    frames(data_symbols);

    // Print the loss monitors of every pair before the loss
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        beats_before[c][p] = env.ends[c][p].beats_compared;
        read_ok(c, pair_addr(p, REG_MON_PWR_ED), ed_power);
        read_ok(c, pair_addr(p, REG_MON_PM_GROWTH), growth);
        tb_info($sformatf(
                "%s: MON_PWR_ED 0x%08h, MON_PM_GROWTH 0x%06h after %0d DATA symbols",
                env.ends[c][p].label,
                ed_power,
                growth,
                data_symbols
                ));
      end
    end

    // Lose pair 0 and follow the slave chip's reference
    own = env.ends[reset_chip][reset_pair];
    far = env.ends[1-reset_chip][reset_pair];
    slave_end = env.ends[1][reset_pair];
    watch_first = env.frame;
    fork
      watch_reference();
    join_none
    to_slot(2);
    if (dropout_to >= 0) begin
      env.ends[dropout_to][reset_pair].mute_far = 1;
      reset_write_frame = env.frame;
      tb_info($sformatf(
              "%s: far-end signal cut for %0d frames from frame %0d",
              env.ends[dropout_to][reset_pair].label,
              B2B_LOS_DROPOUT,
              reset_write_frame
              ));
    end else begin
      // Clear ENABLE before the reset to restart late
      if (late > 0) begin
        write_ok(reset_chip, pair_addr(reset_pair, REG_SEQ_CTRL), 32'h0);
        if (own.model_pair >= 0) mz_model_seq_set(own.model_pair, int'(REG_SEQ_CTRL), 0);
      end
      write_at(reset_chip, pair_addr(reset_pair, REG_PAIR_CMD), 1 << CMD_RESET, done_cycle);
      reset_write_frame = frame_of(done_cycle);
      own.pair_reset(reset_write_frame);
      tb_info($sformatf(
              "%s: pair reset written in frame %0d, restart %s",
              own.label,
              reset_write_frame,
              late > 0 ? $sformatf(
                  "%0d frames later", late
              ) : "at once"
              ));
      frames(3);
      reload_shaper(reset_chip, reset_pair);
    end

    // Wait for the far end to declare the loss. Print its loss monitors
    // against their levels meanwhile.
    read_ok(1 - reset_chip, pair_addr(reset_pair, REG_SEQ_ED_LEVEL), ed_level_read);
    read_ok(1 - reset_chip, pair_addr(reset_pair, REG_SEQ_LOS_METRIC), los_metric);
    while (far.design_state == ST_DATA && env.frame < reset_write_frame + 4 * B2B_SEQ_LOS_COUNT +
           400) begin
      frames(1);
      if ((env.frame - reset_write_frame) % B2B_SEQ_LOS_COUNT == 0) begin
        read_ok(1 - reset_chip, pair_addr(reset_pair, REG_MON_PWR_ED), ed_power);
        read_ok(1 - reset_chip, pair_addr(reset_pair, REG_MON_PM_GROWTH), growth);
        tb_info($sformatf(
                "%s: frame %0d, MON_PWR_ED 0x%08h (level 0x%08h), MON_PM_GROWTH 0x%06h (limit 0x%06h)",
                far.label,
                env.frame,
                ed_power,
                ed_level_read,
                growth,
                los_metric
                ));
      end
    end
    check(far.tag("loss"), far.design_state == ST_SILENCE, $sformatf(
          "%s: in %s, expected SILENCE after the loss", far.label, b2b_state_name(far.design_state)
          ));
    tb_info($sformatf(
            "%s: in %s from frame %0d",
            far.label,
            b2b_state_name(
                far.design_state
            ),
            far.transition_frames[$]
            ));

    // End the dropout, or restart the reset pair late
    if (dropout_to >= 0) begin
      while (env.frame < reset_write_frame + B2B_LOS_DROPOUT) frames(1);
      env.ends[dropout_to][reset_pair].mute_far = 0;
      tb_info($sformatf("far-end signal restored in frame %0d", env.frame));
    end else if (late > 0) begin
      while (env.frame < reset_write_frame + late) frames(1);
      to_slot(1);
      write_at(reset_chip, pair_addr(reset_pair, REG_SEQ_CTRL), 32'h1, done_cycle);
      own.seq_enable_pending = 1;
      own.seq_enable_frame   = frame_of(done_cycle);
      tb_info($sformatf("%s: ENABLE set again in frame %0d", own.label, own.seq_enable_frame));
    end

    // The hold rises in the slave's reset frame, or in its first frame out of DATA
    if (dropout_to < 0 && reset_chip == 1) hold_frame = reset_write_frame;
    else begin
      hold_frame = env.frame;
      foreach (slave_end.transitions[i]) begin
        if (slave_end.transition_frames[i] > reset_write_frame &&
            slave_end.transitions[i] == ST_SILENCE) begin
          hold_frame = slave_end.transition_frames[i];
          break;
        end
      end
    end
    wait_data(
        longint'(8 * plan.quiet + 2 * (plan.seg2 + plan.seg3) + plan.seg4 + plan.seg5 +
                 B2B_SEQ_SETTLE));

    // The reset pair is usable again from its first FAR_TRAIN frame after the hold
    back_frame = env.frame;
    foreach (slave_end.transitions[i]) begin
      if (slave_end.transition_frames[i] > hold_frame &&
          slave_end.transitions[i] == ST_FAR_TRAIN) begin
        back_frame = slave_end.transition_frames[i];
        break;
      end
    end
    frames(data_symbols);
    frames(B2B_TRACEBACK + 4);
    disable fork;

    report_startup();
    check_reference(watch_first, env.frame - 1);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        logic [31:0] data;
        read_ok(c, pair_addr(p, REG_CNT_SIGNAL_LOST), data);
        tb_info($sformatf(
                "%s: CNT_SIGNAL_LOST %0d, %0d beats compared after the loss",
                e.label,
                data,
                e.beats_compared - beats_before[c][p]
                ));
        if (p == reset_pair && (c != reset_chip || dropout_to >= 0)) begin
          check(e.tag("loss"), data == 1, $sformatf(
                "%s: CNT_SIGNAL_LOST %0d, expected 1", e.label, data));
        end
        if (p != reset_pair) begin
          check(e.tag("other_pairs"),
                e.transitions.size() != 0 && e.transitions[$] == ST_DATA &&
                e.transition_frames[$] < reset_write_frame,
                $sformatf("%s: left DATA while another pair was lost", e.label));
        end
      end
    end
    check_decoder(data_symbols / 2);
  endtask
endclass

// Rate change under traffic: the master's transmitter and the slave's
// receiver on pair 0 change at one DATA symbol index, with the slave's sink
// held across the change so that the FIFO overruns
class mz_b2b_rate extends mz_b2b_startup;
  int new_bits = 5;
  int ahead = 200;
  int hold_before = 20;
  int hold_symbols = 40;

  function new(string name, mz_b2b_env env);
    super.new(name, env);
    void'($value$plusargs("NEW_BITS=%d", new_bits));
    budget += longint'(ahead + data_symbols) * TB_SLOTS;
  endfunction

  task body();
    logic [31:0] data;
    longint unsigned index;
    longint unsigned new_beats = 0;
    mz_b2b_end tx_end;
    mz_b2b_end rx_end;

    start_sequencers();
    wait_data(
        longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 + B2B_SEQ_SETTLE));
    if (!all_in(ST_DATA)) begin
      tb_info("the link never came up, so no rate is changed");
      report_startup();
      return;
    end
    frames(data_symbols / 2);

    // Stage the new rate on both ends and commit it at one index
    tx_end = env.ends[0][0];
    rx_end = env.ends[1][0];
    write_ok(0, pair_addr(0, REG_RATE), {21'h0, 3'(plan.rx_bits), 5'h0, 3'(new_bits)});
    write_ok(1, pair_addr(0, REG_RATE), {21'h0, 3'(new_bits), 5'h0, 3'(plan.rx_bits)});
    read_ok(0, pair_addr(0, REG_TX_DATA_INDEX), data);
    index = longint'(data) + ahead;
    tx_end.tx_rate_bits = new_bits;
    tx_end.tx_rate_index = longint'(index);
    rx_end.rx_rate_bits = new_bits;
    rx_end.rx_rate_index = longint'(index);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      write_ok(c, pair_addr(0, REG_COMMIT_INDEX), 32'(index));
      write_ok(c, pair_addr(0, REG_PAIR_CMD), 1 << CMD_COMMIT_AT_INDEX);
    end
    tb_info($sformatf("pair 0: %0d bits from DATA symbol %0d, master to slave", new_bits, index));

    // Hold the slave's sink across the change, past the FIFO depth
    frames(ahead - hold_before);
    env.rx_hold[1][0] = 1;
    frames(hold_symbols);
    env.rx_hold[1][0] = 0;
    frames(data_symbols);
    frames(B2B_TRACEBACK + 4);

    report_startup();
    foreach (rx_end.rx_beats[i]) if (rx_end.rx_beats[i].bits == new_bits) new_beats++;
    tb_info($sformatf(
            "%s: %0d beats with %0d bits, %0d dropped by the reference",
            rx_end.label,
            new_beats,
            new_bits,
            rx_end.drops
            ));
    check(rx_end.tag("rate"), new_beats > 0, $sformatf(
          "%s: no beat carries %0d bits", rx_end.label, new_bits));
    check(rx_end.tag("rate"), rx_end.drops > 0,
          "the held sink caused no overrun, so the test shows nothing");
    read_ok(1, pair_addr(0, REG_CNT_RX_OVERRUN), data);
    check(rx_end.tag("overrun"), data == rx_end.drops, $sformatf(
          "%s: CNT_RX_OVERRUN %0d, the reference dropped %0d", rx_end.label, data, rx_end.drops));
    check_decoder(data_symbols / 2);
  endtask
endclass

// Use case 1: four pairs at 128-PAM with every loop adapting, the strobes
// jittered by one cycle and the sink taking about 70 % of the cycles
class mz_b2b_uc1 extends mz_b2b_startup;
  longint unsigned run_symbols = B2B_UC1_CI_SYMBOLS;

  function new(string name, mz_b2b_env env);
    super.new(name, env);
    plan.rx_bits = 6;
    if ($test$plusargs("FULL")) run_symbols = B2B_UC1_SYMBOLS;
    void'($value$plusargs("UC1_SYMBOLS=%d", run_symbols));
    budget += longint'(run_symbols) * TB_SLOTS;
  endfunction

  // Work counters of every pair: the last pass, and the totals over a run.
  // The counters of a pass are loaded at the edge that ends slot 4, so the
  // four reads of one pair are made from slot 6 of one frame, and the chips
  // are read in parallel. Each read also takes the testbench's count of
  // updating passes up to the same pass.
  task read_totals(output longint unsigned prod[B2B_CHIPS][TB_PAIRS],
                   output longint unsigned upd[B2B_CHIPS][TB_PAIRS],
                   output longint unsigned frame[B2B_CHIPS][TB_PAIRS],
                   output longint unsigned updating[B2B_CHIPS][TB_PAIRS]);
    fork
      read_chip_totals(0, prod[0], upd[0], frame[0], updating[0]);
      read_chip_totals(1, prod[1], upd[1], frame[1], updating[1]);
    join
  endtask

  task read_chip_totals(
      int c, output longint unsigned prod[TB_PAIRS], output longint unsigned upd[TB_PAIRS],
      output longint unsigned frame[TB_PAIRS], output longint unsigned updating[TB_PAIRS]);
    logic [31:0] data;
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_b2b_end e = env.ends[c][p];
      bit last_updates;
      to_slot(B2B_UC1_READ_SLOT);
      frame[p] = env.frame;
      check("testbench", e.updating_passes(env.frame, updating[p], last_updates), $sformatf(
            "testbench: no count of updating passes of %s for frame %0d", e.label, env.frame));
      read_ok(c, pair_addr(p, REG_EC_PROD_TOTAL), data);
      prod[p] = data;
      read_ok(c, pair_addr(p, REG_EC_UPD_TOTAL), data);
      upd[p] = data;
      read_ok(c, pair_addr(p, REG_EC_PROD_LAST), data);
      check(e.tag("work_counters"), data == B2B_EC_PRODUCTS, $sformatf(
            "%s: EC_PROD_LAST %0d, expected %0d", e.label, data, B2B_EC_PRODUCTS));
      read_ok(c, pair_addr(p, REG_EC_UPD_LAST), data);
      check(e.tag("work_counters"), data == (last_updates ? B2B_EC_PRODUCTS : 0), $sformatf(
            "%s: EC_UPD_LAST %0d, expected %0d because the update conditions of the pass %s",
            e.label,
            data,
            last_updates ? B2B_EC_PRODUCTS : 0,
            last_updates ? "hold" : "do not hold"
            ));
      check(e.tag("uc1_updates"), data == B2B_EC_PRODUCTS, $sformatf(
            "%s: EC_UPD_LAST %0d, expected %0d", e.label, data, B2B_EC_PRODUCTS));
      check("testbench", env.frame == frame[p], $sformatf(
            "testbench: the counter reads of %s spread over two frames", e.label));
    end
  endtask

  task body();
    longint unsigned prod0[B2B_CHIPS][TB_PAIRS];
    longint unsigned upd0[B2B_CHIPS][TB_PAIRS];
    longint unsigned prod1[B2B_CHIPS][TB_PAIRS];
    longint unsigned upd1[B2B_CHIPS][TB_PAIRS];
    longint unsigned first[B2B_CHIPS][TB_PAIRS];
    longint unsigned last[B2B_CHIPS][TB_PAIRS];
    longint unsigned updating0[B2B_CHIPS][TB_PAIRS];
    longint unsigned updating1[B2B_CHIPS][TB_PAIRS];
    logic [31:0] data;

    tb_info($sformatf(
            "use case 1 over %0d DATA symbols (+FULL runs %0d)", run_symbols, B2B_UC1_SYMBOLS));
    start_sequencers();
    wait_data(
        longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 + B2B_SEQ_SETTLE));
    if (!all_in(ST_DATA)) begin
      tb_info("the link never came up, so use case 1 is not run");
      report_startup();
      return;
    end

    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.ends[c][p].start_mse();
    end
    read_totals(prod0, upd0, first, updating0);
    frames(run_symbols);
    read_totals(prod1, upd1, last, updating1);
    frames(B2B_TRACEBACK + 4);

    report_startup();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        longint unsigned products = (prod1[c][p] - prod0[c][p]) & 32'hFFFF_FFFF;
        longint unsigned updates = (upd1[c][p] - upd0[c][p]) & 32'hFFFF_FFFF;
        longint unsigned symbols = last[c][p] - first[c][p];
        longint unsigned updating = updating1[c][p] - updating0[c][p];
        longint unsigned expected = symbols * B2B_EC_PRODUCTS;
        tb_info($sformatf(
                "%s: %0d products and %0d updates over %0d symbols, %0d of them with the update conditions, slicer MSE %.2f dB, float model %.2f dB",
                e.label,
                products,
                updates,
                symbols,
                updating,
                e.mse_design_db(),
                e.mse_float_db()
                ));

        // Every pass counts its products, and its updates where the update conditions hold
        check(
            e.tag("work_counters"), products == expected, $sformatf(
            "%s: %0d products over %0d symbols, expected %0d", e.label, products, symbols, expected
            ));
        check(e.tag("work_counters"), updates == updating * B2B_EC_PRODUCTS, $sformatf(
              "%s: %0d updates, expected %0d for the %0d symbols whose update conditions hold",
              e.label,
              updates,
              updating * B2B_EC_PRODUCTS,
              updating
              ));

        // Use case 1 keeps every loop adapting through the run
        check(e.tag("uc1_updates"), updates == expected, $sformatf(
              "%s: %0d updates over %0d symbols, expected %0d", e.label, updates, symbols, expected
              ));

        foreach (B2B_UC1_COUNTERS[i]) begin
          read_ok(c, pair_addr(p, B2B_UC1_COUNTERS[i]), data);
          check(e.tag("converters"), data == 0, $sformatf(
                "%s: counter 0x%03h reads %0d, a converter sample was missed",
                e.label,
                B2B_UC1_COUNTERS[i],
                data
                ));
        end
        read_ok(c, pair_addr(p, REG_CNT_RX_OVERRUN), data);
        check(e.tag("overrun"), data == e.drops, $sformatf(
              "%s: CNT_RX_OVERRUN %0d, the reference dropped %0d", e.label, data, e.drops));
      end
    end
    check_decoder(int'(run_symbols / 2));
  endtask
endclass

// Use case 4: pair 3 changes rate, swaps its shaper bank and is reset while
// pairs 0 to 2 carry traffic, and a snapshot of slave pair 0 is read back
class mz_b2b_uc4 extends mz_b2b_startup;
  int changed_pair = 3;
  int snap_chip = 1;
  int snap_pair = 0;

  function new(string name, mz_b2b_env env);
    super.new(name, env);
    budget += longint'(2 * data_symbols + 4 * B2B_SEQ_LOS_COUNT) * TB_SLOTS;
  endfunction

  // Every word of the selected sets against the model's held values
  task read_snapshot(string when, output int differences);
    logic [31:0] data;
    mz_b2b_end e = env.ends[snap_chip][snap_pair];
    differences = 0;
    for (int j = 0; j < B2B_FFE_TAPS; j++) begin
      read_ok(snap_chip, pair_addr(snap_pair, WIN_FFE + 4 * j), data);
      if (int'(signed'(data[23:0])) != mz_model_rxd_ffe(e.model_pair, j)) differences++;
    end
    for (int k = 1; k <= B2B_DFE_TAPS; k++) begin
      read_ok(snap_chip, pair_addr(snap_pair, WIN_DFE + 4 * (k - 1)), data);
      if (int'(signed'(data[23:0])) != mz_model_rxd_dfe(e.model_pair, k)) differences++;
    end
    for (int q = 0; q < 2; q++) begin
      for (int k = 0; k < B2B_SNAP_EC_TAPS; k++) begin
        read_ok(snap_chip, pair_addr(snap_pair, WIN_EC + 4 * (B2B_EC_HALF * q + k)), data);
        if (int'(signed'(data[25:0])) != mz_model_ec_read(e.model_pair, q, k)) differences++;
      end
    end
    tb_info($sformatf(
            "%s: snapshot read %s, %0d words differ from the model", e.label, when, differences));
  endtask

  task body();
    logic [31:0] data;
    longint unsigned done_cycle;
    longint unsigned index;
    int differences;
    longint unsigned change_frame;
    mz_b2b_end snap_end;

    start_sequencers();
    wait_data(
        longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 + B2B_SEQ_SETTLE));
    if (!all_in(ST_DATA)) begin
      tb_info("the link never came up, so use case 4 is not run");
      report_startup();
      return;
    end
    frames(data_symbols / 2);
    change_frame = env.frame;

    // Change the rate of the master's transmitter and the slave's receiver
    write_ok(0, pair_addr(changed_pair, REG_RATE), {21'h0, 3'(plan.rx_bits), 5'h0, 3'(4)});
    write_ok(1, pair_addr(changed_pair, REG_RATE), {21'h0, 3'(4), 5'h0, 3'(plan.rx_bits)});
    read_ok(0, pair_addr(changed_pair, REG_TX_DATA_INDEX), data);
    index = longint'(data) + 100;
    for (int c = 0; c < B2B_CHIPS; c++) begin
      write_ok(c, pair_addr(changed_pair, REG_COMMIT_INDEX), 32'(index));
      write_ok(c, pair_addr(changed_pair, REG_PAIR_CMD), 1 << CMD_COMMIT_AT_INDEX);
    end
    tb_info($sformatf("pair %0d: 4 bits from DATA symbol %0d", changed_pair, index));
    frames(200);

    // Swap the master's shaper banks, which hold the same taps
    write_ok(0, pair_addr(changed_pair, REG_PAIR_CMD), 1 << CMD_SHP_SWAP);
    tb_info($sformatf("master pair %0d: shaper banks swapped", changed_pair));
    frames(100);

    // Hold a snapshot of slave pair 0 and read it twice, frames apart
    snap_end = env.ends[snap_chip][snap_pair];
    write_ok(snap_chip, pair_addr(snap_pair, REG_SNAP_SEL), 32'h7);
    to_slot(2);
    write_at(snap_chip, pair_addr(snap_pair, REG_PAIR_CMD), 1 << CMD_SNAP_REQ, done_cycle);
    snap_end.snap_select = B2B_SNAP_EC | B2B_SNAP_FFE | B2B_SNAP_DFE;
    snap_end.snap_first  = frame_of(done_cycle) + 1;
    snap_end.snap_last   = '1;
    frames(2);
    read_ok(snap_chip, pair_addr(snap_pair, REG_STATUS), data);
    check(snap_end.tag("snapshot"), data[STATUS_SNAP_IN_FORCE], $sformatf(
          "%s: SNAP_IN_FORCE clear two frames after SNAP_REQ", snap_end.label));
    read_snapshot("first", differences);
    check(snap_end.tag("model"), differences == 0, $sformatf(
          "%s: %0d snapshot words differ from the model", snap_end.label, differences));
    frames(20);
    read_snapshot("20 frames later", differences);
    check(
        snap_end.tag("model"), differences == 0, $sformatf(
        "%s: %0d snapshot words differ from the model after 20 frames", snap_end.label, differences
        ));
    to_slot(2);
    write_at(snap_chip, pair_addr(snap_pair, REG_PAIR_CMD), 1 << CMD_SNAP_RELEASE, done_cycle);
    snap_end.snap_last = frame_of(done_cycle);

    // Reset the slave's pair, which trains again in the background
    write_at(1, pair_addr(changed_pair, REG_PAIR_CMD), 1 << CMD_RESET, done_cycle);
    env.ends[1][changed_pair].pair_reset(frame_of(done_cycle));
    tb_info($sformatf("slave pair %0d: reset in frame %0d", changed_pair, frame_of(done_cycle)));
    frames(3);
    reload_shaper(1, changed_pair);
    frames(data_symbols);
    frames(B2B_TRACEBACK + 4);

    report_startup();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        if (p == changed_pair) continue;
        check(e.tag("other_pairs"),
              e.design_state == ST_DATA && e.transitions.size() != 0 &&
                e.transition_frames[$] < change_frame,
              $sformatf("%s: left DATA while pair %0d changed", e.label, changed_pair));
      end
    end
    check_decoder(data_symbols);
  endtask
endclass
