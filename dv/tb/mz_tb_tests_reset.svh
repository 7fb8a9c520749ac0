// Reset tests

class mz_tb_reset_mid_traffic extends mz_tb_test;
  function new(mz_tb_env env);
    super.new("reset_mid_traffic", env);
    budget = 1400 * TB_SLOTS + 300000;
  endfunction

  task all_data();
    for (int p = 0; p < TB_PAIRS; p++) load_random(p);
    for (int p = 0; p < TB_PAIRS; p++) enter_state(p, ST_DATA, urand_range(3, 6));
  endtask

  // Two back-to-back transfers, the first completing in a given slot of a given frame
  task pair_of_xfers(longint unsigned frame, int target, mz_tb_apb_req first, mz_tb_apb_req second);
    first.gap  = 0;
    second.gap = 0;
    while (!(env.frame == frame && env.slot == target - 2)) sync();
    env.apb.enqueue(first);
    env.apb.enqueue(second);
    do sync(); while (!second.done);
  endtask

  task body();
    mz_tb_apb_req first;
    mz_tb_apb_req second;
    longint unsigned reset_frame;
    logic [31:0] data;
    bit err;
    int p;
    int q;

    start();
    all_data();
    frames(200);

    // Global reset in mid-traffic, with a read set up in the first cycle after it
    tb_info("global reset");
    first = make_req(0, REG_ID, '0, 4'h0, 0);
    reset_dut(urand_range(2, 20), first);
    do sync(); while (!first.done);
    check(!first.err && first.rdata === ID_VALUE, $sformatf(
          "ID read after the reset: PSLVERR %b data 0x%08h", first.err, first.rdata));
    check(env.frame_of(first.done_cycle) == 0 && env.slot_of(first.done_cycle) == 1,
          "testbench: the first read did not complete in slot 1 of frame 0");

    // Coefficient windows answer with an error through frame 0, and not after it
    p = urand_range(0, TB_PAIRS - 1);
    write_at_slot(20, pair_addr(p, WIN_SHP1 + 4 * urand_range(0, 95)), coef_word(1234), err);
    check(err, "shaper write in frame 0 completed without PSLVERR");
    first  = make_req(0, pair_addr(p, WIN_PRE_STAGE + 4 * urand_range(0, 63)), '0, 4'h0, 0);
    second = make_req(1, pair_addr(p, WIN_SHP1 + 4 * urand_range(0, 95)), coef_word(-77), 4'hF, 0);
    pair_of_xfers(0, 46, first, second);
    check(first.err, "precoder read in slot 46 of frame 0 completed without PSLVERR");
    check(!second.err, "shaper write in slot 0 of frame 1 completed with PSLVERR");
    check(env.frame_of(second.done_cycle) == 1 && env.slot_of(second.done_cycle) == 0,
          "testbench: the second transfer did not complete in slot 0 of frame 1");

    all_data();
    frames(200);

    // Pair reset of one pair while the others carry traffic
    p = urand_range(0, TB_PAIRS - 1);
    tb_info($sformatf("pair reset of pair %0d", p));
    first = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, 0);
    xfer_at_slot(urand_range(1, 44), first);
    check(!first.err, "PAIR_CMD.RESET failed");
    reset_frame = env.frame_of(first.done_cycle);
    tb_info($sformatf(
            "pair %0d reset written in frame %0d slot %0d",
            p,
            reset_frame,
            env.slot_of(
                first.done_cycle
            )
            ));
    read_expect(pair_addr(p, REG_STATUS), 1 << STATUS_IN_RESET, 1 << STATUS_IN_RESET);
    write_error(pair_addr(p, WIN_SHP1 + 4 * urand_range(0, 95)), coef_word(99));
    read_error(pair_addr(p, WIN_EXPORT + 4 * urand_range(0, 63)));
    set_rate(p, urand_range(3, 6), urand_range(3, 6));
    first =
        make_req(1, pair_addr(p, WIN_PRE_STAGE + 4 * urand_range(0, 63)), coef_word(5), 4'hF, 0);
    second = make_req(0, pair_addr(p, WIN_PRE_STAGE + 4 * urand_range(0, 63)), '0, 4'h0, 0);
    pair_of_xfers(reset_frame + 1, 46, first, second);
    check(first.err,
          "precoder write in the last frame of the pair reset completed without PSLVERR");
    check(!second.err,
          "precoder read in the first cycle after the pair reset completed with PSLVERR");
    read_expect(pair_addr(p, REG_STATUS), 0, 1 << STATUS_IN_RESET);
    for (int offset = REG_CNT_TX_UNDERRUN; offset <= REG_CNT_ADC_UNDER; offset += 4) begin
      check_counter(p, offset, 0, "counter after the pair reset");
    end
    frames(3);
    load_random(p);
    enter_state(p, ST_DATA, urand_range(3, 6));
    frames(200);

    // Pair reset requested in the last slot lasts exactly one frame
    q = (p + 1 + urand_range(0, TB_PAIRS - 2)) % TB_PAIRS;
    tb_info($sformatf("pair reset of pair %0d in slot 47", q));
    write_at_slot(TB_SLOTS - 1, pair_addr(q, REG_PAIR_CMD), 1 << CMD_RESET, err);
    reset_frame = env.frame - 1;
    write_at_slot(TB_SLOTS - 1, pair_addr(q, WIN_SHP1), coef_word(7), err);
    check(err, "shaper write in slot 47 of a one-frame pair reset completed without PSLVERR");
    read_ok(pair_addr(q, WIN_SHP1), data);
    read_expect(pair_addr(q, REG_STATUS), 0, 1 << STATUS_IN_RESET);
    load_random(q);
    enter_state(q, ST_DATA, urand_range(3, 6));
    frames(200);
    flags_around_reset(urand_range(0, TB_PAIRS - 1));
  endtask

  // Index and flags read at the cycles where a pair reset changes them
  task flags_around_reset(int p);
    mz_tb_apb_req first;
    mz_tb_apb_req second;
    longint unsigned reset_frame;
    logic [31:0] started = 1 << STATUS_DAC_STARTED | 1 << STATUS_ADC_STARTED;
    logic [31:0] flags = started | 1 << STATUS_IN_RESET;

    tb_info($sformatf("transmit index and flags of pair %0d around a pair reset", p));
    first  = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, 0);
    second = make_req(0, pair_addr(p, REG_TX_DATA_INDEX), '0, 4'h0, 0);
    pair_of_xfers(env.frame + 1, urand_range(2, 40), first, second);
    tb_info($sformatf("TX_DATA_INDEX two cycles after the reset write: %0d", second.rdata));
    check(second.done_cycle == first.done_cycle + 2 && !second.err && second.rdata === '0,
          "TX_DATA_INDEX not zero two cycles after the reset write");
    frames(3);
    load_random(p);
    enter_state(p, ST_DATA, urand_range(3, 6));
    frames(20);

    first  = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, 0);
    second = make_req(0, pair_addr(p, REG_STATUS), '0, 4'h0, 0);
    pair_of_xfers(env.frame + 1, urand_range(2, 40), first, second);
    reset_frame = env.frame_of(first.done_cycle);
    tb_info($sformatf("STATUS two cycles after the reset write: 0x%08h", second.rdata));
    check(
        second.done_cycle == first.done_cycle + 2 && !second.err &&
              (second.rdata & flags) === 32'(1 << STATUS_IN_RESET),
        "STATUS flags two cycles after the reset write");
    read_expect_at(reset_frame + 1, TB_SLOTS - 3, pair_addr(p, REG_STATUS), 1 << STATUS_IN_RESET,
                   flags, "STATUS in the last frame of the reset");
    read_expect_at(reset_frame + 2, 0, pair_addr(p, REG_STATUS), 0, flags,
                   "STATUS in the first frame out of reset");
    read_expect_at(reset_frame + 2, DAC_WRITE_LAST_SLOT - 2, pair_addr(p, REG_STATUS), 0, flags,
                   "STATUS before the DAC FIFO starts");
    read_expect_at(reset_frame + 2, DAC_WRITE_LAST_SLOT + 1, pair_addr(p, REG_STATUS),
                   1 << STATUS_DAC_STARTED, 1 << STATUS_DAC_STARTED | 1 << STATUS_IN_RESET,
                   "STATUS after the DAC FIFO starts");

    // The reference knows the boundary at which the ADC FIFO starts
    for (longint unsigned f = reset_frame + 2; f < reset_frame + 7; f++) begin
      read_expect_at(f, TB_SLOTS - 3, pair_addr(p, REG_STATUS), 0, '0, "STATUS before a boundary");
      read_expect_at(f + 1, 0, pair_addr(p, REG_STATUS), 0, '0, "STATUS after a boundary");
    end
    load_random(p);
    enter_state(p, ST_DATA, urand_range(3, 6));
    frames(20);
  endtask
endclass
