// Sequencer start in a state set through MODE.MANUAL

localparam int MANUAL_SILENCE_TIMEOUT = 100000;
localparam int MANUAL_ERLE_HIGH = SEQ_COUNT_MAX;
localparam int MANUAL_WATCH_AFTER = 6;
localparam int CHIP_MASTER = 0;
localparam int CHIP_SLAVE = 1;

// Expected state of a pair from a frame on, with the frame in which SEQ_COUNT is 0
typedef struct {
  longint unsigned from;
  int state;
  int segment;
  longint base;
  int cause;
} mz_tb_span_t;

typedef struct {
  longint unsigned frame;
  logic [15:0] addr;
  logic [31:0] data;
  string what;
} mz_tb_planned_write_t;

typedef struct {
  longint unsigned frame;
  bit energy;
} mz_tb_energy_check_t;

class mz_tb_seq_manual_segment extends mz_tb_seq_test;
  int guard;
  int ed_shift;
  int mon_shift;
  int quiet;
  int seg_len[6];
  int check_delay;

  mz_tb_span_t plan[$];
  mz_tb_planned_write_t writes[$];
  mz_tb_energy_check_t energy_checks[$];
  longint unsigned frames_checked;
  int cases_run;

  function new(mz_tb_env env);
    super.new("seq_manual_segment", env);
    budget = 1500 * TB_SLOTS + 300000;
  endfunction

  function string on_off(bit value);
    return value ? "on" : "off";
  endfunction

  // Set short segments whose ends depend on the segment alone
  task settings(int p, int erle_min);
    seq_settings(p, quiet, seg_len[2], seg_len[3], seg_len[4], seg_len[5], guard,
                 MANUAL_SILENCE_TIMEOUT);
    write_ok(pair_addr(p, REG_MON_CTRL), 32'(ed_shift << 8 | mon_shift));
    write_ok(pair_addr(p, REG_SEQ_ERLE_MIN), 32'(erle_min));
    write_ok(pair_addr(p, REG_SEQ_MSE_MAX), 32'hFFFF_FFFF);
    commit(p);
  endtask

  function void expect_from(longint unsigned from, int state, int segment, longint base,
                            int cause = 0);
    mz_tb_span_t span = '{from, state, segment, base, cause};
    plan.push_back(span);
  endfunction

  function void plan_write(longint unsigned frame, logic [15:0] addr, logic [31:0] data,
                           string what);
    mz_tb_planned_write_t w = '{frame, addr, data, what};
    writes.push_back(w);
  endfunction

  function void expect_energy(longint unsigned frame, bit energy);
    mz_tb_energy_check_t e = '{frame, energy};
    energy_checks.push_back(e);
  endfunction

  function bit span_at(longint unsigned frame, output mz_tb_span_t span);
    bit found = 0;
    foreach (plan[i]) begin
      if (plan[i].from <= frame) begin
        span  = plan[i];
        found = 1;
      end
    end
    return found;
  endfunction

  // Check that the far end gave the energy planned at each far-end check
  function void check_energy(int p);
    mz_tb_energy_check_t keep[$];
    foreach (energy_checks[i]) begin
      longint unsigned f = energy_checks[i].frame;
      if (f >= env.frame) begin
        keep.push_back(energy_checks[i]);
      end else if (!env.pairs[p].energy_rec.exists(f)) begin
        tb_error($sformatf("testbench: pair %0d has no energy record of frame %0d", p, f));
      end else if (env.pairs[p].energy_rec[f] != energy_checks[i].energy) begin
        tb_error($sformatf(
                 "testbench: pair %0d energy %0d in check frame %0d, the stimulus planned %0d",
                 p,
                 env.pairs[p].energy_rec[f],
                 f,
                 energy_checks[i].energy
                 ));
      end
    end
    energy_checks = keep;
  endfunction

  // Read state, segment and count in a random slot, against the plan and the model
  task observe(int p);
    logic [31:0] status;
    logic [31:0] seq_status;
    logic [31:0] count;
    longint unsigned frame = env.frame;
    longint expected_count;
    int order[3] = '{0, 1, 2};
    mz_tb_span_t span;

    check_energy(p);
    if (!span_at(frame, span)) return;
    if (env.slot > 38) begin
      tb_error($sformatf("testbench: frame %0d left no slot to read pair %0d", frame, p));
      return;
    end
    to_slot(urand_range(env.slot + 1, 38));
    order.shuffle();
    foreach (order[i]) begin
      case (order[i])
        0: read_ok(pair_addr(p, REG_STATUS), status, 0);
        1: read_ok(pair_addr(p, REG_SEQ_STATUS), seq_status, 0);
        default: read_ok(pair_addr(p, REG_SEQ_COUNT), count, 0);
      endcase
    end
    if (env.frame != frame) begin
      tb_error($sformatf("testbench: reads of frame %0d ended in frame %0d", frame, env.frame));
      return;
    end
    frames_checked++;
    expected_count = longint'(frame) - span.base;

    // The design against the plan
    check(status[3:0] == 4'(span.state), $sformatf(
          "pair %0d frame %0d: STATUS.STATE %0d, expected %0d", p, frame, status[3:0], span.state));
    check(seq_status[3:0] == 4'(span.segment) && seq_status[10:8] == 3'(span.cause), $sformatf(
          "pair %0d frame %0d: SEQ_STATUS.SEGMENT %0d FAIL_CAUSE %0d, expected %0d and %0d",
          p,
          frame,
          seq_status[3:0],
          seq_status[10:8],
          span.segment,
          span.cause
          ));
    if (span.base >= 0) begin
      check(count == 32'(expected_count), $sformatf(
            "pair %0d frame %0d: SEQ_COUNT %0d, expected %0d", p, frame, count, expected_count));
    end

    // The model against the plan
    check(env.pairs[p].state_act == span.state, $sformatf(
          "pair %0d frame %0d: model state %0d, expected %0d",
          p,
          frame,
          env.pairs[p].state_act,
          span.state
          ));
    if (env.pairs[p].seq_status_rec.exists(frame)) begin
      check((env.pairs[p].seq_status_rec[frame] & SEQ_SEGMENT_MASK) == span.segment, $sformatf(
            "pair %0d frame %0d: model segment %0d, expected %0d",
            p,
            frame,
            env.pairs[p].seq_status_rec[frame] & SEQ_SEGMENT_MASK,
            span.segment
            ));
      if (span.base >= 0) begin
        check(env.pairs[p].seq_count_rec[frame] == expected_count, $sformatf(
              "pair %0d frame %0d: model count %0d, expected %0d",
              p,
              frame,
              env.pairs[p].seq_count_rec[frame],
              expected_count
              ));
      end
    end else begin
      tb_error($sformatf("testbench: no model record of pair %0d in frame %0d", p, frame));
    end
  endtask

  // Make the planned writes of each frame in random order, and observe every frame
  task drive(int p, longint unsigned last);
    while (env.frame <= last) begin
      longint unsigned frame = env.frame;
      mz_tb_planned_write_t now[$];
      mz_tb_planned_write_t later[$];
      int slot;

      foreach (writes[i]) begin
        if (writes[i].frame == frame) now.push_back(writes[i]);
        else if (writes[i].frame > frame) later.push_back(writes[i]);
        else tb_error($sformatf("testbench: %s missed its frame", writes[i].what));
      end
      writes = later;
      now.shuffle();
      slot = urand_range(2, 26);
      foreach (now[i]) begin
        write_in(frame, slot, now[i].addr, now[i].data, now[i].what);
        slot += urand_range(3, 4);
      end
      observe(p);
      frames(1);
    end
  endtask

  // Return the pair to IDLE with the far end silent and the sequencer stopped
  task end_case(int p);
    env.strobes.channel[p].set_far(0);
    enable(p, 0);
    pair_cmd(p, 1 << CMD_RESET);
    frames(4);
    expect_state(p, ST_IDLE, 0, 0);
    check(energy_checks.size() == 0, "testbench: far-end checks left unverified");
    plan.delete();
    energy_checks.delete();
  endtask

  // Draw the manual frames, mostly ending before the segment would and now and then after it
  function int manual_length(int first_count, int length);
    int room = length - 2 - first_count;
    if (room >= 1 && urand_range(0, 3) != 0) return urand_range(1, room);
    return urand_range(1, length + 8);
  endfunction

  // Change the role and set a manual state at one boundary, then hand it to the sequencer
  task start_after_role(int p, int role, int state, output longint unsigned first,
                        output longint unsigned running);
    longint unsigned commit_frame;
    longint unsigned enable_frame;
    int manual_frames = manual_length(0, seg_len[3]);

    frames(urand_range(2, 6));
    commit_frame = env.frame;
    first = commit_frame + 1;
    running = commit_frame + manual_frames + 1;
    enable_frame = first + urand_range(0, manual_frames - 1);
    tb_info($sformatf(
            "pair %0d: ROLE %0d and manual state %0d committed in frame %0d",
            p,
            role,
            state,
            commit_frame
            ));
    tb_info($sformatf(
            "pair %0d: manual for %0d frames, ENABLE written in frame %0d",
            p,
            manual_frames,
            enable_frame
            ));
    plan_write(commit_frame, REG_CHIP_CTRL, CHIP_CTRL_RESET | 32'(role), "CHIP_CTRL write");
    plan_write(commit_frame, pair_addr(p, REG_MODE), {24'h0, 4'(state), 4'h1}, "MODE write");
    plan_write(commit_frame, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, "manual commit");
    plan_write(enable_frame, pair_addr(p, REG_SEQ_CTRL), 1, "SEQ_CTRL write");
    plan_write(running - 1, pair_addr(p, REG_MODE), {24'h0, 4'(state), 4'h0}, "MODE clear");
    plan_write(running - 1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT,
               "commit with MANUAL clear");
    expect_from(first, state, 0, first);
  endtask

  // Master chip to slave with a manual ECHO_TRAIN, which is the slave's segment 3
  task case_to_slave(int p, bit far_end);
    longint unsigned first;
    longint unsigned running;
    longint unsigned seg3_last;
    longint unsigned seg4_first;
    longint unsigned check_frame;
    longint unsigned seg5_first;
    longint unsigned export_first;

    tb_info($sformatf("case A, pair %0d: master to slave, far end %s", p, on_off(far_end)));
    if (far_end) env.strobes.channel[p].set_far(FAR_LEVEL);
    start_after_role(p, CHIP_SLAVE, ST_ECHO_TRAIN, first, running);
    expect_from(running, ST_ECHO_TRAIN, 3, first);
    seg3_last  = running > first + seg_len[3] - 1 ? running : first + seg_len[3] - 1;
    seg4_first = seg3_last + 1;
    expect_from(seg4_first, ST_FAR_TRAIN, 4, seg4_first);
    check_frame = seg4_first + check_delay;
    expect_energy(check_frame, far_end);
    if (far_end) begin
      seg5_first   = seg4_first + seg_len[4];
      export_first = seg5_first + seg_len[5];
      expect_energy(seg5_first - 1, 1);
      expect_from(seg5_first, ST_DUPLEX_TRAIN, 5, seg5_first);
      expect_from(export_first, ST_DFE_EXPORT, 6, export_first);
      drive(p, export_first + MANUAL_WATCH_AFTER);
    end else begin
      expect_from(check_frame + 1, ST_SILENCE, 1, check_frame + 1);
      drive(p, check_frame + quiet + MANUAL_WATCH_AFTER);
    end
    end_case(p);
  endtask

  // Slave chip to master with a manual FAR_TRAIN, which is the master's segment 3
  task case_to_master(int p, bit far_end);
    longint unsigned first;
    longint unsigned running;
    longint unsigned check_frame;
    longint unsigned seg3_last;
    longint unsigned seg4_first;
    longint unsigned seg5_first;
    longint unsigned export_first;
    longint unsigned silence_first;

    tb_info($sformatf("case A2, pair %0d: slave to master, far end %s", p, on_off(far_end)));
    if (far_end) env.strobes.channel[p].set_far(FAR_LEVEL);
    start_after_role(p, CHIP_MASTER, ST_FAR_TRAIN, first, running);
    expect_from(running, ST_FAR_TRAIN, 3, first);
    seg3_last   = running > first + seg_len[3] - 1 ? running : first + seg_len[3] - 1;

    // A check whose frame passed in manual mode is not made
    check_frame = first + check_delay;
    if (check_frame >= running) expect_energy(check_frame, far_end);
    if (far_end || check_frame < running) expect_energy(seg3_last, far_end);
    if (far_end) begin
      seg4_first   = seg3_last + 1;
      seg5_first   = seg4_first + seg_len[4];
      export_first = seg5_first + seg_len[5];
      expect_from(seg4_first, ST_ECHO_TRAIN, 4, seg4_first);
      expect_from(seg5_first, ST_DUPLEX_TRAIN, 5, seg5_first);
      expect_energy(seg5_first + check_delay, 1);
      expect_energy(export_first - 1, 1);
      expect_from(export_first, ST_DFE_EXPORT, 6, export_first);
      drive(p, export_first + MANUAL_WATCH_AFTER);
    end else begin
      silence_first = (check_frame >= running ? check_frame : seg3_last) + 1;
      expect_from(silence_first, ST_SILENCE, 1, silence_first);
      expect_from(silence_first + 2 * quiet, ST_ECHO_TRAIN, 2, silence_first + 2 * quiet);
      drive(p, silence_first + 2 * quiet + MANUAL_WATCH_AFTER);
    end
    end_case(p);
  endtask

  // Master in segment 2 commits its own state through MODE.MANUAL
  task case_present_state(int p, int variant);
    bit far_end = variant != 1;
    bit erle_fail = variant == 2;
    longint unsigned enable_frame;
    longint unsigned seg2_first;
    longint unsigned commit_frame;
    longint unsigned running;
    longint unsigned seg4_last;
    longint unsigned seg5_first;
    int manual_frames;
    bit erle_known;
    longint power_d;
    longint power_r;

    tb_info($sformatf(
            "case B, pair %0d: ECHO_TRAIN committed in segment 2, far end %s", p, on_off(far_end)));
    tb_info($sformatf("pair %0d: ERLE check set to %s", p, erle_fail ? "fail" : "pass"));
    settings(p, erle_fail ? MANUAL_ERLE_HIGH : 0);
    frames(urand_range(2, 6));
    enable_frame = env.frame;
    seg2_first = enable_frame + 2 + 2 * quiet;
    commit_frame = seg2_first + urand_range(0, seg_len[2] - 1);
    manual_frames = manual_length(int'(commit_frame - seg2_first) + 1, seg_len[4]);
    running = commit_frame + manual_frames + 1;
    tb_info($sformatf(
            "pair %0d: ENABLE in frame %0d, manual ECHO_TRAIN committed in frame %0d",
            p,
            enable_frame,
            commit_frame
            ));
    tb_info($sformatf("pair %0d: manual for %0d frames", p, manual_frames));
    plan_write(enable_frame, pair_addr(p, REG_SEQ_CTRL), 1, "SEQ_CTRL write");
    plan_write(commit_frame, pair_addr(p, REG_MODE), {24'h0, 4'(ST_ECHO_TRAIN), 4'h1},
               "MODE write");
    plan_write(commit_frame, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, "manual commit");
    plan_write(running - 1, pair_addr(p, REG_MODE), {24'h0, 4'(ST_ECHO_TRAIN), 4'h0}, "MODE clear");
    plan_write(running - 1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT,
               "commit with MANUAL clear");
    expect_from(enable_frame, ST_IDLE, 0, -1);
    expect_from(enable_frame + 2, ST_SILENCE, 1, enable_frame + 2);
    expect_from(seg2_first, ST_ECHO_TRAIN, 2, seg2_first);

    // The state does not change at the manual commit, so SEQ_COUNT goes on
    expect_from(commit_frame + 1, ST_ECHO_TRAIN, 0, seg2_first);
    expect_from(running, ST_ECHO_TRAIN, 4, seg2_first);
    seg4_last  = running > seg2_first + seg_len[4] - 1 ? running : seg2_first + seg_len[4] - 1;
    seg5_first = seg4_last + 1;

    // Keep the line quiet through SILENCE and start the far end at the manual commit
    drive(p, commit_frame - 1);
    if (far_end) env.strobes.channel[p].set_far(FAR_LEVEL);
    if (erle_fail) begin
      expect_from(seg5_first, ST_FAIL, 0, seg5_first, 2);
      drive(p, seg4_last);
      erle_known = env.pairs[p].mon_rec.exists(seg4_last);
      if (erle_known) begin
        power_d = env.pairs[p].mon_rec[seg4_last][MON_PWR_D];
        power_r = env.pairs[p].mon_rec[seg4_last][MON_PWR_R];
      end
      check(erle_known && power_d < longint'(MANUAL_ERLE_HIGH) * power_r, $sformatf(
            "testbench: pair %0d monitors in frame %0d do not fail the ERLE check", p, seg4_last));
      drive(p, seg5_first + MANUAL_WATCH_AFTER);
    end else begin
      expect_from(seg5_first, ST_DUPLEX_TRAIN, 5, seg5_first);
      expect_energy(seg5_first + check_delay, far_end);
      if (far_end) begin
        expect_energy(seg5_first + seg_len[5] - 1, 1);
        expect_from(seg5_first + seg_len[5], ST_DFE_EXPORT, 6, seg5_first + seg_len[5]);
        drive(p, seg5_first + seg_len[5] + MANUAL_WATCH_AFTER);
      end else begin
        expect_from(seg5_first + check_delay + 1, ST_SILENCE, 1, seg5_first + check_delay + 1);
        drive(p, seg5_first + check_delay + 1 + MANUAL_WATCH_AFTER);
      end
    end
    end_case(p);
  endtask

  // Run the cases named in +CASES, or every case
  function bit selected(string name);
    string list;
    int start = 0;
    bit found = 0;
    if (!$value$plusargs("CASES=%s", list)) found = 1;
    for (int i = 0; i <= list.len() && !found; i++) begin
      if (i == list.len() || list[i] == ",") begin
        found = list.substr(start, i - 1) == name;
        start = i + 1;
      end
    end
    if (found) cases_run++;
    return found;
  endfunction

  // Set the role for the next case while every pair is in IDLE
  task set_role(int role);
    if (env.regs.role_act == 1'(role)) return;
    tb_info($sformatf("ROLE %0d with every pair in IDLE", role));
    write_ok(REG_CHIP_CTRL, CHIP_CTRL_RESET | 32'(role));
    frames(2);
  endtask

  task body();
    int all[$] = '{0, 1, 2, 3};
    int pair_a = urand_range(0, TB_PAIRS - 1);
    int pair_a2 = urand_range(0, TB_PAIRS - 1);
    int pair_b = urand_range(0, TB_PAIRS - 1);
    bit far_a = urand_range(0, 1);
    bit far_a2 = urand_range(0, 1);
    int variant_b = urand_range(0, 2);

    // Draw short segments with both far-end checks inside each
    guard = urand_range(0, 8);
    ed_shift = urand_range(2, 3);
    mon_shift = urand_range(4, 10);
    quiet = urand_range(4, 12);
    check_delay = guard + (1 << ed_shift);
    for (int s = 2; s <= 5; s++) seg_len[s] = urand_range(check_delay + 6, 60);
    tb_info($sformatf(
            "SEQ_GUARD %0d, ED_SHIFT %0d, MON_SHIFT %0d, SEQ_QUIET %0d",
            guard,
            ed_shift,
            mon_shift,
            quiet
            ));
    tb_info($sformatf(
            "SEQ_SEG2 to SEQ_SEG5: %0d %0d %0d %0d", seg_len[2], seg_len[3], seg_len[4], seg_len[5]
            ));

    quiet_start(all);
    foreach (all[p]) settings(p, 0);
    frames(2);

    if (selected("a")) case_to_slave(pair_a, far_a);
    if (selected("a2")) begin
      set_role(CHIP_SLAVE);
      case_to_master(pair_a2, far_a2);
    end
    if (selected("b")) begin
      set_role(CHIP_MASTER);
      case_present_state(pair_b, variant_b);
    end

    foreach (all[p]) expect_state(p, ST_IDLE, 0, 0);
    tb_info($sformatf("%0d frames checked against the plan", frames_checked));
    check(cases_run > 0, "+CASES names no case of this test");
    check(frames_checked >= 20 * cases_run, $sformatf(
          "only %0d frames checked in %0d cases", frames_checked, cases_run));
  endtask
endclass
