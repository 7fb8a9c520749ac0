// Export timeout and export condition at one boundary

localparam int EXPORT_SEG5 = 100;
localparam int EXPORT_SILENCE_TIMEOUT = 200;
localparam int EXPORT_STAGGER = 12;
localparam int EXPORT_MANUAL_TRAIN = 4;
localparam int FAR_FILL_BITS = 128;
localparam int FAR_FRAMES = 5;

// Send the receive rate in force, because the reference does not follow
// the rate load of the first good frame
localparam int FAR_FRAME_RATE = 6;

localparam int FAR_FRAME_HEADER_BITS = 8;
localparam int FAR_FRAME_COEF_BITS = 16;
localparam logic [31:0] FAR_FRAME_SYNC = 32'h1ACF_FC1D;
localparam logic [15:0] FAR_FRAME_CRC_INIT = 16'hFFFF;
localparam logic [15:0] FAR_FRAME_CRC_POLY = 16'h1021;
localparam int FAR_SLAVE_TAP = 11;
localparam int FAR_TRAIN_BITS = 15;
localparam int EXPORT_SILENT_SYMBOLS = 3;
localparam int EXPORT_DAC_LAG = 3;
localparam logic [31:0] EXPORT_IRQ_ALL = (1 << IRQ_W) - 1;
localparam logic [31:0] EXPORT_FLAGS_MASK = 'hF;
localparam logic [31:0] EXPORT_HOLD_ACK = 'h3;
localparam logic [31:0] EXPORT_HOLD_ACK_SENT = 'hB;

// A shaper with tap 0 of each phase at 1.0 passes x(n) straight to the DAC,
// so the four samples of a symbol are zero exactly when the symbol is, and
// a 2-PAM symbol gives +-16384
localparam int EXPORT_SHAPER_TAP = 16384;
localparam int EXPORT_SAMPLE = 16384;

// The far end's first good frame ends between the headers of this end's
// second and third export frames, so only the third carries the
// acknowledge, and ACK_SENT is set at the end of the frame that sends its
// last symbol
localparam int EXPORT_ACK_COUNT = 3 * EXPORT_FRAME_SYMBOLS;

// One case on one pair
class mz_tb_export_case;
  string name;
  int pair;
  int timeout;
  int taps[PRE_WORDS];
  longint unsigned entry;
  longint unsigned deciding;
  string plan;
  bit bits[$];

  // Export condition by frame
  bit met[longint unsigned];
  longint unsigned hold_first;
  longint unsigned ack_first;
  longint unsigned met_first;

  // DAC samples by count
  longint unsigned write_base[longint unsigned];
  int dac_value[longint unsigned];
  longint unsigned dac_cycle[longint unsigned];
  longint unsigned dac_reads;

  function new(string name, int pair, int timeout);
    this.name = name;
    this.pair = pair;
    this.timeout = timeout;
    foreach (taps[k]) taps[k] = sext16($urandom());
  endfunction

  function string label();
    return $sformatf("pair %0d (%s)", pair, name);
  endfunction

  static function logic [15:0] crc_bit(logic [15:0] crc, bit value);
    bit feedback = crc[15] ^ value;
    crc = crc << 1;
    if (feedback) crc ^= FAR_FRAME_CRC_POLY;
    return crc;
  endfunction

  // Add one frame, most significant bit first
  function void add_frame(bit ack);
    logic [7:0] header = {3'(FAR_FRAME_RATE), ack, 4'h0};
    logic [15:0] crc = FAR_FRAME_CRC_INIT;
    logic [15:0] word;
    bit body[$];

    for (int i = 31; i >= 0; i--) bits.push_back(FAR_FRAME_SYNC[i]);
    for (int i = FAR_FRAME_HEADER_BITS - 1; i >= 0; i--) body.push_back(header[i]);
    foreach (taps[k]) begin
      word = 16'(taps[k]);
      for (int i = FAR_FRAME_COEF_BITS - 1; i >= 0; i--) body.push_back(word[i]);
    end
    foreach (body[i]) begin
      crc = crc_bit(crc, body[i]);
      bits.push_back(body[i]);
    end
    for (int i = 15; i >= 0; i--) bits.push_back(crc[i]);
  endfunction

  // Scramble the fill and the frames as a slave far end, the first frame
  // without the acknowledge
  function void far_symbols(output bit symbols[$]);
    logic [FAR_TRAIN_BITS-1:0] history = '1;
    bit s;

    bits.delete();
    repeat (FAR_FILL_BITS) bits.push_back(0);
    for (int f = 0; f < FAR_FRAMES; f++) add_frame(f != 0);
    foreach (bits[n]) begin
      s = bits[n] ^ history[FAR_SLAVE_TAP-1] ^ history[FAR_TRAIN_BITS-1];
      history = {history[FAR_TRAIN_BITS-2:0], s};
      symbols.push_back(s);
    end
  endfunction
endclass

// A pair in DFE_EXPORT whose export condition is met at the boundary where
// its export timeout is due must fail with cause 4 there, with the sequencer
// running (pair 0) and after a stop with ENABLE clear (pair 1). In the
// control (pair 2) the condition comes one frame earlier, so the pair moves
// to SWITCHOVER and fails at the next boundary. A testbench far end sends
// export frames at the ADC on quiet channels.
class mz_tb_seq_export_timeout extends mz_tb_seq_test;
  mz_tb_export_case cases[$];
  mz_tb_export_case running;
  mz_tb_export_case stopped;
  mz_tb_export_case control;
  int cases_run;

  function new(mz_tb_env env);
    super.new("seq_export_timeout", env);
    budget = 3800 * TB_SLOTS + 400000;
  endfunction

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

  // Record conditions and DAC samples
  task watch();
    longint unsigned frame = env.frame;
    forever begin
      sync();
      foreach (cases[i]) begin
        mz_tb_export_case c = cases[i];
        mz_tb_pair_ref pr = env.pairs[c.pair];
        if (pr.dac.reads != c.dac_reads) begin
          c.dac_reads = pr.dac.reads;
          c.dac_value[c.dac_reads-1] = sext16(vif.dac_data_o[c.pair]);
          c.dac_cycle[c.dac_reads-1] = env.cycle;
        end
        if (env.frame == frame) continue;
        c.write_base[env.frame] = pr.dac.writes;
        if (c.entry == 0 || frame < c.entry) continue;
        c.met[frame] = pr.rxd.flags[0] && pr.ack_sent && (pr.rxd.flags[1] || pr.rxd.flags[2]);
        if (pr.rxd.flags[0] && c.hold_first == 0) c.hold_first = frame;
        if (pr.rxd.flags[1] && c.ack_first == 0) c.ack_first = frame;
        if (c.met[frame] && c.met_first == 0) c.met_first = frame;
      end
      frame = env.frame;
    end
  endtask

  // Set up the channel, shaper and settings
  task prepare(mz_tb_export_case c);
    int p = c.pair;
    tb_info($sformatf("%s: SEQ_EXPORT_TIMEOUT %0d", c.label(), c.timeout));
    seq_settings(p, SHORT_QUIET, EXPORT_SEG5, EXPORT_SEG5, EXPORT_SEG5, EXPORT_SEG5, SHORT_GUARD,
                 EXPORT_SILENCE_TIMEOUT);
    write_ok(pair_addr(p, REG_SEQ_EXPORT_TIMEOUT), 32'(c.timeout));
    write_ok(pair_addr(p, REG_SEQ_MSE_MAX), 32'hFFFF_FFFF);
    commit(p);
    write_ok(pair_addr(p, REG_EC_CTRL), 1);
    write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_FAIL);
    for (int j = 0; j < 4; j++) begin
      write_ok(pair_addr(p, WIN_SHP1 + 4 * j), coef_word(EXPORT_SHAPER_TAP));
    end
    pair_cmd(p, 1 << CMD_SHP_SWAP);
    env.strobes.channel[p].set_far(FAR_LEVEL);
  endtask

  // Start the far end's frames
  task start_export(mz_tb_export_case c);
    bit symbols[$];
    mz_tb_pair_ref pr = env.pairs[c.pair];
    check(pr.state_act == ST_DFE_EXPORT && pr.state_since == c.entry, $sformatf(
          "%s: model in state %0d since frame %0d, DFE_EXPORT due from frame %0d",
          c.label(),
          pr.state_act,
          pr.state_since,
          c.entry
          ));
    c.far_symbols(symbols);
    env.strobes.channel[c.pair].far_queue = symbols;
    tb_info($sformatf(
            "%s: DFE_EXPORT from frame %0d, %0d far-end symbols queued",
            c.label(),
            c.entry,
            symbols.size()
            ));
  endtask

  // Write with no idle cycles, so that a group of writes stays in its frame
  task write_now(mz_tb_export_case c, int unsigned offset, logic [31:0] data);
    bit err;
    write(pair_addr(c.pair, offset), data, err, 4'hF, 0);
    check(!err, $sformatf("%s: write of 0x%03h completed with PSLVERR", c.label(), offset));
  endtask

  // Hand a manual DUPLEX_TRAIN to the sequencer
  task start_running(mz_tb_export_case c);
    int p = c.pair;
    longint unsigned first;
    set_mode(p, ST_DUPLEX_TRAIN);
    commit(p);
    frames(1);
    first = env.pairs[p].state_since;
    write_now(c, REG_SEQ_CTRL, 1);
    write_now(c, REG_MODE, {24'h0, 4'(ST_DUPLEX_TRAIN), 4'h0});
    write_now(c, REG_PAIR_CMD, 1 << CMD_COMMIT);
    check(
        env.frame == first, $sformatf(
        "testbench: %s hand-over written in frame %0d, after frame %0d", c.label(), env.frame, first
        ));
    frames(1);
    check(!env.pairs[p].manual_act && env.pairs[p].state_act == ST_DUPLEX_TRAIN, $sformatf(
          "%s: sequencer did not take over DUPLEX_TRAIN", c.label()));
    c.entry = first + EXPORT_SEG5;
  endtask

  // Stop the sequencer in the first manual DFE_EXPORT frame
  task start_stopped(mz_tb_export_case c);
    int p = c.pair;
    set_mode(p, ST_DUPLEX_TRAIN);
    commit(p);
    frames(EXPORT_MANUAL_TRAIN);
    set_mode(p, ST_DFE_EXPORT);
    commit(p);
    frames(1);
    c.entry = env.frame;
    start_export(c);
    write_now(c, REG_SEQ_CTRL, 0);
    write_now(c, REG_MODE, 0);
    write_now(c, REG_PAIR_CMD, 1 << CMD_COMMIT);
    check(env.frame == c.entry, $sformatf(
          "testbench: %s stop written in frame %0d, after the first DFE_EXPORT frame",
          c.label(),
          env.frame
          ));
  endtask

  task wait_entry(mz_tb_export_case c);
    while (env.frame < c.entry) frames(1);
    check(env.pairs[c.pair].export_loads == 1, $sformatf(
          "%s: export bank not loaded at the sequencer's move", c.label()));
    start_export(c);
  endtask

  task wait_frame(longint unsigned frame);
    while (env.frame < frame) frames(1);
  endtask

  // Read at a slot against the plan
  task expect_at(mz_tb_export_case c, longint unsigned frame, int slot, int unsigned offset,
                 logic [31:0] expected, logic [31:0] mask, string what);
    read_expect_at(frame, slot, pair_addr(c.pair, offset), expected, mask, $sformatf(
                   "%s: %s (%s)", c.label(), what, c.plan));
  endtask

  // Check IRQ_STATUS in slot 0 and irq_o in slots 0 and 1
  task expect_irq_at(mz_tb_export_case c, longint unsigned frame, logic [31:0] expected);
    logic [31:0] mask = 1 << IRQ_FAIL | 1 << IRQ_STATE_CHANGE;
    bit line = expected[IRQ_FAIL];
    fork
      expect_at(c, frame, 0, REG_IRQ_STATUS, expected, mask, "IRQ_STATUS");
      begin
        while (env.cycle < cycle_at(frame, 0)) sync();
        check(vif.irq_o === 1'b0, $sformatf(
              "%s: irq_o %b in slot 0 of frame %0d, expected 0", c.label(), vif.irq_o, frame));
        sync();
        check(vif.irq_o === line, $sformatf(
              "%s: irq_o %b in slot 1 of frame %0d, expected %b (%s)",
              c.label(),
              vif.irq_o,
              frame,
              line,
              c.plan
              ));
      end
    join
  endtask

  // Check the deciding frame
  task expect_deciding(mz_tb_export_case c, logic [31:0] flags);
    longint unsigned d = c.deciding;
    longint unsigned count = d - c.entry;
    expect_at(c, d, 4, REG_STATUS, ST_DFE_EXPORT, 'hF, "STATUS.STATE");
    expect_at(c, d, 8, REG_SEQ_STATUS, 6, 'h70F, "SEQ_STATUS segment and cause");
    expect_at(c, d, 12, REG_SEQ_COUNT, 32'(count), '1, "SEQ_COUNT");
    expect_at(c, d, 30, REG_EXPORT_STATUS, flags, EXPORT_FLAGS_MASK, "EXPORT_STATUS");
    expect_at(c, d, 44, REG_IRQ_STATUS, 0, 1 << IRQ_FAIL | 1 << IRQ_STATE_CHANGE, "IRQ_STATUS");
  endtask

  // Check FAIL with cause 4 and its first frames
  task expect_failed(mz_tb_export_case c, longint unsigned fail_first);
    mz_tb_pair_ref pr = env.pairs[c.pair];
    expect_irq_at(c, fail_first, 1 << IRQ_FAIL | 1 << IRQ_STATE_CHANGE);
    expect_at(c, fail_first, 4, REG_STATUS, ST_FAIL, 'hF, "STATUS.STATE");
    expect_at(c, fail_first, 8, REG_SEQ_STATUS, 4 << SEQ_FAIL_CAUSE_LSB, 'h70F,
              "SEQ_STATUS segment and cause");
    expect_at(c, fail_first, 12, REG_EXPORT_STATUS, EXPORT_HOLD_ACK_SENT, EXPORT_FLAGS_MASK,
              "EXPORT_STATUS");
    write_in(fail_first, 16, pair_addr(c.pair, REG_IRQ_STATUS), 1 << IRQ_STATE_CHANGE,
             "STATE_CHANGE clear");
    check(pr.state_act == ST_FAIL && pr.state_since == fail_first, $sformatf(
          "testbench: %s model in state %0d since frame %0d, FAIL planned from frame %0d",
          c.label(),
          pr.state_act,
          pr.state_since,
          fail_first
          ));

    // Check that FAIL holds
    expect_at(c, fail_first + 1, 2, REG_IRQ_STATUS, 1 << IRQ_FAIL,
              1 << IRQ_FAIL | 1 << IRQ_STATE_CHANGE, "IRQ_STATUS");
    expect_at(c, fail_first + 1, 6, REG_STATUS, ST_FAIL, 'hF, "STATUS.STATE");
    expect_at(c, fail_first + 1, 10, REG_SEQ_STATUS, 4 << SEQ_FAIL_CAUSE_LSB, 'h70F,
              "SEQ_STATUS segment and cause");
    write_in(fail_first + 1, 14, pair_addr(c.pair, REG_IRQ_STATUS), EXPORT_IRQ_ALL, "IRQ clear");

    wait_frame(fail_first + EXPORT_SILENT_SYMBOLS + EXPORT_DAC_LAG);
    check_dac(c, fail_first);
  endtask

  // Check the DAC samples around the move into FAIL
  task check_dac(mz_tb_export_case c, longint unsigned fail_first);
    mz_tb_pair_ref pr = env.pairs[c.pair];
    longint unsigned index;
    longint unsigned shown_frame;
    int shown_slot;
    int value;
    bit good;

    if (pr.dac.underflows != 0 || pr.dac.overflows != 0) begin
      tb_error($sformatf(
               "testbench: %s DAC FIFO lost samples, so counts do not give symbols", c.label()));
      return;
    end
    for (int s = 0; s <= EXPORT_SILENT_SYMBOLS; s++) begin
      if (!c.write_base.exists(fail_first + s)) begin
        tb_error($sformatf("testbench: %s no DAC count for frame %0d", c.label(), fail_first + s));
        return;
      end
      for (int phase = 0; phase < 4; phase++) begin
        index = c.write_base[fail_first+s] + longint'(phase);
        if (!c.dac_value.exists(index)) begin
          tb_error($sformatf("testbench: %s DAC sample %0d never shown", c.label(), index));
          return;
        end
        value = c.dac_value[index];
        shown_frame = env.frame_of(c.dac_cycle[index]);
        shown_slot = env.slot_of(c.dac_cycle[index]);
        if (s == 1 && phase == 0) begin
          tb_info($sformatf(
                  "%s: silent on the DAC port from frame %0d slot %0d",
                  c.label(),
                  shown_frame,
                  shown_slot
                  ));
        end
        good = s == 0 ? value == EXPORT_SAMPLE || value == -EXPORT_SAMPLE : value == 0;
        check(good, $sformatf(
              "%s: DAC sample %0d (phase %0d of the symbol formed in frame %0d, shown from frame %0d slot %0d) is %0d, expected %s with FAIL from frame %0d",
              c.label(),
              index,
              phase,
              fail_first + s - 1,
              shown_frame,
              shown_slot,
              value,
              s == 0 ? "+-16384" : "0",
              fail_first
              ));
      end
    end
  endtask

  // Check where the condition was first met
  task check_condition(mz_tb_export_case c, longint unsigned first);
    tb_info($sformatf(
            "%s: HOLD_FAR from export count %0d, FAR_ACK from %0d, condition from %0d",
            c.label(),
            c.hold_first - c.entry,
            c.ack_first - c.entry,
            c.met_first - c.entry
            ));
    check(
        c.hold_first > c.entry + EXPORT_FRAME_SYMBOLS &&
              c.hold_first < c.entry + 2 * EXPORT_FRAME_SYMBOLS,
        $sformatf(
        "testbench: %s HOLD_FAR from export count %0d, the plan needs it between %0d and %0d",
        c.label(),
        c.hold_first - c.entry,
        EXPORT_FRAME_SYMBOLS,
        2 * EXPORT_FRAME_SYMBOLS
        ));
    check(c.met.exists(first) && c.met.exists(first - 1) && c.met[first] && !c.met[first-1],
          $sformatf(
          "testbench: %s export condition first met at export count %0d, planned at %0d",
          c.label(),
          c.met_first - c.entry,
          first - c.entry
          ));
  endtask

  // Run the timeout against the condition
  task run_timeout_first(mz_tb_export_case c);
    c.deciding = c.entry + EXPORT_ACK_COUNT;
    c.plan = $sformatf(
        "condition first met and timeout %0d due at export count %0d, FAIL from frame %0d",
        c.timeout,
        EXPORT_ACK_COUNT,
        c.deciding + 1
    );
    tb_info($sformatf("%s: %s", c.label(), c.plan));
    wait_frame(c.deciding - 2);
    write_ok(pair_addr(c.pair, REG_IRQ_STATUS), EXPORT_IRQ_ALL);
    expect_at(c, c.deciding - 1, 30, REG_EXPORT_STATUS, EXPORT_HOLD_ACK, EXPORT_FLAGS_MASK,
              "EXPORT_STATUS");
    expect_deciding(c, EXPORT_HOLD_ACK);
    check(env.pairs[c.pair].seq_count_rec[c.deciding] == c.timeout - 1, $sformatf(
          "testbench: %s model count %0d in the deciding frame, planned %0d",
          c.label(),
          env.pairs[c.pair].seq_count_rec[c.deciding],
          c.timeout - 1
          ));
    expect_failed(c, c.deciding + 1);
    check_condition(c, c.deciding);
  endtask

  // Run the control
  task run_switchover_first(mz_tb_export_case c);
    longint unsigned move = c.entry + EXPORT_ACK_COUNT;
    mz_tb_pair_ref   pr = env.pairs[c.pair];
    c.deciding = move + 1;
    c.plan = $sformatf(
        "condition first met at export count %0d, timeout %0d one frame later, SWITCHOVER from frame %0d, FAIL from frame %0d",
        EXPORT_ACK_COUNT,
        c.timeout,
        move + 1,
        move + 2
    );
    tb_info($sformatf("%s: %s", c.label(), c.plan));
    wait_frame(move - 1);
    write_ok(pair_addr(c.pair, REG_IRQ_STATUS), EXPORT_IRQ_ALL);
    expect_at(c, move, 4, REG_STATUS, ST_DFE_EXPORT, 'hF, "STATUS.STATE");
    expect_at(c, move, 30, REG_EXPORT_STATUS, EXPORT_HOLD_ACK, EXPORT_FLAGS_MASK, "EXPORT_STATUS");
    expect_at(c, move, 44, REG_IRQ_STATUS, 0, 1 << IRQ_FAIL | 1 << IRQ_STATE_CHANGE, "IRQ_STATUS");

    // Check one frame of SWITCHOVER
    expect_irq_at(c, c.deciding, 1 << IRQ_STATE_CHANGE);
    expect_at(c, c.deciding, 4, REG_STATUS, ST_SWITCHOVER, 'hF, "STATUS.STATE");
    expect_at(c, c.deciding, 8, REG_SEQ_STATUS, 7, 'h70F, "SEQ_STATUS segment and cause");
    expect_at(c, c.deciding, 12, REG_SEQ_COUNT, 0, '1, "SEQ_COUNT");
    check(pr.state_act == ST_SWITCHOVER && pr.state_since == c.deciding, $sformatf(
          "testbench: %s model in state %0d since frame %0d, SWITCHOVER planned from frame %0d",
          c.label(),
          pr.state_act,
          pr.state_since,
          c.deciding
          ));
    write_in(c.deciding, 16, pair_addr(c.pair, REG_IRQ_STATUS), 1 << IRQ_STATE_CHANGE,
             "STATE_CHANGE clear");
    expect_at(c, c.deciding, 44, REG_IRQ_STATUS, 0, 1 << IRQ_FAIL | 1 << IRQ_STATE_CHANGE,
              "IRQ_STATUS");
    expect_failed(c, c.deciding + 1);
    check_condition(c, move);
  endtask

  // Run the sequencer again after the stop
  task run_after_stop(mz_tb_export_case c, longint unsigned not_before);
    longint unsigned write_frame;
    int slot = urand_range(2, 40);

    // Check the stop
    wait_frame(c.entry + longint'(c.timeout) + 1);
    c.plan = $sformatf("stopped with ENABLE clear past timeout %0d", c.timeout);
    tb_info($sformatf("%s: stopped at export count %0d", c.label(), env.frame + 1 - c.entry));
    expect_at(c, env.frame + 1, urand_range(4, 40), REG_STATUS, ST_DFE_EXPORT, 'hF, "STATUS.STATE");

    write_frame = c.entry + EXPORT_ACK_COUNT + 1 + urand_range(0, 3);
    if (write_frame < not_before) write_frame = not_before;
    c.deciding = write_frame + 1;
    c.plan = $sformatf(
        "stopped past timeout %0d with the condition met, ENABLE written in frame %0d slot %0d, FAIL from frame %0d",
        c.timeout,
        write_frame,
        slot,
        c.deciding + 1
    );
    tb_info($sformatf("%s: %s", c.label(), c.plan));
    wait_frame(write_frame - 1);
    write_ok(pair_addr(c.pair, REG_IRQ_STATUS), EXPORT_IRQ_ALL);
    write_in(write_frame, slot, pair_addr(c.pair, REG_SEQ_CTRL), 1, "SEQ_CTRL write");
    expect_deciding(c, EXPORT_HOLD_ACK_SENT);
    expect_failed(c, c.deciding + 1);
    check(c.met.exists(c.deciding) && c.met[c.deciding], $sformatf(
          "testbench: %s export condition not met in the deciding frame %0d", c.label(), c.deciding
          ));
    check(c.met_first != 0 && c.met_first < write_frame, $sformatf(
          "testbench: %s export condition not met before the ENABLE write", c.label()));
  endtask

  // Check both precoder banks
  task check_banks(mz_tb_export_case c, bit loaded);
    logic [31:0] data;
    int wrong_active = 0;
    int wrong_staged = 0;
    for (int k = 0; k < PRE_WORDS; k++) begin
      read_ok(pair_addr(c.pair, WIN_PRE_ACTIVE + 4 * k), data);
      if (data != 32'(loaded ? c.taps[k] : 0)) begin
        if (wrong_active == 0) begin
          tb_error($sformatf(
                   "%s: precoder active tap %0d reads 0x%08h, expected 0x%08h (%s)",
                   c.label(),
                   k + 1,
                   data,
                   32'(loaded ? c.taps[k] : 0),
                   loaded ? "loaded at SWITCHOVER" : "never loaded without SWITCHOVER"
                   ));
        end
        wrong_active++;
      end
      read_ok(pair_addr(c.pair, WIN_PRE_STAGE + 4 * k), data);
      if (data != 32'(c.taps[k])) wrong_staged++;
    end
    check(wrong_active == 0, $sformatf("%s: %0d precoder active taps wrong", c.label(), wrong_active
          ));
    check(wrong_staged == 0, $sformatf(
          "%s: %0d staging taps differ from the far end's frame", c.label(), wrong_staged));
  endtask

  task body();
    int all[$] = '{0, 1, 2, 3};
    longint unsigned last = 0;

    // Draw the cases
    if (selected("running")) running = new("running", 0, EXPORT_ACK_COUNT + 1);
    if (selected("stopped")) stopped = new("stopped", 1, urand_range(1, EXPORT_ACK_COUNT));
    if (selected("control")) control = new("control", 2, EXPORT_ACK_COUNT + 2);
    if (running != null) cases.push_back(running);
    if (stopped != null) cases.push_back(stopped);
    if (control != null) cases.push_back(control);
    check(cases_run > 0, "+CASES names no case of this test");

    quiet_start(all);
    foreach (cases[i]) prepare(cases[i]);
    frames(2);
    fork
      watch();
    join_none

    // Stagger the entries, so that the timed reads of the cases stay apart
    if (stopped != null) start_stopped(stopped);
    if (running != null) start_running(running);
    if (running != null && control != null) frames(EXPORT_STAGGER - 2);
    if (control != null) start_running(control);
    if (running != null) wait_entry(running);
    if (control != null) wait_entry(control);

    if (running != null) begin
      run_timeout_first(running);
      last = running.deciding + 1 + EXPORT_SILENT_SYMBOLS + EXPORT_DAC_LAG;
    end
    if (control != null) begin
      run_switchover_first(control);
      last = control.deciding + 1 + EXPORT_SILENT_SYMBOLS + EXPORT_DAC_LAG;
    end
    if (stopped != null) run_after_stop(stopped, last + 2);

    foreach (cases[i]) check_banks(cases[i], cases[i] == control);
    if (running != null) expect_log(0, '{ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_FAIL});
    if (stopped != null) expect_log(1, '{ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_FAIL});
    if (control != null) expect_log(2, '{ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_SWITCHOVER, ST_FAIL});
    foreach (cases[i]) begin
      check(env.pairs[cases[i].pair].rxd.mismatches == 0, $sformatf(
            "%s: %0d decision-side values differ from the model",
            cases[i].label(),
            env.pairs[cases[i].pair].rxd.mismatches
            ));
    end
  endtask
endclass
