// Receive FIFO overrun and pair reset tests

localparam int RXF_BITS = 3;
localparam int RXF_CLEAR_SLOT = 38;
localparam int RXF_DROP_SLOT = RXD_BEAT_SLOT + 1;
localparam int RXF_RESET_HOLD = 60;
localparam int RXF_AFTER_RESET = 3;
localparam int RXF_RESET_SLOTS[8] = '{44, 45, 46, 47, 0, 1, 30, 31};

typedef enum int {
  RXF_NONE,
  RXF_STATUS,
  RXF_SUMMARY,
  RXF_COUNT
} mz_tb_rxf_reg_e;

// One frame of the overrun test: an optional clear of the flag, an optional
// one-cycle pop and two reads
typedef struct {
  bit clear;
  int pop_slot;
  mz_tb_rxf_reg_e first;
  int first_slot;
  mz_tb_rxf_reg_e second;
  int second_slot;
} mz_tb_rxf_step_t;

// Transmit beats withheld on chosen pairs, and no early offers
class mz_tb_rxf_policy extends mz_tb_beat_policy;
  bit held[TB_PAIRS];

  virtual function bit withhold(int pair, longint unsigned symbol);
    return held[pair];
  endfunction

  virtual function bit early(int pair);
    return 0;
  endfunction
endclass

// Overruns of the receive FIFO on one pair at a time, with the sink held
// from the start of DATA. Expected values follow the interface rules alone:
// the frame's beat is dropped at the edge that ends slot 45, so the flag,
// count and IRQ_SUMMARY change in slot 46 and irq_o in slot 47.
class mz_tb_rx_overrun_timing extends mz_tb_test;
  mz_tb_rxf_step_t steps[$];

  // Pair state as the specification gives it, at the start of a frame
  int pair;
  int level;
  bit flag;
  int count;

  function new(mz_tb_env env);
    super.new("rx_overrun_timing", env);
    budget = 120 * TB_PAIRS * TB_SLOTS + 100000;
  endfunction

  function void add_step(bit clear, int pop_slot, mz_tb_rxf_reg_e first, int first_slot,
                         mz_tb_rxf_reg_e second, int second_slot);
    mz_tb_rxf_step_t step;
    step.clear = clear;
    step.pop_slot = pop_slot;
    step.first = first;
    step.first_slot = first_slot;
    step.second = second;
    step.second_slot = second_slot;
    steps.push_back(step);
  endfunction

  // Flags, counts and pops around the drop, in this order from the first
  // overrun frame
  function void plan();
    steps.delete();
    add_step(0, -1, RXF_STATUS, 45, RXF_COUNT, 47);
    add_step(1, -1, RXF_STATUS, 44, RXF_STATUS, 46);
    add_step(1, -1, RXF_SUMMARY, 45, RXF_COUNT, 47);
    add_step(1, -1, RXF_COUNT, 44, RXF_SUMMARY, 46);
    add_step(0, -1, RXF_COUNT, 45, RXF_STATUS, 47);
    add_step(0, -1, RXF_NONE, 0, RXF_COUNT, 46);
    add_step(1, 45, RXF_COUNT, 44, RXF_STATUS, 46);
    add_step(0, -1, RXF_STATUS, 45, RXF_COUNT, 47);
    add_step(1, 46, RXF_STATUS, 44, RXF_COUNT, 46);
    add_step(1, -1, RXF_COUNT, 45, RXF_SUMMARY, 47);
    add_step(0, -1, RXF_SUMMARY, 44, RXF_COUNT, 46);
  endfunction

  // Value of the flag, the count and IRQ_SUMMARY in a slot of the frame
  function bit flag_in(mz_tb_rxf_step_t step, bit dropped, int slot);
    bit value = flag && !(step.clear && slot > RXF_CLEAR_SLOT);
    return value || (dropped && slot >= RXF_DROP_SLOT);
  endfunction

  function int count_in(bit dropped, int slot);
    return count + int'(dropped && slot >= RXF_DROP_SLOT);
  endfunction

  // Address, value and mask of a read in a slot of the frame
  function void read_plan(mz_tb_rxf_step_t step, bit dropped, mz_tb_rxf_reg_e which, int slot,
                          output logic [15:0] addr, output logic [31:0] value,
                          output logic [31:0] mask, output string what);
    bit set = flag_in(step, dropped, slot);
    mask = '1;
    case (which)
      RXF_STATUS: begin
        addr  = pair_addr(pair, REG_IRQ_STATUS);
        value = 32'(set) << IRQ_RX_OVERRUN;
        mask  = 1 << IRQ_RX_OVERRUN;
        what  = $sformatf("pair %0d IRQ_STATUS.RX_OVERRUN", pair);
      end
      RXF_SUMMARY: begin
        addr  = REG_IRQ_SUMMARY;
        value = 32'(set) << pair;
        what  = "IRQ_SUMMARY";
      end
      default: begin
        addr  = pair_addr(pair, REG_CNT_RX_OVERRUN);
        value = 32'(count_in(dropped, slot));
        what  = $sformatf("pair %0d CNT_RX_OVERRUN", pair);
      end
    endcase
  endfunction

  // The step's reads, back to back where both are planned
  task read_step(longint unsigned frame, mz_tb_rxf_step_t step, bit dropped);
    mz_tb_apb_req first = make_req(0, '0, '0, 4'h0, 0);
    mz_tb_apb_req second = make_req(0, '0, '0, 4'h0, 0);
    logic [31:0] first_value, second_value, first_mask, second_mask;
    string first_what, second_what;
    read_plan(step, dropped, step.second, step.second_slot, second.addr, second_value, second_mask,
              second_what);
    if (step.first == RXF_NONE) begin
      xfer_in(frame, step.second_slot, second, second_what);
    end else begin
      read_plan(step, dropped, step.first, step.first_slot, first.addr, first_value, first_mask,
                first_what);
      xfer_two_in(frame, step.first_slot, first, step.second_slot, second, {
                  first_what, " and ", second_what});
      expect_read(first.rdata, first.err, first_value, first_mask, first_what, frame,
                  step.first_slot);
    end
    expect_read(second.rdata, second.err, second_value, second_mask, second_what, frame,
                step.second_slot);
  endtask

  task expect_irq(longint unsigned frame, int slot, bit expected);
    longint unsigned at = cycle_at(frame, slot);
    while (env.cycle < at) sync();
    if (env.cycle != at)
      tb_error($sformatf("testbench: irq_o sample missed frame %0d slot %0d", frame, slot));
    tb_info($sformatf("irq_o %b in frame %0d slot %0d", vif.irq_o, frame, slot));
    if (vif.irq_o !== expected) begin
      tb_error($sformatf(
               "irq_o %b in frame %0d slot %0d, expected %b", vif.irq_o, frame, slot, expected));
    end
  endtask

  // Ready high in exactly one cycle
  task pop_in(longint unsigned frame, int slot);
    longint unsigned at = cycle_at(frame, slot);
    while (env.cycle + 1 < at) sync();
    env.payload.rx_hold[pair] = 0;
    sync();
    env.payload.rx_hold[pair] = 1;
  endtask

  task run_step(longint unsigned frame, mz_tb_rxf_step_t step);
    bit dropped = level == RXD_FIFO_DEPTH && step.pop_slot != RXD_BEAT_SLOT;
    longint unsigned beats = env.payload.rx_beats[pair];

    tb_info($sformatf(
            "pair %0d frame %0d: %0d beats held, clear %b, pop in slot %0d, drop expected %b",
            pair,
            frame,
            level,
            step.clear,
            step.pop_slot,
            dropped
            ));
    fork
      begin
        if (step.clear) begin
          write_in(frame, RXF_CLEAR_SLOT, pair_addr(pair, REG_IRQ_STATUS), 1 << IRQ_RX_OVERRUN,
                   "write of one to IRQ_STATUS.RX_OVERRUN");
        end
        read_step(frame, step, dropped);
      end
      begin
        expect_irq(frame, RXF_DROP_SLOT, flag_in(step, dropped, RXF_DROP_SLOT - 1));
        expect_irq(frame, RXF_DROP_SLOT + 1, flag_in(step, dropped, RXF_DROP_SLOT));
      end
      begin
        if (step.pop_slot >= 0) pop_in(frame, step.pop_slot);
      end
    join

    // The frame's beat enters before a pop in slot 46 or 47
    flag  = flag_in(step, dropped, TB_SLOTS - 1);
    count = count_in(dropped, TB_SLOTS - 1);
    if (!dropped) level++;
    if (step.pop_slot >= 0) level--;
    while (env.frame <= frame) sync();
    check(env.payload.rx_beats[pair] == beats + longint'(step.pop_slot >= 0), $sformatf(
          "pair %0d frame %0d: %0d beats taken, expected %0d",
          pair,
          frame,
          env.payload.rx_beats[pair] - beats,
          step.pop_slot >= 0
          ));
  endtask

  task run_pair(int p);
    longint unsigned first_data;
    longint unsigned first_drop;
    bit err;
    mz_tb_rxd_ref rxd = env.pairs[p].rxd;

    pair  = p;
    level = 0;
    flag  = 0;
    count = 0;
    tb_info($sformatf("pair %0d: manual DATA at %0d bits with the sink held", p, RXF_BITS));
    env.payload.rx_hold[p] = 1;
    set_rate(p, RXF_BITS, RXF_BITS);
    write_ok(pair_addr(p, REG_IRQ_ENABLE), 1 << IRQ_RX_OVERRUN);
    set_mode(p, ST_DATA);
    commit(p);
    frames(2);
    check(env.pairs[p].state_act == ST_DATA, $sformatf("testbench: pair %0d not in DATA", p));

    // 48 symbols of traceback, then 16 beats fill the FIFO
    first_data = env.pairs[p].state_since;
    first_drop = first_data + RXD_TRACEBACK + RXD_FIFO_DEPTH;
    level = RXD_FIFO_DEPTH;
    tb_info($sformatf(
            "pair %0d: DATA from frame %0d, first drop due in frame %0d", p, first_data, first_drop
            ));
    while (env.frame < first_drop) sync();
    check(rxd.fifo_level == RXD_FIFO_DEPTH && rxd.overruns == 0, $sformatf(
          "testbench: pair %0d has %0d beats and %0d overruns in the reference at frame %0d",
          p,
          rxd.fifo_level,
          rxd.overruns,
          env.frame
          ));

    plan();
    foreach (steps[i]) run_step(first_drop + i, steps[i]);
    check(rxd.overruns == longint'(count), $sformatf(
          "testbench: pair %0d has %0d overruns in the reference, the rules give %0d",
          p,
          rxd.overruns,
          count
          ));

    // Reset the pair for the next one
    write_ok(pair_addr(p, REG_IRQ_ENABLE), 0);
    write_at_slot(RXF_CLEAR_SLOT, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, err);
    check(!err, $sformatf("pair %0d: RESET completed with PSLVERR", p));
    env.payload.rx_hold[p] = 0;
    frames(3);
  endtask

  task body();
    env.payload.rx_ready_percent = 100;
    start();
    for (int p = 0; p < TB_PAIRS; p++) run_pair(p);
  endtask
endclass

// PAIR_CMD.RESET written while a beat leaves the receive FIFO, in several
// slots and on every pair. From the cycle after the write, valid and the
// transmit ready must be low, and no beat of the old FIFO may appear.
class mz_tb_rx_payload_reset extends mz_tb_test;
  mz_tb_rxf_policy policy;

  function new(mz_tb_env env);
    super.new("rx_payload_reset", env);
    budget = (RXF_RESET_HOLD + 12) * $size(RXF_RESET_SLOTS) * TB_SLOTS + 100000;
    policy = new();
    env.payload.policy = policy;
  endfunction

  task reset_case(int p, int slot);
    mz_tb_apb_req req = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_RESET, 4'hF, 0);
    longint unsigned at;
    longint unsigned last;
    longint unsigned beats;
    longint unsigned checked = 0;
    int held;
    logic valid_at;
    logic ready_at;

    // Beats pile up in the FIFO while the transmit beats are withheld
    policy.held[p] = 1;
    env.payload.rx_hold[p] = 1;
    set_rate(p, RXF_BITS, RXF_BITS);
    set_mode(p, ST_DATA);
    commit(p);
    frames(2);
    check(env.pairs[p].state_act == ST_DATA, $sformatf("testbench: pair %0d not in DATA", p));
    at = cycle_at(env.pairs[p].state_since + RXF_RESET_HOLD, slot);
    tb_info($sformatf("pair %0d: RESET to complete in frame %0d slot %0d", p, env.frame_of(at), slot
            ));

    // Sink ready from the cycle of the write on
    while (env.cycle + 2 < at) sync();
    env.apb.enqueue(req);
    sync();
    env.payload.rx_hold[p] = 0;
    sync();
    beats = env.payload.rx_beats[p];
    held = env.pairs[p].rxd.fifo_level;
    valid_at = vif.rx_payload_valid_o[p];
    ready_at = vif.tx_payload_ready_o[p];
    sync();
    check(req.done && req.done_cycle == at && !req.err, $sformatf(
          "testbench: RESET write of pair %0d did not complete without PSLVERR in its cycle", p));
    tb_info($sformatf(
            "pair %0d slot %0d: %0d beats held, valid %b and ready %b in the write cycle",
            p,
            slot,
            held,
            valid_at,
            ready_at
            ));
    check(valid_at === 1'b1, $sformatf(
          "pair %0d: rx_payload_valid_o low in the cycle of the RESET write with beats held", p));
    if (slot <= BEAT_LAST_SLOT) begin
      check(ready_at === 1'b1, $sformatf(
            "pair %0d: tx_payload_ready_o low in slot %0d with the beat withheld", p, slot));
    end

    // Every cycle from the one after the write to a few frames after the reset
    last = cycle_at(env.frame_of(at) + 2 + RXF_AFTER_RESET, 0);
    while (env.cycle < last) begin
      checked++;
      if (vif.rx_payload_valid_o[p] !== 1'b0 || vif.tx_payload_ready_o[p] !== 1'b0) begin
        tb_error($sformatf(
                 "pair %0d: rx_payload_valid_o %b and tx_payload_ready_o %b in frame %0d slot %0d, %0d cycles after the RESET write in slot %0d",
                 p,
                 vif.rx_payload_valid_o[p],
                 vif.tx_payload_ready_o[p],
                 env.frame,
                 env.slot,
                 env.cycle - at,
                 slot
                 ));
      end
      sync();
    end
    check(!env.pairs[p].in_reset, $sformatf("testbench: pair %0d still in reset", p));
    check(env.payload.rx_beats[p] == beats + 1, $sformatf(
          "pair %0d: %0d beats taken from the write cycle on, expected the one in that cycle",
          p,
          env.payload.rx_beats[p] - beats
          ));
    tb_info($sformatf("pair %0d: valid and ready low in %0d cycles after the write", p, checked));
    policy.held[p] = 0;
  endtask

  task body();
    int first;
    env.payload.rx_ready_percent = 100;
    start();

    // Hold y(n) and so the phase word at zero. After a RESET write in slot 44
    // the first reset cycle would show Theta(n), which the model never forms
    // because the frame's decision call does not run.
    for (int p = 0; p < TB_PAIRS; p++) begin
      write_ok(pair_addr(p, REG_RX_GAIN), 0);
      write_ok(pair_addr(p, REG_EC_CTRL), 1);
    end
    first = urand_range(0, TB_PAIRS - 1);
    foreach (RXF_RESET_SLOTS[i]) reset_case((first + i) % TB_PAIRS, RXF_RESET_SLOTS[i]);
  endtask
endclass
