// Commands to a pair in reset

// PAIR_CMD writes during and around a pair reset
class mz_tb_reset_commands extends mz_tb_seq_test;
  int requests[$] = '{
      CMD_COMMIT,
      CMD_COMMIT_AT_INDEX,
      CMD_SHP_SWAP,
      CMD_PRE_LOAD,
      CMD_SNAP_REQ,
      CMD_SNAP_RELEASE
  };

  function new(mz_tb_env env);
    super.new("reset_commands", env);
    budget = 400 * TB_SLOTS + 300000;
  endfunction

  // Pair reset that completes in a slot, giving the last frame in reset
  task reset_at(int p, int slot, output longint unsigned last);
    mz_tb_apb_req req = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, 0);
    xfer_at_slot(slot, req);
    check(!req.err, $sformatf("pair %0d: RESET completed with PSLVERR", p));
    last = env.frame_of(req.done_cycle) + 1;
  endtask

  // The frame in which a pair runs again, and STATUS.IN_RESET around it
  task expect_reset_end(int p, longint unsigned last);
    read_expect_at(last, 45, pair_addr(p, REG_STATUS), 1 << STATUS_IN_RESET, 1 << STATUS_IN_RESET,
                   $sformatf("pair %0d STATUS in the last reset frame", p));
    read_expect_at(last + 1, 1, pair_addr(p, REG_STATUS), 0, 1 << STATUS_IN_RESET, $sformatf(
                   "pair %0d STATUS after the reset", p));
  endtask

  task body();
    logic [31:0] data;
    longint unsigned last;
    int p;
    int pre[PRE_WORDS];

    // Short bus gaps, so that each group of writes fits in its frame
    env.apb.max_gap = 1;
    env.apb.long_gap_percent = 0;
    start();
    enter_state(0, ST_DATA, 4);
    for (int q = 1; q < TB_PAIRS; q++) write_ok(pair_addr(q, REG_COMMIT_INDEX), 32'd5);
    frames(2);

    // Each request alone, written while the pair is in reset, then RESET
    // and CLEAR_COUNTERS, which pass and leave the reset as it was
    for (int round = 0; round < 3; round++) begin
      p = 1 + round;
      tb_info($sformatf("pair %0d: every request refused in reset", p));
      set_mode(p, ST_ECHO_TRAIN);
      random_precoder(pre);
      write_pre_stage(p, pre);
      reset_at(p, urand_range(2, 8), last);
      read_expect(pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, '1, 0);
      requests.shuffle();
      foreach (requests[i]) begin
        write_error(pair_addr(p, REG_PAIR_CMD), 1 << requests[i]);
        read_ok(pair_addr(p, REG_PAIR_CMD), data);
        check(data[requests[i]] == 1'b0, $sformatf(
              "pair %0d: request %0d pending after a refused write", p, requests[i]));
      end
      write_error(pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET | 1 << CMD_COMMIT);
      while (env.frame < last) sync();
      cycles(urand_range(0, 8));
      write_ok(pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET);
      write_ok(pair_addr(p, REG_PAIR_CMD), 1 << CMD_CLEAR_COUNTERS);
      write_ok(pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET | 1 << CMD_CLEAR_COUNTERS);
      read_expect(pair_addr(p, REG_PAIR_CMD), 0);
      expect_reset_end(p, last);
      frames(2);
      expect_state(p, ST_IDLE, 0, 0);
    end

    // Requests pending when the reset begins are dropped
    for (int round = 0; round < 3; round++) begin
      p = 1 + round;
      tb_info($sformatf("pair %0d: pending requests dropped by RESET", p));
      frames(1);
      cycles(urand_range(0, 10));
      write_ok(pair_addr(p, REG_SNAP_SEL), 32'h7);
      write_ok(pair_addr(p, REG_PAIR_CMD), PAIR_CMD_REQUESTS & ~(32'(1) << CMD_SNAP_RELEASE));
      read_expect(pair_addr(p, REG_PAIR_CMD), PAIR_CMD_REQUESTS & ~(32'(1) << CMD_SNAP_RELEASE));
      write_ok(pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET);
      last = env.frame + 1;
      read_expect(pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, '1, 0);
      expect_reset_end(p, last);
      frames(2);
      expect_state(p, ST_IDLE, 0, 0);
      read_expect(pair_addr(p, REG_STATUS), 0, 1 << STATUS_SNAP_IN_FORCE);
    end

    // RESET with a request in one write to a running pair: the request is dropped
    tb_info("pair 1: RESET with COMMIT in one write");
    set_mode(1, ST_ECHO_TRAIN);
    frames(1);
    write_ok(pair_addr(1, REG_PAIR_CMD), 1 << CMD_RESET | 1 << CMD_COMMIT | 1 << CMD_PRE_LOAD);
    last = env.frame + 1;
    read_expect(pair_addr(1, REG_PAIR_CMD), 1 << CMD_RESET, '1, 0);
    expect_reset_end(1, last);
    frames(2);
    expect_state(1, ST_IDLE, 0, 0);

    // RESET in slot 47: the flag never reads one, the reset lasts one frame
    tb_info("pair 2: RESET in slot 47");
    reset_at(2, TB_SLOTS - 1, last);
    read_expect_at(last, 2, pair_addr(2, REG_PAIR_CMD), 0, '1,
                   "pair 2 PAIR_CMD after RESET in slot 47");
    write_error(pair_addr(2, REG_PAIR_CMD), 1 << CMD_COMMIT);
    expect_reset_end(2, last);

    // Pair 0 carried DATA throughout
    check(env.pairs[0].state_act == ST_DATA && env.pairs[0].state_changes == 1,
          "pair 0 left DATA during the resets of the other pairs");
    check(env.regs.commands_in_reset >= 9, $sformatf(
          "only %0d commands reached a pair in reset", env.regs.commands_in_reset));
  endtask
endclass
