// Sequencer, monitor, snapshot and reset tests

localparam int FAR_LEVEL = 4000;
localparam int SHORT_QUIET = 48;
localparam int SHORT_GUARD = 32;

virtual class mz_tb_seq_test extends mz_tb_ec_test;
  function new(string name, mz_tb_env env);
    super.new(name, env);
  endfunction

  // Quiet channels on the listed pairs before the reset, so the DC estimate starts at zero
  task quiet_start(int list[$]);
    foreach (list[i]) env.strobes.channel[list[i]].quiet();
    start();
    foreach (list[i]) place_adc(list[i], urand_range(1, 21));
  endtask

  // Staged sequencer settings, committed together. The tests shorten every
  // segment and timeout through these registers so that a run stays within
  // about three minutes of one core.
  task seq_settings(int p, int quiet, int seg2, int seg3, int seg4, int seg5, int guard,
                    int silence_timeout);
    write_ok(pair_addr(p, REG_SEQ_QUIET), 32'(quiet));
    write_ok(pair_addr(p, REG_SEQ_SEG2), 32'(seg2));
    write_ok(pair_addr(p, REG_SEQ_SEG3), 32'(seg3));
    write_ok(pair_addr(p, REG_SEQ_SEG4), 32'(seg4));
    write_ok(pair_addr(p, REG_SEQ_SEG5), 32'(seg5));
    write_ok(pair_addr(p, REG_SEQ_GUARD), 32'(guard));
    write_ok(pair_addr(p, REG_SEQ_SILENCE_TIMEOUT), 32'(silence_timeout));
  endtask

  task enable(int p, bit on = 1);
    write_ok(pair_addr(p, REG_SEQ_CTRL), 32'(on));
  endtask

  // Sequencer state and monitors read in a random slot of every frame
  task poll_seq(int p);
    logic [31:0] data;
    int unsigned offsets[] = '{
        REG_STATUS,
        REG_SEQ_STATUS,
        REG_SEQ_COUNT,
        REG_MON_PWR_D,
        REG_MON_PWR_R,
        REG_MON_PWR_ED
    };
    offsets.shuffle();
    foreach (offsets[i]) read_ok(pair_addr(p, offsets[i]), data);
  endtask

  task run_seq(longint unsigned count, int list[$]);
    longint unsigned last = env.frame + count;
    while (env.frame < last) begin
      frames(1);
      cycles(urand_range(0, 30));
      foreach (list[i]) poll_seq(list[i]);
    end
  endtask

  // Run until a pair reaches a state, at most limit frames
  task run_until(int p, int state, longint unsigned limit, int list[$]);
    longint unsigned last = env.frame + limit;
    while (env.pairs[p].state_act != state && env.frame < last) run_seq(1, list);
    check(env.pairs[p].state_act == state, $sformatf(
          "pair %0d: model did not reach state %0d within %0d frames", p, state, limit));
  endtask

  // The design's state, segment and cause against the reference, read now
  task expect_state(int p, int state, int segment, int cause);
    logic [31:0] data;
    read_ok(pair_addr(p, REG_STATUS), data);
    check(data[3:0] == 4'(state), $sformatf(
          "pair %0d: STATUS.STATE %0d, expected %0d", p, data[3:0], state));
    read_ok(pair_addr(p, REG_SEQ_STATUS), data);
    check(data[3:0] == 4'(segment) && data[10:8] == 3'(cause), $sformatf(
          "pair %0d: SEQ_STATUS 0x%03h, expected segment %0d cause %0d", p, data, segment, cause));
  endtask

  // The model's state sequence must contain these states in this order
  task expect_log(int p, int states[$]);
    int at = 0;
    foreach (env.pairs[p].state_log[i]) begin
      if (at < states.size() && env.pairs[p].state_log[i] == states[at]) at++;
    end
    check(at == states.size(), $sformatf(
          "pair %0d: states %p, expected the order %p", p, env.pairs[p].state_log, states));
  endtask
endclass

// ENABLE, quiet count, master to ECHO_TRAIN, silence timeout, FAIL until a
// pair reset, and the master's retry after an unanswered segment 3
class mz_tb_seq_silence extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("seq_silence", env);
    budget = 2200 * TB_SLOTS + 300000;
  endfunction

  task body();
    int watched[$] = '{0, 2};
    logic [31:0] data;
    longint unsigned silence_first;

    // Quiet pairs 0, 1 and 3, while pair 2 keeps the loud default ramp
    quiet_start('{0, 1, 3});
    for (int p = 0; p < 3; p++) seq_settings(p, SHORT_QUIET, 400, 400, 400, 400, SHORT_GUARD, 200);
    for (int p = 0; p < 3; p++) commit(p);
    write_ok(pair_addr(2, REG_IRQ_ENABLE), 1 << IRQ_FAIL);
    frames(2);

    tb_info("ENABLE on pairs 0 to 2, pair 3 stays in IDLE");
    for (int p = 0; p < 3; p++) enable(p);
    expect_state(0, ST_IDLE, 0, 0);
    run_until(0, ST_SILENCE, 4, watched);
    expect_state(0, ST_SILENCE, 1, 0);
    silence_first = env.pairs[0].state_since;
    run_until(0, ST_ECHO_TRAIN, 2 * SHORT_QUIET + 8, watched);
    run_until(1, ST_ECHO_TRAIN, 4, watched);
    expect_state(0, ST_ECHO_TRAIN, 2, 0);
    check(env.pairs[0].state_since == silence_first + 2 * SHORT_QUIET, $sformatf(
          "pair 0: ECHO_TRAIN from frame %0d, expected 2 x SEQ_QUIET after frame %0d",
          env.pairs[0].state_since,
          silence_first
          ));
    read_expect(pair_addr(0, REG_SEQ_STATUS), 1 << SEQ_GUARD_BIT, 1 << SEQ_GUARD_BIT);

    tb_info("silence timeout on the loud pair");
    run_until(2, ST_FAIL, 220, watched);
    cycles(8);
    expect_state(2, ST_FAIL, 0, 1);
    read_expect(pair_addr(2, REG_IRQ_STATUS), 1 << IRQ_FAIL, 1 << IRQ_FAIL);
    check(vif.irq_o === 1'b1, "irq_o low with IRQ_STATUS.FAIL enabled");
    run_seq(100, watched);
    expect_state(2, ST_FAIL, 0, 1);
    write_ok(pair_addr(2, REG_IRQ_STATUS), 1 << IRQ_FAIL);

    tb_info("pair reset ends FAIL, and the pair starts again from IDLE");
    pair_cmd(2, 1 << CMD_RESET);
    read_expect(pair_addr(2, REG_SEQ_STATUS), 0);
    frames(3);
    check(env.pairs[2].state_act == ST_SILENCE, "pair 2 did not return to SILENCE");
    expect_state(2, ST_SILENCE, 1, 0);
    run_until(2, ST_FAIL, 220, watched);
    enable(2, 0);
    pair_cmd(2, 1 << CMD_RESET);
    frames(4);
    expect_state(2, ST_IDLE, 0, 0);

    run_seq(50, '{0, 3});
    expect_state(3, ST_IDLE, 0, 0);
    read_ok(pair_addr(3, REG_SEQ_COUNT), data);
    tb_info("pair 0: unanswered segment 3 returns to SILENCE");
    run_until(0, ST_SILENCE, 900, watched);
    expect_state(0, ST_SILENCE, 1, 0);
    read_expect(pair_addr(0, REG_IRQ_STATUS), 1 << IRQ_STATE_CHANGE,
                1 << IRQ_STATE_CHANGE | 1 << IRQ_FAIL);
    run_until(0, ST_ECHO_TRAIN, 2 * SHORT_QUIET + 8, watched);
    expect_state(0, ST_ECHO_TRAIN, 2, 0);

    expect_log(0, '{ST_SILENCE, ST_ECHO_TRAIN, ST_FAR_TRAIN, ST_SILENCE, ST_ECHO_TRAIN});
    expect_log(2, '{ST_SILENCE, ST_FAIL, ST_SILENCE, ST_FAIL});
    check(env.pairs[3].state_changes == 0, "pair 3 left IDLE without ENABLE");
    check(env.pairs[0].seq_reads_checked > 600, $sformatf(
          "only %0d sequencer reads of pair 0 checked", env.pairs[0].seq_reads_checked));
  endtask
endclass

// Slave waits for onset past the silence timeout and starts on the far end's
// energy, and energy before its guard has passed is no onset
class mz_tb_seq_slave_onset extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("seq_slave_onset", env);
    budget = 2200 * TB_SLOTS + 300000;
  endfunction

  task body();
    int watched[$] = '{0, 1};
    logic [31:0] data;
    longint unsigned last_energy;
    longint unsigned armed_at;

    quiet_start('{0, 1});
    write_ok(REG_CHIP_CTRL, CHIP_CTRL_RESET | 1);
    for (int p = 0; p < 2; p++) begin
      seq_settings(p, SHORT_QUIET, 120, 150, 400, 400, SHORT_GUARD, p == 0 ? 100 : 1000);
      write_ok(pair_addr(p, REG_SEQ_ERLE_MIN), 0);
      write_ok(pair_addr(p, REG_RX_FFE_CTRL), 32'h0040_0A0A);
      commit(p);
    end
    frames(2);
    for (int p = 0; p < 2; p++) enable(p);

    // Pair 1 hears a far end from its entry to SILENCE, which must not start it
    tb_info("pair 1: far-end signal before the slave's guard has passed");
    env.strobes.channel[1].set_far(FAR_LEVEL / 16);
    run_seq(SHORT_QUIET + 10, watched);
    read_expect(pair_addr(1, REG_SEQ_STATUS), 1 << SEQ_ENERGY | 1,
                1 << SEQ_ENERGY | 1 << SEQ_ONSET_WAIT | 15);
    env.strobes.channel[1].set_far(0);

    // Pair 1 must arm no sooner than SEQ_QUIET frames after its last energy
    tb_info("slave waits for onset past SEQ_SILENCE_TIMEOUT");
    last_energy = env.frame;
    armed_at = 0;
    for (int f = 0; f < SHORT_QUIET + 200; f++) begin
      run_seq(1, watched);
      read_ok(pair_addr(1, REG_SEQ_STATUS), data);
      if (data[SEQ_ENERGY]) last_energy = env.frame;
      if (data[SEQ_ONSET_WAIT] && armed_at == 0) armed_at = env.frame;
    end
    expect_state(0, ST_SILENCE, 1, 0);
    read_expect(pair_addr(0, REG_SEQ_STATUS), 1 << SEQ_ONSET_WAIT, 1 << SEQ_ONSET_WAIT);
    tb_info($sformatf("pair 1: last energy in frame %0d, armed in frame %0d", last_energy, armed_at
            ));
    check(armed_at != 0, "pair 1: never armed after the far end went quiet");
    check(armed_at >= last_energy + SHORT_QUIET, "pair 1: armed within SEQ_QUIET of energy");
    expect_state(1, ST_SILENCE, 1, 0);

    tb_info("far-end signal on pair 0");
    env.strobes.channel[0].set_far(FAR_LEVEL);
    run_until(0, ST_FAR_TRAIN, 40, watched);
    expect_state(0, ST_FAR_TRAIN, 2, 0);
    read_expect(pair_addr(0, REG_SEQ_STATUS), 1 << SEQ_ENERGY | 1 << SEQ_GUARD_BIT,
                1 << SEQ_ENERGY | 1 << SEQ_GUARD_BIT | 1 << SEQ_ONSET_WAIT);
    run_until(0, ST_ECHO_TRAIN, 130, watched);
    expect_state(0, ST_ECHO_TRAIN, 3, 0);
    run_until(0, ST_FAR_TRAIN, 160, watched);
    expect_state(0, ST_FAR_TRAIN, 4, 0);
    run_seq(60, watched);
    expect_state(1, ST_SILENCE, 1, 0);
    expect_log(0, '{ST_SILENCE, ST_FAR_TRAIN, ST_ECHO_TRAIN, ST_FAR_TRAIN});
    check(env.pairs[1].state_log.size() == 1, "pair 1 left SILENCE without a far end");
  endtask
endclass

// Sequencer stopped in SILENCE by ENABLE or by a manual SILENCE, or in DATA
// by ENABLE: the quiet and loss counts go on, a slave arms, and the counts
// decide again once it runs
class mz_tb_seq_silence_stop extends mz_tb_seq_test;
  localparam int STOP_QUIET = 4;
  localparam logic [31:0] STOP_MON_CTRL = 32'h0000_0204;
  localparam logic [31:0] STOP_ED_LEVEL = 32'h0000_8000;
  localparam int STOP_TIMEOUT = 100000;
  localparam int STOP_GUARD = 1024;
  localparam int STOP_SEG2 = 16384;
  localparam int QUIET_FRAMES = 30;
  localparam logic [31:0] DATA_LOS_METRIC = 32'h00FF_FFFF;
  localparam int DATA_FRAMES_MAX = 200;
  // Leave RX_DATA and FFE_ON to the model's check
  localparam int CHECKED_FIELDS = 'h77F;

  // Prediction for the frame in progress, from the test's own quiet count
  int pair;
  bit slave;
  int timeout;
  int seg2;
  int state;
  int segment;
  int count;
  bit count_known;
  int quiet_count;
  bit reached;
  bit armed;
  int cause;
  bit enable_now;
  bit enable_next;
  bit manual_now;
  bit manual_next;
  bit mode_manual;
  int mode_state;
  bit commit_now;
  int los_count;
  int loss_count;
  bit lost;
  bit watch_loss;

  // Writes of the next frame, and what the reads showed
  logic [15:0] write_addr[$];
  logic [31:0] write_data[$];
  int seen_state;
  longint unsigned seen_since;
  longint unsigned last_energy;
  longint unsigned data_energy;
  longint unsigned frames_checked;
  int onset_stopped;
  int onset_running;
  int armed_running;
  bit case_failed;
  int cases_failed;

  function new(mz_tb_env env);
    super.new("seq_silence_stop", env);
    budget = 1200 * TB_SLOTS + 300000;
  endfunction

  function void queue_write(int unsigned offset, logic [31:0] data);
    write_addr.push_back(pair_addr(pair, offset));
    write_data.push_back(data);
    case (offset)
      REG_SEQ_CTRL: enable_next = data[0];
      REG_MODE: begin
        mode_manual = data[0];
        mode_state  = int'(data[7:4]);
      end
      REG_PAIR_CMD: begin
        commit_now = data[CMD_COMMIT];
        if (commit_now) manual_next = mode_manual;
      end
      default: ;
    endcase
  endfunction

  task read_now(longint unsigned frame, int slot, int unsigned offset, output logic [31:0] data);
    bit err;
    read_in(frame, slot, pair_addr(pair, offset), data, err, "sequencer read");
    check(!err, $sformatf("pair %0d: read of 0x%03h completed with PSLVERR", pair, offset));
  endtask

  // One frame: the queued writes and the reads in random slots, then the
  // check of the reads and the prediction for the boundary that ends it
  task step(int far_level = -1);
    longint unsigned frame = env.frame;
    int accesses[$] = '{-1, -2, -3};
    int slot = urand_range(2, 8);
    int at = 0;
    bit energy;
    bit run = enable_now && !manual_now;
    logic [31:0] status;
    logic [31:0] seq_status;
    logic [31:0] seq_count;
    logic [31:0] power;
    logic [31:0] irq_status;
    logic [31:0] expected;
    logic irq_line;

    if (case_failed) return;
    if (far_level >= 0) env.strobes.channel[pair].set_far(far_level);

    // Keep the writes in order among the shuffled reads
    if (watch_loss) accesses.push_back(-4);
    accesses.shuffle();
    foreach (write_addr[i]) begin
      at = urand_range(at, accesses.size());
      accesses.insert(at, i);
      at++;
    end
    foreach (accesses[i]) begin
      case (accesses[i])
        -1: read_now(frame, slot, REG_STATUS, status);
        -2: read_now(frame, slot, REG_SEQ_COUNT, seq_count);
        -3: read_now(frame, slot, REG_MON_PWR_ED, power);
        -4: read_now(frame, slot, REG_IRQ_STATUS, irq_status);
        default:
        write_in(frame, slot, write_addr[accesses[i]], write_data[accesses[i]], "sequencer write");
      endcase
      slot += urand_range(3, 6);
    end
    write_addr.delete();
    write_data.delete();

    // Read SEQ_STATUS after the monitor update, where ENERGY is that of this frame's symbol
    read_now(frame, urand_range(MON_UPDATE_SLOT + 1, TB_SLOTS - 1), REG_SEQ_STATUS, seq_status);
    irq_line = vif.irq_o;
    while (env.frame == frame) sync();
    energy = env.pairs[pair].energy_rec[frame];
    if (state == ST_SILENCE && energy) last_energy = frame;
    if (state == ST_DATA && energy) data_energy = frame;

    // Check the frame's reads against the prediction
    expected = 32'(cause) << SEQ_FAIL_CAUSE_LSB;
    if (!manual_now && !(state inside {ST_IDLE, ST_FAIL})) expected |= 32'(segment);
    if (slave && state == ST_SILENCE && armed && run) expected[SEQ_ONSET_WAIT] = 1;
    if (state inside {ST_ECHO_TRAIN, ST_FAR_TRAIN} && count < STOP_GUARD) begin
      expected[SEQ_GUARD_BIT] = 1;
    end
    expected[SEQ_ENERGY] = energy;
    check(status[3:0] == 4'(state), $sformatf(
          "pair %0d frame %0d: STATUS.STATE %0d, expected %0d (quiet count %0d, loss count %0d, %s)",
          pair,
          frame,
          status[3:0],
          state,
          quiet_count,
          loss_count,
          run ? "running" : "stopped"
          ));
    check((seq_status & CHECKED_FIELDS) == (expected & CHECKED_FIELDS), $sformatf(
          "pair %0d frame %0d: SEQ_STATUS 0x%03h, expected 0x%03h under 0x%03h",
          pair,
          frame,
          seq_status & CHECKED_FIELDS,
          expected & CHECKED_FIELDS,
          CHECKED_FIELDS
          ));
    if (count_known) begin
      check(seq_count == 32'(count), $sformatf(
            "pair %0d frame %0d: SEQ_COUNT %0d, expected %0d", pair, frame, seq_count, count));
    end
    if (watch_loss) begin
      check(irq_status[IRQ_SIGNAL_LOST] == lost && irq_line === lost, $sformatf(
            "pair %0d frame %0d: IRQ_STATUS.SIGNAL_LOST %b and irq_o %b, expected %b (loss count %0d)",
            pair,
            frame,
            irq_status[IRQ_SIGNAL_LOST],
            irq_line,
            lost,
            loss_count
            ));
    end
    if (slave && state == ST_SILENCE && armed && run) begin
      armed_running++;
      onset_running += int'(seq_status[SEQ_ONSET_WAIT]);
    end else if (slave && state == ST_SILENCE && armed) begin
      onset_stopped += int'(!seq_status[SEQ_ONSET_WAIT]);
    end
    if (int'(status[3:0]) != seen_state) begin
      seen_state = int'(status[3:0]);
      seen_since = frame;
    end
    frames_checked++;
    if (int'(status[3:0]) != state) case_failed = 1;

    predict(energy);
    if (env.pairs[pair].state_act != state) begin
      tb_error($sformatf(
               "testbench: pair %0d model state %0d from frame %0d, the test's counts give %0d",
               pair,
               env.pairs[pair].state_act,
               frame + 1,
               state
               ));
      case_failed = 1;
    end
  endtask

  // Reset the pair after a wrong state, so that the next case starts in step with the model
  task end_case();
    if (!case_failed) return;
    cases_failed++;
    tb_info($sformatf("pair %0d: case given up, pair reset", pair));
    write_addr.delete();
    write_data.delete();
    if (watch_loss) write_ok(pair_addr(pair, REG_IRQ_ENABLE), 0);
    watch_loss = 0;
    enable(pair, 0);
    pair_cmd(pair, 1 << CMD_RESET);
    frames(3);
  endtask

  // Predict the next frame's state from the symbol's energy and the settings in force
  function void predict(bit energy);
    bit run = enable_now && !manual_now;
    bit armed_before = armed;
    bit hit;
    int next_state = state;
    int next_segment = segment;
    int next_cause = cause;

    case (state)
      ST_IDLE: begin
        if (run) begin
          next_state   = ST_SILENCE;
          next_segment = 1;
        end
      end
      ST_SILENCE: begin
        quiet_count = energy ? 0 : quiet_count + 1;
        hit = quiet_count >= (slave ? STOP_QUIET : 2 * STOP_QUIET);
        if (run && armed_before) begin
          if (energy) begin
            next_state   = ST_FAR_TRAIN;
            next_segment = 2;
          end
        end else if (run && hit && !slave) begin
          next_state   = ST_ECHO_TRAIN;
          next_segment = 2;
        end else if (run && !hit && !reached && count >= timeout - 1) begin
          next_state   = ST_FAIL;
          next_segment = 0;
          next_cause   = 1;
        end
        if (hit) reached = 1;
        if (hit && slave) armed = 1;
      end
      ST_ECHO_TRAIN, ST_FAR_TRAIN: begin
        if (run && count + 1 >= seg2) tb_error("testbench: a case ran to the end of segment 2");
      end

      // SEQ_LOS_METRIC at its top leaves the power alone to count a symbol as lost
      ST_DATA: begin
        loss_count = energy ? 0 : loss_count + 1;
        if (run && loss_count >= los_count) begin
          next_state   = ST_SILENCE;
          next_segment = 1;
          lost         = 1;
        end
      end
      default: ;
    endcase

    // Let a commit with MANUAL set win over the move. DATA goes on in segment 7.
    if (commit_now && mode_manual) begin
      next_state   = mode_state;
      next_segment = mode_state == ST_DATA ? 7 : segment;
      next_cause   = cause;
      count_known  = 0;
    end

    if (next_state != state) begin
      count = 0;
      count_known = 1;
      quiet_count = 0;
      loss_count = 0;
      reached = 0;
      armed = 0;
    end else begin
      count++;
    end
    state = next_state;
    segment = next_segment;
    cause = next_cause;
    enable_now = enable_next;
    manual_now = manual_next;
    commit_now = 0;
  endfunction

  // Prediction of an idle pair that has just been reset
  function void clear_prediction(int p, bit is_slave, int silence_timeout, int segment2);
    pair = p;
    slave = is_slave;
    timeout = silence_timeout;
    seg2 = segment2;
    state = ST_IDLE;
    segment = 0;
    count = 0;
    count_known = 0;
    quiet_count = 0;
    reached = 0;
    armed = 0;
    cause = 0;
    enable_now = 0;
    enable_next = 0;
    manual_now = 0;
    manual_next = 0;
    mode_manual = 0;
    mode_state = ST_IDLE;
    commit_now = 0;
    los_count = 0;
    loss_count = 0;
    lost = 0;
    watch_loss = 0;
    data_energy = 0;
    seen_state = ST_IDLE;
    seen_since = env.frame;
    last_energy = 0;
    onset_stopped = 0;
    onset_running = 0;
    armed_running = 0;
    case_failed = 0;
  endfunction

  // Apply the settings and ENABLE to an idle pair, up to its first SILENCE frame
  task begin_case(int p, bit is_slave, int silence_timeout, int segment2);
    clear_prediction(p, is_slave, silence_timeout, segment2);
    env.strobes.channel[p].set_far(urand_range(0, 4));
    write_ok(pair_addr(p, REG_SEQ_QUIET), STOP_QUIET);
    write_ok(pair_addr(p, REG_MON_CTRL), STOP_MON_CTRL);
    write_ok(pair_addr(p, REG_SEQ_ED_LEVEL), STOP_ED_LEVEL);
    write_ok(pair_addr(p, REG_SEQ_SILENCE_TIMEOUT), 32'(timeout));
    if (seg2 != STOP_SEG2) write_ok(pair_addr(p, REG_SEQ_SEG2), 32'(seg2));

    // Commit in the frame before ENABLE or in the same frame
    if (urand_range(0, 1)) begin
      write_ok(pair_addr(p, REG_MODE), 0);
      commit(p);
      frames(1);
    end else begin
      frames(1);
      queue_write(REG_MODE, 0);
      queue_write(REG_PAIR_CMD, 1 << CMD_COMMIT);
    end
    queue_write(REG_SEQ_CTRL, 1);
    step();
    step();
    check(case_failed || state == ST_SILENCE && seen_state == ST_IDLE, $sformatf(
          "testbench: pair %0d not due in SILENCE two frames after ENABLE", p));
  endtask

  task stop(bit by_mode);
    if (by_mode) begin
      queue_write(REG_MODE, {24'h0, 4'(ST_SILENCE), 3'h0, 1'b1});
      queue_write(REG_PAIR_CMD, 1 << CMD_COMMIT);
    end else begin
      queue_write(REG_SEQ_CTRL, 0);
    end
  endtask

  // Draw MODE.STATE at random, which has no effect with MANUAL clear
  task restart(bit by_mode);
    if (by_mode) begin
      queue_write(REG_MODE, {24'h0, 4'(urand_range(0, int'(ST_FAIL))), 3'h0, 1'b0});
      queue_write(REG_PAIR_CMD, 1 << CMD_COMMIT);
    end else begin
      queue_write(REG_SEQ_CTRL, 1);
    end
  endtask

  // Stop in the first frame of the new state
  task stop_in_new_state();
    queue_write(REG_SEQ_CTRL, 0);
    step();
  endtask

  // Stop a master in its first SILENCE frame, keep it quiet past 2 x SEQ_QUIET,
  // send a loud burst, and restart it while MON_PWR_ED is still above the level
  task master_case(int p, bit by_mode, int silence_timeout, int segment2);
    int loud = urand_range(10, 30);
    int delay = urand_range(0, 10);
    int level = urand_range(8500, 9500);
    longint unsigned restart_frame;
    longint unsigned due;

    tb_info($sformatf(
            "pair %0d: master stopped by %s, %0d loud frames at %0d, restart %0d frames after",
            p,
            by_mode ? "a manual SILENCE" : "ENABLE",
            loud,
            level,
            delay
            ));
    begin_case(p, 0, silence_timeout, segment2);
    stop(by_mode);
    step();
    repeat (QUIET_FRAMES) step();
    check(case_failed || reached && state == ST_SILENCE, $sformatf(
          "testbench: pair %0d quiet count %0d after %0d quiet frames", p, quiet_count, QUIET_FRAMES
          ));
    step(level);
    repeat (loud - 1) step();
    step(urand_range(0, 4));
    repeat (delay) step();

    tb_info($sformatf(
            "pair %0d: restart written in frame %0d%s, SEQ_SILENCE_TIMEOUT %0d",
            p,
            env.frame,
            count_known ? $sformatf(
                ", SEQ_COUNT %0d", count
            ) : "",
            timeout
            ));
    restart_frame = env.frame;
    restart(by_mode);
    step();
    if (timeout < STOP_TIMEOUT) begin
      check(
          case_failed || count >= timeout - 1, $sformatf(
          "testbench: pair %0d runs from SEQ_COUNT %0d, not past the timeout %0d", p, count, timeout
          ));
    end
    step();
    check(
        case_failed ||
          env.pairs[p].energy_rec[restart_frame] && env.pairs[p].energy_rec[restart_frame+1],
        $sformatf("testbench: pair %0d quiet before its restart took effect", p));
    while (!case_failed && state == ST_SILENCE && env.frame < restart_frame + 60) step();
    stop_in_new_state();
    if (case_failed) begin
      end_case();
      return;
    end

    // Expect ECHO_TRAIN after 2 x SEQ_QUIET quiet symbols past the last one with energy
    due = last_energy + 2 * STOP_QUIET + 1;
    tb_info($sformatf(
            "pair %0d: last energy in frame %0d, state %0d read from frame %0d, due %0d",
            p,
            last_energy,
            seen_state,
            seen_since,
            due
            ));
    check(seen_state == ST_ECHO_TRAIN && seen_since == due && state == ST_ECHO_TRAIN, $sformatf(
          "pair %0d: state %0d read from frame %0d, expected ECHO_TRAIN from frame %0d",
          p,
          seen_state,
          seen_since,
          due
          ));
    step();
  endtask

  // Stop a slave in its first SILENCE frame, let it arm while stopped, and
  // run it on a quiet line until a far end starts
  task slave_case(int p);
    int quiet = urand_range(STOP_QUIET + 2, QUIET_FRAMES);
    int running = urand_range(1, 10);
    longint unsigned loud_frame;

    tb_info($sformatf(
            "pair %0d: slave stopped by ENABLE for %0d quiet frames, onset after %0d more frames",
            p,
            quiet,
            running
            ));
    begin_case(p, 1, STOP_TIMEOUT, STOP_SEG2);
    stop(0);
    step();
    repeat (quiet) step();
    check(case_failed || armed, $sformatf(
          "testbench: pair %0d not armed after %0d quiet frames", p, quiet));
    restart(0);
    step();
    repeat (running) step();

    // Expect FAR_TRAIN from the frame after the first symbol with energy
    loud_frame = env.frame;
    tb_info($sformatf("pair %0d: far-end signal from frame %0d", p, loud_frame));
    step(urand_range(8500, 9500));
    while (!case_failed && state == ST_SILENCE && env.frame < loud_frame + 10) step();
    stop_in_new_state();
    if (case_failed) begin
      end_case();
      return;
    end
    tb_info($sformatf(
            "pair %0d: first energy in frame %0d, state %0d read from frame %0d",
            p,
            last_energy,
            seen_state,
            seen_since
            ));
    check(last_energy >= loud_frame && seen_state == ST_FAR_TRAIN && seen_since == last_energy + 1,
          $sformatf(
          "pair %0d: state %0d read from frame %0d, expected FAR_TRAIN from frame %0d",
          p,
          seen_state,
          seen_since,
          last_energy + 1
          ));
    check(onset_stopped > 0 && armed_running > running && onset_running == armed_running, $sformatf(
          "pair %0d: ONSET_WAIT clear in %0d armed stopped frames, set in %0d of %0d running",
          p,
          onset_stopped,
          onset_running,
          armed_running
          ));
    step();
  endtask

  // Put an idle master in DATA through MODE.MANUAL with the far end heard,
  // then hand it over with ENABLE clear and silence the far end
  task begin_data_case(int p, int los, int level);
    int manual_frames = urand_range(6, 12);
    clear_prediction(p, 0, STOP_TIMEOUT, STOP_SEG2);
    los_count  = los;
    watch_loss = 1;
    env.strobes.channel[p].set_far(level);
    write_ok(pair_addr(p, REG_SEQ_QUIET), STOP_QUIET);
    write_ok(pair_addr(p, REG_MON_CTRL), STOP_MON_CTRL);
    write_ok(pair_addr(p, REG_SEQ_ED_LEVEL), STOP_ED_LEVEL);
    write_ok(pair_addr(p, REG_SEQ_SILENCE_TIMEOUT), 32'(timeout));
    write_ok(pair_addr(p, REG_SEQ_LOS_COUNT), 32'(los));
    write_ok(pair_addr(p, REG_SEQ_LOS_METRIC), DATA_LOS_METRIC);
    set_rate(p, urand_range(3, 6), urand_range(3, 6));
    write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_SIGNAL_LOST);
    frames(1);

    // Enter DATA by hand, then clear MANUAL in a frame whose symbol has energy
    queue_write(REG_MODE, {24'h0, 4'(ST_DATA), 3'h0, 1'b1});
    queue_write(REG_PAIR_CMD, 1 << CMD_COMMIT);
    step();
    repeat (manual_frames) step();
    queue_write(REG_MODE, {24'h0, 4'(urand_range(0, int'(ST_FAIL))), 3'h0, 1'b0});
    queue_write(REG_PAIR_CMD, 1 << CMD_COMMIT);
    step();
    check(case_failed || state == ST_DATA && !manual_now && loss_count == 0, $sformatf(
          "testbench: pair %0d in state %0d with loss count %0d at the hand-over",
          p,
          state,
          loss_count
          ));
    step(urand_range(0, 4));
  endtask

  // Stop a master in DATA with ENABLE clear while every symbol counts as
  // lost, for more than SEQ_LOS_COUNT frames. With restart_count set, a
  // burst of energy restarts the loss count shortly before ENABLE is set.
  task data_case(int p, bit restart_count);
    int los = urand_range(12, 20);
    int extra = urand_range(2, 8);
    int level = urand_range(2500, 3500);
    int burst = urand_range(2, 4);
    int partial = urand_range(1, los / 2);
    longint unsigned burst_frame;
    longint unsigned enable_frame;
    longint unsigned limit;
    longint unsigned due;

    tb_info($sformatf(
            "pair %0d: DATA stopped by ENABLE, SEQ_LOS_COUNT %0d, %0d lost frames past it%s",
            p,
            los,
            extra,
            restart_count ? $sformatf(
                ", then %0d loud frames and ENABLE after %0d lost frames", burst, partial
            ) : ""
            ));
    begin_data_case(p, los, level);
    limit = env.frame + DATA_FRAMES_MAX;
    while (!case_failed && loss_count < los + extra && env.frame < limit) step();
    check(case_failed || state == ST_DATA && loss_count >= los + extra, $sformatf(
          "testbench: pair %0d loss count %0d after %0d stopped frames",
          p,
          loss_count,
          DATA_FRAMES_MAX
          ));

    // Restart the loss count with a burst from the far end, and let it count
    // again while stopped once the energy has decayed
    burst_frame = env.frame;
    if (restart_count) begin
      step(level);
      repeat (burst - 1) step();
      step(urand_range(0, 4));
      while (!case_failed && (data_energy < burst_frame || loss_count < partial) &&
             env.frame < limit) begin
        step();
      end
    end

    enable_frame = env.frame;
    queue_write(REG_SEQ_CTRL, 1);
    step();
    if (restart_count) begin
      check(case_failed || loss_count + 1 < los && data_energy >= burst_frame, $sformatf(
            "testbench: pair %0d loss count %0d before ENABLE takes effect, last energy in frame %0d",
            p,
            loss_count,
            data_energy
            ));
    end
    while (!case_failed && state == ST_DATA && env.frame < limit + los) step();
    stop_in_new_state();
    if (case_failed) begin
      end_case();
      return;
    end

    // Expect SILENCE from the frame after the first boundary with the count at SEQ_LOS_COUNT
    due = restart_count ? data_energy + los + 1 : enable_frame + 2;
    tb_info($sformatf(
            "pair %0d: ENABLE written in frame %0d, last energy in frame %0d, state %0d read from frame %0d, due %0d",
            p,
            enable_frame,
            data_energy,
            seen_state,
            seen_since,
            due
            ));
    check(seen_state == ST_SILENCE && seen_since == due && state == ST_SILENCE, $sformatf(
          "pair %0d: state %0d read from frame %0d, expected SILENCE from frame %0d",
          p,
          seen_state,
          seen_since,
          due
          ));
    step();
    read_expect(pair_addr(p, REG_CNT_SIGNAL_LOST), 1);
    write_ok(pair_addr(p, REG_IRQ_ENABLE), 0);
    watch_loss = 0;
  endtask

  task body();
    int order[$] = '{0, 1, 2, 3};
    longint unsigned reads;

    quiet_start(order);
    order.shuffle();

    tb_info("case 1: master stopped by ENABLE");
    master_case(order[0], 0, STOP_TIMEOUT, STOP_SEG2);
    tb_info("case 2: master stopped by a manual SILENCE");
    master_case(order[1], 1, STOP_TIMEOUT, STOP_SEG2);

    // Keep SEQ_SEG2 + SEQ_QUIET at 8 or less, so that a timeout of 30 to 40 lies
    // well above it and above 2 x SEQ_QUIET, and still below SEQ_COUNT at the restart.
    tb_info("case 4: master restarted past its silence timeout");
    master_case(order[2], 0, urand_range(30, 40), urand_range(2, 4));

    // Return every pair to IDLE before the DATA cases and before the chip becomes a slave
    for (int i = 0; i < 3; i++) pair_cmd(order[i], 1 << CMD_RESET);
    frames(3);
    for (int i = 0; i < 3; i++) expect_state(order[i], ST_IDLE, 0, 0);

    tb_info("case 5: loss count passes SEQ_LOS_COUNT in DATA stopped by ENABLE");
    data_case(order[0], 0);
    tb_info("case 6: loss count restarted in DATA stopped by ENABLE");
    data_case(order[1], 1);
    for (int i = 0; i < 2; i++) pair_cmd(order[i], 1 << CMD_RESET);
    frames(3);
    for (int i = 0; i < 2; i++) expect_state(order[i], ST_IDLE, 0, 0);
    write_ok(REG_CHIP_CTRL, CHIP_CTRL_RESET | 1);
    frames(1);

    tb_info("case 3: slave stopped by ENABLE");
    slave_case(order[3]);
    reads = 0;
    foreach (order[i]) reads += env.pairs[order[i]].seq_reads_checked;
    tb_info($sformatf(
            "%0d frames predicted, %0d sequencer reads checked by the model", frames_checked, reads
            ));
    check(cases_failed != 0 || frames_checked > 240 && reads >= 3 * frames_checked, $sformatf(
          "only %0d frames predicted and %0d sequencer reads checked", frames_checked, reads));
    check(cases_failed == 0, $sformatf("%0d of 6 cases failed", cases_failed));
  endtask
endclass

// ERLE check at the end of the final echo training, pass and fail by SEQ_ERLE_MIN
class mz_tb_seq_erle extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("seq_erle", env);
    budget = 6000 * TB_SLOTS + 400000;
  endfunction

  task body();
    int watched[$] = '{0, 1};

    // Pair 0 must reach 10 dB, pair 1 60 dB, which the loop cannot give
    ec_start("short");
    for (int p = 0; p < 2; p++) begin
      configure(p, RX_GAIN_RESET);
      seq_settings(p, 64, 1500, 100, 2500, 5000, SHORT_GUARD, 4000);
      write_ok(pair_addr(p, REG_SEQ_ERLE_MIN), p == 0 ? 10 : 1000000);
      commit(p);
    end
    frames(2);
    write_ok(pair_addr(1, REG_IRQ_ENABLE), 1 << IRQ_FAIL);
    for (int p = 0; p < 2; p++) enable(p);

    tb_info("quiet, preliminary echo training, far training, final echo training");
    run_until(0, ST_ECHO_TRAIN, 140, watched);
    run_until(0, ST_FAR_TRAIN, 1510, watched);

    // Answer for the slave at the end of segment 3, briefly, so that the far
    // end's power adds little to the residual of the final echo training
    run_seq(80, watched);
    for (int p = 0; p < 2; p++) env.strobes.channel[p].set_far(FAR_LEVEL / 8);
    run_until(0, ST_ECHO_TRAIN, 30, watched);
    for (int p = 0; p < 2; p++) env.strobes.channel[p].set_far(0);
    expect_state(0, ST_ECHO_TRAIN, 4, 0);
    run_until(0, ST_DUPLEX_TRAIN, 2510, watched);
    cycles(8);
    expect_state(0, ST_DUPLEX_TRAIN, 5, 0);
    expect_state(1, ST_FAIL, 0, 2);
    read_expect(pair_addr(1, REG_IRQ_STATUS), 1 << IRQ_FAIL, 1 << IRQ_FAIL);
    run_seq(40, watched);
    tb_info($sformatf(
            "pair 0: MON_PWR_D %0d, MON_PWR_R %0d at the check",
            env.pairs[0].mon_rec[env.pairs[0].state_since-1][MON_PWR_D],
            env.pairs[0].mon_rec[env.pairs[0].state_since-1][MON_PWR_R]
            ));
    check(env.pairs[0].seq_reads_checked > 8000, $sformatf(
          "only %0d sequencer reads of pair 0 checked", env.pairs[0].seq_reads_checked));
  endtask
endclass

// Reads of held sets right after SNAP_REQ, requests that meet, snapshot and pair reset
class mz_tb_snap_reads extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("snap_reads", env);
    budget = 1500 * TB_SLOTS + 600000;
  endfunction

  task write_windows(int p);
    for (int j = 0; j < FFE_WORDS; j++) begin
      if (j == int'(env.pairs[p].seq_act[REG_RX_FFE_CTRL][4:0])) continue;
      write_ok(pair_addr(p, WIN_FFE + 4 * j), {8'($urandom()), 24'($urandom())});
    end
    for (int k = 0; k < DFE_WORDS; k += 3) begin
      write_ok(pair_addr(p, WIN_DFE + 4 * k), {8'($urandom()), 24'($urandom())});
    end
  endtask

  // Request in a slot, then one read of a held set at once
  task request_and_read(int p, int request_slot, int set);
    bit err;
    logic [31:0] data;
    logic [15:0] addr;
    mz_tb_apb_req req;
    case (set)
      SNAP_EC:  addr = pair_addr(p, WIN_EC + 4 * urand_range(0, EC_WORDS - 1));
      SNAP_FFE: addr = pair_addr(p, WIN_FFE + 4 * urand_range(0, FFE_WORDS - 1));
      default:  addr = pair_addr(p, WIN_DFE + 4 * urand_range(0, DFE_WORDS - 1));
    endcase
    write_at_slot(request_slot, pair_addr(p, REG_PAIR_CMD), 1 << CMD_SNAP_REQ, err);
    req = make_req(0, addr, '0, 4'h0, 0);
    xfer(req);
    check(!req.err, $sformatf("read of 0x%04h after SNAP_REQ completed with PSLVERR", addr));
    read_expect(pair_addr(p, REG_STATUS), 1 << STATUS_SNAP_IN_FORCE, 1 << STATUS_SNAP_IN_FORCE, 0);
    pair_cmd(p, 1 << CMD_SNAP_RELEASE);
    frames(1);
  endtask

  task body();
    int p = 0;
    logic [31:0] data;
    longint unsigned waits;

    ec_start("short");
    configure(p, RX_GAIN_RESET);
    write_ok(pair_addr(p, REG_SEQ_GUARD), SHORT_GUARD);
    commit(p);
    frames(2);
    write_windows(p);
    write_ok(pair_addr(p, REG_SNAP_SEL), 7);
    enter_all(ST_ECHO_TRAIN, 1);
    frames(EC_HOLD + SHORT_GUARD + 20);

    tb_info("reads of each held set right after SNAP_REQ in every slot");
    for (int s = 0; s < TB_SLOTS; s++) request_and_read(p, s, s % 3);
    waits = env.snap_waits_done;
    // A read after a request in slot 46 or 47 starts in the held frame and does not wait
    check(waits >= 2 * TB_SLOTS / 3 - 2, $sformatf(
          "only %0d FFE and DFE reads waited for the snapshot", waits));

    tb_info("SNAP_REQ and SNAP_RELEASE in one write: no hold");
    pair_cmd(p, 1 << CMD_SNAP_REQ | 1 << CMD_SNAP_RELEASE);
    read_expect(pair_addr(p, WIN_FFE + 4 * urand_range(0, FFE_WORDS - 1)), 0, 0, 0);
    frames(2);
    read_expect(pair_addr(p, REG_STATUS), 0, 1 << STATUS_SNAP_IN_FORCE);
    check(env.snap_waits_done == waits, "a read waited although the release won");

    tb_info("SNAP_REQ while in force, and an echo write while in force");
    write_ok(pair_addr(p, REG_SNAP_SEL), 1 << SNAP_EC);
    pair_cmd(p, 1 << CMD_SNAP_REQ);
    frames(2);
    write_ok(pair_addr(p, REG_SNAP_SEL), 7);
    pair_cmd(p, 1 << CMD_SNAP_REQ);
    read_expect(pair_addr(p, REG_PAIR_CMD), 0, 1 << CMD_SNAP_REQ, 0);
    read_ok(pair_addr(p, WIN_FFE), data, 0);
    write_ok(pair_addr(p, WIN_EC + 4 * 5), 32'h0000_1234);
    frames(3);
    read_expect(pair_addr(p, WIN_EC + 4 * 5), 32'h0000_1234);
    pair_cmd(p, 1 << CMD_SNAP_RELEASE);
    frames(2);

    tb_info("snapshot in force and a pair reset");
    pair_cmd(p, 1 << CMD_SNAP_REQ);
    frames(2);
    pair_cmd(p, 1 << CMD_RESET);
    read_expect(pair_addr(p, REG_STATUS), 1 << STATUS_IN_RESET,
                1 << STATUS_IN_RESET | 1 << STATUS_SNAP_IN_FORCE);
    frames(3);
    read_expect(pair_addr(p, REG_STATUS), 0, 1 << STATUS_SNAP_IN_FORCE | 1 << STATUS_IN_RESET);
    read_expect(pair_addr(p, WIN_DFE + 4 * 7), 0);

    tb_info("SNAP_REQ in the frame of a pair reset");
    pair_cmd(p, 1 << CMD_SNAP_REQ);
    pair_cmd(p, 1 << CMD_RESET);
    frames(3);
    read_expect(pair_addr(p, REG_STATUS), 0, 1 << STATUS_SNAP_IN_FORCE);
    read_expect(pair_addr(p, REG_PAIR_CMD), 0, 1 << CMD_SNAP_REQ);
  endtask
endclass

// Coefficient windows around pair and global resets, the first cycle after each included
class mz_tb_coef_resets extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("coef_resets", env);
    budget = 1500 * TB_SLOTS + 600000;
  endfunction

  function logic [15:0] window_addr(int p, int set);
    case (set)
      SNAP_EC:  return pair_addr(p, WIN_EC + 4 * urand_range(0, EC_WORDS - 1));
      SNAP_FFE: return pair_addr(p, WIN_FFE + 4 * urand_range(0, FFE_WORDS - 1));
      default:  return pair_addr(p, WIN_DFE + 4 * urand_range(0, DFE_WORDS - 1));
    endcase
  endfunction

  // One access of a random kind, its outcome checked by the reference
  task access (int p, int set, int gap);
    mz_tb_apb_req req = make_req(urand_range(0, 1), window_addr(p, set), $urandom(), 4'hF, gap);
    xfer(req);
  endtask

  // Access whose access phase starts in slot 0 of the frame after this one
  task access_at_boundary(int p, int set, output mz_tb_apb_req req);
    req = make_req(urand_range(0, 1), window_addr(p, set), $urandom(), 4'hF, 0);
    to_slot(TB_SLOTS - 2);
    xfer(req);
  endtask

  task body();
    longint unsigned end_frame;
    bit err;
    mz_tb_apb_req first;

    start();
    load_random(3);
    enter_state(3, ST_DATA, 5);
    frames(4);

    tb_info("pair reset written in every slot, accesses through it and in its first cycle after");
    for (int s = 0; s < TB_SLOTS; s++) begin
      int p = s % 3;
      int set = (s / 3) % 3;
      write_at_slot(s, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, err);
      if (s % 8 == 0) env.strobes.adc[p].extra.push_back(longint'(env.cycle) + 1);
      access (p, set, 0);
      end_frame = env.pairs[p].reset_end_frame;
      while (env.frame < end_frame || (env.frame == end_frame && env.slot < 36)) begin
        access (p, urand_range(0, 2), urand_range(0, 2));
      end
      if (env.frame != end_frame) begin
        tb_error("testbench: missed the clearing frame of the reset");
        continue;
      end
      access_at_boundary(p, set, first);
      check(!first.err, $sformatf(
            "pair %0d: window access from the first cycle after the reset completed with PSLVERR", p
            ));
      while (env.frame == end_frame + 1) access (p, urand_range(0, 2), 0);
    end

    tb_info("global reset with a window access in the first cycle after it");
    for (int i = 0; i < 6; i++) begin
      int p = i % TB_PAIRS;
      first = make_req(urand_range(0, 1), window_addr(p, i % 3), $urandom(), 4'hF, 0);
      env.strobes.place_random(longint'(env.cycle));
      reset_dut(urand_range(3, 12), first);
      while (!first.done) sync();
      check(first.err, "a window access in frame 0 completed without PSLVERR");
      access_at_boundary(p, i % 3, first);
      check(!first.err, $sformatf(
            "pair %0d: window access from the start of frame 1 completed with PSLVERR", p));
      repeat (4) access (urand_range(0, TB_PAIRS - 1), urand_range(0, 2), -1);
    end
  endtask
endclass

// A sustained converter rate offset on one pair, the others bit-exact
class mz_tb_fifo_rate_offset extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("fifo_rate_offset", env);
    budget = 1500 * TB_SLOTS + 300000;
  endfunction

  task body();
    logic [31:0] data;
    int offset_pair = urand_range(0, TB_PAIRS - 1);

    start();
    for (int p = 0; p < TB_PAIRS; p++) begin
      load_random(p);
      enter_state(p, ST_DATA, urand_range(3, 6));
      write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_ADC_OVER | 1 << IRQ_DAC_UNDER);
    end
    frames(20);
    for (int p = 0; p < TB_PAIRS; p++) begin
      check(env.pairs[p].cnt[CNT_ADC_OVER] == 0 && env.pairs[p].cnt[CNT_DAC_UNDER] == 0, $sformatf(
            "pair %0d: converter error before the offset", p));
    end

    tb_info($sformatf("pair %0d: DAC strobes every 11 cycles, ADC strobes every 23", offset_pair));
    env.strobes.dac[offset_pair].period = 11;
    env.strobes.adc[offset_pair].period = 23;
    frames(1000);
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_ok(pair_addr(p, REG_IRQ_STATUS), data);
      read_ok(pair_addr(p, REG_CNT_ADC_OVER), data);
      read_ok(pair_addr(p, REG_CNT_DAC_UNDER), data);
      if (p == offset_pair) begin
        check(env.pairs[p].cnt[CNT_ADC_OVER] > 30 && env.pairs[p].cnt[CNT_DAC_UNDER] > 30,
              $sformatf(
              "pair %0d: only %0d ADC overflows and %0d DAC underflows",
              p,
              env.pairs[p].cnt[CNT_ADC_OVER],
              env.pairs[p].cnt[CNT_DAC_UNDER]
              ));
      end else begin
        check(env.pairs[p].cnt[CNT_ADC_OVER] == 0 && env.pairs[p].cnt[CNT_DAC_UNDER] == 0,
              $sformatf("pair %0d: converter error on a pair without offset", p));
        check(env.pairs[p].samples > 4000, $sformatf(
              "pair %0d: only %0d DAC samples compared", p, env.pairs[p].samples));
      end
    end
    read_expect(REG_IRQ_SUMMARY, 1 << offset_pair);
    check(vif.irq_o === 1'b1, "irq_o low with the converter errors enabled");
  endtask
endclass

// Loss of the far-end signal in DATA moves the timing reference of a slave chip
class mz_tb_los_ref_move extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("los_ref_move", env);
    budget = 2500 * TB_SLOTS + 300000;
  endfunction

  task body();
    int watched[$] = '{0, 1};
    logic [31:0] data;

    quiet_start('{0, 1, 2, 3});
    write_ok(REG_CHIP_CTRL, CHIP_CTRL_RESET | 1);
    frames(2);
    for (int p = 0; p < 2; p++) begin
      env.strobes.channel[p].set_far(FAR_LEVEL);
      load_random(p);
      seq_settings(p, SHORT_QUIET, 400, 400, 400, 400, SHORT_GUARD, 1000);
      write_ok(pair_addr(p, REG_SEQ_LOS_COUNT), 64);
      write_ok(pair_addr(p, REG_SEQ_LOS_METRIC), 32'h00FF_FFFF);
      write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_SIGNAL_LOST);
      enter_state(p, ST_DATA, 6);
    end
    enable(0);
    frames(60);

    tb_info("pair 0 leaves manual mode in DATA with the far end present");
    write_ok(pair_addr(0, REG_MODE), {24'h0, 4'(ST_DATA), 4'h0});
    commit(0);
    run_seq(200, watched);
    expect_state(0, ST_DATA, 7, 0);

    tb_info("far end of pair 0 goes silent");
    env.strobes.channel[0].set_far(0);
    run_until(0, ST_SILENCE, 600, watched);
    cycles(8);
    read_expect(pair_addr(0, REG_IRQ_STATUS), 1 << IRQ_SIGNAL_LOST, 1 << IRQ_SIGNAL_LOST);
    read_expect(pair_addr(0, REG_CNT_SIGNAL_LOST), 1);
    check(vif.irq_o === 1'b1, "irq_o low with SIGNAL_LOST enabled");
    run_seq(10, watched);
    read_ok(REG_CHIP_STATUS, data);
    check(data[1:0] == 2'd1 && !data[2], $sformatf(
          "CHIP_STATUS 0x%0h after the loss, expected pair 1 in use without hold", data));

    tb_info("pair 0 waits for onset, then trains again when the far end returns");
    run_seq(SHORT_QUIET + 20, watched);
    read_expect(pair_addr(0, REG_SEQ_STATUS), 1 << SEQ_ONSET_WAIT, 1 << SEQ_ONSET_WAIT);
    env.strobes.channel[0].set_far(FAR_LEVEL);
    run_until(0, ST_FAR_TRAIN, 40, watched);
    run_seq(30, watched);
    check(env.timing.moves >= 1, "the timing reference did not move");
    expect_log(0, '{ST_DATA, ST_SILENCE, ST_FAR_TRAIN});
  endtask
endclass

// Registers of the sequencer, receiver and monitors: reset values, ranges, staging, resets
class mz_tb_seq_regs extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("seq_regs", env);
    budget = 1500 * TB_SLOTS + 400000;
  endfunction

  function logic [31:0] valid_value(int unsigned offset);
    logic [31:0] value = $urandom();
    case (offset)
      REG_SEQ_CTRL: value[0] = 0;
      REG_RX_FFE_CTRL: value[12:8] = 5'(urand_range(2, 24));
      REG_RX_DFE_CTRL: value[4:0] = 5'(urand_range(6, 20));
      REG_RX_TIMING: begin
        value[4:0]  = 5'(urand_range(0, 16));
        value[12:8] = 5'(urand_range(0, 16));
      end
      REG_MON_CTRL: begin
        value[4:0]  = 5'(urand_range(4, 16));
        value[12:8] = 5'(urand_range(2, 12));
      end
      REG_SEQ_QUIET, REG_SEQ_SEG2, REG_SEQ_SEG3, REG_SEQ_SEG4, REG_SEQ_SEG5,
          REG_SEQ_EXPORT_TIMEOUT, REG_SEQ_SILENCE_TIMEOUT:
      value[19:0] = 20'(urand_range(1, SEQ_COUNT_MAX));
      REG_SEQ_LOS_COUNT: value[15:0] = 16'(urand_range(1, 65535));
      default: ;
    endcase
    return value;
  endfunction

  // A value out of range, or 0 where every value is in range
  function bit invalid_value(int unsigned offset, output logic [31:0] value);
    value = $urandom();
    case (offset)
      REG_RX_FFE_CTRL:
      value[12:8] = 5'(urand_range(0, 1) ? urand_range(0, 1) : urand_range(25, 31));
      REG_RX_DFE_CTRL: value[4:0] = 5'(urand_range(0, 1) ? urand_range(0, 5) : urand_range(21, 31));
      REG_RX_TIMING: begin
        value[4:0]  = 5'(urand_range(0, 16));
        value[12:8] = 5'(urand_range(0, 16));
        if (urand_range(0, 1)) value[4:0] = 5'(urand_range(17, 31));
        else value[12:8] = 5'(urand_range(17, 31));
      end
      REG_MON_CTRL: begin
        value[4:0]  = 5'(urand_range(4, 16));
        value[12:8] = 5'(urand_range(2, 12));
        if (urand_range(0, 1))
          value[4:0] = 5'(urand_range(0, 1) ? urand_range(0, 3) : urand_range(17, 31));
        else value[12:8] = 5'(urand_range(0, 1) ? urand_range(0, 1) : urand_range(13, 31));
      end
      REG_SEQ_QUIET, REG_SEQ_SEG2, REG_SEQ_SEG3, REG_SEQ_SEG4, REG_SEQ_SEG5,
          REG_SEQ_EXPORT_TIMEOUT, REG_SEQ_SILENCE_TIMEOUT:
      value[19:0] = '0;
      REG_SEQ_LOS_COUNT: value[15:0] = '0;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Every register once: the reference checks the value of each read
  task read_all(int p);
    logic [31:0] data;
    bit err;
    foreach (SEQ_REG_LIST[i]) read_ok(pair_addr(p, SEQ_REG_LIST[i].offset), data);
    foreach (SEQ_RO_LIST[i]) read_ok(pair_addr(p, SEQ_RO_LIST[i]), data);
    read_ok(pair_addr(p, REG_CNT_SIGNAL_LOST), data);
    read(pair_addr(p, WIN_FFE + 4 * int'(env.pairs[p].seq_act[REG_RX_FFE_CTRL][4:0])), data, err);
  endtask

  task body();
    logic [31:0] data;
    logic [31:0] bad;
    int unsigned offset;

    start();
    tb_info("reset values");
    for (int p = 0; p < TB_PAIRS; p++) read_all(p);
    foreach (SEQ_REG_LIST[i]) begin
      read_expect(pair_addr(0, SEQ_REG_LIST[i].offset), SEQ_REG_LIST[i].reset);
    end

    tb_info("values in and out of range, read-only registers, partial strobes");
    for (int p = 0; p < TB_PAIRS; p++) begin
      foreach (SEQ_REG_LIST[i]) begin
        offset = SEQ_REG_LIST[i].offset;
        data   = valid_value(offset);
        write_ok(pair_addr(p, offset), data);
        read_expect(pair_addr(p, offset), data & mz_tb_regs::seq_field_mask(offset));
        if (invalid_value(offset, bad)) write_error(pair_addr(p, offset), bad);
        write_error(pair_addr(p, offset), valid_value(offset), 4'(urand_range(0, 14)));
        read_expect(pair_addr(p, offset), data & mz_tb_regs::seq_field_mask(offset));
      end
      foreach (SEQ_RO_LIST[i]) write_error(pair_addr(p, SEQ_RO_LIST[i]), $urandom());
      write_error(pair_addr(p, REG_CNT_SIGNAL_LOST), $urandom());
      read_all(p);
    end

    tb_info("commit: the active copies take the staged values");
    for (int p = 0; p < TB_PAIRS; p++) commit(p);
    frames(2);
    for (int p = 0; p < TB_PAIRS; p++) begin
      offset = WIN_FFE + 4 * int'(env.pairs[p].seq_act[REG_RX_FFE_CTRL][4:0]);
      write_error(pair_addr(p, offset), $urandom());
      read_all(p);
    end
    run_seq(200, '{0, 1, 2, 3});

    tb_info("pair reset keeps the settings and clears the rest");
    pair_cmd(1, 1 << CMD_RESET);
    read_all(1);
    frames(3);
    read_all(1);
    run_seq(100, '{1});

    tb_info("global reset");
    reset_dut(urand_range(3, 12));

    // Read ENERGY in the slot after each monitor update, then MON_PWR_ED
    for (int f = 0; f < 8; f++) begin
      bit err;
      logic [31:0] power;
      longint unsigned at;
      read_at_slot(MON_UPDATE_SLOT + 1, pair_addr(0, REG_SEQ_STATUS), data, err);
      at = env.frame;
      check(!err, "read of SEQ_STATUS completed with PSLVERR");
      read(pair_addr(0, REG_MON_PWR_ED), power, err, 0);
      check(!err, "read of MON_PWR_ED completed with PSLVERR");
      tb_info($sformatf(
              "frame %0d: SEQ_STATUS 0x%08h in slot %0d, then MON_PWR_ED 0x%08h in slot %0d",
              at,
              data,
              MON_UPDATE_SLOT + 1,
              power,
              env.slot
              ));
    end
    frames(1);
    for (int p = 0; p < TB_PAIRS; p++) read_all(p);
    check(env.regs.reads_checked > 900 && env.pairs[1].seq_reads_checked > 400, $sformatf(
          "only %0d register reads and %0d sequencer reads of pair 1 checked",
          env.regs.reads_checked,
          env.pairs[1].seq_reads_checked
          ));
  endtask
endclass

// Receive DATA index in every slot and the receive half of an indexed commit
class mz_tb_rx_commit_index extends mz_tb_seq_test;
  function new(mz_tb_env env);
    super.new("rx_commit_index", env);
    budget = 400 * TB_SLOTS + 300000;
  endfunction

  task body();
    logic [31:0] data;
    bit err;
    int p = urand_range(0, TB_PAIRS - 1);
    int index;
    longint unsigned unchecked;

    start();
    load_random(p);
    set_mode(p, ST_DATA);
    set_rate(p, 6, 5);
    commit(p);
    frames(2);

    tb_info($sformatf("pair %0d: RX_DATA_INDEX read in every slot", p));
    unchecked = env.regs.unchecked;
    for (int s = 0; s < TB_SLOTS; s++) begin
      read_at_slot(s, pair_addr(p, REG_RX_DATA_INDEX), data, err);
      check(!err, $sformatf("read of RX_DATA_INDEX in slot %0d completed with PSLVERR", s));
    end
    check(env.regs.unchecked == unchecked, "a read of RX_DATA_INDEX was not checked");

    tb_info("indexed commit of the receive rate");
    index = int'(env.frame - env.pairs[p].rx_data_frame) + 40;
    write_ok(pair_addr(p, REG_COMMIT_INDEX), 32'(index));
    set_rate(p, 6, 3);
    pair_cmd(p, 1 << CMD_COMMIT_AT_INDEX);
    read_expect(pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT_AT_INDEX, 1 << CMD_COMMIT_AT_INDEX);
    read_expect(pair_addr(p, REG_STATUS), 5 << STATUS_RX_BITS_LSB, 7 << STATUS_RX_BITS_LSB);
    frames(30);
    read_expect(pair_addr(p, REG_STATUS), 5 << STATUS_RX_BITS_LSB, 7 << STATUS_RX_BITS_LSB);
    frames(20);
    check(env.pairs[p].cai_rx_frame == env.pairs[p].rx_data_frame + longint'(index),
          "the receive half of the indexed commit did not take effect at its index");
    read_expect(pair_addr(p, REG_PAIR_CMD), 0, 1 << CMD_COMMIT_AT_INDEX);
    read_expect(pair_addr(p, REG_STATUS), 3 << STATUS_RX_BITS_LSB, 7 << STATUS_RX_BITS_LSB);

    tb_info("out of DATA the index reads zero");
    enter_state(p, ST_DUPLEX_TRAIN, 6);
    frames(3);
    read_expect(pair_addr(p, REG_RX_DATA_INDEX), 0);
  endtask
endclass
