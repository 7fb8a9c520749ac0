// Converter FIFO tests

virtual class mz_tb_conv_test extends mz_tb_test;
  function new(string name, mz_tb_env env);
    super.new(name, env);
  endfunction

  // Nominal DAC strobes on the slots congruent to a phase modulo 12
  task place_dac(int p, int phase);
    longint base = longint'(env.frame0_cycle) + phase;
    longint now = longint'(env.cycle);
    longint first = base + ((now + 2 - base + 11) / 12) * 12;
    env.strobes.dac[p].place(now, first);
  endtask

  // Nominal ADC strobes on the slots congruent to a phase modulo 24
  task place_adc(int p, int phase);
    longint base = longint'(env.frame0_cycle) + phase;
    longint now = longint'(env.cycle);
    longint first = base + ((now + 2 - base + 23) / 24) * 24;
    env.strobes.adc[p].place(now, first);
  endtask

  // Extra ADC strobes in slots 0 and 24 of the next frame, between the grid strobes
  task double_next_frame(int p);
    longint next = longint'(env.cycle) + (TB_SLOTS - env.slot);
    env.strobes.adc[p].extra.push_back(next);
    env.strobes.adc[p].extra.push_back(next + 24);
  endtask

  function bit settled(int p);
    mz_tb_adc_fifo adc = env.pairs[p].adc;
    return adc.discard == 0 && adc.zeros == 0 && adc.q.size() >= 3 && adc.q.size() <= 5;
  endfunction

  // Add or hold back strobes frame by frame until the FIFO sits near its start level
  task settle(int p);
    int stable = 0;
    for (int i = 0; i < 60 && stable < 3; i++) begin
      mz_tb_adc_fifo adc = env.pairs[p].adc;
      to_slot(44);
      if (adc.discard != 0 || adc.q.size() < 3) begin
        double_next_frame(p);
        stable = 0;
      end else if (adc.zeros != 0 || adc.q.size() > 5) begin
        env.strobes.adc[p].withhold = 1;
        stable = 0;
      end else begin
        stable++;
      end
    end
    check(settled(p), $sformatf("testbench: pair %0d ADC FIFO did not settle", p));
  endtask

  task check_conv_counters(int p);
    check_counter(p, REG_CNT_DAC_UNDER, env.pairs[p].cnt[CNT_DAC_UNDER], "CNT_DAC_UNDER");
    check_counter(p, REG_CNT_ADC_UNDER, env.pairs[p].cnt[CNT_ADC_UNDER], "CNT_ADC_UNDER");
    check_counter(p, REG_CNT_ADC_OVER, env.pairs[p].cnt[CNT_ADC_OVER], "CNT_ADC_OVER");
  endtask

  // Read IRQ_STATUS in the cycle of an event (bit still clear) or in the cycle
  // after it (bit set)
  task read_flag_edge(int p, int irq_bit, longint unsigned frame, int event_slot, bit after,
                      string what);
    longint unsigned read_frame = frame;
    int read_slot = event_slot + int'(after);
    if (read_slot == TB_SLOTS) begin
      read_slot = 0;
      read_frame++;
    end
    read_expect_at(
        read_frame, read_slot, pair_addr(p, REG_IRQ_STATUS), 32'(after) << irq_bit, 1 << irq_bit,
        $sformatf(
        "pair %0d %s %s the event", p, what, after ? "in the cycle after" : "in the cycle of"));
  endtask
endclass

class mz_tb_dac_underflow_align extends mz_tb_conv_test;
  function new(mz_tb_env env);
    super.new("dac_underflow_align", env);
    budget = 400 * TB_SLOTS + 200000;
  endfunction

  // Inject one strobe in the next cycle, which must have the given slot
  task inject_at(int p, int target, int level);
    to_slot((target + TB_SLOTS - 1) % TB_SLOTS);
    check(env.pairs[p].dac.q.size() == level, $sformatf(
          "testbench: pair %0d DAC FIFO holds %0d samples before the injection, planned %0d",
          p,
          env.pairs[p].dac.q.size(),
          level
          ));
    env.strobes.dac[p].extra.push_back(longint'(env.cycle) + 1);
  endtask

  task body();
    int p;
    int q;
    int others;

    start();
    p = urand_range(0, TB_PAIRS - 1);
    q = (p + 1 + urand_range(0, TB_PAIRS - 2)) % TB_PAIRS;

    // Pair p reads each sample 6 cycles after its write, so its FIFO empties before
    // every write group; pair q reads 14 cycles after
    place_dac(p, 10);
    place_dac(q, 6);

    // The other two pairs get a strobe exactly in slot 31 and in slot 32 of the
    // start frame, without jitter: the first is ignored, the second reads
    others = 0;
    for (int r = 0; r < TB_PAIRS; r++) begin
      if (r == p || r == q) continue;
      env.strobes.dac[r].jitter = 0;
      place_dac(r, others == 0 ? 7 : 8);
      others++;
    end
    for (int r = 0; r < TB_PAIRS; r++) load_random(r);
    for (int r = 0; r < TB_PAIRS; r++) begin
      check(env.pairs[r].dac.started && env.pairs[r].dac.reads != 0, $sformatf(
            "testbench: pair %0d DAC FIFO not started", r));
      env.strobes.dac[r].jitter = 1;
    end
    for (int r = 0; r < TB_PAIRS; r++) begin
      enter_state(r, ST_DATA, urand_range(3, 6));
      write_ok(pair_addr(r, REG_IRQ_ENABLE), 1 << IRQ_DAC_UNDER);
    end
    frames(20);
    check(vif.irq_o === 1'b0, "irq_o high before the injection");

    // A strobe that comes early finds the FIFO empty: zero, one discard, same counts after
    tb_info($sformatf("early DAC strobe on pair %0d", p));
    inject_at(p, 26, 0);
    env.strobes.dac[p].withhold = 1;
    frames(3);

    // An extra strobe with a sample left takes it early and causes no underflow
    tb_info($sformatf("extra DAC strobe on pair %0d", q));
    inject_at(q, 24, 1);
    frames(60);

    check(env.pairs[p].dac.underflows == 1, $sformatf(
          "pair %0d: %0d DAC underflows in the reference, planned 1", p, env.pairs[p].dac.underflows
          ));
    check(env.pairs[q].dac.underflows == 0, $sformatf(
          "pair %0d: %0d DAC underflows in the reference, planned 0", q, env.pairs[q].dac.underflows
          ));
    for (int r = 0; r < TB_PAIRS; r++) begin
      check_counter(r, REG_CNT_DAC_UNDER, r == p, "CNT_DAC_UNDER");
      read_expect(pair_addr(r, REG_IRQ_STATUS), 32'(r == p) << IRQ_DAC_UNDER, 1 << IRQ_DAC_UNDER);
    end
    read_expect(REG_IRQ_SUMMARY, 1 << p);
    check(vif.irq_o === 1'b1, "irq_o low after the DAC underflow");
    write_ok(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_DAC_UNDER);
    cycles(3);
    check(vif.irq_o === 1'b0, "irq_o high after DAC_UNDER was cleared");
    frames(40);
    check_counter(p, REG_CNT_DAC_UNDER, 1, "CNT_DAC_UNDER");
  endtask
endclass

class mz_tb_adc_fifo_errors extends mz_tb_conv_test;
  function new(mz_tb_env env);
    super.new("adc_fifo_errors", env);
    budget = 700 * TB_SLOTS + 200000;
  endfunction

  task check_adc_counters(int p);
    check_counter(p, REG_CNT_ADC_UNDER, env.pairs[p].cnt[CNT_ADC_UNDER], "CNT_ADC_UNDER");
    check_counter(p, REG_CNT_ADC_OVER, env.pairs[p].cnt[CNT_ADC_OVER], "CNT_ADC_OVER");
  endtask

  task body();
    int p;
    longint unsigned reset_frame;
    bit err;

    start();
    p = urand_range(0, TB_PAIRS - 1);
    place_adc(p, 12);
    for (int r = 0; r < TB_PAIRS; r++) begin
      load_random(r);
      enter_state(r, ST_DATA, urand_range(3, 6));
    end
    write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_ADC_OVER | 1 << IRQ_ADC_UNDER);
    frames(6);
    check(env.pairs[p].adc.started, "ADC FIFO reference not started");

    // Missing strobes: drains find the FIFO empty
    tb_info($sformatf("ADC strobes withheld on pair %0d", p));
    env.strobes.adc[p].withhold = 6;
    frames(5);
    check(env.pairs[p].adc.underflows != 0, "testbench: withheld strobes caused no underflow");
    settle(p);
    frames(2);
    check_adc_counters(p);
    read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_ADC_UNDER, 3 << IRQ_ADC_OVER);
    check(vif.irq_o === 1'b1, "irq_o low after the ADC underflow");
    write_ok(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_ADC_UNDER);
    cycles(3);
    check(vif.irq_o === 1'b0, "irq_o high after ADC_UNDER was cleared");

    // Doubled strobes: the FIFO fills and drops samples
    tb_info($sformatf("ADC strobes doubled on pair %0d", p));
    for (int i = 0; i < 6; i++) begin
      to_slot(44);
      double_next_frame(p);
    end
    frames(2);
    check(env.pairs[p].adc.overflows >= 2, "testbench: doubled strobes caused no overflow");
    settle(p);
    frames(2);
    check_adc_counters(p);
    read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_ADC_OVER, 1 << IRQ_ADC_OVER);
    check(vif.irq_o === 1'b1, "irq_o low after the ADC overflow");
    write_ok(pair_addr(p, REG_IRQ_STATUS), 3 << IRQ_ADC_OVER);
    cycles(3);
    check(vif.irq_o === 1'b0, "irq_o high after the ADC flags were cleared");

    // Strobes, doubled ones too, raise nothing while the pair is in reset
    tb_info($sformatf("ADC strobes during a pair reset of pair %0d", p));
    write_at_slot(urand_range(2, 40), pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, err);
    reset_frame = env.frame;
    double_next_frame(p);
    to_slot(44);
    double_next_frame(p);
    while (env.frame < reset_frame + 2) sync();
    check_counter(p, REG_CNT_ADC_OVER, 0, "CNT_ADC_OVER after the reset");
    check_counter(p, REG_CNT_ADC_UNDER, 0, "CNT_ADC_UNDER after the reset");
    read_expect(pair_addr(p, REG_IRQ_STATUS), 0);
    frames(8);
    check(env.pairs[p].adc.started, "ADC FIFO reference not restarted");
    check_adc_counters(p);
    read_expect(pair_addr(p, REG_IRQ_STATUS), 0);
    for (int r = 0; r < TB_PAIRS; r++) begin
      if (r == p) continue;
      check_counter(r, REG_CNT_ADC_OVER, 0, "CNT_ADC_OVER");
      check_counter(r, REG_CNT_ADC_UNDER, 0, "CNT_ADC_UNDER");
    end
  endtask
endclass

localparam int CONV_EDGE_GRID_PHASE = 2;
localparam int DAC_FULL_WITHHELD = 5;
localparam int DAC_FULL_SLOT = 31;
localparam int DAC_FULL_SAMPLES = 15;
localparam int DAC_EXTRA_SLOTS[4] = '{33, 35, 40, 44};
localparam int DAC_EARLY_SLOT = 27;
localparam int ADC_EXTRA_FIRST_SLOT = 30;
localparam int ADC_EMPTY_WITHHELD = 6;
localparam int CONV_EDGE_FLAGS = 1 << IRQ_ADC_OVER | 1 << IRQ_ADC_UNDER | 1 << IRQ_DAC_UNDER;

// DAC strobes held back until a shaper write finds the FIFO full
class mz_tb_dac_fifo_full extends mz_tb_conv_test;
  function new(mz_tb_env env);
    super.new("dac_fifo_full", env);
    budget = 300 * TB_SLOTS + 200000;
  endfunction

  // Hold back five strobes after the writes of a frame. The FIFO holds eight
  // samples after the next writes, and the last write of the frame after finds
  // it full.
  task fill(int p, int round);
    mz_tb_pair_ref pr = env.pairs[p];
    mz_tb_channel channel = env.strobes.channel[p];
    longint unsigned first;
    longint unsigned count;
    int symbols[4][4];
    int expected[$];

    to_slot(DAC_WRITE_LAST_SLOT + 1);
    check(pr.dac.q.size() == 4, $sformatf(
          "testbench: pair %0d DAC FIFO holds %0d samples after the writes, planned 4",
          p,
          pr.dac.q.size()
          ));
    first = env.frame;
    count = channel.dac_count;
    symbols[0] = pr.dac_sym;
    tb_info($sformatf(
            "fill %0d: %0d DAC strobes held back on pair %0d from frame %0d",
            round,
            DAC_FULL_WITHHELD,
            p,
            first
            ));
    env.strobes.dac[p].withhold = DAC_FULL_WITHHELD;

    // Full after the writes of the next frame
    to_slot(DAC_WRITE_LAST_SLOT + 1);
    symbols[1] = pr.dac_sym;
    check(pr.dac.q.size() == CONV_FIFO_DEPTH && pr.dac.overflows == round, $sformatf(
          "testbench: pair %0d DAC FIFO holds %0d samples after %0d full writes",
          p,
          pr.dac.q.size(),
          pr.dac.overflows
          ));

    // Flag and counter around the full write. A read returns one cycle after it
    // completes, so the reads of one round are three cycles apart.
    to_slot(10);
    symbols[2] = pr.dac_sym;
    if (round == 0) begin
      read_flag_edge(p, IRQ_DAC_UNDER, first + 2, DAC_FULL_SLOT, 0, "DAC_UNDER");
      check(vif.irq_o === 1'b0, "irq_o high in the cycle after the full write");
      sync();
      check(vif.irq_o === 1'b1, "irq_o low two cycles after the full write");
      read_expect_at(first + 2, DAC_FULL_SLOT + 4, pair_addr(p, REG_CNT_DAC_UNDER), 1, '1,
                     "CNT_DAC_UNDER after the full write");
    end else begin
      read_expect_at(first + 2, DAC_FULL_SLOT - 2, pair_addr(p, REG_CNT_DAC_UNDER), 32'(round), '1,
                     "CNT_DAC_UNDER before the full write");
      read_flag_edge(p, IRQ_DAC_UNDER, first + 2, DAC_FULL_SLOT, 1, "DAC_UNDER");
      check(vif.irq_o === 1'b1, "irq_o low two cycles after the full write");
    end
    check(pr.dac.overflows == round + 1 && pr.dac.underflows == 0, $sformatf(
          "testbench: pair %0d has %0d full writes and %0d underflows, planned %0d and 0",
          p,
          pr.dac.overflows,
          pr.dac.underflows,
          round + 1
          ));

    // Four extra strobes after the writes bring the FIFO back to its level
    to_slot(DAC_WRITE_LAST_SLOT + 1);
    symbols[3] = pr.dac_sym;
    foreach (symbols[i]) begin
      if (i == 2) begin
        for (int k = 0; k < 3; k++) expected.push_back(symbols[i][k]);
      end else begin
        for (int k = 0; k < 4; k++) expected.push_back(symbols[i][k]);
      end
    end
    foreach (DAC_EXTRA_SLOTS[i]) begin
      env.strobes.dac[p].extra.push_back(longint'(env.cycle) + DAC_EXTRA_SLOTS[i] - env.slot);
    end
    frames(2);

    // The sample of the full write is lost and the rest keep their order
    check(channel.dac_count >= count + DAC_FULL_SAMPLES, "testbench: too few DAC samples seen");
    for (int i = 0; i < DAC_FULL_SAMPLES; i++) begin
      int seen = channel.history[(count+i)%CHANNEL_HISTORY];
      check(seen == expected[i], $sformatf(
            "pair %0d: DAC sample %0d after the fill is %0d, expected %0d",
            p,
            count + i,
            seen,
            expected[i]
            ));
    end
    tb_info($sformatf(
            "fill %0d: %0d DAC samples compared with phase 3 of symbol %0d left out",
            round,
            DAC_FULL_SAMPLES,
            first + 2
            ));
  endtask

  task body();
    int p;

    start();
    p = urand_range(0, TB_PAIRS - 1);
    place_dac(p, CONV_EDGE_GRID_PHASE);
    env.strobes.dac[p].jitter = 0;
    for (int r = 0; r < TB_PAIRS; r++) load_random(r);
    for (int r = 0; r < TB_PAIRS; r++) enter_state(r, ST_DATA, urand_range(3, 6));
    write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_DAC_UNDER);
    frames(20);
    check(vif.irq_o === 1'b0, "irq_o high before the fill");

    fill(p, 0);
    frames(5);
    write_ok(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_DAC_UNDER);
    cycles(3);
    check(vif.irq_o === 1'b0, "irq_o high after DAC_UNDER was cleared");
    fill(p, 1);
    frames(20);

    check(env.pairs[p].dac.overflows == 2 && env.pairs[p].dac.underflows == 0, $sformatf(
          "pair %0d: %0d full writes and %0d underflows after the fills, planned 2 and 0",
          p,
          env.pairs[p].dac.overflows,
          env.pairs[p].dac.underflows
          ));
    check_counter(p, REG_CNT_DAC_UNDER, 2, "CNT_DAC_UNDER");
    read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_DAC_UNDER, CONV_EDGE_FLAGS);
    read_expect(REG_IRQ_SUMMARY, 1 << p);
    for (int r = 0; r < TB_PAIRS; r++) begin
      if (r == p) continue;
      check_conv_counters(r);
      check_counter(r, REG_CNT_DAC_UNDER, 0, "CNT_DAC_UNDER");
      read_expect(pair_addr(r, REG_IRQ_STATUS), 0, 7);
    end
  endtask
endclass

// Converter flags read in the cycle of their event and in the cycle after it
class mz_tb_conv_flag_edges extends mz_tb_conv_test;
  function new(mz_tb_env env);
    super.new("conv_flag_edges", env);
    budget = 600 * TB_SLOTS + 200000;
  endfunction

  // An extra strobe right after the grid strobe that takes the last sample
  task dac_under_edge(int p, bit after);
    mz_tb_dac_fifo   dac = env.pairs[p].dac;
    longint unsigned earlier = dac.underflows;

    write_ok(pair_addr(p, REG_IRQ_STATUS), CONV_EDGE_FLAGS);
    to_slot(20);
    check(dac.q.size() == 1 && dac.discard == 0, $sformatf(
          "testbench: pair %0d DAC FIFO holds %0d samples in slot 20, planned 1", p, dac.q.size()));
    env.strobes.dac[p].extra.push_back(longint'(env.cycle) + DAC_EARLY_SLOT - env.slot);
    read_flag_edge(p, IRQ_DAC_UNDER, env.frame, DAC_EARLY_SLOT, after, "DAC_UNDER");

    // Hold back the next grid strobe, so that the strobe count meets the shaper again
    env.strobes.dac[p].withhold = 1;
    check(dac.underflows == earlier + 1, $sformatf(
          "testbench: pair %0d has %0d DAC underflows, planned %0d", p, dac.underflows, earlier + 1
          ));
    frames(4);
  endtask

  // Strobes held back until a drain finds the FIFO empty
  task adc_under_edge(int p, bit after);
    mz_tb_adc_fifo adc = env.pairs[p].adc;
    longint unsigned earlier;
    int drain = -1;

    settle(p);
    write_ok(pair_addr(p, REG_IRQ_STATUS), CONV_EDGE_FLAGS);
    to_slot(ADC_DRAIN0_SLOT + 7);
    earlier = adc.underflows;
    env.strobes.adc[p].withhold = ADC_EMPTY_WITHHELD;
    for (int i = 0; i < 6 * TB_SLOTS && drain < 0; i++) begin
      sync();
      if (env.slot != ADC_DRAIN1_SLOT - 2 && env.slot != ADC_DRAIN0_SLOT - 2) continue;
      if (adc.q.size() == 0 && adc.zeros == 0) drain = env.slot + 2;
    end
    check(drain >= 0 && adc.underflows == earlier, $sformatf(
          "testbench: pair %0d ADC FIFO not empty before a drain", p));
    read_flag_edge(p, IRQ_ADC_UNDER, env.frame, drain, after, "ADC_UNDER");
    check(adc.underflows == earlier + 1, $sformatf(
          "testbench: pair %0d has %0d ADC underflows, planned %0d", p, adc.underflows, earlier + 1
          ));
  endtask

  // Extra strobes after the grid strobe of slot 26 until one finds the FIFO full
  task adc_over_edge(int p, bit after);
    mz_tb_adc_fifo adc = env.pairs[p].adc;
    longint unsigned earlier = adc.overflows;
    int level;
    int event_slot;

    settle(p);
    write_ok(pair_addr(p, REG_IRQ_STATUS), CONV_EDGE_FLAGS);
    to_slot(ADC_EXTRA_FIRST_SLOT - 2);
    check(settled(p), $sformatf("testbench: pair %0d ADC FIFO left its level", p));
    level = adc.q.size();
    event_slot = ADC_EXTRA_FIRST_SLOT + CONV_FIFO_DEPTH - level;
    for (int k = 0; k <= CONV_FIFO_DEPTH - level; k++) begin
      env.strobes.adc[p].extra.push_back(longint'(env.cycle) + ADC_EXTRA_FIRST_SLOT - env.slot + k);
    end

    // Hold back as many grid strobes as were added, from slot 2 of the next frame
    env.strobes.adc[p].withhold = CONV_FIFO_DEPTH - level + 1;
    read_flag_edge(p, IRQ_ADC_OVER, env.frame, event_slot, after, "ADC_OVER");
    check(adc.overflows == earlier + 1, $sformatf(
          "testbench: pair %0d has %0d ADC overflows, planned %0d", p, adc.overflows, earlier + 1));
  endtask

  task body();
    int p;

    start();
    p = urand_range(0, TB_PAIRS - 1);
    place_dac(p, CONV_EDGE_GRID_PHASE);
    place_adc(p, CONV_EDGE_GRID_PHASE);
    env.strobes.dac[p].jitter = 0;
    env.strobes.adc[p].jitter = 0;
    for (int r = 0; r < TB_PAIRS; r++) load_random(r);
    for (int r = 0; r < TB_PAIRS; r++) enter_state(r, ST_DATA, urand_range(3, 6));
    write_ok(pair_addr(p, REG_IRQ_ENABLE), CONV_EDGE_FLAGS);
    frames(8);
    check(env.pairs[p].adc.started && env.pairs[p].dac.started, "converter FIFOs not started");

    for (int after = 0; after < 2; after++) begin
      tb_info($sformatf("DAC_UNDER on pair %0d, read %s the strobe", p, after ? "after" : "at"));
      dac_under_edge(p, after);
    end
    for (int after = 0; after < 2; after++) begin
      tb_info($sformatf("ADC_UNDER on pair %0d, read %s the drain", p, after ? "after" : "at"));
      adc_under_edge(p, after);
    end
    for (int after = 0; after < 2; after++) begin
      tb_info($sformatf("ADC_OVER on pair %0d, read %s the strobe", p, after ? "after" : "at"));
      adc_over_edge(p, after);
    end
    settle(p);
    frames(4);

    check(env.pairs[p].dac.underflows == 2 && env.pairs[p].adc.overflows == 2, $sformatf(
          "pair %0d: %0d DAC underflows and %0d ADC overflows, planned 2 each",
          p,
          env.pairs[p].dac.underflows,
          env.pairs[p].adc.overflows
          ));
    check_conv_counters(p);
    check_counter(p, REG_CNT_DAC_UNDER, 2, "CNT_DAC_UNDER");
    check_counter(p, REG_CNT_ADC_OVER, 2, "CNT_ADC_OVER");
    read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_ADC_OVER, CONV_EDGE_FLAGS);
    for (int r = 0; r < TB_PAIRS; r++) begin
      if (r == p) continue;
      check_conv_counters(r);
      read_expect(pair_addr(r, REG_IRQ_STATUS), 0, CONV_EDGE_FLAGS);
    end
  endtask
endclass
