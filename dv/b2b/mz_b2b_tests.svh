// Back-to-back tests

localparam int B2B_WANDER_LIMIT = 4096;
localparam int B2B_SETTLE_SYMBOLS = 500;
localparam int B2B_PAYLOAD_SETTLE = 100;
localparam int B2B_TRAIN_ERLE_DROP_DB = 1;
localparam real B2B_POWER_FALL = 0.5;
localparam real B2B_B1_TOLERANCE = 0.02;

// Loop settings of the test loop specification
function automatic b2b_plan_t b2b_default_plan(string loop, bit with_next, int rx_bits);
  b2b_plan_t plan;
  plan.loop = loop;
  plan.channel = loop;
  plan.with_next = with_next;
  plan.gain = loop == "long" ? 'h4000 : 'h2000;
  plan.rx_bits = rx_bits;
  plan.quiet = 50;
  plan.seg2 = 1000;
  plan.seg3 = 6000;
  plan.seg4 = 6000;
  plan.seg5 = 3000;
  plan.hold = 200;
  plan.guard = 64;
  plan.ffe_start = 256;
  // The float model alone needs these steps to settle within the shortened
  // segments, because the weaker loops give the equalizer smaller inputs
  plan.ffe_mu = loop == "short" ? 6 : 2;
  plan.dfe_mu = 8;
  void'($value$plusargs("SEG2=%d", plan.seg2));
  void'($value$plusargs("SEG3=%d", plan.seg3));
  void'($value$plusargs("SEG4=%d", plan.seg4));
  void'($value$plusargs("SEG5=%d", plan.seg5));
  return plan;
endfunction

function automatic longint unsigned b2b_plan_frames(b2b_plan_t plan);
  return longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 + plan.hold) + 600;
endfunction

// Data-mode acceptance with NEXT, and the phase wander over the data run
class mz_b2b_data extends mz_b2b_test;
  int data_symbols = 3000;

  function new(string name, mz_b2b_env env, string loop, int rx_bits);
    super.new(name, env);
    plan = b2b_default_plan(loop, 1, rx_bits);
    void'($value$plusargs("DATA_SYMBOLS=%d", data_symbols));
    budget = (b2b_plan_frames(plan) + data_symbols + B2B_SETTLE_SYMBOLS + 200) * TB_SLOTS;
  endfunction

  task body();
    real erle[B2B_CHIPS][TB_PAIRS];
    logic [31:0] data;

    bring_up_training();
    report_training_erle(erle);
    frames(plan.seg5);
    bring_up_data();
    tb_info($sformatf(
            "%s loop: DATA at %0d bits, %0d symbols measured after %0d",
            plan.loop,
            plan.rx_bits,
            data_symbols,
            B2B_SETTLE_SYMBOLS
            ));

    frames(B2B_SETTLE_SYMBOLS);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        env.ends[c][p].start_mse();
        env.ends[c][p].phase_on = 1;
      end
    end
    frames(data_symbols);
    check_mse("DATA");
    check_wander(B2B_WANDER_LIMIT);
    frames(B2B_TRACEBACK + 4);

    check_decoder(data_symbols);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        check_payload(c, p, B2B_PAYLOAD_SETTLE);
        read_ok(c, pair_addr(p, REG_CNT_RX_OVERRUN), data);
        check(env.ends[c][p].tag("overrun"), data == 0 && env.ends[c][p].drops == 0, $sformatf(
              "%s: CNT_RX_OVERRUN %0d, %0d beats dropped by the reference, both expected 0",
              env.ends[c][p].label,
              data,
              env.ends[c][p].drops
              ));
      end
    end
  endtask
endclass

// Large first postcursor, with b_1 and the MSE monitor against the float model
class mz_b2b_postcursor extends mz_b2b_test;
  function new(string name, mz_b2b_env env);
    super.new(name, env);
    plan = b2b_default_plan("short", 1, 3);
    plan.channel = "postcursor";
    budget = (b2b_plan_frames(plan) + 400) * TB_SLOTS;
  endfunction

  // First postcursor of the channel, relative to the cursor at the peak
  function real channel_b1();
    int values[$];
    int peak = 0;
    real best = 0.0;
    real sum;
    read_case({B2B_CASES, "/postcursor/channel.mem"}, values);
    for (int step = 3 * 64; step + 256 < values.size(); step++) begin
      sum = 0.0;
      for (int i = 0; i < 4; i++) sum += values[step-64*i];
      if (sum > best) begin
        best = sum;
        peak = step;
      end
    end
    if (best == 0.0) return 0.0;
    sum = 0.0;
    for (int i = 0; i < 4; i++) sum += values[peak+256-64*i];
    return sum / best;
  endfunction

  task body();
    real erle[B2B_CHIPS][TB_PAIRS];
    logic [31:0] data;
    real channel = channel_b1();

    bring_up_training();
    report_training_erle(erle);
    frames(plan.seg5 - window(plan.seg5) / 2);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.ends[c][p].start_mse();
    end
    frames(window(plan.seg5) / 2);
    check_mse("DUPLEX_TRAIN");

    // Read in DFE_EXPORT, where the feedback taps hold, so that the reads see one set
    commit_both(ST_DFE_EXPORT, ST_DFE_EXPORT);
    frames(2);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        real b1;
        real model = mz_b2b_float_dfe(c, p, 1);
        real monitor;
        read_ok(c, pair_addr(p, WIN_DFE), data);
        b1 = real'(int'(signed'(data[23:0]))) / B2B_DFE_ONE;

        // Compare exactly where the fixed-point model runs, else with the float model
        if (e.model_pair >= 0) begin
          int exact = mz_model_rxd_dfe(e.model_pair, 1);
          tb_info($sformatf(
                  "%s: b_1 %.4f, fixed-point model %.4f, channel %.4f",
                  e.label,
                  b1,
                  real'(exact) / B2B_DFE_ONE,
                  channel
                  ));
          check(e.tag("model"), int'(signed'(data[23:0])) == exact, $sformatf(
                "%s: b_1 reads %0d, the fixed-point model gives %0d",
                e.label,
                int'(signed'(data[23:0])),
                exact
                ));
        end else begin
          tb_info($sformatf(
                  "%s: b_1 %.4f, float model %.4f, channel %.4f", e.label, b1, model, channel));
          check(
              e.tag("float_b1"), b1 - model <= B2B_B1_TOLERANCE && model - b1 <= B2B_B1_TOLERANCE,
              $sformatf(
              "%s: b_1 %.4f, float model %.4f, tolerance %.2f", e.label, b1, model, B2B_B1_TOLERANCE
              ));
        end

        read_ok(c, pair_addr(p, REG_MON_PWR_E), data);
        monitor = real'(data) / B2B_MON_ONE;
        tb_info($sformatf(
                "%s: MON_PWR_E %.3f dB, float model %.3f dB",
                e.label,
                b2b_db(
                    monitor
                ),
                b2b_db(
                    e.mon_float
                )
                ));
        check(e.tag("float_mon"), b2b_db(monitor) - b2b_db(e.mon_float
              ) <= B2B_MSE_TOLERANCE_DB && b2b_db(e.mon_float) - b2b_db(monitor
              ) <= B2B_MSE_TOLERANCE_DB, $sformatf(
              "%s: MON_PWR_E %.2f dB, float model %.2f dB, tolerance %.1f dB",
              e.label,
              b2b_db(
                  monitor
              ),
              b2b_db(
                  e.mon_float
              ),
              B2B_MSE_TOLERANCE_DB
              ));
      end
    end
  endtask
endclass

// Full-duplex training: ERLE and MSE, and the far-end power at the slicer
class mz_b2b_duplex extends mz_b2b_test;
  function new(string name, mz_b2b_env env, string loop);
    super.new(name, env);
    plan   = b2b_default_plan(loop, 0, 3);
    budget = (b2b_plan_frames(plan) + 200) * TB_SLOTS;
  endfunction

  task body();
    real erle[B2B_CHIPS][TB_PAIRS];

    bring_up_training();
    report_training_erle(erle);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.ends[c][p].power_on = 1;
    end
    frames(plan.seg5 - window(plan.seg5));
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        env.ends[c][p].start_erle();
        env.ends[c][p].start_mse();
      end
    end
    frames(window(plan.seg5));
    check_mse("DUPLEX_TRAIN");

    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        real duplex = e.erle_db();
        string line = "";
        real first;
        real lowest;

        tb_info($sformatf(
                "%s: full-duplex ERLE %.2f dB, %.2f dB at the end of echo training",
                e.label,
                duplex,
                erle[c][p]
                ));
        if (e.model_pair >= 0) begin
          real model = e.model_erle_db();
          tb_info($sformatf("%s: full-duplex ERLE of the fixed-point model %.2f dB", e.label, model
                  ));
          check(e.tag("model"),
                duplex - model <= B2B_ERLE_TOLERANCE_DB && model - duplex <= B2B_ERLE_TOLERANCE_DB,
                $sformatf(
                "%s: full-duplex ERLE %.2f dB, the model gives %.2f dB", e.label, duplex, model));
        end
        check(e.tag("erle_window"), duplex > B2B_NO_ERLE_DB && erle[c][p] > B2B_NO_ERLE_DB,
              $sformatf("%s: no training or full-duplex ERLE measured", e.label));
        check(e.tag("duplex_erle"), duplex >= erle[c][p] - B2B_TRAIN_ERLE_DROP_DB, $sformatf(
              "%s: full-duplex ERLE %.2f dB fell more than %0d dB below the training ERLE %.2f dB",
              e.label,
              duplex,
              B2B_TRAIN_ERLE_DROP_DB,
              erle[c][p]
              ));

        check(e.tag("power_window"), e.power_windows.size() >= 2, $sformatf(
              "%s: %0d slicer power windows", e.label, e.power_windows.size()));
        if (e.power_windows.size() < 2) continue;
        first  = e.power_windows[0];
        lowest = first;
        foreach (e.power_windows[i]) begin
          line = {line, $sformatf(" %.2f", b2b_db(e.power_windows[i]))};
          if (e.power_windows[i] < lowest) lowest = e.power_windows[i];
        end
        tb_info($sformatf(
                "%s: slicer input power per %0d symbols (dB):%s", e.label, e.power_window, line));
        check(e.tag("slicer_power"), first > 0.0 && lowest >= B2B_POWER_FALL * first, $sformatf(
              "%s: slicer input power fell from %.2f dB to %.2f dB in DUPLEX_TRAIN",
              e.label,
              b2b_db(
                  first
              ),
              b2b_db(
                  lowest
              )
              ));
      end
    end
  endtask
endclass

// Receive backpressure below and past the FIFO depth
class mz_b2b_backpressure extends mz_b2b_test;
  int long_hold = 40;

  function new(string name, mz_b2b_env env);
    super.new(name, env);
    plan   = b2b_default_plan("short", 1, 3);
    budget = (b2b_plan_frames(plan) + 1000) * TB_SLOTS;
  endfunction

  // Release after the entry slot, not at the boundary, so that the hold
  // spans one beat entry per symbol held
  task hold_sink(int symbols);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.rx_hold[c][p] = 1;
    end
    frames(symbols);
    to_slot(B2B_BEAT_ENTRY_SLOT + 1);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) env.rx_hold[c][p] = 0;
    end
  endtask

  task body();
    real erle[B2B_CHIPS][TB_PAIRS];
    logic [31:0] data;
    longint unsigned drops_before[B2B_CHIPS][TB_PAIRS];

    bring_up_training();
    report_training_erle(erle);
    frames(plan.seg5);
    bring_up_data();
    frames(200);

    // Fill the FIFO to its depth from empty: 16 entries with the sink held,
    // starting just after an entry slot
    for (int c = 0; c < B2B_CHIPS; c++) env.payload[c].rx_ready_percent = 100;
    frames(4);
    to_slot(B2B_BEAT_ENTRY_SLOT + 1);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        check("testbench", env.ends[c][p].model_pair < 0 || env.ends[c][p].fifo_level == 0,
              $sformatf(
              "testbench: %s receive FIFO reference holds %0d beats before the hold",
              env.ends[c][p].label,
              env.ends[c][p].fifo_level
              ));
        env.ends[c][p].max_level = 0;
      end
    end
    tb_info($sformatf("sink held for %0d symbols", B2B_RX_FIFO_DEPTH));
    hold_sink(B2B_RX_FIFO_DEPTH);
    for (int c = 0; c < B2B_CHIPS; c++) env.payload[c].rx_ready_percent = 70;
    frames(100);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        drops_before[c][p] = e.drops;
        if (e.model_pair < 0) continue;
        tb_info($sformatf("%s: receive FIFO reference reached %0d beats", e.label, e.max_level));
        check(e.tag("backpressure"), e.max_level == B2B_RX_FIFO_DEPTH, $sformatf(
              "%s: the receive FIFO reference reached %0d beats, not %0d",
              e.label,
              e.max_level,
              B2B_RX_FIFO_DEPTH
              ));
      end
    end

    // Hold past the depth, where every beat that finds the FIFO full is counted
    tb_info($sformatf("sink held for %0d symbols", long_hold));
    hold_sink(long_hold);
    frames(100);
    check_decoder(200);

    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        read_ok(c, pair_addr(p, REG_CNT_RX_OVERRUN), data);
        tb_info($sformatf(
                "%s: CNT_RX_OVERRUN %0d, reference %0d (%0d after the hold to the depth)",
                e.label,
                data,
                e.drops,
                drops_before[c][p]
                ));
        if (e.model_pair < 0) continue;
        check(e.tag("backpressure"), drops_before[c][p] == 0, $sformatf(
              "%s: %0d beats dropped with the sink held for %0d",
              e.label,
              drops_before[c][p],
              B2B_RX_FIFO_DEPTH
              ));
        check(e.tag("backpressure"), e.drops >= long_hold - B2B_RX_FIFO_DEPTH - 2, $sformatf(
              "%s: %0d beats dropped with the sink held for %0d", e.label, e.drops, long_hold));
        check(e.tag("overrun"), data == e.drops, $sformatf(
              "%s: CNT_RX_OVERRUN %0d, the reference drops %0d", e.label, data, e.drops));
        read_ok(c, pair_addr(p, REG_IRQ_STATUS), data);
        check(e.tag("irq"), data[IRQ_RX_OVERRUN], $sformatf(
              "%s: IRQ_STATUS.RX_OVERRUN clear after overruns", e.label));
      end
    end
  endtask
endclass

function automatic mz_b2b_test mz_b2b_make_test(string name, mz_b2b_env env);
  mz_b2b_data data;
  mz_b2b_postcursor postcursor;
  mz_b2b_duplex duplex;
  mz_b2b_backpressure backpressure;
  mz_b2b_startup startup;
  mz_b2b_loss loss;
  mz_b2b_freq freq;
  mz_b2b_rate rate;
  mz_b2b_uc1 uc1;
  mz_b2b_uc4 uc4;
  mz_b2b_marker marker;
  if (name == "b2b_startup" || name.substr(0, 6) == "b2b_l1_") begin
    startup = new(name, env);
    return startup;
  end
  if (name == "b2b_los_master" || name == "b2b_los_slave") begin
    loss = new(name, env, name == "b2b_los_slave");
    return loss;
  end
  if (name.substr(0, 10) == "b2b_marker_") begin
    marker = new(name, env);
    return marker;
  end
  if (name.substr(0, 8) == "b2b_freq_") begin
    freq = new(name, env, name == "b2b_freq_ref_late", name == "b2b_freq_ref_reset");
    return freq;
  end
  if (name == "b2b_los_master_late" || name == "b2b_los_slave_late") begin
    loss = new(name, env, name == "b2b_los_slave_late", B2B_LOS_LATE);
    return loss;
  end
  if (name == "b2b_dropout_to_slave" || name == "b2b_dropout_to_master") begin
    loss =
        new(name, env, name == "b2b_dropout_to_master", 0, name == "b2b_dropout_to_master" ? 0 : 1);
    return loss;
  end
  if (name == "b2b_l2_rate") begin
    rate = new(name, env);
    return rate;
  end
  if (name == "b2b_uc4") begin
    uc4 = new(name, env);
    return uc4;
  end
  if (name == "b2b_uc1") begin
    uc1 = new(name, env);
    return uc1;
  end
  case (name)
    "b2b_data_short": begin
      data = new(name, env, "short", 3);
      return data;
    end
    "b2b_data_medium": begin
      data = new(name, env, "medium", 3);
      return data;
    end
    "b2b_data_long": begin
      data = new(name, env, "long", 3);
      return data;
    end
    "b2b_postcursor": begin
      postcursor = new(name, env);
      return postcursor;
    end
    "b2b_duplex_short": begin
      duplex = new(name, env, "short");
      return duplex;
    end
    "b2b_duplex_medium": begin
      duplex = new(name, env, "medium");
      return duplex;
    end
    "b2b_duplex_long": begin
      duplex = new(name, env, "long");
      return duplex;
    end
    "b2b_rx_backpressure": begin
      backpressure = new(name, env);
      return backpressure;
    end
    default: return null;
  endcase
endfunction
