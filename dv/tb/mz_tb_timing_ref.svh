// Timing reference selection

class mz_tb_timing_ref;
  mz_tb_pair_ref pairs[TB_PAIRS];
  mz_tb_regs regs;

  // Expected outputs of the cycle being checked
  bit slave;
  int in_use;
  bit hold;
  bit lost;
  bit releasing;
  longint unsigned loss_frame;
  longint unsigned release_frame;
  logic [1:0] preferred;
  bit was_usable[TB_PAIRS];
  longint unsigned usable_since[TB_PAIRS];
  longint unsigned move_log[$];
  longint unsigned lost_before_release;

  // Reference as the timing loops copy it with their gains
  int loop_ref;

  // ROLE and REF_PAIR as the outputs follow them
  bit role_seen;
  logic [1:0] ref_pair_seen;

  // Port transitions since the last mark
  logic [1:0] seen_ref;
  logic seen_hold;
  longint unsigned hold_edges[$];
  longint unsigned ref_edges[$];
  int ref_values[$];

  // Runs of mismatching cycles
  bit ref_bad;
  bit hold_bad;
  longint unsigned ref_bad_since;
  longint unsigned hold_bad_since;
  longint unsigned frame0_cycle;

  longint unsigned master_cycles;
  longint unsigned slave_cycles;
  longint unsigned moves;
  longint unsigned returns;
  longint unsigned losses;

  function new(mz_tb_pair_ref pairs[TB_PAIRS], mz_tb_regs regs);
    this.pairs = pairs;
    this.regs  = regs;
    reset();
  endfunction

  function void reset();
    slave = 0;
    in_use = 0;
    loop_ref = 0;
    hold = 0;
    lost = 0;
    releasing = 0;
    role_seen = 0;
    ref_pair_seen = '0;
    seen_ref = '0;
    seen_hold = 1'b0;
    ref_bad = 0;
    hold_bad = 0;
    foreach (was_usable[p]) begin
      was_usable[p]   = 0;
      usable_since[p] = 0;
    end
    move_log.delete();
    mark();
  endfunction

  function longint unsigned frame_of(longint unsigned at);
    return (at - frame0_cycle) / TB_SLOTS;
  endfunction

  function int slot_of(longint unsigned at);
    return int'((at - frame0_cycle) % TB_SLOTS);
  endfunction

  function void mark();
    hold_edges.delete();
    ref_edges.delete();
    ref_values.delete();
  endfunction

  // A pair's timing loop runs from FAR_TRAIN up to DATA
  function bit usable(int p);
    return !pairs[p].in_reset && pairs[p].state_act inside {[ST_FAR_TRAIN : ST_DATA]};
  endfunction

  // A candidate at this boundary was usable in slot 47 and still is. The
  // one whose loop has run longest wins, the lowest number on a tie.
  function bit candidate(int p);
    return was_usable[p] && usable(p);
  endfunction

  function int longest_candidate();
    int best = -1;
    for (int p = 0; p < TB_PAIRS; p++) begin
      if (candidate(p) && (best < 0 || usable_since[p] < usable_since[best])) best = p;
    end
    return best;
  endfunction

  // One cycle, with the pair states in force in it
  function void cycle(longint unsigned now, longint unsigned frame, int slot, logic [1:0] ref_port,
                      logic hold_port);
    observe(now, ref_port, hold_port);

    // Outputs follow ROLE from slot 1 after the boundary, REF_PAIR two cycles after its write
    if (!role_seen) begin
      slave  = 0;
      in_use = int'(ref_pair_seen);
      hold   = 0;
      track_usable(frame);
      master_cycles++;
    end else begin
      if (!slave) start_slave(frame);
      if (regs.ref_pair != preferred) begin
        tb_error("testbench: REF_PAIR changed on a slave chip, where its timing is open");
        preferred = regs.ref_pair;
      end
      step(frame, slot);
      slave_cycles++;
    end
    role_seen = regs.role_act;
    ref_pair_seen = regs.ref_pair;

    regs.ref_in_use = 2'(in_use);
    regs.ref_hold = hold;
    if (slot == RX_LOOP_GAIN_SLOT) loop_ref = in_use;
    compare("pll_ref_pair_o", ref_port !== 2'(in_use), ref_bad, ref_bad_since, int'(ref_port),
            in_use, now);
    compare("pll_ref_hold_o", hold_port !== hold, hold_bad, hold_bad_since, int'(hold_port),
            int'(hold), now);
  endfunction

  // One error for each run of mismatching cycles, and a note where it ends
  function void compare(string port, bit wrong, ref bit bad, ref longint unsigned since,
                        input int seen, input int expected, input longint unsigned now);
    if (wrong && !bad) begin
      tb_error($sformatf(
               "%s chip: %s %0d, expected %0d, from frame %0d slot %0d (pair %0d in use)",
               slave ? "slave" : "master",
               port,
               seen,
               expected,
               frame_of(
                   now
               ),
               slot_of(
                   now
               ),
               in_use
               ));
      since = now;
    end
    if (!wrong && bad) begin
      tb_info($sformatf(
              "%s chip: %s agrees again from frame %0d slot %0d, after %0d cycles",
              slave ? "slave" : "master",
              port,
              frame_of(
                  now
              ),
              slot_of(
                  now
              ),
              now - since
              ));
    end
    bad = wrong;
  endfunction

  // Slave from slot 1 after the boundary: REF_PAIR in use, hold high while it is not usable
  function void start_slave(longint unsigned frame);
    slave = 1;
    preferred = regs.ref_pair;
    in_use = int'(preferred);
    hold = !usable(in_use);
    lost = hold;
    releasing = 0;
    loss_frame = frame;
  endfunction

  function void step(longint unsigned frame, int slot);
    int target;

    if (slot == 0) begin
      // Release at the boundary one frame after a move, if the new pair is still usable
      if (releasing && frame == release_frame && usable(in_use)) begin
        hold = 0;
        releasing = 0;
      end

      // Move when the pair in use was not usable in slot 47
      if (lost && !was_usable[in_use]) begin
        target = candidate(int'(preferred)) ? int'(preferred) : -1;
        if (target < 0 && regs.ref_auto) target = longest_candidate();
        if (target >= 0) begin
          in_use = target;
          lost = 0;
          releasing = 1;
          release_frame = frame + 1;
          moves++;
          move_log.push_back(frame);
        end
      end else if (!lost && in_use != int'(preferred) && usable(
              in_use
          ) && candidate(
              int'(preferred)
          )) begin
        // Back to REF_PAIR, hold as it is
        in_use = int'(preferred);
        returns++;
      end
    end

    // Hold rises in the first cycle in which the pair in use is not usable,
    // also before the release of a move
    if (!lost && !usable(in_use)) begin
      if (releasing) lost_before_release++;
      hold = 1;
      lost = 1;
      releasing = 0;
      loss_frame = frame;
      losses++;
    end

    // Hold falls in the first cycle in which the pair in use is usable again
    if (lost && usable(in_use)) begin
      hold = 0;
      lost = 0;
    end
    track_usable(frame);
  endfunction

  // Usable states at the end of this cycle, and the boundary at which each
  // pair last became usable
  function void track_usable(longint unsigned frame);
    for (int p = 0; p < TB_PAIRS; p++) begin
      bit now_usable = usable(p);
      if (now_usable && !was_usable[p]) usable_since[p] = frame;
      was_usable[p] = now_usable;
    end
  endfunction

  function void observe(longint unsigned now, logic [1:0] ref_port, logic hold_port);
    if (hold_port !== seen_hold) hold_edges.push_back(now);
    if (ref_port !== seen_ref) begin
      ref_edges.push_back(now);
      ref_values.push_back(int'(ref_port));
    end
    seen_hold = hold_port;
    seen_ref  = ref_port;
  endfunction
endclass
