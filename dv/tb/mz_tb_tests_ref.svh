// Timing reference tests

class mz_tb_pll_ref_failover extends mz_tb_test;
  int preferred;
  int others[$];
  longint unsigned samples_mark[TB_PAIRS];

  // First frame of each pair's present run of usable states, -1 while not usable
  longint usable_from[TB_PAIRS];

  // Keep these empty. Verilator takes no '{}' for a queue argument.
  longint unsigned no_edges[$];
  int no_pairs[$];

  function new(mz_tb_env env);
    super.new("pll_ref_failover", env);
    budget = 400000;
  endfunction

  function logic [31:0] chip_ctrl(bit role, bit auto);
    return {28'h0, auto, 2'(preferred), role};
  endfunction

  function longint unsigned start_of(longint unsigned frame);
    return env.frame0_cycle + frame * TB_SLOTS;
  endfunction

  function string at(longint unsigned when);
    return $sformatf("frame %0d slot %0d", env.frame_of(when), env.slot_of(when));
  endfunction

  // Transfer whose access phase is the given cycle
  task xfer_at_cycle(longint unsigned target, mz_tb_apb_req req);
    req.gap = 0;
    if (env.cycle + 2 > target) begin
      tb_error($sformatf("testbench: transfer wanted in %s, too late", at(target)));
    end
    while (env.cycle + 2 < target) sync();
    xfer(req);
    if (req.done_cycle != target) begin
      tb_error($sformatf(
               "testbench: transfer completed in %s, wanted %s", at(req.done_cycle), at(target)));
    end
  endtask

  function mz_tb_apb_req status_req();
    return make_req(0, REG_CHIP_STATUS, '0, 4'h0, 0);
  endfunction

  // CHIP_STATUS of a completed read against the hold and pair expected
  task expect_status(mz_tb_apb_req req, bit hold, int ref_pair, string what);
    logic [31:0] expected = {29'h0, hold, 2'(ref_pair)};
    tb_info($sformatf(
            "CHIP_STATUS in %s (%s): 0x%08h, expected REF_HOLD %0d REF_IN_USE %0d",
            at(
                req.done_cycle
            ),
            what,
            req.rdata,
            hold,
            ref_pair
            ));
    check(!req.err && req.rdata === expected, $sformatf(
          "CHIP_STATUS %s: PSLVERR %b data 0x%08h, expected 0x%08h",
          what,
          req.err,
          req.rdata,
          expected
          ));
  endtask

  task status_at(longint unsigned target, bit hold, int ref_pair, string what);
    mz_tb_apb_req req = status_req();
    xfer_at_cycle(target, req);
    expect_status(req, hold, ref_pair, what);
  endtask

  // Pair reset written in a given cycle
  task reset_at(int p, longint unsigned target);
    mz_tb_apb_req req = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, 0);
    xfer_at_cycle(target, req);
    check(!req.err, $sformatf("PAIR_CMD.RESET of pair %0d failed", p));
    usable_from[p] = -1;
    tb_info($sformatf("pair %0d reset written in %s", p, at(req.done_cycle)));
  endtask

  // Manual state through MODE and COMMIT; gives the first frame with the state in force
  task commit_state(int p, int state, output longint unsigned from_frame);
    set_mode(p, state);
    if (state == ST_DATA) set_rate(p, urand_range(3, 6), urand_range(3, 6));
    commit_only(p, -1, from_frame);
  endtask

  task commit_only(int p, int gap, output longint unsigned from_frame);
    mz_tb_apb_req req = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, 4'hF, gap);
    xfer(req);
    check(!req.err, $sformatf("COMMIT of pair %0d failed", p));
    from_frame = env.frame_of(req.done_cycle) + 1;
    tb_info($sformatf(
            "pair %0d in state %0d from frame %0d", p, env.pairs[p].state_stage, from_frame));
    if (!(env.pairs[p].state_stage inside {[ST_FAR_TRAIN : ST_DATA]})) usable_from[p] = -1;
    else if (usable_from[p] < 0) usable_from[p] = longint'(from_frame);
  endtask

  // The pair that a move takes: the one usable the longest, the lowest on a tie
  function int longest_usable();
    int best = -1;
    foreach (others[i]) begin
      int p = others[i];
      if (usable_from[p] >= 0 && (best < 0 || usable_from[p] < usable_from[best] ||
                                  (usable_from[p] == usable_from[best] && p < best)))
        best = p;
    end
    return best;
  endfunction

  // Several pairs to one state at the same boundary
  task commit_together(int list[$], int state, output longint unsigned from_frame);
    longint unsigned first;
    longint unsigned each;
    foreach (list[i]) begin
      set_mode(list[i], state);
      if (state == ST_DATA) set_rate(list[i], urand_range(3, 6), urand_range(3, 6));
    end
    to_slot(2);
    foreach (list[i]) begin
      commit_only(list[i], 0, each);
      if (i == 0) first = each;
      if (each != first) tb_error("testbench: commits did not meet at one boundary");
    end
    from_frame = first;
  endtask

  task frames_until(longint unsigned frame);
    while (env.frame < frame) sync();
  endtask

  // Port transitions since the mark, compared exactly
  task expect_edges(string what, longint unsigned hold_at[$], longint unsigned ref_at[$],
                    int ref_to[$]);
    mz_tb_timing_ref timing = env.timing;
    foreach (timing.hold_edges[i]) begin
      tb_info($sformatf("%s: pll_ref_hold_o changed in %s", what, at(timing.hold_edges[i])));
    end
    foreach (timing.ref_edges[i]) begin
      tb_info($sformatf(
              "%s: pll_ref_pair_o changed to %0d in %s",
              what,
              timing.ref_values[i],
              at(
                  timing.ref_edges[i]
              )
              ));
    end
    if (timing.hold_edges != hold_at) begin
      tb_error($sformatf(
               "%s: pll_ref_hold_o changed %0d times, not as expected (%0d changes listed below)",
               what,
               timing.hold_edges.size(),
               hold_at.size()
               ));
      foreach (hold_at[i])
      tb_info($sformatf("%s: hold change expected in %s", what, at(hold_at[i])));
    end
    if (timing.ref_edges != ref_at || timing.ref_values != ref_to) begin
      tb_error($sformatf(
               "%s: pll_ref_pair_o changed %0d times, not as expected (%0d changes listed below)",
               what,
               timing.ref_edges.size(),
               ref_at.size()
               ));
      foreach (ref_at[i]) begin
        tb_info($sformatf("%s: change to %0d expected in %s", what, ref_to[i], at(ref_at[i])));
      end
    end
    timing.mark();
  endtask

  task mark_traffic();
    for (int p = 0; p < TB_PAIRS; p++) samples_mark[p] = env.pairs[p].samples;
  endtask

  // DAC samples of the given pairs compared since the last mark
  task check_traffic(string what, int list[$], longint unsigned frames_run);
    foreach (list[i]) begin
      int p = list[i];
      longint unsigned compared = env.pairs[p].samples - samples_mark[p];
      check(compared + 8 >= 4 * frames_run, $sformatf(
            "%s: pair %0d had %0d DAC samples compared in %0d frames", what, p, compared, frames_run
            ));
    end
    for (int p = 0; p < TB_PAIRS; p++) samples_mark[p] = env.pairs[p].samples;
  endtask

  // Preferred pair reset with REF_AUTO set, then back through FAR_TRAIN to DATA
  task reset_and_return(int slot);
    longint unsigned target;
    longint unsigned loss_cycle;
    longint unsigned move_cycle;
    longint unsigned release_cycle;
    longint unsigned first;
    longint unsigned from_frame;
    int target_pair = longest_usable();

    tb_info($sformatf(
            "reset of reference pair %0d in slot %0d, REF_AUTO set, pair %0d to take",
            preferred,
            slot,
            target_pair
            ));
    mark_traffic();
    expect_edges("before the reset", no_edges, no_edges, no_pairs);
    target = start_of(env.frame + 2) + slot;
    loss_cycle = target + 1;
    move_cycle = start_of(env.frame_of(loss_cycle) + 1);
    release_cycle = move_cycle + TB_SLOTS;
    first = env.frame;
    reset_at(preferred, target);
    if (move_cycle >= target + 6)
      status_at(target + urand_range(3, int'(move_cycle - target - 3)), 1, preferred,
                "hold before the move");
    status_at(move_cycle + urand_range(2, TB_SLOTS - 1), 1, target_pair, "after the move");
    status_at(release_cycle + urand_range(2, TB_SLOTS - 1), 0, target_pair, "after the release");
    frames_until(env.frame_of(release_cycle) + 3);
    expect_edges("reset", {loss_cycle, release_cycle}, {move_cycle}, {target_pair});
    check_traffic("through the reset", others, env.frame - first);

    // Usable again in FAR_TRAIN: the reference returns at the end of its first frame there
    load_random(preferred);
    commit_state(preferred, ST_FAR_TRAIN, from_frame);
    frames_until(from_frame + urand_range(4, 10));
    expect_edges("preferred pair in FAR_TRAIN", no_edges, {start_of(from_frame + 1)}, {preferred});
    status_at(env.cycle + 3, 0, preferred, "preferred pair in FAR_TRAIN");

    // On to DATA: nothing changes
    commit_state(preferred, ST_DATA, from_frame);
    frames_until(from_frame + 5);
    expect_edges("preferred pair back in DATA", no_edges, no_edges, no_pairs);
    status_at(env.cycle + 3, 0, preferred, "preferred pair back in DATA");
    frames(20);
  endtask

  // Preferred pair to FAIL, with the lowest other pair usable but not in DATA
  task fail_and_return();
    longint unsigned from_frame;
    longint unsigned fail_frame;
    longint unsigned first;
    int skipped = others[0];
    int target_pair;
    int moving[$];

    // A pair that goes from DATA to FAR_TRAIN stays usable, so its loop
    // keeps its age and it can still be taken
    commit_state(skipped, ST_FAR_TRAIN, from_frame);
    frames_until(from_frame + 3);
    target_pair = longest_usable();
    tb_info($sformatf(
            "reference pair %0d to FAIL, pair %0d in FAR_TRAIN, pair %0d to take",
            preferred,
            skipped,
            target_pair
            ));
    mark_traffic();
    expect_edges("pair to FAR_TRAIN", no_edges, no_edges, no_pairs);
    first = env.frame;
    commit_state(preferred, ST_FAIL, fail_frame);
    status_at(start_of(fail_frame) + urand_range(2, TB_SLOTS - 1), 1, preferred,
              "FAIL, hold before the move");
    status_at(start_of(fail_frame + 1) + urand_range(2, TB_SLOTS - 1), 1, target_pair,
              "FAIL, after the move");
    status_at(start_of(fail_frame + 2) + urand_range(2, TB_SLOTS - 1), 0, target_pair,
              "FAIL, after the release");
    frames_until(fail_frame + 5);
    expect_edges("FAIL", {start_of(fail_frame), start_of(fail_frame + 2)}, {start_of(fail_frame + 1)
                 }, {target_pair});
    foreach (others[i]) if (others[i] != skipped) moving.push_back(others[i]);
    check_traffic("through FAIL", moving, env.frame - first);

    commit_state(preferred, ST_DATA, from_frame);
    frames_until(from_frame + 5);
    expect_edges("back from FAIL", no_edges, {start_of(from_frame + 1)}, {preferred});
    commit_state(skipped, ST_DATA, from_frame);
    frames_until(from_frame + 20);
    expect_edges("pair back from FAR_TRAIN", no_edges, no_edges, no_pairs);
  endtask

  // REF_AUTO clear: hold stays high and nothing moves until the preferred pair is usable
  task hold_without_auto();
    longint unsigned target;
    longint unsigned from_frame;
    longint unsigned first;

    tb_info($sformatf("reset of reference pair %0d, REF_AUTO clear", preferred));
    write_ok(REG_CHIP_CTRL, chip_ctrl(1, 0));
    frames(3);
    mark_traffic();
    expect_edges("REF_AUTO cleared", no_edges, no_edges, no_pairs);
    first  = env.frame;
    target = start_of(env.frame + 2) + urand_range(1, TB_SLOTS - 2);
    reset_at(preferred, target);
    status_at(start_of(env.frame + 1) + urand_range(2, TB_SLOTS - 1), 1, preferred,
              "frame after the reset");
    frames(urand_range(10, 30));
    status_at(env.cycle + 3, 1, preferred, "later");
    expect_edges("reset without REF_AUTO", {target + 1}, no_edges, no_pairs);
    check_traffic("through the reset", others, env.frame - first);

    load_random(preferred);
    commit_state(preferred, ST_FAR_TRAIN, from_frame);
    frames_until(from_frame + 3);
    expect_edges("preferred pair in FAR_TRAIN", {start_of(from_frame)}, no_edges, no_pairs);
    commit_state(preferred, ST_DATA, from_frame);
    frames_until(from_frame + 3);
    expect_edges("preferred pair back in DATA", no_edges, no_edges, no_pairs);
    write_ok(REG_CHIP_CTRL, chip_ctrl(1, 1));
    frames(10);
  endtask

  // No other pair usable: hold stays high until one is
  task hold_without_candidate();
    longint unsigned target;
    longint unsigned loss_cycle;
    longint unsigned from_frame;
    longint unsigned join_frame;
    int idle[$];
    int joining[$];
    int target_pair;

    tb_info("reset of the reference pair with no other pair usable");
    idle = others;
    foreach (idle[i]) commit_state(idle[i], ST_IDLE, from_frame);
    frames_until(from_frame + 3);
    expect_edges("other pairs in IDLE", no_edges, no_edges, no_pairs);
    target = start_of(env.frame + 2) + TB_SLOTS - 1;
    loss_cycle = target + 1;
    reset_at(preferred, target);
    frames_until(env.frame_of(loss_cycle) + urand_range(8, 20));
    status_at(env.cycle + 3, 1, preferred, "no pair usable");
    expect_edges("no pair usable", {loss_cycle}, no_edges, no_pairs);

    // One or two pairs become usable at one boundary, the lower one is taken
    idle.shuffle();
    joining.push_back(idle[0]);
    if (urand_range(0, 1) == 1) joining.push_back(idle[1]);
    target_pair = TB_PAIRS;
    foreach (joining[i]) if (joining[i] < target_pair) target_pair = joining[i];
    commit_together(joining, urand_range(0, 1) ? ST_DATA : ST_FAR_TRAIN, join_frame);
    status_at(start_of(join_frame) + urand_range(2, TB_SLOTS - 1), 1, preferred,
              "first frame with a pair usable");
    status_at(start_of(join_frame + 1) + urand_range(2, TB_SLOTS - 1), 1, target_pair,
              "after the move");
    status_at(start_of(join_frame + 2) + urand_range(2, TB_SLOTS - 1), 0, target_pair,
              "after the release");
    frames_until(join_frame + 5);
    expect_edges("pair usable again", {start_of(join_frame + 2)}, {start_of(join_frame + 1)}, {
                 target_pair});

    // Preferred pair and the rest back in DATA
    load_random(preferred);
    commit_state(preferred, ST_DATA, from_frame);
    frames_until(from_frame + 3);
    expect_edges("preferred pair back in DATA", no_edges, {start_of(from_frame + 1)}, {preferred});
    foreach (others[i]) begin
      if (env.pairs[others[i]].state_act != ST_DATA) commit_state(others[i], ST_DATA, from_frame);
    end
    frames_until(from_frame + 1);
    mark_traffic();
    frames(30);
    expect_edges("every pair in DATA", no_edges, no_edges, no_pairs);
    check_traffic("every pair in DATA", {others, preferred}, 30);
  endtask

  // Every pair to IDLE at one boundary, the master role, then a new REF_PAIR
  task back_to_master();
    longint unsigned idle_frame;
    longint unsigned role_frame;
    longint unsigned target;
    int all_pairs[$];
    int next_pair = (preferred + 1 + urand_range(0, TB_PAIRS - 2)) % TB_PAIRS;
    mz_tb_apb_req req;

    tb_info("every pair to IDLE, then back to the master role");
    for (int p = 0; p < TB_PAIRS; p++) all_pairs.push_back(p);
    commit_together(all_pairs, ST_IDLE, idle_frame);
    frames_until(idle_frame + 3);
    req = make_req(1, REG_CHIP_CTRL, chip_ctrl(0, 1), 4'hF, -1);
    xfer(req);
    check(!req.err, "CHIP_CTRL write failed");
    role_frame = env.frame_of(req.done_cycle) + 1;
    frames_until(role_frame + 2);
    expect_edges("back to master", {start_of(idle_frame), start_of(role_frame) + 1}, no_edges,
                 no_pairs);
    status_at(env.cycle + 3, 0, preferred, "back to master");

    // REF_PAIR on a master reaches the output two cycles after its write
    target = start_of(env.frame + 1) + urand_range(0, TB_SLOTS - 1);
    req = make_req(1, REG_CHIP_CTRL, {28'h0, 1'b1, 2'(next_pair), 1'b0}, 4'hF, 0);
    xfer_at_cycle(target, req);
    check(!req.err, "CHIP_CTRL write failed");
    frames(2);
    expect_edges("new REF_PAIR on the master", no_edges, {target + 2}, {next_pair});
    status_at(env.cycle + 3, 0, next_pair, "new REF_PAIR on the master");
  endtask

  task body();
    longint unsigned from_frame;
    longint unsigned role_frame;
    mz_tb_apb_req role_req;

    start();
    foreach (usable_from[p]) usable_from[p] = -1;
    preferred = urand_range(0, TB_PAIRS - 1);
    for (int p = 0; p < TB_PAIRS; p++) if (p != preferred) others.push_back(p);
    tb_info($sformatf("preferred pair %0d", preferred));

    // Preferred pair chosen on the master, then the slave role while every pair is in IDLE
    for (int p = 0; p < TB_PAIRS; p++) load_random(p);
    write_ok(REG_CHIP_CTRL, chip_ctrl(0, 1));
    frames(3);
    status_at(env.cycle + 3, 0, preferred, "master");
    env.timing.mark();
    role_req = make_req(1, REG_CHIP_CTRL, chip_ctrl(1, 1), 4'hF, -1);
    xfer(role_req);
    check(!role_req.err, "CHIP_CTRL write failed");
    role_frame = env.frame_of(role_req.done_cycle) + 1;
    frames(2);
    check(env.regs.role_act == 1, "testbench: role not changed to slave");
    expect_edges("slave with every pair in IDLE", {start_of(role_frame) + 1}, no_edges, no_pairs);
    status_at(env.cycle + 3, 1, preferred, "slave with every pair in IDLE");

    // Every pair in DATA, the preferred pair first
    commit_state(preferred, ST_DATA, from_frame);
    frames_until(from_frame + 1);
    foreach (others[i]) commit_state(others[i], ST_DATA, from_frame);
    frames_until(from_frame + 30);
    status_at(env.cycle + 3, 0, preferred, "every pair in DATA");
    env.timing.mark();
    mark_traffic();

    reset_and_return(urand_range(1, TB_SLOTS - 2));
    reset_and_return(TB_SLOTS - 1);
    fail_and_return();
    hold_without_auto();
    hold_without_candidate();
    back_to_master();

    tb_info($sformatf(
            "timing reference: %0d slave cycles compared, %0d losses, %0d moves, %0d returns",
            env.timing.slave_cycles,
            env.timing.losses,
            env.timing.moves,
            env.timing.returns
            ));
    check(env.timing.losses == 6 && env.timing.moves == 4 && env.timing.returns == 4, $sformatf(
          "the reference saw %0d losses, %0d moves and %0d returns, expected 6, 4 and 4",
          env.timing.losses,
          env.timing.moves,
          env.timing.returns
          ));
  endtask
endclass

// Reference moves by the age of the timing loops, with the new pair lost before the release
class mz_tb_ref_move_order extends mz_tb_pll_ref_failover;
  function new(mz_tb_env env);
    super.new(env);
    name   = "ref_move_order";
    budget = 600000;
  endfunction

  // COMMIT whose access phase is the given cycle
  task commit_at(int p, longint unsigned target);
    mz_tb_apb_req req = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, 4'hF, 0);
    xfer_at_cycle(target, req);
    check(!req.err, $sformatf("COMMIT of pair %0d failed", p));
    if (!(env.pairs[p].state_stage inside {[ST_FAR_TRAIN : ST_DATA]})) usable_from[p] = -1;
  endtask

  // Bring a pair back into DATA and the preferred pair back into use
  task restore(int p);
    longint unsigned from_frame;
    load_random(p);
    commit_state(p, ST_DATA, from_frame);
    frames_until(from_frame + 2);
    expect_edges($sformatf("pair %0d back in DATA", p), no_edges, no_edges, no_pairs);
    load_random(preferred);
    commit_state(preferred, ST_FAR_TRAIN, from_frame);
    frames_until(from_frame + 3);
    expect_edges("preferred pair in FAR_TRAIN", no_edges, {start_of(from_frame + 1)}, {preferred});
    commit_state(preferred, ST_DATA, from_frame);
    frames_until(from_frame + 3);
    expect_edges("preferred pair in DATA", no_edges, no_edges, no_pairs);
  endtask

  // The oldest other pair reset in slot 47 of the frame that ends with the move
  task reset_oldest_in_last_slot();
    longint unsigned frame = env.frame + 2;
    longint unsigned loss_cycle = start_of(frame) + urand_range(1, 40);
    int oldest = longest_usable();
    int target_pair;

    reset_at(preferred, loss_cycle - 1);
    reset_at(oldest, start_of(frame) + TB_SLOTS - 1);
    target_pair = longest_usable();
    tb_info($sformatf(
            "reference pair %0d reset in frame %0d, oldest pair %0d reset in slot 47, pair %0d to take",
            preferred,
            frame,
            oldest,
            target_pair
            ));
    status_at(start_of(frame + 1) + urand_range(2, TB_SLOTS - 1), 1, target_pair, "after the move");
    status_at(start_of(frame + 2) + urand_range(2, TB_SLOTS - 1), 0, target_pair,
              "after the release");
    frames_until(frame + 4);
    expect_edges("oldest pair reset in slot 47", {loss_cycle, start_of(frame + 2)}, {
                 start_of(frame + 1)}, {target_pair});
    restore(oldest);
  endtask

  // The new pair reset in the frame between the move and the release
  task reset_before_release();
    longint unsigned frame = env.frame + 2;
    longint unsigned loss_cycle = start_of(frame) + urand_range(1, 40);
    longint unsigned lost_cycle = start_of(frame + 1) + urand_range(4, TB_SLOTS - 2);
    int first_pair = longest_usable();
    int second_pair;

    reset_at(preferred, loss_cycle - 1);
    reset_at(first_pair, lost_cycle - 1);
    second_pair = longest_usable();
    tb_info($sformatf(
            "reference pair %0d reset in frame %0d, new pair %0d reset before the release, pair %0d to take",
            preferred,
            frame,
            first_pair,
            second_pair
            ));
    status_at(start_of(frame + 2) + urand_range(2, TB_SLOTS - 1), 1, second_pair,
              "after the second move");
    status_at(start_of(frame + 3) + urand_range(2, TB_SLOTS - 1), 0, second_pair,
              "after the release");
    frames_until(frame + 5);
    expect_edges("new pair reset before the release", {loss_cycle, start_of(frame + 3)}, {
                 start_of(frame + 1), start_of(frame + 2)}, {first_pair, second_pair});
    restore(first_pair);
  endtask

  // The new pair leaves its usable states at the release boundary
  task leave_at_release();
    longint unsigned frame = env.frame + 2;
    longint unsigned loss_cycle = start_of(frame) + urand_range(1, 40);
    int first_pair = longest_usable();
    int second_pair;

    set_mode(first_pair, ST_IDLE);
    reset_at(preferred, loss_cycle - 1);
    commit_at(first_pair, start_of(frame + 1) + urand_range(4, TB_SLOTS - 2));
    second_pair = longest_usable();
    tb_info($sformatf(
            "reference pair %0d reset in frame %0d, new pair %0d to IDLE at the release, pair %0d to take",
            preferred,
            frame,
            first_pair,
            second_pair
            ));
    status_at(start_of(frame + 2) + urand_range(2, TB_SLOTS - 1), 1, first_pair,
              "new pair lost at the release");
    status_at(start_of(frame + 3) + urand_range(2, TB_SLOTS - 1), 1, second_pair,
              "after the second move");
    status_at(start_of(frame + 4) + urand_range(2, TB_SLOTS - 1), 0, second_pair,
              "after the release");
    frames_until(frame + 6);
    expect_edges("new pair lost at the release", {loss_cycle, start_of(frame + 4)}, {
                 start_of(frame + 1), start_of(frame + 3)}, {first_pair, second_pair});
    restore(first_pair);
  endtask

  task body();
    longint unsigned from_frame;
    int order[$];

    start();
    foreach (usable_from[p]) usable_from[p] = -1;
    preferred = urand_range(0, TB_PAIRS - 1);
    for (int p = 0; p < TB_PAIRS; p++) if (p != preferred) others.push_back(p);
    tb_info($sformatf("preferred pair %0d", preferred));

    // Slave chip with REF_AUTO, the preferred pair in DATA first
    for (int p = 0; p < TB_PAIRS; p++) load_random(p);
    write_ok(REG_CHIP_CTRL, chip_ctrl(1, 1));
    frames(3);
    commit_state(preferred, ST_DATA, from_frame);
    frames_until(from_frame + 2);

    // One other pair usable first, the other two together later
    order = others;
    order.shuffle();
    commit_state(order[0], urand_range(0, 1) ? ST_DATA : ST_FAR_TRAIN, from_frame);
    frames_until(from_frame + urand_range(2, 6));
    commit_together('{order[1], order[2]}, ST_DATA, from_frame);
    frames_until(from_frame + 10);
    env.timing.mark();

    reset_oldest_in_last_slot();
    reset_before_release();
    leave_at_release();

    tb_info($sformatf(
            "timing reference: %0d slave cycles compared, %0d losses, %0d moves, %0d returns, %0d new pairs lost before the release",
            env.timing.slave_cycles,
            env.timing.losses,
            env.timing.moves,
            env.timing.returns,
            env.timing.lost_before_release
            ));
    check(env.timing.lost_before_release == 2,
          "the reference saw the new pair lost other than twice");
  endtask
endclass

// First reference of a new slave, with the role's write at the end of a frame and REF_AUTO clear
class mz_tb_ref_slave_start extends mz_tb_pll_ref_failover;
  // Pair on pll_ref_pair_o as the test expects it, and the changes expected since the last mark
  int shown;
  longint unsigned hold_at[$];
  longint unsigned ref_at[$];
  int ref_to[$];

  function new(mz_tb_env env);
    super.new(env);
    name   = "ref_slave_start";
    budget = 20000;
  endfunction

  function logic [31:0] ctrl_word(bit role, int pair);
    return {28'h0, 1'b0, 2'(pair), role};
  endfunction

  function void expect_ref(longint unsigned when, int pair);
    if (pair == shown) return;
    ref_at.push_back(when);
    ref_to.push_back(pair);
    shown = pair;
  endfunction

  // Run transfers back to back, each completing in its given cycle
  task xfer_chain(mz_tb_apb_req reqs[$], longint unsigned done_at[$], string what);
    if (env.cycle + 2 > done_at[0]) begin
      tb_error($sformatf("testbench: %s wanted from %s, too late", what, at(done_at[0])));
    end
    foreach (reqs[i]) begin
      reqs[i].gap = i == 0 ? 0 : int'(done_at[i] - done_at[i-1]) - 2;
      if (reqs[i].gap < 0) tb_error($sformatf("testbench: %s has transfers too close", what));
    end
    while (env.cycle + 2 < done_at[0]) sync();
    foreach (reqs[i]) env.apb.enqueue(reqs[i]);
    do sync(); while (!reqs[reqs.size()-1].done);
    foreach (reqs[i]) begin
      if (reqs[i].done_cycle != done_at[i]) begin
        tb_error($sformatf(
                 "testbench: %s: transfer %0d completed in %s, wanted %s",
                 what,
                 i,
                 at(
                     reqs[i].done_cycle
                 ),
                 at(
                     done_at[i]
                 )
                 ));
      end
    end
  endtask

  // Write MODE and COMMIT in one frame, so the state is in force from the next
  task commit_in(int p, int state, longint unsigned frame);
    int mode_slot = urand_range(6, 30);
    int commit_slot = urand_range(mode_slot + 3, 43);
    write_in(frame, mode_slot, pair_addr(p, REG_MODE), {24'h0, 4'(state), 3'h0, 1'b1}, $sformatf(
             "MODE of pair %0d", p));
    write_in(frame, commit_slot, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, $sformatf(
             "COMMIT of pair %0d", p));
    tb_info($sformatf(
            "pair %0d: MANUAL state %0d written in slot %0d, COMMIT in slot %0d of frame %0d",
            p,
            state,
            mode_slot,
            commit_slot,
            frame
            ));
  endtask

  // Become slave by a write in slot 47 or 46 of frame n, then make both pairs usable
  task slave_start(int kind);
    string what;
    int old_pair = urand_range(0, TB_PAIRS - 1);
    int earlier_pair;
    int next_pair;
    int role_slot;
    longint unsigned n;
    longint unsigned commit_frame;
    longint unsigned usable_frame;
    mz_tb_apb_req req;
    mz_tb_apb_req ctrl;
    mz_tb_apb_req leading;
    mz_tb_apb_req trailing;

    case (kind)
      0: what = "ROLE and REF_PAIR written in slot 47";
      1: what = "ROLE written earlier, REF_PAIR alone in slot 47";
      default: what = "ROLE and REF_PAIR written in slot 46";
    endcase
    tb_info($sformatf("case: %s", what));
    hold_at.delete();
    ref_at.delete();
    ref_to.delete();

    // Start as master with the old REF_PAIR and REF_AUTO clear
    req = make_req(1, REG_CHIP_CTRL, ctrl_word(0, old_pair), 4'hF, -1);
    xfer(req);
    check(!req.err, "CHIP_CTRL write failed");
    expect_ref(req.done_cycle + 2, old_pair);
    frames(urand_range(2, 4));
    status_at(env.cycle + 3, 0, old_pair, "master");
    n = env.frame + 1;

    // Write ROLE first in the second case, with the old or a third pair
    earlier_pair = old_pair;
    if (kind == 1) begin
      role_slot = urand_range(2, 40);
      if (urand_range(0, 1) == 1)
        earlier_pair = (old_pair + urand_range(1, TB_PAIRS - 1)) % TB_PAIRS;
      req = make_req(1, REG_CHIP_CTRL, ctrl_word(1, earlier_pair), 4'hF, 0);
      xfer_at_cycle(start_of(n) + role_slot, req);
      check(!req.err, "CHIP_CTRL write of ROLE failed");
      expect_ref(req.done_cycle + 2, earlier_pair);
      tb_info($sformatf(
              "ROLE slave with REF_PAIR %0d written in %s", earlier_pair, at(req.done_cycle)));
    end
    next_pair = (earlier_pair + urand_range(1, TB_PAIRS - 1)) % TB_PAIRS;
    tb_info($sformatf(
            "old REF_PAIR %0d, REF_PAIR %0d before the last write, new REF_PAIR %0d, frame n %0d",
            old_pair,
            earlier_pair,
            next_pair,
            n
            ));

    // Write CHIP_CTRL last in frame n and read CHIP_STATUS around it
    ctrl = make_req(1, REG_CHIP_CTRL, ctrl_word(1, next_pair), 4'hF, 0);
    leading = status_req();
    trailing = status_req();
    if (kind == 2) begin
      xfer_chain('{ctrl, leading, trailing},
                 '{start_of(n) + 46, start_of(n + 1), start_of(n + 1) + 2}, what);
      expect_status(leading, 0, next_pair, "still master in slot 0");
      expect_status(trailing, 1, next_pair, "slave in slot 2");
      expect_ref(start_of(n + 1), next_pair);
    end else begin
      xfer_chain('{leading, ctrl, trailing},
                 '{start_of(n) + 45, start_of(n) + 47, start_of(n + 1) + 1}, what);
      expect_status(leading, 0, earlier_pair, "master in slot 45");
      expect_status(trailing, 1, next_pair, "slave in slot 1");
      expect_ref(start_of(n + 1) + 1, next_pair);
    end
    check(!ctrl.err, "CHIP_CTRL write of frame n failed");
    hold_at.push_back(start_of(n + 1) + 1);

    // Make the earlier REF_PAIR usable from frame n + 2, where it must not be taken
    commit_in(earlier_pair, ST_FAR_TRAIN, n + 1);
    status_at(start_of(n + 2), 1, next_pair, "earlier REF_PAIR usable");

    // Make the new REF_PAIR usable some frames later, where hold falls at once
    commit_frame = n + 1 + urand_range(1, 5);
    commit_in(next_pair, ST_DUPLEX_TRAIN, commit_frame);
    usable_frame = commit_frame + 1;
    leading = status_req();
    trailing = status_req();
    xfer_chain('{leading, trailing}, '{start_of(usable_frame) - 2, start_of(usable_frame)},
               "CHIP_STATUS around the boundary");
    expect_status(leading, 1, next_pair, "slot 46 before REF_PAIR is usable");
    expect_status(trailing, 0, next_pair, "first cycle with REF_PAIR usable");
    hold_at.push_back(start_of(usable_frame));
    frames_until(usable_frame + urand_range(2, 5));
    status_at(env.cycle + 3, 0, next_pair, "both pairs usable");
    expect_edges(what, hold_at, ref_at, ref_to);
    back_to_master(next_pair);
  endtask

  // Reset every pair, then return to the master role while every pair is in IDLE
  task back_to_master(int pair);
    int order[$];
    longint unsigned role_frame;
    mz_tb_apb_req req;

    tb_info("every pair reset, then back to the master role");
    hold_at.delete();
    for (int p = 0; p < TB_PAIRS; p++) order.push_back(p);
    order.shuffle();
    foreach (order[i]) begin
      req = make_req(1, pair_addr(order[i], REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, -1);
      xfer(req);
      check(!req.err, $sformatf("PAIR_CMD.RESET of pair %0d failed", order[i]));
      if (order[i] == pair) hold_at.push_back(req.done_cycle + 1);
    end
    frames(3);
    for (int p = 0; p < TB_PAIRS; p++) begin
      check(!env.pairs[p].in_reset && env.pairs[p].state_act == ST_IDLE, $sformatf(
            "testbench: pair %0d not in IDLE after its reset", p));
    end
    status_at(env.cycle + 3, 1, pair, "slave after the pair resets");

    req = make_req(1, REG_CHIP_CTRL, ctrl_word(0, pair), 4'hF, -1);
    xfer(req);
    check(!req.err, "CHIP_CTRL write of the master role failed");
    role_frame = env.frame_of(req.done_cycle) + 1;
    hold_at.push_back(start_of(role_frame) + 1);
    frames_until(role_frame + 2);
    status_at(env.cycle + 3, 0, pair, "back to master");
    expect_edges("back to master", hold_at, no_edges, no_pairs);
    hold_at.delete();
  endtask

  task body();
    int kinds[$] = '{0, 1, 2};

    start();
    env.timing.mark();
    shown = 0;
    kinds.shuffle();
    foreach (kinds[i]) slave_start(kinds[i]);

    tb_info($sformatf(
            "timing reference: %0d slave cycles compared, %0d losses, %0d moves, %0d returns",
            env.timing.slave_cycles,
            env.timing.losses,
            env.timing.moves,
            env.timing.returns
            ));
    check(env.timing.moves == 0 && env.timing.returns == 0, $sformatf(
          "the reference saw %0d moves and %0d returns with REF_AUTO clear, expected none",
          env.timing.moves,
          env.timing.returns
          ));
  endtask
endclass
