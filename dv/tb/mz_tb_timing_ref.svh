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
  bit was_in_data[TB_PAIRS];
  bit was_usable_preferred;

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
    hold = 0;
    lost = 0;
    releasing = 0;
    role_seen = 0;
    ref_pair_seen = '0;
    seen_ref = '0;
    seen_hold = 1'b0;
    ref_bad = 0;
    hold_bad = 0;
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

  function bit in_data(int p);
    return !pairs[p].in_reset && pairs[p].state_act == ST_DATA;
  endfunction

  // Lowest pair in DATA in slot 47 of the frame that ended at this boundary
  function int lowest_in_data();
    for (int p = 0; p < TB_PAIRS; p++) if (was_in_data[p]) return p;
    return -1;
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
    for (int p = 0; p < TB_PAIRS; p++) was_in_data[p] = in_data(p);
  endfunction

  function void step(longint unsigned frame, int slot);
    int target;

    // Release one frame after a move, then move if hold was high in the frame that ended
    if (slot == 0) begin
      if (releasing && frame == release_frame) begin
        hold = 0;
        releasing = 0;
      end
      target = lowest_in_data();
      if (lost && regs.ref_auto && frame > loss_frame) begin
        if (target >= 0) begin
          in_use = target;
          lost = 0;
          releasing = 1;
          release_frame = frame + 1;
          moves++;
        end else if (in_use != int'(preferred) && was_usable_preferred) begin
          tb_error("testbench: REF_PAIR usable with no pair in DATA after a move, target open");
        end
      end
    end

    // Back to the preferred pair at the boundary that ends its first DATA frame
    if (slot == 0 && in_use != int'(preferred) && was_in_data[int'(preferred)]) begin
      if (lost || releasing) begin
        tb_error("testbench: preferred pair back in DATA while hold is high, outcome open");
      end
      in_use = int'(preferred);
      returns++;
    end

    // Hold rises in the first cycle in which the pair in use is not usable
    if (!lost && !usable(in_use)) begin
      if (releasing)
        tb_error("testbench: new reference pair lost before the release, outcome open");
      hold = 1;
      lost = 1;
      loss_frame = frame;
      losses++;
    end

    // Hold falls in the first cycle in which the pair in use is usable again
    if (lost && usable(in_use)) begin
      hold = 0;
      lost = 0;
    end
    for (int p = 0; p < TB_PAIRS; p++) was_in_data[p] = in_data(p);
    was_usable_preferred = usable(int'(preferred));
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
