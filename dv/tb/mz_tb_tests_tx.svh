// Transmit path tests

class mz_tb_tx_pam_all extends mz_tb_test;
  int unsigned symbols_per_rate = 2500;

  function new(mz_tb_env env);
    super.new("tx_pam_all", env);
    void'($value$plusargs("SYMBOLS=%d", symbols_per_rate));
    budget = 4 * symbols_per_rate * TB_SLOTS + 120000;
  endfunction

  task body();
    int rates[ TB_PAIRS] = '{3, 4, 5, 6};
    int pre  [PRE_WORDS];

    rates.shuffle();
    start();
    for (int p = 0; p < TB_PAIRS; p++) load_random(p);
    for (int p = 0; p < TB_PAIRS; p++) enter_state(p, ST_DATA, rates[p]);
    frames(2);

    // Each pair steps through all four rates, from a different one
    for (int step = 0; step < 4; step++) begin
      tb_info($sformatf(
              "rates %0d %0d %0d %0d bits per symbol", rates[0], rates[1], rates[2], rates[3]));
      frames(symbols_per_rate);
      if (step == 1) begin
        random_precoder(pre);
        load_precoder(urand_range(0, TB_PAIRS - 1), pre);
      end
      if (step == 3) break;
      for (int p = 0; p < TB_PAIRS; p++) begin
        rates[p] = rates[p] == 6 ? 3 : rates[p] + 1;
        set_rate(p, rates[p], urand_range(3, 6));
        commit(p);
      end
      frames(2);
    end

    for (int p = 0; p < TB_PAIRS; p++) begin
      for (int bits = 3; bits <= 6; bits++) begin
        check(env.pairs[p].data_at_bits[bits] >= symbols_per_rate, $sformatf(
              "pair %0d sent %0d DATA symbols at %0d bits, wanted at least %0d",
              p,
              env.pairs[p].data_at_bits[bits],
              bits,
              symbols_per_rate
              ));
      end
      check(env.pairs[p].samples >= 4 * 4 * symbols_per_rate, $sformatf(
            "pair %0d: only %0d DAC samples compared", p, env.pairs[p].samples));
      check(env.pairs[p].tx.checked == env.pairs[p].data_symbols, $sformatf(
            "pair %0d: %0d of %0d DATA symbols checked against the formulas",
            p,
            env.pairs[p].tx.checked,
            env.pairs[p].data_symbols
            ));
      check_counter(p, REG_CNT_TX_UNDERRUN, 0, "CNT_TX_UNDERRUN");
      check_counter(p, REG_CNT_DAC_UNDER, 0, "CNT_DAC_UNDER");
    end
  endtask
endclass

// Beats that put the precoder output on the modulo boundary
class mz_tb_boundary_policy extends mz_tb_beat_policy;
  mz_tb_env env;
  longint targets[BOUNDARY_HITS] = '{2048, -2048, 6144, -6144};
  longint unsigned planned;

  function new(mz_tb_env env);
    this.env = env;
  endfunction

  virtual function int unsigned gap(int pair, longint unsigned symbol);
    return $urandom_range(6, 0);
  endfunction

  virtual function bit early(int pair);
    return 0;
  endfunction

  // Try the target hit least often at this rate first
  virtual function logic [5:0] beat(int pair, longint unsigned symbol, int bits);
    mz_tb_pair_ref pr = env.pairs[pair];
    int order[BOUNDARY_HITS] = '{0, 1, 2, 3};
    logic [5:0] planned_beat;

    order.shuffle();
    for (int i = 0; i < BOUNDARY_HITS; i++) begin
      for (int j = i + 1; j < BOUNDARY_HITS; j++) begin
        if (pr.tx.hits_at_bits[order[j]][bits] < pr.tx.hits_at_bits[order[i]][bits]) begin
          int t = order[i];
          order[i] = order[j];
          order[j] = t;
        end
      end
    end
    if (!pr.data_next || pr.cai_tx_pend) return 6'($urandom());
    if (pr.tx.plan(bits, targets, order, pr.pre_act, planned_beat)) planned++;
    return planned_beat;
  endfunction
endclass

class mz_tb_tx_modulo_boundary extends mz_tb_test;
  int unsigned max_symbols = 6000;

  function new(mz_tb_env env);
    super.new("tx_modulo_boundary", env);
    void'($value$plusargs("SYMBOLS=%d", max_symbols));
    budget = 3 * max_symbols * TB_SLOTS + 150000;
  endfunction

  function bit rate_done(int bits);
    for (int p = 0; p < TB_PAIRS; p++) begin
      if (env.pairs[p].tx.hits_at_bits[HIT_PLUS_ONE][bits] == 0 ||
          env.pairs[p].tx.hits_at_bits[HIT_MINUS_ONE][bits] == 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function bit wide_done();
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_tx_ref tx = env.pairs[p].tx;
      if (tx.hits[HIT_PLUS_THREE] == 0 || tx.hits[HIT_MINUS_THREE] == 0) return 0;
    end
    return 1;
  endfunction

  task body();
    mz_tb_boundary_policy policy = new(env);
    int rates[3] = '{6, 4, 3};
    int shaper[SHP_WORDS];
    int pre[PRE_WORDS];
    longint unsigned begin_frame;

    start();
    for (int p = 0; p < TB_PAIRS; p++) begin
      // Phase 0 passes x(n) straight through, so the sample shows the wrap
      random_shaper(shaper);
      for (int k = 0; k < SHP_WORDS / 4; k++) shaper[4*k] = k == 0 ? 16384 : 0;
      load_shaper(p, shaper, shaper);
      env.pairs[p].boundary_identity = 1;

      // A large first tap spreads the feedback past +-2.0
      foreach (pre[k]) pre[k] = 0;
      pre[0] = (urand_range(0, 1) ? 1 : -1) * int'(urand_range(17000, 31000));
      pre[1] = int'(urand_range(0, 16383)) - 8192;
      pre[2] = int'(urand_range(0, 8191)) - 4096;
      pre[urand_range(3, PRE_WORDS-1)] = int'(urand_range(0, 4095)) - 2048;
      load_precoder(p, pre);
    end
    env.payload.policy = policy;

    foreach (rates[r]) begin
      for (int p = 0; p < TB_PAIRS; p++) enter_state(p, ST_DATA, rates[r]);
      begin_frame = env.frame;
      while (env.frame < begin_frame + max_symbols && !(rate_done(
          rates[r]
      ) && (r == 0 || wide_done()) && env.frame > begin_frame + 200)) begin
        frames(100);
      end
      tb_info($sformatf(
              "%0d bits per symbol: %0d frames, %0d beats planned",
              rates[r],
              env.frame - begin_frame,
              policy.planned
              ));
    end

    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_tx_ref tx = env.pairs[p].tx;
      tb_info($sformatf(
              "pair %0d boundary hits: +1.0 %0d, -1.0 %0d, +3.0 %0d, -3.0 %0d, samples checked %0d",
              p,
              tx.hits[HIT_PLUS_ONE],
              tx.hits[HIT_MINUS_ONE],
              tx.hits[HIT_PLUS_THREE],
              tx.hits[HIT_MINUS_THREE],
              env.pairs[p].boundary_samples
              ));
      foreach (rates[r]) begin
        check(tx.hits_at_bits[HIT_PLUS_ONE][rates[r]] != 0, $sformatf(
              "pair %0d: +1.0 never hit at %0d bits", p, rates[r]));
        check(tx.hits_at_bits[HIT_MINUS_ONE][rates[r]] != 0, $sformatf(
              "pair %0d: -1.0 never hit at %0d bits", p, rates[r]));
      end
      check(tx.hits[HIT_PLUS_THREE] != 0, $sformatf("pair %0d: +3.0 never hit", p));
      check(tx.hits[HIT_MINUS_THREE] != 0, $sformatf("pair %0d: -3.0 never hit", p));
      check(env.pairs[p].boundary_samples == tx.hits[0] + tx.hits[1] + tx.hits[2] + tx.hits[3],
            $sformatf("pair %0d: boundary samples checked %0d", p, env.pairs[p].boundary_samples));
    end
  endtask
endclass

class mz_tb_tx_bank_swap extends mz_tb_test;
  int unsigned rounds = 4;

  function new(mz_tb_env env);
    super.new("tx_bank_swap", env);
    budget = rounds * 200 * TB_SLOTS + 200000;
  endfunction

  function int shaper_word(int p, int bank, int tap);
    return (bank ? WIN_SHP1 : WIN_SHP0) + 4 * tap;
  endfunction

  // Bank in use, read from STATUS and checked against the reference
  task expect_bank(int p, int bank);
    read_expect(pair_addr(p, REG_STATUS), 32'(bank) << STATUS_SHP_BANK, 32'(1) << STATUS_SHP_BANK);
    check(env.pairs[p].bank == bank, $sformatf(
          "testbench: pair %0d reference bank %0d, wanted %0d", p, env.pairs[p].bank, bank));
  endtask

  task body();
    bit err;
    int bank;
    int tap;
    int value;
    int taps  [SHP_WORDS];

    // Short bus gaps keep the checks of one frame inside that frame
    env.apb.long_gap_percent = 0;
    env.apb.max_gap = 2;
    start();
    for (int p = 0; p < TB_PAIRS; p++) load_random(p);
    for (int p = 0; p < TB_PAIRS; p++) enter_state(p, ST_DATA, urand_range(3, 6));
    frames(10);

    for (int round = 0; round < rounds; round++) begin
      int p;
      tb_info($sformatf("round %0d", round));

      // Swap in the last slot of a frame, after a write to the other bank
      p = (round + 0) % TB_PAIRS;
      bank = env.pairs[p].bank;
      write_at_slot(44, pair_addr(p, shaper_word(p, 1 - bank, urand_range(0, 95))), coef_word(
                    int'(urand_range(0, 8191)) - 4096), err);
      check(!err, "write to the bank not in use failed");
      write_at_slot(TB_SLOTS - 1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP, err);
      check(!err, "SHP_SWAP in slot 47 failed");
      to_slot(2);
      expect_bank(p, 1 - bank);

      // Swap in slot 0: the bank holds for the rest of that frame
      p = (round + 1) % TB_PAIRS;
      bank = env.pairs[p].bank;
      write_at_slot(0, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP, err);
      check(!err, "SHP_SWAP in slot 0 failed");
      expect_bank(p, bank);
      read_expect(pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP, 1 << CMD_SHP_SWAP);
      to_slot(1);
      expect_bank(p, 1 - bank);
      read_expect(pair_addr(p, REG_PAIR_CMD), 0, 1 << CMD_SHP_SWAP);

      // Two swaps in one frame change the bank once
      p = (round + 2) % TB_PAIRS;
      bank = env.pairs[p].bank;
      write_at_slot(6, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP, err);
      write_at_slot(30, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP, err);
      to_slot(3);
      expect_bank(p, 1 - bank);
      frames(1);
      expect_bank(p, 1 - bank);

      // The bank in use refuses writes, also with a swap pending
      p = (round + 3) % TB_PAIRS;
      bank = env.pairs[p].bank;
      tap = urand_range(0, 95);
      value = env.pairs[p].shp[bank][tap];
      write_error(pair_addr(p, shaper_word(p, bank, tap)), coef_word(value + 1));
      read_expect(pair_addr(p, shaper_word(p, bank, tap)), 32'(value));
      write_at_slot(12, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP, err);
      write_at_slot(20, pair_addr(p, shaper_word(p, bank, tap)), coef_word(value + 1), err);
      check(err, "write to the bank in use with a swap pending completed without PSLVERR");

      // A write to the other bank after the swap request lands before the swap
      tap = urand_range(0, 95);
      write_at_slot(40, pair_addr(p, shaper_word(p, 1 - bank, tap)), coef_word(
                    int'(urand_range(0, 65535)) - 32768), err);
      check(!err, "write to the bank not in use with a swap pending failed");
      write_at_slot(46, pair_addr(p, shaper_word(p, 1 - bank, (tap + 1) % 96)), coef_word(
                    int'(urand_range(0, 65535)) - 32768), err);
      check(!err, "write to the bank not in use in slot 46 failed");

      // The bank just left is writable from slot 0 of the next frame
      write_at_slot(0, pair_addr(p, shaper_word(p, bank, tap)), coef_word(
                    int'(urand_range(0, 8191)) - 4096), err);
      check(!err, "write in slot 0 to the bank just left failed");
      expect_bank(p, 1 - bank);

      // Reload a whole bank under traffic and swap at a random slot
      p = urand_range(0, TB_PAIRS - 1);
      random_shaper(taps);
      write_shaper(p, 1 - env.pairs[p].bank, taps);
      write_at_slot(urand_range(0, TB_SLOTS - 1), pair_addr(p, REG_PAIR_CMD), 1 << CMD_SHP_SWAP,
                    err);
      frames(urand_range(40, 150));
    end

    for (int p = 0; p < TB_PAIRS; p++) begin
      check(env.pairs[p].samples > 4 * 40 * rounds, $sformatf(
            "pair %0d: only %0d DAC samples compared", p, env.pairs[p].samples));
    end
  endtask
endclass

// Withholds the beats of chosen symbols and offers some too late
class mz_tb_underrun_policy extends mz_tb_beat_policy;
  bit withheld[longint unsigned][TB_PAIRS];
  bit late[longint unsigned][TB_PAIRS];

  virtual function bit withhold(int pair, longint unsigned symbol);
    return withheld.exists(symbol) && withheld[symbol][pair];
  endfunction

  virtual function int unsigned gap(int pair, longint unsigned symbol);
    if (late.exists(symbol) && late[symbol][pair]) return 35;
    return super.gap(pair, symbol);
  endfunction

  virtual function bit early(int pair);
    return 0;
  endfunction
endclass

class mz_tb_tx_underrun extends mz_tb_test;
  function new(mz_tb_env env);
    super.new("tx_underrun", env);
    budget = 600 * TB_SLOTS + 200000;
  endfunction

  task body();
    mz_tb_underrun_policy policy = new();
    int unsigned expected[TB_PAIRS];
    longint unsigned base;
    longint unsigned symbol;

    start();
    for (int p = 0; p < TB_PAIRS; p++) load_random(p);
    for (int p = 0; p < TB_PAIRS; p++) begin
      enter_state(p, ST_DATA, urand_range(3, 6));
      write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_TX_UNDERRUN);
    end
    env.payload.policy = policy;
    frames(10);
    check(vif.irq_o === 1'b0, "irq_o high before any underrun");

    // Withheld beats, two in a row, and one offered after its window
    base = env.frame + 20;
    for (int p = 0; p < TB_PAIRS; p++) begin
      expected[p] = 0;
      for (int i = 0; i < 4; i++) begin
        do
        symbol = base + urand_range(0, 250);
        while (policy.withheld.exists(
            symbol
        ) && policy.withheld[symbol][p]);
        policy.withheld[symbol][p] = 1;
        expected[p]++;
      end
      symbol = base + 260 + urand_range(0, 10);
      policy.withheld[symbol][p] = 1;
      policy.withheld[symbol+1][p] = 1;
      expected[p] += 2;
      symbol = base + 280 + urand_range(0, 10);
      policy.late[symbol][p] = 1;
      expected[p]++;
    end
    frames(320);

    for (int p = 0; p < TB_PAIRS; p++) begin
      check(env.pairs[p].underruns == expected[p], $sformatf(
            "testbench: pair %0d saw %0d underruns, %0d planned",
            p,
            env.pairs[p].underruns,
            expected[p]
            ));
      check_counter(p, REG_CNT_TX_UNDERRUN, expected[p], "CNT_TX_UNDERRUN");
      read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_TX_UNDERRUN, 1 << IRQ_TX_UNDERRUN);
    end
    read_expect(REG_IRQ_SUMMARY, (1 << TB_PAIRS) - 1);
    check(vif.irq_o === 1'b1, "irq_o low with TX_UNDERRUN set and enabled");

    // Writing zeros clears nothing, writing the bit clears it
    write_ok(pair_addr(0, REG_IRQ_STATUS), 0);
    read_expect(pair_addr(0, REG_IRQ_STATUS), 1 << IRQ_TX_UNDERRUN, 1 << IRQ_TX_UNDERRUN);
    for (int p = 0; p < TB_PAIRS; p++) begin
      check(vif.irq_o === 1'b1, $sformatf("irq_o low before clearing pair %0d", p));
      write_ok(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_TX_UNDERRUN);
      read_expect(pair_addr(p, REG_IRQ_STATUS), 0, 1 << IRQ_TX_UNDERRUN);
    end
    cycles(3);
    check(vif.irq_o === 1'b0, "irq_o high after every TX_UNDERRUN was cleared");

    // Counters keep their value through the clear, then CLEAR_COUNTERS
    for (int p = 0; p < TB_PAIRS; p++) begin
      check_counter(p, REG_CNT_TX_UNDERRUN, expected[p], "CNT_TX_UNDERRUN after the W1C");
      pair_cmd(p, 1 << CMD_CLEAR_COUNTERS);
      check_counter(p, REG_CNT_TX_UNDERRUN, 0, "CNT_TX_UNDERRUN after CLEAR_COUNTERS");
    end

    // One more on a single pair raises the interrupt again
    symbol = env.frame + 5;
    policy.withheld[symbol][2] = 1;
    frames(10);
    check_counter(2, REG_CNT_TX_UNDERRUN, 1, "CNT_TX_UNDERRUN");
    check_counter(1, REG_CNT_TX_UNDERRUN, 0, "CNT_TX_UNDERRUN");
    check(vif.irq_o === 1'b1, "irq_o low after a new underrun");

    // Flag and count read around slot 33, where both change
    tb_info("underrun flag and count around slot 33");
    write_ok(pair_addr(2, REG_IRQ_STATUS), 1 << IRQ_TX_UNDERRUN);
    symbol = env.frame + 4;
    for (int i = 0; i < 3; i++) policy.withheld[symbol+3*i][2] = 1;
    read_expect_at(symbol - 1, 32, pair_addr(2, REG_IRQ_STATUS), 0, 1 << IRQ_TX_UNDERRUN,
                   "IRQ_STATUS before the flag");
    read_expect_at(symbol - 1, 35, pair_addr(2, REG_CNT_TX_UNDERRUN), 2, '1,
                   "CNT_TX_UNDERRUN after the count");
    write_ok(pair_addr(2, REG_IRQ_STATUS), 1 << IRQ_TX_UNDERRUN);
    read_expect_at(symbol + 2, 33, pair_addr(2, REG_IRQ_STATUS), 1 << IRQ_TX_UNDERRUN,
                   1 << IRQ_TX_UNDERRUN, "IRQ_STATUS with the flag");
    read_expect_at(symbol + 5, 32, pair_addr(2, REG_CNT_TX_UNDERRUN), 3, '1,
                   "CNT_TX_UNDERRUN before the count");
    read_expect_at(symbol + 5, 35, pair_addr(2, REG_CNT_TX_UNDERRUN), 4, '1,
                   "CNT_TX_UNDERRUN after the count");
  endtask
endclass

class mz_tb_tx_long_jitter extends mz_tb_test;
  int unsigned symbols = 40000;

  function new(mz_tb_env env);
    super.new("tx_long_jitter", env);
    void'($value$plusargs("SYMBOLS=%d", symbols));
    budget = symbols * TB_SLOTS + 120000;
  endfunction

  task body();
    longint unsigned begin_samples[TB_PAIRS];
    longint unsigned begin_frame;

    start();
    for (int p = 0; p < TB_PAIRS; p++) load_random(p);
    for (int p = 0; p < TB_PAIRS; p++) begin
      enter_state(p, ST_DATA, urand_range(3, 6));
      write_ok(pair_addr(p, REG_IRQ_ENABLE),
               1 << IRQ_DAC_UNDER | 1 << IRQ_TX_UNDERRUN | 1 << IRQ_ADC_OVER | 1 << IRQ_ADC_UNDER);
    end
    frames(2);
    begin_frame = env.frame;
    foreach (begin_samples[p]) begin_samples[p] = env.pairs[p].samples;

    // Read the underflow counters now and then while the run goes on
    for (int unsigned done = 0; done < symbols; done += 5000) begin
      frames(symbols - done < 5000 ? symbols - done : 5000);
      for (int p = 0; p < TB_PAIRS; p++) check_counter(p, REG_CNT_DAC_UNDER, 0, "CNT_DAC_UNDER");
    end

    for (int p = 0; p < TB_PAIRS; p++) begin
      longint unsigned compared = env.pairs[p].samples - begin_samples[p];
      check(compared >= 4 * symbols - 2, $sformatf(
            "pair %0d: %0d DAC samples compared over %0d symbols", p, compared, symbols));
      check(env.pairs[p].dac.underflows == 0 && env.pairs[p].dac.overflows == 0, $sformatf(
            "pair %0d: the DAC FIFO reference ran empty or full", p));
      check_counter(p, REG_CNT_DAC_UNDER, 0, "CNT_DAC_UNDER");
      check_counter(p, REG_CNT_TX_UNDERRUN, 0, "CNT_TX_UNDERRUN");
      check_counter(p, REG_CNT_ADC_OVER, 0, "CNT_ADC_OVER");
      check_counter(p, REG_CNT_ADC_UNDER, 0, "CNT_ADC_UNDER");
    end
    check(vif.irq_o === 1'b0, "irq_o high after the run");
    tb_info($sformatf("%0d symbols per pair from frame %0d", symbols, begin_frame));
  endtask
endclass

class mz_tb_tx_training_export extends mz_tb_test;
  function new(mz_tb_env env);
    super.new("tx_training_export", env);
    budget = 2 * 3600 * TB_SLOTS + 300000;
  endfunction

  function bit all_data();
    for (int p = 0; p < TB_PAIRS; p++) if (env.pairs[p].last_kind != KIND_DATA) return 0;
    return 1;
  endfunction

  task body();
    int roles[2] = '{0, 1};
    int taps[PRE_WORDS];
    int direct;
    int exporter;
    longint unsigned waited;
    longint unsigned markers[TB_PAIRS];
    longint unsigned exports[TB_PAIRS];
    bit err;

    roles.shuffle();
    start();
    foreach (roles[r]) begin
      tb_info($sformatf("role %s", roles[r] ? "slave" : "master"));
      foreach (markers[p]) begin
        markers[p] = env.pairs[p].kinds[KIND_MARKER];
        exports[p] = env.pairs[p].kinds[KIND_EXPORT];
      end

      // Every pair back to IDLE before the role changes
      if (r > 0) begin
        for (int p = 0; p < TB_PAIRS; p++) begin
          set_mode(p, ST_IDLE);
          commit(p);
        end
        frames(2);
      end

      // Coefficients, the precoder staging bank left equal to the active bank
      for (int p = 0; p < TB_PAIRS; p++) begin
        random_precoder(taps);
        write_export(p, taps);
        load_random(p);
        set_mode(p, ST_ECHO_TRAIN);
        set_rate(p, urand_range(3, 6), urand_range(3, 6));
      end
      frames(1);

      // Role and the first ECHO_TRAIN commit meet at one boundary
      write_at_slot(8, REG_CHIP_CTRL, 32'h8 | roles[r], err);
      check(!err, "CHIP_CTRL write failed");
      write_at_slot(20, pair_addr(0, REG_PAIR_CMD), 1 << CMD_COMMIT, err);
      for (int p = 1; p < TB_PAIRS; p++) begin
        frames(urand_range(1, 15));
        commit(p);
      end
      frames(urand_range(150, 300));

      // DFE_EXPORT on all pairs but one, which goes straight to SWITCHOVER
      direct = urand_range(0, TB_PAIRS - 1);
      for (int p = 0; p < TB_PAIRS; p++) begin
        if (p == direct) continue;
        set_mode(p, ST_DFE_EXPORT);
        commit(p);
        frames(urand_range(0, 40));
      end
      frames(100);

      // The export bank refuses writes while export frames go out
      exporter = (direct + 1 + urand_range(0, TB_PAIRS - 2)) % TB_PAIRS;
      write_error(pair_addr(exporter, WIN_EXPORT + 4 * urand_range(0, PRE_WORDS - 1)), coef_word(
                  int'(urand_range(0, 65535))));
      read_ok(pair_addr(exporter, WIN_EXPORT), taps[0]);
      write_ok(pair_addr(direct, WIN_EXPORT + 4 * urand_range(0, PRE_WORDS - 1)), coef_word(
               int'(urand_range(0, 65535))));
      frames(urand_range(900, 1500));

      // SWITCHOVER finishes the frame in progress, sends the marker, then DATA
      for (int p = 0; p < TB_PAIRS; p++) begin
        set_mode(p, ST_SWITCHOVER);
        commit(p);
      end
      waited = 0;
      while (!all_data() && waited < 1400) begin
        frames(20);
        waited += 20;
      end
      check(all_data(), "not every pair reached DATA symbols in SWITCHOVER");
      frames(urand_range(10, 100));
      for (int p = 0; p < TB_PAIRS; p++) begin
        set_mode(p, ST_DATA);
        commit(p);
      end
      frames(600);

      for (int p = 0; p < TB_PAIRS; p++) begin
        longint unsigned sent_markers = env.pairs[p].kinds[KIND_MARKER] - markers[p];
        longint unsigned sent_exports = env.pairs[p].kinds[KIND_EXPORT] - exports[p];
        check(sent_markers == MARKER_LAST + 1, $sformatf(
              "pair %0d: %0d marker symbols", p, sent_markers));
        if (p == direct) begin
          check(sent_exports == 0, $sformatf("pair %0d: %0d export symbols", p, sent_exports));
        end else begin
          check(sent_exports >= EXPORT_FRAME_SYMBOLS && sent_exports % EXPORT_FRAME_SYMBOLS == 0,
                $sformatf("pair %0d: %0d export symbols, not whole frames", p, sent_exports));
        end
      end
    end
  endtask
endclass
