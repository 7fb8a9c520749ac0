// Moves into and out of FAIL

localparam int FAIL_SEG = 300;
localparam int FAIL_EXPORT_TIMEOUT = 250;
localparam int FAIL_STAY = 40;
// The far-end check comes 2^ED_SHIFT frames after the guard, ED_SHIFT at reset
localparam int FAR_CHECK_DELAY = 64;

class mz_tb_seq_fail extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("seq_fail", env);
    budget = 3000 * TB_SLOTS + 400000;
  endfunction

  // Hand a manual state to the sequencer at the next boundary
  task hand_over(int p, int state);
    enable(p);
    set_mode(p, state, 0);
    commit(p);
    frames(1);
    check(!env.pairs[p].manual_act && env.pairs[p].state_act == state, $sformatf(
          "pair %0d: sequencer did not take over state %0d", p, state));
  endtask

  // Manual state from the next boundary, returning its first frame
  task manual_state(int p, int state, output longint unsigned first);
    set_mode(p, state);
    commit(p);
    frames(1);
    check(env.pairs[p].state_act == state, $sformatf("pair %0d: state %0d not in force", p, state));
    first = env.pairs[p].state_since;
  endtask

  // Wait for the move into FAIL in frame due, and check IRQ_STATUS.FAIL,
  // IRQ_SUMMARY and irq_o at the cycles of the interface specification
  task expect_fail(int p, longint unsigned due, int cause);
    longint unsigned first = env.frame0_cycle + due * TB_SLOTS;
    int watched[$] = '{p};

    tb_info($sformatf("pair %0d: FAIL with cause %0d due in frame %0d", p, cause, due));
    while (env.frame + 3 < due) run_seq(1, watched);
    read_expect_at(due - 1, 44, pair_addr(p, REG_IRQ_STATUS), 0, 1 << IRQ_FAIL,
                   "IRQ_STATUS in slot 44 before FAIL");
    fork
      read_expect_at(due, 0, pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_FAIL, 1 << IRQ_FAIL,
                     "IRQ_STATUS in slot 0 of FAIL");
      begin
        while (env.cycle < first) sync();
        check(vif.irq_o === 1'b0, $sformatf("irq_o %b in slot 0 of FAIL, expected 0", vif.irq_o));
        sync();
        check(vif.irq_o === 1'b1, $sformatf("irq_o %b in slot 1 of FAIL, expected 1", vif.irq_o));
      end
    join
    read_expect_at(due, 4, REG_IRQ_SUMMARY, 1 << p, 1 << p, "IRQ_SUMMARY in slot 4 of FAIL");
    check(env.pairs[p].state_act == ST_FAIL && env.pairs[p].state_since == due, $sformatf(
          "pair %0d: model in state %0d since frame %0d, FAIL due from frame %0d",
          p,
          env.pairs[p].state_act,
          env.pairs[p].state_since,
          due
          ));
    expect_state(p, ST_FAIL, 0, cause);

    // Stay silent in FAIL, then clear the flag
    run_seq(FAIL_STAY, watched);
    expect_state(p, ST_FAIL, 0, cause);
    write_ok(pair_addr(p, REG_IRQ_STATUS), 1 << IRQ_FAIL);
    cycles(2);
    check(vif.irq_o === 1'b0, "irq_o still high after the FAIL flag was cleared");
  endtask

  // Leave FAIL through a pair reset, which clears the cause
  task return_by_reset(int p);
    tb_info($sformatf("pair %0d: pair reset ends FAIL", p));
    enable(p, 0);
    pair_cmd(p, 1 << CMD_RESET);
    read_expect(pair_addr(p, REG_SEQ_STATUS), 0);
    frames(4);
    expect_state(p, ST_IDLE, 0, 0);
  endtask

  // Leave FAIL through a manual state, which keeps the cause until a pair reset
  task return_by_manual(int p, int state, int cause);
    longint unsigned first;
    tb_info($sformatf("pair %0d: manual state %0d ends FAIL", p, state));
    enable(p, 0);
    manual_state(p, state, first);
    frames(2);
    expect_state(p, state, 0, cause);
    run_seq(10, '{p});
    return_by_reset(p);
  endtask

  task body();
    int all[$] = '{0, 1, 2, 3};
    longint unsigned first;
    longint unsigned export_first;
    logic [31:0] data;

    // Quiet channels, short segments and timeouts
    quiet_start(all);
    foreach (all[p]) begin
      seq_settings(p, SHORT_QUIET, FAIL_SEG, FAIL_SEG, FAIL_SEG, FAIL_SEG, SHORT_GUARD, 200);
      write_ok(pair_addr(p, REG_SEQ_EXPORT_TIMEOUT), FAIL_EXPORT_TIMEOUT);
      write_ok(pair_addr(p, REG_SEQ_MSE_MAX), p == 0 ? 0 : 32'hFFFF_FFFF);
      write_ok(pair_addr(p, REG_SEQ_ERLE_MIN), 1000000);
      commit(p);
      write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_FAIL);
    end
    frames(2);

    // The master's far-end checks in DUPLEX_TRAIN need a far end on pairs 0 and 1
    tb_info("pair 0: MSE check fails at the end of DUPLEX_TRAIN");
    for (int p = 0; p < 2; p++) env.strobes.channel[p].set_far(FAR_LEVEL);
    manual_state(0, ST_DUPLEX_TRAIN, first);
    frames(urand_range(2, 20));
    hand_over(0, ST_DUPLEX_TRAIN);
    expect_state(0, ST_DUPLEX_TRAIN, 5, 0);
    expect_fail(0, first + FAIL_SEG, 3);
    return_by_reset(0);

    // Silence pair 0 now, because MON_PWR_ED takes hundreds of frames to decay
    env.strobes.channel[0].set_far(0);

    tb_info("pair 1: MSE check passes, export timeout in DFE_EXPORT");
    manual_state(1, ST_DUPLEX_TRAIN, first);
    hand_over(1, ST_DUPLEX_TRAIN);
    run_until(1, ST_DFE_EXPORT, FAIL_SEG + 4, '{1});
    check(env.pairs[1].state_since == first + FAIL_SEG, $sformatf(
          "pair 1: DFE_EXPORT from frame %0d, due from frame %0d",
          env.pairs[1].state_since,
          first + FAIL_SEG
          ));
    check(env.pairs[1].export_loads == 1, "pair 1: export bank not loaded at the move");
    export_first = env.pairs[1].state_since;
    expect_state(1, ST_DFE_EXPORT, 6, 0);
    for (int k = 0; k < PRE_WORDS; k++) read_ok(pair_addr(1, WIN_EXPORT + 4 * k), data);
    expect_fail(1, export_first + FAIL_EXPORT_TIMEOUT, 4);
    return_by_manual(1, ST_IDLE, 4);

    tb_info("pair 2: export timeout in SWITCHOVER");
    manual_state(2, ST_DFE_EXPORT, export_first);
    frames(urand_range(10, 40));
    manual_state(2, ST_SWITCHOVER, first);
    frames(urand_range(2, 20));
    hand_over(2, ST_SWITCHOVER);
    expect_state(2, ST_SWITCHOVER, 7, 0);
    expect_fail(2, export_first + FAIL_EXPORT_TIMEOUT, 4);
    return_by_reset(2);

    // Give the residual the far end's power, because the quiet channel alone
    // leaves both monitors at zero and equal zero powers pass the check
    tb_info("pair 3: ERLE check fails at the end of the final ECHO_TRAIN");
    env.strobes.channel[3].set_far(FAR_LEVEL);
    manual_state(3, ST_ECHO_TRAIN, first);
    frames(urand_range(2, 20));
    hand_over(3, ST_ECHO_TRAIN);
    expect_state(3, ST_ECHO_TRAIN, 4, 0);
    expect_fail(3, first + FAIL_SEG, 2);
    return_by_manual(3, ST_ECHO_TRAIN, 2);

    // An unanswered segment 3 is retried from SILENCE and does not fail
    tb_info("pair 0: unanswered segment 3 returns to SILENCE without FAIL");
    manual_state(0, ST_FAR_TRAIN, first);
    frames(urand_range(2, 20));
    hand_over(0, ST_FAR_TRAIN);
    expect_state(0, ST_FAR_TRAIN, 3, 0);
    run_until(0, ST_SILENCE, FAIL_SEG + 4, '{0});
    check(env.pairs[0].state_since == first + SHORT_GUARD + FAR_CHECK_DELAY + 1, $sformatf(
          "pair 0: SILENCE from frame %0d, due from frame %0d",
          env.pairs[0].state_since,
          first + SHORT_GUARD + FAR_CHECK_DELAY + 1
          ));
    cycles(8);
    expect_state(0, ST_SILENCE, 1, 0);
    read_expect(pair_addr(0, REG_IRQ_STATUS), 0, 1 << IRQ_FAIL);
    return_by_reset(0);

    expect_log(0, '{ST_DUPLEX_TRAIN, ST_FAIL, ST_FAR_TRAIN, ST_SILENCE});
    expect_log(1, '{ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_FAIL, ST_IDLE});
    expect_log(2, '{ST_DFE_EXPORT, ST_SWITCHOVER, ST_FAIL});
    expect_log(3, '{ST_ECHO_TRAIN, ST_FAIL, ST_ECHO_TRAIN});
  endtask
endclass
