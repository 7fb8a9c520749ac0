// Path-metric growth monitor around data mode

localparam int GROWTH_RUN = 40;
localparam int GROWTH_HOLD = 6;
localparam int GROWTH_LOS_COUNT = 8;
localparam int GROWTH_LOS_LIMIT = 40;
localparam int GROWTH_MODE_SLOT = 16;
localparam int GROWTH_COMMIT_SLOT = 28;
localparam int GROWTH_LATE_SLOT = 46;
localparam int GROWTH_ED_SHIFT = 6;

// One pair in manual DATA on its own echo leaves data mode without a pair
// reset, by a commit of DUPLEX_TRAIN, by a commit of DFE_EXPORT and by the
// loss detector, and starts data mode again after breaks of one and of
// several frames. MON_PM_GROWTH is read in the frames around each change.
class mz_tb_mon_growth_hold extends mz_tb_seq_test;
  int p;
  int shift;
  longint unsigned reads;
  longint unsigned unchecked;

  function new(mz_tb_env env);
    super.new("mon_growth_hold", env);
    budget = 700 * TB_SLOTS + 400000;
  endfunction

  task read_growth(longint unsigned frame, int slot, output logic [31:0] value);
    bit err;
    read_in(frame, slot, pair_addr(p, REG_MON_PM_GROWTH), value, err, "MON_PM_GROWTH read");
    check(!err, $sformatf("read of MON_PM_GROWTH in frame %0d completed with PSLVERR", frame));
    reads++;
  endtask

  task expect_growth(longint unsigned frame, int slot, logic [31:0] expected, string what);
    read_expect_at(frame, slot, pair_addr(p, REG_MON_PM_GROWTH), expected, '1, $sformatf(
                   "pair %0d %s: MON_PM_GROWTH", p, what));
    reads++;
  endtask

  // Manual state written and committed in a frame, in force from the next one
  task commit_in(longint unsigned frame, int state, bit manual = 1);
    write_in(frame, GROWTH_MODE_SLOT, pair_addr(p, REG_MODE), {24'h0, 4'(state), 3'h0, manual},
             "MODE write");
    write_in(frame, GROWTH_COMMIT_SLOT, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, "commit");
  endtask

  // A hold of zero cannot be told from a clear
  task check_nonzero(longint unsigned last, logic [31:0] held);
    tb_info($sformatf("pair %0d: MON_PM_GROWTH 0x%06h in the last data frame %0d", p, held, last));
    check(held != 0, $sformatf(
          "pair %0d: MON_PM_GROWTH is zero at the end of data mode in frame %0d", p, last));
  endtask

  // Value after the last update of data mode in frame last
  task last_value(longint unsigned last, output logic [31:0] held);
    read_growth(last, GROWTH_LATE_SLOT, held);
    check_nonzero(last, held);
    while (env.frame <= last) sync();
    check(env.pairs[p].rxd.rx_data != 0, $sformatf(
          "testbench: pair %0d frame %0d is not in data mode", p, last));
  endtask

  // Reads early and late in the frames first to last, all giving the held
  // value, with a manual state committed between the reads of the last frame
  task expect_held(longint unsigned first, longint unsigned last, logic [31:0] held,
                   int next_state = -1);
    for (longint unsigned f = first; f <= last; f++) begin
      expect_growth(f, urand_range(4, GROWTH_MODE_SLOT - 4), held, "held");
      if (f > first) begin
        check(env.pairs[p].rxd.rx_data == 0, $sformatf(
              "testbench: pair %0d frame %0d is in data mode", p, f - 1));
      end
      if (f == last && next_state >= 0) commit_in(f, next_state);
      expect_growth(f, urand_range(GROWTH_COMMIT_SLOT + 4, TB_SLOTS - 1), held, "held");
    end
  endtask

  // The first two frames of a run of data mode from frame first: zero after
  // the first update, then the growth of symbol 0 from zero
  task expect_restart(longint unsigned first, logic [31:0] previous);
    mz_tb_rxd_ref rxd = env.pairs[p].rxd;
    bit symbol_zero;
    int growth;
    logic [31:0] expected;

    expect_growth(first, urand_range(4, 40), previous, "before the first update");
    check(rxd.rx_data == 0, $sformatf(
          "testbench: pair %0d frame %0d before the run is in data mode", p, first - 1));
    expect_growth(first, GROWTH_LATE_SLOT, 0, "first data frame");
    expect_growth(first + 1, urand_range(4, 40), 0, "second data frame before its update");
    symbol_zero = rxd.rx_data != 0 && rxd.data_index == 0 && rxd.growth_valid != 0;
    check(symbol_zero, $sformatf(
          "testbench: pair %0d frame %0d is not receive DATA symbol 0 with a growth", p, first));
    growth   = rxd.growth;
    expected = 32'((growth << 8) >> shift);
    check(expected != 0, $sformatf(
          "testbench: pair %0d growth %0d of symbol 0 gives a zero average", p, growth));
    expect_growth(first + 1, GROWTH_LATE_SLOT, expected, $sformatf(
                  "second data frame, growth %0d of symbol 0", growth));
  endtask

  task body();
    logic [31:0] held;
    longint unsigned last;
    longint unsigned checked;
    longint unsigned limit;

    p = urand_range(0, TB_PAIRS - 1);
    shift = urand_range(4, 8);
    ec_start("short");
    configure(p, 'h2000);
    write_ok(pair_addr(p, REG_MON_CTRL), 32'(GROWTH_ED_SHIFT << 8 | shift));

    // Count no symbol as lost until the sequencer runs in DATA. An energy
    // level of zero leaves the metric as the only way to a loss.
    write_ok(pair_addr(p, REG_SEQ_ED_LEVEL), 0);
    write_ok(pair_addr(p, REG_SEQ_LOS_METRIC), 32'h00FF_FFFF);
    set_rate(p, urand_range(3, 6), urand_range(3, 6));
    checked   = env.pairs[p].seq_reads_checked;
    unchecked = env.regs.seq_reads_unchecked;
    tb_info($sformatf("pair %0d: MON_SHIFT %0d", p, shift));

    // Enter data mode from IDLE
    last = env.frame + 1;
    commit_in(last, ST_DATA);
    expect_restart(last + 1, 0);
    frames(GROWTH_RUN);

    // End data mode with DUPLEX_TRAIN and restart after several frames
    tb_info($sformatf("pair %0d: DUPLEX_TRAIN for %0d frames", p, GROWTH_HOLD));
    last = env.frame + 1;
    commit_in(last, ST_DUPLEX_TRAIN);
    last_value(last, held);
    expect_held(last + 1, last + GROWTH_HOLD, held, ST_DATA);
    expect_restart(last + GROWTH_HOLD + 1, held);
    frames(GROWTH_RUN);

    // End data mode with DUPLEX_TRAIN for one frame
    tb_info($sformatf("pair %0d: DUPLEX_TRAIN for one frame", p));
    last = env.frame + 1;
    commit_in(last, ST_DUPLEX_TRAIN);
    last_value(last, held);
    expect_held(last + 1, last + 1, held, ST_DATA);
    expect_restart(last + 2, held);
    frames(GROWTH_RUN);

    // End data mode in the first frame of DFE_EXPORT
    tb_info($sformatf("pair %0d: DFE_EXPORT for %0d frames", p, GROWTH_HOLD));
    last = env.frame + 1;
    commit_in(last, ST_DFE_EXPORT);
    last_value(last, held);
    expect_held(last + 1, last + GROWTH_HOLD, held, ST_DATA);
    expect_restart(last + GROWTH_HOLD + 1, held);
    frames(GROWTH_RUN);

    // Hand DATA to the sequencer with the metric limit at zero, so that every
    // symbol counts as lost
    tb_info($sformatf("pair %0d: sequencer in DATA, loss after %0d symbols", p, GROWTH_LOS_COUNT));
    enable(p);
    write_ok(pair_addr(p, REG_SEQ_LOS_METRIC), 0);
    write_ok(pair_addr(p, REG_SEQ_LOS_COUNT), GROWTH_LOS_COUNT);
    last  = env.frame + 1;
    limit = last + GROWTH_LOS_LIMIT;
    commit_in(last, ST_DATA, 0);
    do begin
      read_growth(last, GROWTH_LATE_SLOT, held);
      frames(1);
      if (env.pairs[p].state_act == ST_DATA) last++;
    end while (env.pairs[p].state_act == ST_DATA && last < limit);
    check(env.pairs[p].state_act == ST_SILENCE, $sformatf(
          "pair %0d: model in state %0d after the loss count, expected SILENCE",
          p,
          env.pairs[p].state_act
          ));
    tb_info($sformatf("pair %0d: SILENCE from frame %0d", p, env.pairs[p].state_since));
    check_nonzero(last, held);
    expect_held(last + 1, last + GROWTH_HOLD, held);
    read_expect(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_SIGNAL_LOST, 1 << IRQ_SIGNAL_LOST);
    read_expect(pair_addr(p, REG_CNT_SIGNAL_LOST), 1);

    // Every growth read must have been compared with the reference
    frames(2);
    tb_info($sformatf(
            "pair %0d: %0d MON_PM_GROWTH reads, %0d sequencer reads checked",
            p,
            reads,
            env.pairs[p].seq_reads_checked - checked
            ));
    check(env.pairs[p].seq_reads_checked - checked == reads, $sformatf(
          "pair %0d: only %0d of %0d MON_PM_GROWTH reads checked by the reference",
          p,
          env.pairs[p].seq_reads_checked - checked,
          reads
          ));
    check(env.regs.seq_reads_unchecked == unchecked, $sformatf(
          "%0d sequencer and monitor reads left unchecked by the reference",
          env.regs.seq_reads_unchecked - unchecked
          ));
    check(env.pairs[p].rxd.mismatches == 0, $sformatf(
          "pair %0d: %0d decision-side values differ from the model", p, env.pairs[p].rxd.mismatches
          ));
  endtask
endclass
