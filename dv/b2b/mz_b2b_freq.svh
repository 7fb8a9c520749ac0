// Clock offset tests

localparam int B2B_FREQ_DATA_SYMBOLS = 2000;
localparam int B2B_FREQ_LATE = 400;
localparam int B2B_FREQ_REF_PAIR = 0;
// The PLL's error must reach its locked value within 5 % and a few words
localparam real B2B_PLL_TOLERANCE = 0.05;
localparam real B2B_PLL_SLACK = 50.0;

// Short loop at 3 bits to DATA through the slave's PLL with its clock offset.
// The preferred reference pair, slave pair 0, can start late or stay in reset,
// and both ends of that pair then start with it or not at all.
class mz_b2b_freq extends mz_b2b_startup;
  bit ref_late;
  bit ref_in_reset;
  int late_frames = B2B_FREQ_LATE;
  longint unsigned release_frame;
  bit resetting;

  function new(string name, mz_b2b_env env, bit ref_late, bit ref_in_reset);
    super.new(name, env);
    this.ref_late = ref_late;
    this.ref_in_reset = ref_in_reset;
    data_symbols = B2B_FREQ_DATA_SYMBOLS;
    void'($value$plusargs("DATA_SYMBOLS=%d", data_symbols));
    void'($value$plusargs("REF_LATE=%d", late_frames));
    budget = longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 + late_frames +
                      B2B_SEQ_SETTLE + data_symbols + 400) * TB_SLOTS;
  endfunction

  // Keep a pair in reset with a RESET write in every frame in which it runs
  task hold_in_reset(int c, int p, longint unsigned last_frame);
    longint unsigned done_cycle;
    longint unsigned written;
    mz_b2b_end e = env.ends[c][p];
    resetting = 1;
    while (last_frame == 0 || env.frame < last_frame) begin
      to_slot(2);
      write_at(c, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, done_cycle);
      written = frame_of(done_cycle);
      e.pair_reset(written);
      while (env.frame < written + 2) frames(1);
    end
    resetting = 0;
  endtask

  task release_reference();
    frames(late_frames);
    while (resetting) frames(1);
    release_frame = env.frame;
    tb_info($sformatf("pair %0d of both chips starts at frame %0d", B2B_FREQ_REF_PAIR, release_frame
            ));
    reload_shaper(B2B_SLAVE, B2B_FREQ_REF_PAIR);
    to_slot(1);
    fork
      enable_pair(0, B2B_FREQ_REF_PAIR);
      enable_pair(B2B_SLAVE, B2B_FREQ_REF_PAIR);
    join
    for (int c = 0; c < B2B_CHIPS; c++) held[c][B2B_FREQ_REF_PAIR] = 0;
  endtask

  // Locked PLL error for the offset, from the PLL of the receiver specification
  function real locked_error();
    real rho = env.ppm * 1e-6;
    return rho / (1.0 + rho) * 65536.0 * real'(1 << env.pll_shift);
  endfunction

  // Reference and hold that the slave's PLL took in each frame, against the
  // CHIP_CTRL rules: hold low over the data run, and the pair expected last
  function void check_reference(int final_pair);
    int moves = 0;
    int low_frames = 0;
    int wrong = 0;
    bit slave_seen = 0;
    longint unsigned first_data = data_frame - env.pll_first_frame;

    // Count from the first hold, when the chip is a slave with pair 0 unusable
    for (int i = 1; i < env.pll_ref.size(); i++) begin
      if (env.pll_ref[i] != env.pll_ref[i-1]) moves++;
      if (!env.pll_hold[i]) low_frames++;
      if (env.pll_hold[i]) slave_seen = 1;
      if (ref_in_reset && slave_seen && !env.pll_hold[i] &&
          env.pll_ref[i] == B2B_FREQ_REF_PAIR) begin
        wrong++;
      end
      if (i >= int'(first_data) && env.pll_hold[i]) wrong++;
    end
    tb_info($sformatf(
            "slave chip: reference moved %0d times, hold low in %0d of %0d frames, pair %0d at the end",
            moves,
            low_frames,
            env.pll_ref.size(),
            env.pll_ref.size() != 0 ? env.pll_ref[$] : -1
            ));
    check("reference", env.pll_ref.size() != 0 && env.pll_ref[$] == final_pair && wrong == 0,
          $sformatf(
          "slave chip: reference %0d at the end, expected %0d, and %0d frames with hold high in DATA or the held pair in use",
          env.pll_ref.size() != 0 ? env.pll_ref[$] : -1,
          final_pair,
          wrong
          ));
    if (ref_late) begin
      check("reference", moves >= 2, $sformatf(
            "slave chip: the reference moved %0d times, so it never left and came back to pair %0d",
            moves,
            B2B_FREQ_REF_PAIR
            ));
    end
  endfunction

  function void check_pll();
    real error = mz_b2b_pll_error(B2B_SLAVE);
    real expected = locked_error();
    real limit = B2B_PLL_TOLERANCE * (expected < 0.0 ? -expected : expected) + B2B_PLL_SLACK;
    real miss = error - expected;
    if (miss < 0.0) miss = -miss;
    tb_info($sformatf(
            "slave PLL: error %.0f words, locked value %.0f for %.1f ppm, limit %.0f",
            error,
            expected,
            env.ppm,
            limit
            ));
    check("pll", miss <= limit, $sformatf(
          "slave PLL: error %.0f words, %.0f from its locked value %.0f", error, miss, expected));
  endfunction

  // I of every running pair, zero off the reference that each chip shows
  task check_integrators();
    logic [31:0] status;
    logic [31:0] data;
    for (int c = 0; c < B2B_CHIPS; c++) begin
      read_ok(c, REG_CHIP_STATUS, status);
      for (int p = 0; p < TB_PAIRS; p++) begin
        if (held[c][p]) continue;
        read_ok(c, pair_addr(p, REG_RX_TIMING_INT), data);
        tb_info($sformatf(
                "%s: RX_TIMING_INT %0d%s",
                env.ends[c][p].label,
                $signed(
                    data
                ),
                p == int'(status[1:0]) ? ", the reference" : ""
                ));
        if (p != int'(status[1:0])) begin
          check(env.ends[c][p].tag("integrator"), data == 0, $sformatf(
                "%s: RX_TIMING_INT %0d off the reference, expected 0",
                env.ends[c][p].label,
                $signed(
                    data
                )
                ));
        end
      end
    end
  endtask

  // Peak-to-peak movement of every slave pair's word over the data run
  function void report_wander();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        longint unwrapped = 0;
        longint low = 0;
        longint high = 0;
        int wraps = 0;
        if (held[c][p] || e.phases.size() == 0) continue;
        for (int i = 1; i < e.phases.size(); i++) begin
          int step = int'(signed'(16'(e.phases[i] - e.phases[i-1])));
          unwrapped += longint'(step);
          if (unwrapped < low) low = unwrapped;
          if (unwrapped > high) high = unwrapped;
          if (e.phases[i] - e.phases[i-1] != step) wraps++;
        end
        tb_info($sformatf(
                "%s: phase word %0d at the end, wander %0d peak to peak over %0d DATA symbols, %0d wraps",
                e.label,
                e.phases[$],
                high - low,
                e.phases.size(),
                wraps
                ));
      end
    end
  endfunction

  task body();
    int final_pair = ref_in_reset ? 1 : B2B_FREQ_REF_PAIR;

    // Hold pair 0 of both chips back, the slave's in reset
    if (ref_late || ref_in_reset) begin
      for (int c = 0; c < B2B_CHIPS; c++) held[c][B2B_FREQ_REF_PAIR] = 1;
    end
    start_sequencers();
    if (ref_late || ref_in_reset) begin
      fork
        hold_in_reset(B2B_SLAVE, B2B_FREQ_REF_PAIR, ref_in_reset ? 0 : env.frame + late_frames);
      join_none
    end
    if (ref_late) release_reference();

    wait_data(
        longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 + B2B_SEQ_SETTLE));
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.ends[c][p].phase_on = !held[c][p];
    end
    tb_info($sformatf(
            "DATA at %0d bits, %0d symbols with the slave clock at %.1f ppm",
            plan.rx_bits,
            data_symbols,
            env.ppm
            ));
    frames(data_symbols);
    frames(B2B_TRACEBACK + 4);

    report_startup();
    report_wander();
    check_export_counts();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        if (held[c][p] || e.model_pair < 0) continue;
        tb_info($sformatf(
                "%s: %0d beats compared with the model's decoder, %0d wrong",
                e.label,
                e.beats_compared,
                e.beat_errors
                ));
        check(e.tag("beats"), e.beats_compared >= data_symbols / 2, $sformatf(
              "%s: only %0d beats compared with the model's decoder, at least %0d expected",
              e.label,
              e.beats_compared,
              data_symbols / 2
              ));
        check(e.tag("model"), e.beat_errors == 0, $sformatf(
              "%s: %0d decoded beats differ from the model's decoder", e.label, e.beat_errors));
      end
    end
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        if (!held[c][p]) check_payload(c, p, B2B_PAYLOAD_SETTLE);
      end
    end
    check_reference(final_pair);
    check_pll();
    check_integrators();
  endtask
endclass
