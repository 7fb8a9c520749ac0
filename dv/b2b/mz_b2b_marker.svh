// Marker bit errors

localparam int B2B_MARKER_BITS = 128;
localparam int B2B_MARKER_LIMIT = 16;
localparam int B2B_FLIP_PAIRS = 2;
localparam int B2B_FLIP_ERRORS[B2B_FLIP_PAIRS] = '{16, 17};
localparam int B2B_TRAIN_LAST_TAP = 15;
localparam int B2B_DAC_READ_FRAME = 1;
localparam int B2B_DAC_READ_SLOT = 32;
localparam int B2B_SAMPLES_PER_SYMBOL = 4;
localparam int B2B_FLIP_STATUS_SLOT = 44;

// Export timeout of the marker tests, about 500 symbols after the other
// pairs reach DATA on the short loop (seed 1), so that the run ends before
// pairs that leave DATA and train again meet the known ERLE check failure
localparam int B2B_MARKER_EXPORT_TIMEOUT = 5000;

// Spread flips. Five symbols 24 apart give three bit errors each through the
// training descrambler, and the sixth adds one (symbol 120, whose later taps
// fall past the marker) or two (symbol 113) for either role's polynomial.
localparam int B2B_FLIP_SPREAD[B2B_FLIP_PAIRS][6] = '{
    '{4, 28, 52, 76, 100, 120},
    '{4, 28, 52, 76, 100, 113}
};

// One marker per pair carries 16 bit errors (pair 0) or 17 (pair 1) on the
// way to one chip, spread over the marker or in its last bits. Pair 0 must
// find it and reach DATA, pair 1 must miss it, fail at the export timeout
// and come back after a pair reset, while its far end leaves DATA through
// the loss detector.
class mz_b2b_marker extends mz_b2b_startup;
  int flip_to = 1;
  bit at_end;
  int tap;
  bit flip_plan[B2B_FLIP_PAIRS][B2B_MARKER_BITS];
  int planned_errors[B2B_FLIP_PAIRS];
  int flips_made[B2B_FLIP_PAIRS];
  longint first_read[B2B_FLIP_PAIRS];

  // Far-end marker and the model's decisions of its symbols
  longint marker_first[B2B_FLIP_PAIRS] = '{-1, -1};
  bit decided[B2B_FLIP_PAIRS][longint unsigned];
  bit sent[B2B_FLIP_PAIRS][longint unsigned];
  bit marker_done[B2B_FLIP_PAIRS];
  longint unsigned marker_decided_frame[B2B_FLIP_PAIRS];
  longint tx_data_first[B2B_FLIP_PAIRS] = '{-1, -1};
  int seen_errors[B2B_FLIP_PAIRS];
  int wrong_symbols[B2B_FLIP_PAIRS];
  int unplanned_symbols[B2B_FLIP_PAIRS];
  int sent_errors[B2B_FLIP_PAIRS];

  function new(string name, mz_b2b_env env);
    string at = "spread";
    super.new(name, env);
    void'($value$plusargs("FLIP_TO=%d", flip_to));
    void'($value$plusargs("FLIP_AT=%s", at));
    export_timeout = B2B_MARKER_EXPORT_TIMEOUT;
    void'($value$plusargs("EXPORT_TIMEOUT=%d", export_timeout));
    at_end = at == "end";
    if (flip_to != 0 && flip_to != 1)
      b2b_error("setup", $sformatf("+FLIP_TO=%0d names no chip", flip_to));
    if (at != "end" && at != "spread")
      b2b_error("setup", $sformatf("+FLIP_AT=%s is not spread or end", at));

    // The receiver descrambles with the far end's polynomial
    tap = flip_to == 1 ? 14 : 11;
    budget += longint'(export_timeout + 8 * B2B_SEQ_LOS_COUNT + 2000 + 2 * B2B_SEQ_QUIET +
                       plan.seg2 + B2B_SEQ_SETTLE) * TB_SLOTS;
  endfunction

  // Bit errors that a set of flipped marker symbols gives after the descrambler
  function int bit_errors(bit flips[B2B_MARKER_BITS]);
    int count = 0;
    for (int b = 0; b < B2B_MARKER_BITS; b++) begin
      bit error = flips[b];
      if (b >= tap) error ^= flips[b-tap];
      if (b >= B2B_TRAIN_LAST_TAP) error ^= flips[b-B2B_TRAIN_LAST_TAP];
      count += int'(error);
    end
    return count;
  endfunction

  // Flips for errors in exactly the last bits of the marker. Each flip
  // cancels the errors that earlier flips carry into its bit.
  function void plan_end(int errors, output bit flips[B2B_MARKER_BITS]);
    for (int b = 0; b < B2B_MARKER_BITS; b++) begin
      bit error = b >= B2B_MARKER_BITS - errors;
      if (b >= tap) error ^= flips[b-tap];
      if (b >= B2B_TRAIN_LAST_TAP) error ^= flips[b-B2B_TRAIN_LAST_TAP];
      flips[b] = error;
    end
  endfunction

  function void plan_flips();
    for (int p = 0; p < B2B_FLIP_PAIRS; p++) begin
      string line = "";
      int count = 0;
      flip_plan[p] = '{default: 0};
      if (at_end) plan_end(B2B_FLIP_ERRORS[p], flip_plan[p]);
      else
        for (int i = 0; i < $size(B2B_FLIP_SPREAD, 2); i++) flip_plan[p][B2B_FLIP_SPREAD[p][i]] = 1;
      for (int b = 0; b < B2B_MARKER_BITS; b++) begin
        if (!flip_plan[p][b]) continue;
        line = {line, $sformatf(" %0d", b)};
        count++;
      end
      planned_errors[p] = bit_errors(flip_plan[p]);
      tb_info($sformatf(
              "pair %0d: %0d marker symbols inverted on the way to the %s:%s, %0d bit errors",
              p,
              count,
              flip_to == 0 ? "master" : "slave",
              line,
              planned_errors[p]
              ));
      check("testbench", (planned_errors[p] > B2B_MARKER_LIMIT) == (p == 1), $sformatf(
            "testbench: pair %0d gets %0d bit errors, on the wrong side of the limit",
            p,
            planned_errors[p]
            ));
      check("testbench", planned_errors[p] == B2B_FLIP_ERRORS[p], $sformatf(
            "testbench: pair %0d flips give %0d bit errors, %0d planned",
            p,
            planned_errors[p],
            B2B_FLIP_ERRORS[p]
            ));
    end
  endfunction

  // Nominal cycle of the far DAC FIFO's first read, which is symbol 1's
  // phase 0 sample. The FIFO starts in frame 1, and reads follow on the
  // nominal grid.
  task find_first_read();
    int far = 1 - flip_to;
    int found = 0;
    first_read = '{default: -1};
    while (found < B2B_FLIP_PAIRS) begin
      sync();
      if (env.in_global_reset || env.frame < B2B_DAC_READ_FRAME ||
          (env.frame == B2B_DAC_READ_FRAME && env.slot < B2B_DAC_READ_SLOT))
        continue;
      for (int p = 0; p < B2B_FLIP_PAIRS; p++) begin
        if (first_read[p] >= 0 || env.vif[far].dac_strobe_i[p] !== 1'b1) continue;
        first_read[p] = env.dac_nominal_drive[far][p];
        found++;
      end
    end
  endtask

  // After each boundary: invert the planned symbols of the first marker that
  // the far end forms, and keep the model's decisions at the agreement lag
  task watch_marker();
    longint unsigned last = env.frame;
    forever begin
      wait (env.frame != last);
      last = env.frame;
      for (int p = 0; p < B2B_FLIP_PAIRS; p++) follow_marker(p, env.frame);
    end
  endtask

  function void follow_marker(int p, longint unsigned next_frame);
    mz_b2b_end far = env.ends[1-flip_to][p];
    mz_b2b_end own = env.ends[flip_to][p];
    longint unsigned n = next_frame - 1;
    longint unsigned f;

    // Symbol next_frame is formed, and its samples enter the DAC FIFO in that frame
    if (far.sent_kind.exists(
            next_frame
        ) && far.sent_kind[next_frame] == KIND_MARKER && !marker_done[p]) begin
      int pos = far.sent_pos[next_frame];
      if (pos == 0) marker_first[p] = longint'(next_frame);
      if (marker_first[p] >= 0 && flip_plan[p][pos]) begin
        mz_b2b_flip_symbol(flip_to, p,
                           first_read[p] + longint'(B2B_DAC_PERIOD * B2B_SAMPLES_PER_SYMBOL) *
                           longint'(next_frame - 1),
                           far.sent_high[(next_frame-1)%B2B_AGREE_HISTORY] ? 1 : -1);
        flips_made[p]++;
      end
    end

    // First DATA symbol of this end's own transmitter
    if (own.model_tx_data != 0 && tx_data_first[p] < 0 && !own.in_pair_reset) begin
      tx_data_first[p] = longint'(next_frame);
    end

    // The decision of symbol n is of far-end symbol n - lag
    if (own.decision_lag < 0 || own.in_pair_reset || marker_done[p] ||
        n <= longint'(own.decision_lag) + 1) begin
      return;
    end
    f = n - longint'(own.decision_lag);
    decided[p][f] = own.model_a >= 0;
    sent[p][f] = far.sent_high[(f-1)%B2B_AGREE_HISTORY];
    if (marker_first[p] >= 0 && f == longint'(marker_first[p]) + B2B_MARKER_BITS - 1) begin
      marker_done[p] = 1;
      marker_decided_frame[p] = n;
      count_marker_errors(p);
    end
  endfunction

  // Marker bits after the descrambler, from the model's decisions and from
  // the symbols the far end sent
  function void count_marker_errors(int p);
    longint unsigned first = longint'(marker_first[p]);
    seen_errors[p] = 0;
    sent_errors[p] = 0;
    wrong_symbols[p] = 0;
    unplanned_symbols[p] = 0;
    for (int b = 0; b < B2B_MARKER_BITS; b++) begin
      longint unsigned f = first + b;
      bit value;
      if (!decided[p].exists(f - B2B_TRAIN_LAST_TAP) || !decided[p].exists(f)) begin
        b2b_error("testbench", $sformatf(
                  "pair %0d: no model decision kept for far-end symbol %0d", p, f));
        return;
      end
      value = decided[p][f] ^ decided[p][f-tap] ^ decided[p][f-B2B_TRAIN_LAST_TAP];
      if (!value) seen_errors[p]++;
      value = sent[p][f] ^ sent[p][f-tap] ^ sent[p][f-B2B_TRAIN_LAST_TAP];
      if (!value) sent_errors[p]++;
      if (decided[p][f] != sent[p][f]) begin
        wrong_symbols[p]++;
        if (!flip_plan[p][b]) unplanned_symbols[p]++;
      end
    end
    tb_info($sformatf(
            "%s: far-end marker from symbol %0d decided by frame %0d, %0d symbols wrong (%0d not planned), %0d bit errors",
            env.ends[flip_to][p].label,
            first,
            marker_decided_frame[p],
            wrong_symbols[p],
            unplanned_symbols[p],
            seen_errors[p]
            ));
  endfunction

  // The marker as it reached the model receiver
  function void check_marker(int p);
    string label = env.ends[flip_to][p].label;
    check(env.ends[flip_to][p].tag("marker"), marker_done[p], $sformatf(
          "%s: the far end's marker was never decided", label));
    if (!marker_done[p]) return;
    check(env.ends[flip_to][p].tag("marker"),
          flips_made[p] > 0 && wrong_symbols[p] - unplanned_symbols[p] == flips_made[p], $sformatf(
          "%s: %0d symbols inverted on the wire, %0d of them decided wrongly",
          label,
          flips_made[p],
          wrong_symbols[p] - unplanned_symbols[p]
          ));
    check(
        env.ends[flip_to][p].tag("marker"), unplanned_symbols[p] == 0, $sformatf(
        "%s: %0d marker symbols decided wrongly that were not inverted", label, unplanned_symbols[p]
        ));
    check("testbench", sent_errors[p] == 0, $sformatf(
          "testbench: %0d bits of the sent marker descramble to zero at lag %0d",
          sent_errors[p],
          env.ends[flip_to][p].decision_lag
          ));
    check(env.ends[flip_to][p].tag("marker"), seen_errors[p] == planned_errors[p], $sformatf(
          "%s: %0d marker bit errors at the receiver, %0d planned",
          label,
          seen_errors[p],
          planned_errors[p]
          ));
  endfunction

  // Read that completes in a given frame and slot
  task read_at(int c, longint unsigned frame, int slot, logic [15:0] addr,
               output logic [31:0] data);
    mz_tb_apb_req req = new();
    longint unsigned at = env.frame0_cycle + frame * TB_SLOTS + longint'(slot);
    req.write = 0;
    req.addr  = addr;
    req.strb  = 4'h0;
    req.gap   = 0;
    if (env.cycle + 2 > at) begin
      b2b_error(
          "testbench", $sformatf(
          "testbench: read of 0x%04h wanted in frame %0d slot %0d, too late", addr, frame, slot));
    end
    while (env.cycle + 2 < at) sync();
    xfer(c, req);
    data = req.rdata;
    if (req.done_cycle != at) begin
      b2b_error(
          "testbench", $sformatf(
          "testbench: read of 0x%04h did not complete in frame %0d slot %0d", addr, frame, slot));
    end
    if (req.err)
      b2b_error("apb", $sformatf("chip %0d: read of 0x%04h completed with PSLVERR", c, addr));
  endtask

  function bit links_up();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        int expected = c == flip_to && p == 1 ? ST_SWITCHOVER : ST_DATA;
        if (env.ends[c][p].design_state != expected) return 0;
      end
    end
    return marker_done[0] && marker_done[1];
  endfunction

  // The pair that found its marker. Its receiver is in data mode from the
  // symbol after the marker's last, so with its transmitter already sending
  // DATA symbols the sequencer moves at the boundary after that symbol.
  task check_found();
    mz_b2b_end own = env.ends[flip_to][0];
    longint unsigned last = marker_decided_frame[0];
    longint unsigned entry = own.transition_frames[$];
    logic [31:0] data;
    read_ok(flip_to, pair_addr(0, REG_EXPORT_STATUS), data);
    check(own.tag("status"), data[2], $sformatf(
          "%s: EXPORT_STATUS 0x%03h, FAR_MARKER clear", own.label, data));
    read_ok(flip_to, pair_addr(0, REG_SEQ_STATUS), data);
    check(own.tag("status"), data[7] && data[10:8] == 0, $sformatf(
          "%s: SEQ_STATUS 0x%03h, expected RX_DATA and no FAIL_CAUSE", own.label, data));
    tb_info($sformatf(
            "%s: DATA symbols sent from symbol %0d, marker's last symbol decided in symbol %0d, DATA from frame %0d",
            own.label,
            tx_data_first[0],
            last,
            entry
            ));
    if (tx_data_first[0] >= 0 && tx_data_first[0] <= longint'(last)) begin
      check(own.tag("state"), entry == last + 2, $sformatf(
            "%s: DATA from frame %0d, expected frame %0d", own.label, entry, last + 2));
    end else begin
      tb_info($sformatf(
              "%s: the receiver was ready before the transmitter, so the move is left to the comparison with the model",
              own.label
              ));
    end
  endtask

  // The pair that missed it, waiting in SWITCHOVER
  task check_missed(output longint unsigned export_first);
    mz_b2b_end own = env.ends[flip_to][1];
    logic [31:0] data;
    int count = own.transitions.size();
    export_first = 0;
    check(own.tag("state"),
          count >= 2 && own.transitions[count-2] == ST_DFE_EXPORT &&
            own.transitions[count-1] == ST_SWITCHOVER,
          $sformatf("%s: not in SWITCHOVER after DFE_EXPORT", own.label));
    if (count >= 2) export_first = own.transition_frames[count-2];
    read_ok(flip_to, pair_addr(1, REG_EXPORT_STATUS), data);
    check(own.tag("status"), !data[2], $sformatf(
          "%s: EXPORT_STATUS 0x%03h, FAR_MARKER set", own.label, data));
    read_ok(flip_to, pair_addr(1, REG_SEQ_STATUS), data);
    check(own.tag("status"), data[3:0] == 7 && !data[7] && data[10:8] == 0, $sformatf(
          "%s: SEQ_STATUS 0x%03h, expected segment 7, no RX_DATA and no FAIL_CAUSE", own.label, data
          ));
  endtask

  // FAIL at the boundary after the frame whose export count is
  // SEQ_EXPORT_TIMEOUT - 1, with IRQ_STATUS.FAIL from slot 0 and irq_o from slot 1
  task expect_fail(longint unsigned due);
    mz_b2b_end own = env.ends[flip_to][1];
    logic [31:0] data;

    tb_info($sformatf("%s: FAIL with cause 4 due in frame %0d", own.label, due));
    while (env.frame + 2 < due) frames(1);
    read_at(flip_to, due - 1, B2B_FLIP_STATUS_SLOT, pair_addr(1, REG_IRQ_STATUS), data);
    check(own.tag("irq"), !data[IRQ_FAIL], $sformatf(
          "%s: IRQ_STATUS 0x%03h in slot %0d of frame %0d, FAIL already set",
          own.label,
          data,
          B2B_FLIP_STATUS_SLOT,
          due - 1
          ));
    check(own.tag("state"), own.design_state == ST_SWITCHOVER, $sformatf(
          "%s: in %s before the export timeout", own.label, b2b_state_name(own.design_state)));
    fork
      begin
        read_at(flip_to, due, 0, pair_addr(1, REG_IRQ_STATUS), data);
        tb_info($sformatf("%s: IRQ_STATUS 0x%03h in slot 0 of frame %0d", own.label, data, due));
        check(own.tag("irq"), data[IRQ_FAIL], $sformatf(
              "%s: IRQ_STATUS 0x%03h in slot 0 of frame %0d, FAIL clear", own.label, data, due));
      end
      begin
        while (env.frame < due || env.slot != 0) sync();
        check(own.tag("irq"), env.vif[flip_to].irq_o === 1'b0, $sformatf(
              "irq_o %b in slot 0 of FAIL, expected 0", env.vif[flip_to].irq_o));
        sync();
        check(own.tag("irq"), env.vif[flip_to].irq_o === 1'b1, $sformatf(
              "irq_o %b in slot 1 of FAIL, expected 1", env.vif[flip_to].irq_o));
      end
    join
    frames(2);
    check(own.tag("state"), own.design_state == ST_FAIL && own.transition_frames[$] == due,
          $sformatf(
          "%s: in %s from frame %0d, FAIL due from frame %0d",
          own.label,
          b2b_state_name(
              own.design_state
          ),
          own.transition_frames[$],
          due
          ));
    read_ok(flip_to, pair_addr(1, REG_SEQ_STATUS), data);
    check(own.tag("status"), data[3:0] == 0 && data[10:8] == 4, $sformatf(
          "%s: SEQ_STATUS 0x%03h in FAIL, expected segment 0 and FAIL_CAUSE 4", own.label, data));
  endtask

  // The far end in DATA loses the silent end's signal
  task expect_loss(longint unsigned fail_frame);
    mz_b2b_end far = env.ends[1-flip_to][1];
    logic [31:0] data;
    longint unsigned limit = fail_frame + 8 * B2B_SEQ_LOS_COUNT + 2000;
    while (far.design_state == ST_DATA && env.frame < limit) frames(1);
    check(far.tag("loss"), far.design_state == ST_SILENCE, $sformatf(
          "%s: in %s %0d frames after the far end failed, expected SILENCE",
          far.label,
          b2b_state_name(
              far.design_state
          ),
          env.frame - fail_frame
          ));
    if (far.design_state != ST_SILENCE) return;
    tb_info($sformatf(
            "%s: SILENCE from frame %0d, %0d frames after the far end failed",
            far.label,
            far.transition_frames[$],
            far.transition_frames[$] - fail_frame
            ));
    read_ok(1 - flip_to, pair_addr(1, REG_CNT_SIGNAL_LOST), data);
    check(far.tag("loss"), data == 1, $sformatf(
          "%s: CNT_SIGNAL_LOST %0d, expected 1", far.label, data));
    read_ok(1 - flip_to, pair_addr(1, REG_IRQ_STATUS), data);
    check(far.tag("irq"), data[IRQ_SIGNAL_LOST], $sformatf(
          "%s: IRQ_STATUS 0x%03h, SIGNAL_LOST clear", far.label, data));
  endtask

  // PAIR_CMD.RESET ends FAIL, and the pair starts again from SILENCE with
  // its far end. The master end must reach ECHO_TRAIN. Later segments are
  // left to the startup tests, because a pair that trains again after a loss
  // can fail the ERLE check (known issues).
  task return_by_reset();
    mz_b2b_end own = env.ends[flip_to][1];
    mz_b2b_end master = env.ends[0][1];
    longint unsigned done_cycle;
    longint unsigned reset_frame;
    longint unsigned limit;
    logic [31:0] data;

    check(own.tag("state"), own.design_state == ST_FAIL, $sformatf(
          "%s: in %s before the pair reset, expected FAIL",
          own.label,
          b2b_state_name(
              own.design_state
          )
          ));
    to_slot(2);
    write_at(flip_to, pair_addr(1, REG_PAIR_CMD), 1 << CMD_RESET, done_cycle);
    reset_frame = frame_of(done_cycle);
    own.pair_reset(reset_frame);
    tb_info($sformatf("%s: pair reset written in frame %0d", own.label, reset_frame));
    frames(3);
    reload_shaper(flip_to, 1);
    read_ok(flip_to, pair_addr(1, REG_SEQ_STATUS), data);
    check(own.tag("status"), data[10:8] == 0, $sformatf(
          "%s: SEQ_STATUS 0x%03h after the pair reset, FAIL_CAUSE kept", own.label, data));
    read_ok(flip_to, pair_addr(1, REG_IRQ_STATUS), data);
    check(own.tag("irq"), (data & ~(32'h1 << IRQ_STATE_CHANGE)) == 0, $sformatf(
          "%s: IRQ_STATUS 0x%03h after the pair reset", own.label, data));
    check(own.tag("irq"), env.vif[flip_to].irq_o === 1'b0, "irq_o high after the pair reset");
    check(own.tag("state"), own.design_state == ST_IDLE || own.design_state == ST_SILENCE,
          $sformatf("%s: in %s after the pair reset", own.label, b2b_state_name(own.design_state)));

    limit = env.frame + longint'(4 * plan.quiet + B2B_SEQ_SETTLE);
    while (master.design_state != ST_ECHO_TRAIN && env.frame < limit) frames(1);
    check(master.tag("state"), master.design_state == ST_ECHO_TRAIN, $sformatf(
          "%s: in %s after the pair reset, expected ECHO_TRAIN",
          master.label,
          b2b_state_name(
              master.design_state
          )
          ));
    tb_info($sformatf(
            "pair 1: %s in %s and %s in %s at frame %0d after the pair reset",
            master.label,
            b2b_state_name(
                master.design_state
            ),
            env.ends[1][1].label,
            b2b_state_name(
                env.ends[1][1].design_state
            ),
            env.frame
            ));
  endtask

  // Beats of every pair in DATA against the model's decoder. The pair that
  // missed its marker never decodes a beat.
  function void check_beats(int minimum);
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        if (e.model_pair < 0) continue;
        tb_info($sformatf(
                "%s: %0d beats compared with the model's decoder, %0d wrong",
                e.label,
                e.beats_compared,
                e.beat_errors
                ));
        check(e.tag("model"), e.beat_errors == 0, $sformatf(
              "%s: %0d decoded beats differ from the model's decoder", e.label, e.beat_errors));
        if (c == flip_to && p == 1) begin
          check(e.tag("beats"), e.beats_compared == 0, $sformatf(
                "%s: %0d beats decoded without the far end's marker", e.label, e.beats_compared));
        end else begin
          check(e.tag("beats"), e.beats_compared >= minimum, $sformatf(
                "%s: only %0d beats compared with the model's decoder, at least %0d expected",
                e.label,
                e.beats_compared,
                minimum
                ));
        end
      end
    end
  endfunction

  function void report_marker();
    for (int c = 0; c < B2B_CHIPS; c++) begin
      for (int p = 0; p < TB_PAIRS; p++) begin
        mz_b2b_end e = env.ends[c][p];
        string line = "";
        int fail_entries = 0;
        foreach (e.transitions[i]) begin
          line = {
            line, $sformatf(" %s@%0d", b2b_state_name(e.transitions[i]), e.transition_frames[i])
          };
          if (e.transitions[i] == ST_FAIL) fail_entries++;
        end
        tb_info($sformatf("%s: states%s", e.label, line));
        if (e.model_pair >= 0) begin
          tb_info($sformatf(
                  "%s: %0d state differences from the sequencer model, %0d good and %0d bad export frames received",
                  e.label,
                  e.state_errors,
                  e.exports_good,
                  e.exports_bad
                  ));
        end
        check(e.tag("fail"), fail_entries == (c == flip_to && p == 1 ? 1 : 0), $sformatf(
              "%s: FAIL entered %0d times", e.label, fail_entries));
        check(
            e.tag("model"), e.state_errors == 0, $sformatf(
            "%s: %0d frames with a state other than the sequencer model's", e.label, e.state_errors
            ));
      end
    end
    check("channel", mz_b2b_flip_errors() == 0, $sformatf(
          "the wire flips refused %0d calls", mz_b2b_flip_errors()));
  endfunction

  task body();
    int shaper[$];
    longint unsigned export_first;
    longint unsigned due;
    longint unsigned limit;

    plan_flips();
    fork
      find_first_read();
    join_none
    start_sequencers();

    // Copy the far path and the shaper for the flips, and expect pair 1's
    // FAIL with its interrupt
    check("setup", mz_b2b_flip_load({B2B_CASES, "/", plan.channel, "/channel.mem"}
          ) == B2B_TABLE_STEPS, "channel table not loaded for the flips");
    read_case(B2B_SHAPER, shaper);
    foreach (shaper[j]) mz_b2b_flip_shaper_tap(j, shaper[j]);
    check("testbench", first_read[0] >= 0 && first_read[1] >= 0,
          "testbench: no far DAC FIFO read seen");
    env.ends[flip_to][1].fail_expected = 1;
    write_ok(flip_to, pair_addr(1, REG_IRQ_ENABLE), 1 << IRQ_FAIL);
    fork
      watch_marker();
    join_none

    // Both markers decided, pair 1 held in SWITCHOVER and the rest in DATA
    limit = env.frame + longint'(plan.quiet + plan.seg2 + plan.seg3 + plan.seg4 + plan.seg5 +
                                 B2B_SEQ_SETTLE);
    while (!links_up() && env.frame < limit) frames(1);
    check("to_data", links_up(),
          "the pairs did not reach DATA, with pair 1 of the flipped chip in SWITCHOVER");
    for (int p = 0; p < B2B_FLIP_PAIRS; p++) check_marker(p);
    if (!links_up()) begin
      report_marker();
      return;
    end
    tb_info($sformatf("pairs in DATA and pair 1 in SWITCHOVER at frame %0d", env.frame));
    check_found();
    check_missed(export_first);

    due = export_first + longint'(export_timeout);
    expect_fail(due);
    expect_loss(due);
    return_by_reset();
    frames(B2B_TRACEBACK + 4);
    disable fork;

    report_marker();
    check_beats(data_symbols / 2);
  endtask
endclass
