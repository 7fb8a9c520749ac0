// Echo canceller and step control tests

localparam string CASES_DIR = "dv/tests/cases";
localparam int EC_PASS_COUNT = 768;
localparam int EC_HOLD = 384;
localparam int ERLE_TARGET_CENTI_DB = 5500;
localparam int ERLE_FINAL_WINDOWS = 5;
localparam int NLMS_EPS_MAX = 65535;
localparam int NLMS_LEAK_MAX = 8;
localparam longint NLMS_RECIP_ACCURACY = 1 << 18;

// Gear settings of the loop tests, tuned on the model
localparam int LOOP_MU_GEAR[NLMS_GEARS] = '{43690, 21845, 10923, 2731};
localparam int LOOP_GEAR_LEN[NLMS_GEAR_LENS] = '{4096, 4096, 8192};

virtual class mz_tb_ec_test extends mz_tb_test;
  longint unsigned state_frame[TB_PAIRS];
  string shaper_case = "shaper_kaiser.mem";

  function new(string name, mz_tb_env env);
    super.new(name, env);
  endfunction

  // ADC strobes on a grid that never reaches slot 47, so the FIFO start is certain
  task place_adc(int p, int phase);
    longint base = longint'(env.frame0_cycle) + phase;
    longint now = longint'(env.cycle);
    longint first = base + ((now + 2 - base + 23) / 24) * 24;
    env.strobes.adc[p].place(now, first);
  endtask

  // The echo channel drives the ADC from the first strobe, so the DC estimate
  // never sees the default ADC ramp
  task ec_start(string loop, bit noise = 1);
    for (int p = 0; p < TB_PAIRS; p++) begin
      void'(env.strobes.channel[p].load({CASES_DIR, "/echo_", loop, ".mem"}));
      env.strobes.channel[p].set_noise(noise ? CHANNEL_NOISE_SD : 0, int'(seed_base()) + 7919 * p);
    end
    start();
    for (int p = 0; p < TB_PAIRS; p++) place_adc(p, urand_range(1, 21));
  endtask

  function int unsigned seed_base();
    return $urandom();
  endfunction

  // Read a generated table of the loop tests
  function void read_case(string name, output int values[$]);
    int fd = $fopen({CASES_DIR, "/", name}, "r");
    string line;
    int value;
    values.delete();
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s/%s", CASES_DIR, name));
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

  // The test shaper in both banks
  task load_test_shaper(int p);
    int values[$];
    int taps[SHP_WORDS];
    read_case(shaper_case, values);
    if (values.size() != SHP_WORDS) begin
      tb_error($sformatf("%s holds %0d taps", shaper_case, values.size()));
      return;
    end
    foreach (taps[j]) taps[j] = values[j];
    load_shaper(p, taps, taps);
  endtask

  // Echo channel, receiver gain and step settings of one pair
  task configure(int p, int gain, int eps = NLMS_EPS_RESET);
    load_test_shaper(p);
    write_ok(pair_addr(p, REG_RX_GAIN), 32'(gain));
    write_ok(pair_addr(p, REG_NLMS_LEAK), NLMS_LEAK_MAX);
    write_ok(pair_addr(p, REG_NLMS_EPS), 32'(eps));
    for (int i = 0; i < NLMS_GEARS; i++) begin
      write_ok(pair_addr(p, REG_NLMS_MU_GEAR0 + 4 * i), 32'(LOOP_MU_GEAR[i]));
    end
    for (int i = 0; i < NLMS_GEAR_LENS; i++) begin
      write_ok(pair_addr(p, REG_NLMS_GEAR_LEN0 + 4 * i), 32'(LOOP_GEAR_LEN[i]));
    end

    // Segment guards also hold the loops in manual states, and these tests plan
    // their updates from the 384-symbol hold alone
    write_ok(pair_addr(p, REG_SEQ_GUARD), 0);
  endtask

  // Manual state change of several pairs at one boundary
  task enter_all(int state, int count = TB_PAIRS);
    for (int p = 0; p < count; p++) set_mode(p, state);
    for (int p = 0; p < count; p++) commit(p);
    frames(2);
    for (int p = 0; p < count; p++) begin
      state_frame[p] = env.pairs[p].state_since;
      check(env.pairs[p].state_act == state, $sformatf(
            "testbench: pair %0d not in state %0d after the commit", p, state));
    end
  endtask

  // Registers that the scoreboard checks against the model
  task poll(int p);
    logic [31:0] data;
    int unsigned offsets[] = '{
        REG_NLMS_P,
        REG_NLMS_G,
        REG_EC_PROD_LAST,
        REG_EC_UPD_LAST,
        REG_EC_PROD_TOTAL,
        REG_EC_UPD_TOTAL,
        REG_EC_STATUS,
        REG_CNT_EC_ACC_SAT,
        REG_CNT_EC_COEF_SAT
    };
    foreach (offsets[i]) read_ok(pair_addr(p, offsets[i]), data);
  endtask

  task run_polled(longint unsigned symbols, int every, int count = TB_PAIRS);
    longint unsigned last = env.frame + symbols;
    while (env.frame < last) begin
      frames(every);
      for (int p = 0; p < count; p++) poll(p);
    end
  endtask

  // Read with the frame and slot in which it completed
  task read_at(logic [15:0] addr, output logic [31:0] data, output longint unsigned frame,
               output int slot);
    mz_tb_apb_req req = make_req(0, addr, '0, 4'h0, -1);
    xfer(req);
    if (req.err) tb_error($sformatf("read of 0x%04h completed with PSLVERR", addr));
    data  = req.rdata;
    frame = env.frame_of(req.done_cycle);
    slot  = env.slot_of(req.done_cycle);
  endtask

  // The scoreboard must have compared every pass of the run
  function void check_compared(int p, longint unsigned passes);
    mz_tb_rx_ref rx = env.pairs[p].rx;
    for (int s = 0; s < STREAMS; s++) begin
      if (rx.compared[s] + BACKLOG_LIMIT < passes) begin
        tb_error($sformatf(
                 "pair %0d: only %0d %s values compared over %0d passes",
                 p,
                 rx.compared[s],
                 rx.stream_name[s],
                 passes
                 ));
      end
    end
  endfunction

  // Updates of each pass against the update conditions: a pass after training
  // starts in frame start updates once F has reached 384, until the state ends
  function int planned_updates(longint unsigned pass, longint unsigned start[$],
                               longint unsigned stop[$]);
    foreach (start[i]) begin
      if (pass >= start[i] + EC_HOLD + 1 && pass <= stop[i]) return EC_PASS_COUNT;
    end
    return 0;
  endfunction

  function void check_updates(int p, longint unsigned first, longint unsigned last,
                              longint unsigned start[$], longint unsigned stop[$]);
    mz_tb_rx_ref rx = env.pairs[p].rx;
    longint unsigned checked = 0;
    for (longint unsigned pass = first; pass <= last; pass++) begin
      int planned = planned_updates(pass, start, stop);
      if (!rx.obs_updates.exists(pass)) begin
        tb_error($sformatf("pair %0d: no count pulse of pass %0d", p, pass));
        continue;
      end
      checked++;
      if (rx.obs_updates[pass] != planned || rx.obs_products[pass] != EC_PASS_COUNT) begin
        tb_error($sformatf(
                 "pair %0d pass %0d: %0d products and %0d updates, the update conditions give %0d and %0d",
                 p,
                 pass,
                 rx.obs_products[pass],
                 rx.obs_updates[pass],
                 EC_PASS_COUNT,
                 planned
                 ));
      end
    end
    tb_info($sformatf(
            "pair %0d: passes %0d to %0d checked against the update conditions", p, first, last));
  endfunction
endclass

// ERLE on one test loop, all four pairs in ECHO_TRAIN. With clipping set the
// shaper has unit DC gain, so the DAC saturates on training symbols and the
// test shows the target met through the clipped samples.
class mz_tb_ec_erle extends mz_tb_ec_test;
  string loop;
  int gain;
  longint unsigned symbols = 30000;
  bit clipping;

  function new(string name, mz_tb_env env, string loop, int gain);
    super.new(name, env);
    this.loop = loop;
    this.gain = gain;
    void'($value$plusargs("SYMBOLS=%d", symbols));
    budget = (symbols + 400) * TB_SLOTS + 400000;
  endfunction

  task body();
    ec_start(loop);
    for (int p = 0; p < TB_PAIRS; p++) configure(p, gain);
    enter_all(ST_ECHO_TRAIN);
    for (int p = 0; p < TB_PAIRS; p++) env.pairs[p].rx.erle_start();
    tb_info($sformatf(
            "%s loop: ECHO_TRAIN from frame %0d for %0d symbols", loop, state_frame[0], symbols));
    run_polled(symbols, 300);

    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rx_ref rx = env.pairs[p].rx;
      real final_db = rx.erle_last(ERLE_FINAL_WINDOWS);
      int first = -1;
      string line = "";
      foreach (rx.erle_db[i]) begin
        if (first < 0 && rx.erle_db[i] >= ERLE_TARGET_CENTI_DB / 100.0) first = i;
        line = {line, $sformatf(" %.1f", rx.erle_db[i])};
      end
      tb_info($sformatf("pair %0d ERLE per 1,000 symbols:%s", p, line));
      tb_info($sformatf(
              "pair %0d: ERLE %.2f dB over the last %0d windows, first window at or above %0d dB ends at symbol %0d",
              p,
              final_db,
              ERLE_FINAL_WINDOWS,
              ERLE_TARGET_CENTI_DB / 100,
              first < 0 ? -1 : (first + 1) * ERLE_WINDOW
              ));
      check(rx.erle_db.size() >= symbols / ERLE_WINDOW - 1, $sformatf(
            "pair %0d: only %0d ERLE windows measured", p, rx.erle_db.size()));
      check(final_db * 100.0 >= ERLE_TARGET_CENTI_DB, $sformatf(
            "pair %0d: ERLE %.2f dB after %0d training symbols, target %0d dB",
            p,
            final_db,
            symbols,
            ERLE_TARGET_CENTI_DB / 100
            ));
      check_compared(p, symbols);
      check_counter(p, REG_CNT_EC_COEF_SAT, 0, "CNT_EC_COEF_SAT");
      check_counter(p, REG_CNT_EC_ACC_SAT, 0, "CNT_EC_ACC_SAT");
      check_full_scale(p);
    end
  endtask

  // Count the DAC samples at full scale, which only the clipping shaper may reach
  task check_full_scale(int p);
    mz_tb_channel channel = env.strobes.channel[p];
    tb_info($sformatf(
            "pair %0d: %0d of %0d DAC samples at full scale through %s",
            p,
            channel.full_scale,
            channel.dac_count,
            shaper_case
            ));
    if (clipping) begin
      check(channel.full_scale > 0, $sformatf(
            "pair %0d: no DAC sample at full scale through the clipping shaper", p));
    end else begin
      check(channel.full_scale == 0, $sformatf(
            "pair %0d: %0d DAC samples at full scale, the test shaper must not clip",
            p,
            channel.full_scale
            ));
    end
  endtask
endclass

// Long silence: P reaches zero and the divisor falls to eps
class mz_tb_ec_silent_p_zero extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("ec_silent_p_zero", env);
    budget = 7000 * TB_SLOTS + 400000;
  endfunction

  task body();
    logic [31:0] data;
    longint unsigned training[TB_PAIRS];

    ec_start("short");

    // Pairs 0 and 1 with the largest eps, so that g does not saturate
    for (int p = 0; p < TB_PAIRS; p++) begin
      configure(p, RX_GAIN_RESET, p < 2 ? NLMS_EPS_MAX : NLMS_EPS_RESET);
    end
    enter_all(ST_ECHO_TRAIN);
    training = state_frame;
    run_polled(1200, 200);
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_ok(pair_addr(p, REG_NLMS_P), data);
      check(data > 32'h1000_0000, $sformatf("pair %0d: NLMS_P 0x%08h after training", p, data));
    end

    tb_info("silence");
    enter_all(ST_SILENCE);
    run_polled(5000, 250);

    for (int p = 0; p < TB_PAIRS; p++) begin
      longint exact = (longint'(NLMS_MU_TRACK_RESET) << 31) / (p < 2 ? NLMS_EPS_MAX : NLMS_EPS_RESET);
      read_expect(pair_addr(p, REG_NLMS_P), 0);
      read_ok(pair_addr(p, REG_NLMS_G), data);
      if (p < 2) begin
        longint difference = longint'(data) - exact;
        if (difference < 0) difference = -difference;
        check(data != NLMS_G_MAX && difference * NLMS_RECIP_ACCURACY <= exact, $sformatf(
              "pair %0d: NLMS_G 0x%07h, mu 2^31 / eps is 0x%07h", p, data, exact));
      end else begin
        check(data == NLMS_G_MAX, $sformatf(
              "pair %0d: NLMS_G 0x%07h, mu 2^31 / eps saturates to 0x%07h", p, data, NLMS_G_MAX));
      end
      read_expect(pair_addr(p, REG_EC_UPD_LAST), 0);
      read_expect(pair_addr(p, REG_EC_PROD_LAST), EC_PASS_COUNT);
      read_expect(pair_addr(p, REG_EC_STATUS), 0);
      check_counter(p, REG_CNT_EC_COEF_SAT, 0, "CNT_EC_COEF_SAT");
      check_counter(p, REG_CNT_EC_ACC_SAT, 0, "CNT_EC_ACC_SAT");
      read_expect(pair_addr(p, REG_IRQ_STATUS), 0, 1 << IRQ_SATURATION);
      check_updates(p, state_frame[p] + 2, env.frame - 2, '{training[p]}, '{state_frame[p]});
      check_compared(p, 6000);
    end
  endtask
endclass

// Silence, training, silence and training at the largest leak shift
class mz_tb_ec_leak_edges extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("ec_leak_edges", env);
    budget = 9000 * TB_SLOTS + 500000;
  endfunction

  task body();
    longint unsigned start[TB_PAIRS][$];
    longint unsigned stop[TB_PAIRS][$];
    longint unsigned first;
    logic [31:0] data;
    int lengths[4] = '{4200, 1500, 700, 1500};

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) configure(p, RX_GAIN_RESET);
    write_error(pair_addr(0, REG_NLMS_LEAK), NLMS_LEAK_MAX + 1);
    read_expect(pair_addr(0, REG_NLMS_LEAK), NLMS_LEAK_MAX);

    enter_all(ST_SILENCE);
    first = env.frame;
    for (int segment = 0; segment < 4; segment++) begin
      run_polled(lengths[segment], segment == 0 ? 400 : 97);
      if (segment == 0) begin
        for (int p = 0; p < TB_PAIRS; p++) read_expect(pair_addr(p, REG_NLMS_P), 0);
      end
      enter_all(segment % 2 == 0 ? ST_ECHO_TRAIN : ST_SILENCE);
      for (int p = 0; p < TB_PAIRS; p++) begin
        if (segment % 2 == 0) start[p].push_back(state_frame[p]);
        else stop[p].push_back(state_frame[p]);
      end
      tb_info($sformatf(
              "%s from frame %0d", segment % 2 == 0 ? "training" : "silence", state_frame[0]));

      // Read EC_UPD_LAST through the hold and across its end
      if (segment % 2 == 0) begin
        while (env.frame < state_frame[0] + EC_HOLD + 8) begin
          for (int p = 0; p < TB_PAIRS; p++) read_ok(pair_addr(p, REG_EC_UPD_LAST), data);
          frames(urand_range(1, 9));
        end
      end
    end
    frames(200);
    enter_all(ST_SILENCE);
    for (int p = 0; p < TB_PAIRS; p++) stop[p].push_back(state_frame[p]);
    frames(10);

    for (int p = 0; p < TB_PAIRS; p++) begin
      check_updates(p, first, env.frame - 2, start[p], stop[p]);
      check_counter(p, REG_CNT_EC_COEF_SAT, 0, "CNT_EC_COEF_SAT");
      check_counter(p, REG_CNT_EC_ACC_SAT, 0, "CNT_EC_ACC_SAT");
      check_compared(p, 8000);
    end
  endtask
endclass

// Work counters of every pass and their totals
class mz_tb_ec_counters extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("ec_counters", env);
    budget = 3000 * TB_SLOTS + 400000;
  endfunction

  task body();
    logic [31:0] data;
    longint unsigned frame;
    longint unsigned last;
    int slot;

    ec_start("medium");
    for (int p = 0; p < TB_PAIRS; p++) configure(p, RX_GAIN_RESET);
    enter_all(ST_ECHO_TRAIN);
    last = env.frame + 2400;
    while (env.frame < last) begin
      frames(urand_range(20, 60));
      for (int p = 0; p < TB_PAIRS; p++) begin
        read_at(pair_addr(p, REG_EC_PROD_LAST), data, frame, slot);
        check(data == EC_PASS_COUNT, $sformatf("pair %0d: EC_PROD_LAST %0d", p, data));
        read_at(pair_addr(p, REG_EC_UPD_LAST), data, frame, slot);
        if (frame > state_frame[p] + EC_HOLD + 3) begin
          check(
              data == EC_PASS_COUNT, $sformatf(
              "pair %0d: EC_UPD_LAST %0d in frame %0d of training", p, data, frame - state_frame[p]
              ));
        end
      end
    end

    // Totals against the sums of the counts seen per pass
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rx_ref rx = env.pairs[p].rx;
      longint unsigned pass;
      check_updates(p, state_frame[p] + 1, env.frame - 2, '{state_frame[p]}, '{env.frame + 10});
      read_at(pair_addr(p, REG_EC_PROD_TOTAL), data, frame, slot);
      pass = slot >= EC_LOAD_SLOT ? frame - 1 : frame - 2;
      check(rx.obs_prod_sum.exists(pass) && data == 32'(rx.obs_prod_sum[pass]), $sformatf(
            "pair %0d: EC_PROD_TOTAL %0d, the passes up to %0d counted %0d",
            p,
            data,
            pass,
            rx.obs_prod_sum[pass]
            ));
      check(data == 32'(EC_PASS_COUNT * (pass - rx.first_pass + 1)), $sformatf(
            "pair %0d: EC_PROD_TOTAL %0d after %0d passes", p, data, pass - rx.first_pass + 1));
      read_at(pair_addr(p, REG_EC_UPD_TOTAL), data, frame, slot);
      pass = slot >= EC_LOAD_SLOT ? frame - 1 : frame - 2;
      check(rx.obs_upd_sum.exists(pass) && data == 32'(rx.obs_upd_sum[pass]), $sformatf(
            "pair %0d: EC_UPD_TOTAL %0d, the passes up to %0d counted %0d",
            p,
            data,
            pass,
            rx.obs_upd_sum[pass]
            ));
      check(data == 32'(EC_PASS_COUNT * (pass - state_frame[p] - EC_HOLD)), $sformatf(
            "pair %0d: EC_UPD_TOTAL %0d, expected %0d updating passes",
            p,
            data,
            pass - state_frame[p] - EC_HOLD
            ));
      check_compared(p, 2400);
    end
  endtask
endclass

// Echo window accesses issued in every slot of a frame
class mz_tb_ec_window extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("ec_window", env);
    budget = 2000 * TB_SLOTS + 600000;
  endfunction

  // Access whose access phase starts in a given slot
  task access_from_slot(int first_slot, mz_tb_apb_req req);
    mz_tb_ec_access followed;
    req.gap = 0;
    to_slot((first_slot + TB_SLOTS - 2) % TB_SLOTS);
    xfer(req);
  endtask

  function int tap_in_row(int row);
    return (row / EC_ROWS_PER_PHASE) * EC_TAPS + (row % EC_ROWS_PER_PHASE) * TB_LANES +
        urand_range(0, TB_LANES - 1);
  endfunction

  task body();
    mz_tb_apb_req req;
    longint unsigned issued;
    int rows[3];
    int index;
    int p = 0;
    int q;

    ec_start("short");
    for (int r = 0; r < TB_PAIRS; r++) configure(r, RX_GAIN_RESET);
    enter_all(ST_ECHO_TRAIN);
    frames(EC_HOLD + 100);

    // Rows read in the same slot, one slot before and at random, then a write
    for (int s = 0; s < TB_SLOTS; s++) begin
      rows = '{s, (s + TB_SLOTS - 1) % TB_SLOTS, urand_range(0, TB_SLOTS - 1)};
      foreach (rows[i]) begin
        index = tap_in_row(rows[i]);
        req   = make_req(0, pair_addr(p, WIN_EC + 4 * index), '0, 4'h0, 0);
        access_from_slot(s, req);
        check(!req.err, $sformatf("echo read of index %0d completed with PSLVERR", index));
      end
      req = make_req(
          1,
          pair_addr(
              p, WIN_EC + 4 * index
          ),
          {
            6'($urandom()), 26'(int'(req.rdata) + int'($urandom_range(2047, 0)) - 1024)
          },
          4'hF,
          0
      );
      access_from_slot(s, req);
      check(!req.err, $sformatf("echo write of index %0d completed with PSLVERR", index));
      req = make_req(0, pair_addr(p, WIN_EC + 4 * index), '0, 4'h0, 0);
      access_from_slot((s + 5) % TB_SLOTS, req);
    end
    frames(2);
    check(env.pairs[p].rx.access_reads_checked >= 4 * TB_SLOTS, $sformatf(
          "only %0d echo window reads checked", env.pairs[p].rx.access_reads_checked));
    check(env.pairs[p].rx.access_writes >= TB_SLOTS, $sformatf(
          "only %0d echo window writes applied", env.pairs[p].rx.access_writes));

    // Accesses to a pair entering reset complete at once with an error
    q   = 1;
    req = make_req(1, pair_addr(q, REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, 0);
    xfer_at_slot(urand_range(2, 40), req);
    for (int i = 0; i < 2; i++) begin
      index = urand_range(0, EC_WORDS - 1);
      req = make_req(i, pair_addr(q, WIN_EC + 4 * index), 32'(index), 4'hF, 0);
      issued = env.cycle;
      xfer(req);
      check(req.err && req.rdata == '0, $sformatf(
            "echo %s of a pair entering reset: PSLVERR %b data 0x%08h",
            i ? "write" : "read",
            req.err,
            req.rdata
            ));
      check(req.done_cycle == issued + 2, $sformatf(
            "echo access of a pair in reset waited %0d cycles", req.done_cycle - issued - 2));
    end

    // The pair runs again with cleared coefficients
    frames(3);
    for (int i = 0; i < 8; i++) begin
      req = make_req(0, pair_addr(q, WIN_EC + 4 * urand_range(0, EC_WORDS - 1)), '0, 4'h0, -1);
      xfer(req);
      check(!req.err && req.rdata == '0, $sformatf(
            "echo read after the pair reset: PSLVERR %b data 0x%08h", req.err, req.rdata));
    end
    set_mode(q, ST_ECHO_TRAIN);
    commit(q);
    frames(600);
    for (int r = 0; r < TB_PAIRS; r++) check_compared(r, 500);
  endtask
endclass

localparam int EC_COEF_MAX = 2 ** (EC_COEF_W - 1) - 1;
localparam int EC_ROW_TAPS = EC_TAPS / TB_LANES;
localparam int EC_ROW_STRIDE = 6;
localparam int EC_RAIL_PAIRS = 2;
localparam int EC_SAT_FIRST_SLOT = EC_LOAD_SLOT;
localparam int EC_SAT_WAIT_FRAMES = 100;

// Echo coefficients at the rails on pairs 0 and 1, so that the estimates, the
// lane sums and the updates saturate. Pairs 2 and 3 train on the test loop as
// usual and must not saturate.
class mz_tb_ec_saturation_irq extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("ec_saturation_irq", env);
    budget = 2000 * TB_SLOTS + 600000;
  endfunction

  // Write every coefficient at either rail. Rows six apart let each write
  // ride on the next row read, so the 768 writes take about 100 frames.
  task load_rails(int p);
    mz_tb_apb_req req;
    for (int lane = 0; lane < TB_LANES; lane++) begin
      for (int first = 0; first < EC_ROW_STRIDE; first++) begin
        for (int row = first; row < TB_SLOTS; row += EC_ROW_STRIDE) begin
          int index = (row / EC_ROW_TAPS) * EC_TAPS + (row % EC_ROW_TAPS) * TB_LANES + lane;
          int value = $urandom_range(1, 0) ? EC_COEF_MAX : -EC_COEF_MAX - 1;
          req =
              make_req(1, pair_addr(p, WIN_EC + 4 * index), {6'($urandom()), 26'(value)}, 4'hF, 0);
          xfer(req);
          check(!req.err, $sformatf("pair %0d: echo write of index %0d with PSLVERR", p, index));
        end
      end
    end
  endtask

  function mz_tb_pass_rec_t pass_rec(int p, longint unsigned pass);
    mz_tb_rx_ref rx = env.pairs[p].rx;
    if (rx.rec.exists(pass)) return rx.rec[pass];
    return '{default: 0};
  endfunction

  // Whether the counts loaded after a pass raise the register read at offset
  function bit raises(int p, int unsigned offset, longint unsigned pass);
    mz_tb_pass_rec_t now = pass_rec(p, pass);
    mz_tb_pass_rec_t last = pass_rec(p, pass - 1);
    bit acc = now.acc_total != last.acc_total;
    bit coef = now.coef_total != last.coef_total;
    case (offset)
      REG_CNT_EC_ACC_SAT: return acc;
      REG_CNT_EC_COEF_SAT: return coef;
      default: return acc || coef;
    endcase
  endfunction

  // Wait for a pass whose saturation counts raise the register, then read it
  // in a given slot of the next frame. The flag is cleared in every frame of
  // the wait, so that only that pass can set it.
  task read_at_saturation(int p, int unsigned offset, int slot, string what);
    longint unsigned pass = 0;
    logic [31:0] expected;
    logic [31:0] mask = '1;
    mz_tb_pass_rec_t rec;

    for (int i = 0; i < EC_SAT_WAIT_FRAMES && pass == 0; i++) begin
      if (offset == REG_IRQ_STATUS) begin
        to_slot(20);
        write_ok(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_SATURATION);
      end
      frames(1);
      if (raises(p, offset, env.frame - 1)) pass = env.frame - 1;
    end
    if (pass == 0) begin
      tb_error($sformatf("pair %0d: no pass raised %s in %0d frames", p, what, EC_SAT_WAIT_FRAMES));
      return;
    end

    rec = pass_rec(p, slot >= EC_SAT_FIRST_SLOT ? pass : pass - 1);
    case (offset)
      REG_CNT_EC_ACC_SAT:  expected = rec.acc_total;
      REG_CNT_EC_COEF_SAT: expected = rec.coef_total;
      default: begin
        expected = slot >= EC_SAT_FIRST_SLOT ? 1 << IRQ_SATURATION : 0;
        mask = 1 << IRQ_SATURATION;
      end
    endcase
    read_expect_at(pass + 1, slot, pair_addr(p, offset), expected, mask, $sformatf(
                   "pair %0d %s after pass %0d", p, what, pass));
  endtask

  task body();
    mz_tb_pass_rec_t rec;
    logic [31:0] data;
    longint unsigned frame;
    int slot;

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) configure(p, RX_GAIN_RESET);
    for (int p = 0; p < EC_RAIL_PAIRS; p++) begin
      tb_info($sformatf("pair %0d: echo coefficients at the rails", p));
      load_rails(p);
    end
    frames(2);
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_expect(pair_addr(p, REG_IRQ_STATUS), 0, 1 << IRQ_SATURATION);
      check_counter(p, REG_CNT_EC_ACC_SAT, 0, "CNT_EC_ACC_SAT");
      check_counter(p, REG_CNT_EC_COEF_SAT, 0, "CNT_EC_COEF_SAT");
    end

    // The estimates saturate from the first training symbol on, the
    // coefficients once the hold has ended
    enter_all(ST_ECHO_TRAIN);
    tb_info($sformatf("ECHO_TRAIN from frame %0d", state_frame[0]));
    rec = pass_rec(0, env.frame - 1);
    check(rec.acc_total == 0 && rec.coef_total == 0, $sformatf(
          "pair 0: the model saturates in pass %0d, before any training symbol", env.frame - 1));
    read_at_saturation(0, REG_IRQ_STATUS, EC_SAT_FIRST_SLOT - 1, "SATURATION");
    read_at_saturation(0, REG_IRQ_STATUS, EC_SAT_FIRST_SLOT, "SATURATION");
    read_at_saturation(1, REG_IRQ_STATUS, EC_SAT_FIRST_SLOT, "SATURATION");
    read_at_saturation(0, REG_CNT_EC_ACC_SAT, EC_SAT_FIRST_SLOT - 1, "CNT_EC_ACC_SAT");
    read_at_saturation(0, REG_CNT_EC_ACC_SAT, EC_SAT_FIRST_SLOT, "CNT_EC_ACC_SAT");
    run_polled(EC_HOLD, 50);
    read_at_saturation(0, REG_CNT_EC_COEF_SAT, EC_SAT_FIRST_SLOT - 1, "CNT_EC_COEF_SAT");
    read_at_saturation(0, REG_CNT_EC_COEF_SAT, EC_SAT_FIRST_SLOT, "CNT_EC_COEF_SAT");
    read_at_saturation(1, REG_CNT_EC_COEF_SAT, EC_SAT_FIRST_SLOT, "CNT_EC_COEF_SAT");
    run_polled(300, 37);

    for (int p = 0; p < TB_PAIRS; p++) begin
      read_at(pair_addr(p, REG_CNT_EC_COEF_SAT), data, frame, slot);
      rec = pass_rec(p, slot >= EC_LOAD_SLOT ? frame - 1 : frame - 2);
      tb_info($sformatf(
              "pair %0d: CNT_EC_ACC_SAT %0d, CNT_EC_COEF_SAT %0d in the model",
              p,
              rec.acc_total,
              rec.coef_total
              ));
      if (p < EC_RAIL_PAIRS) begin
        check(rec.acc_total != 0 && rec.coef_total != 0, $sformatf(
              "pair %0d: the model counts no accumulator or no coefficient saturation", p));
        read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_SATURATION, 1 << IRQ_SATURATION);
      end else begin
        check(data == 0 && rec.acc_total == 0 && rec.coef_total == 0, $sformatf(
              "pair %0d: saturation counted on the test loop", p));
        read_expect(pair_addr(p, REG_IRQ_STATUS), 0, 1 << IRQ_SATURATION);
      end
      check_compared(p, EC_HOLD + 400);
    end
  endtask
endclass
