// Test base with bus, reset and configuration steps

virtual class mz_tb_test;
  mz_tb_env env;
  virtual mz_tb_if vif;
  string name;
  longint unsigned budget = 100000;

  function new(string name, mz_tb_env env);
    this.name = name;
    this.env  = env;
    this.vif  = env.vif;
  endfunction

  pure virtual task body();

  task run();
    tb_test_name = name;
    env.budget   = budget;
    tb_info($sformatf("test %s: start, cycle budget %0d", name, budget));
    body();
    cycles(4);
    env.report();
    if (tb_errors == 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", name, tb_errors);
      $fatal(1, "test failed");
    end
  endtask

  // Time steps, each ending just after a falling edge
  task sync();
    @(negedge vif.clk_i);
    #1;
  endtask

  task cycles(int unsigned count);
    repeat (count) sync();
  endtask

  task to_slot(int target);
    do sync(); while (env.slot != target);
  endtask

  // Run whole frames, ending just after the boundary
  task frames(longint unsigned count);
    longint unsigned last = env.frame + count;
    while (env.frame < last) sync();
  endtask

  task check(bit condition, string msg);
    if (!condition) tb_error(msg);
  endtask

  // Global reset, asserted at a random point of a cycle and released at a falling edge
  task reset_dut(int unsigned low_cycles, mz_tb_apb_req first = null);
    sync();
    #($urandom_range(4000, 100));
    vif.rst_ni = 1'b0;
    cycles(low_cycles);
    if (first != null) begin
      first.gap = 0;
      env.apb.enqueue(first);
    end
    env.release_pending = 1;
    sync();
  endtask

  // Start of every test: reset, random strobe grids, pairs out of reset
  task start();
    env.strobes.place_random(longint'(env.cycle));
    reset_dut(urand_range(3, 12));
    frames(1);
  endtask

  // APB transfers
  task xfer(mz_tb_apb_req req);
    env.apb.enqueue(req);
    do sync(); while (!req.done);
  endtask

  function mz_tb_apb_req make_req(bit write, logic [15:0] addr, logic [31:0] wdata,
                                  logic [3:0] strb, int gap);
    mz_tb_apb_req req = new();
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    req.strb  = strb;
    req.gap   = gap < 0 ? env.apb.draw_gap() : gap;
    return req;
  endfunction

  task write(logic [15:0] addr, logic [31:0] data, output bit err, input logic [3:0] strb = 4'hF,
             input int gap = -1);
    mz_tb_apb_req req = make_req(1, addr, data, strb, gap);
    xfer(req);
    err = req.err;
  endtask

  task read(logic [15:0] addr, output logic [31:0] data, output bit err, input int gap = -1);
    mz_tb_apb_req req = make_req(0, addr, '0, 4'h0, gap);
    xfer(req);
    data = req.rdata;
    err  = req.err;
  endtask

  task write_ok(logic [15:0] addr, logic [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) tb_error($sformatf("write of 0x%08h to 0x%04h completed with PSLVERR", data, addr));
  endtask

  task write_error(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    bit err;
    write(addr, data, err, strb);
    if (!err)
      tb_error($sformatf(
               "write of 0x%08h to 0x%04h (strb %b) completed without PSLVERR", data, addr, strb));
  endtask

  task read_ok(logic [15:0] addr, output logic [31:0] data, input int gap = -1);
    bit err;
    read(addr, data, err, gap);
    if (err) tb_error($sformatf("read of 0x%04h completed with PSLVERR", addr));
  endtask

  task read_error(logic [15:0] addr);
    bit err;
    logic [31:0] data;
    read(addr, data, err);
    if (!err) tb_error($sformatf("read of 0x%04h completed without PSLVERR", addr));
    if (data !== '0) tb_error($sformatf("read of 0x%04h with PSLVERR returned 0x%08h", addr, data));
  endtask

  task read_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask = '1, int gap = -1);
    logic [31:0] data;
    read_ok(addr, data, gap);
    if ((data & mask) !== (expected & mask)) begin
      tb_error($sformatf(
               "read of 0x%04h returned 0x%08h, expected 0x%08h under mask 0x%08h",
               addr,
               data,
               expected,
               mask
               ));
    end
  endtask

  // Transfer that completes in a given slot
  task xfer_at_slot(int target, mz_tb_apb_req req);
    req.gap = 0;
    to_slot((target + TB_SLOTS - 2) % TB_SLOTS);
    xfer(req);
    if (env.slot_of(req.done_cycle) != target) begin
      tb_error($sformatf(
               "testbench: transfer completed in slot %0d, wanted %0d",
               env.slot_of(
                   req.done_cycle
               ),
               target
               ));
    end
  endtask

  task write_at_slot(int target, logic [15:0] addr, logic [31:0] data, output bit err);
    mz_tb_apb_req req = make_req(1, addr, data, 4'hF, 0);
    xfer_at_slot(target, req);
    err = req.err;
  endtask

  task read_at_slot(int target, logic [15:0] addr, output logic [31:0] data, output bit err);
    mz_tb_apb_req req = make_req(0, addr, '0, 4'h0, 0);
    xfer_at_slot(target, req);
    data = req.rdata;
    err  = req.err;
  endtask

  function longint unsigned cycle_at(longint unsigned frame, int slot);
    return env.frame0_cycle + frame * TB_SLOTS + longint'(slot);
  endfunction

  // Transfer that completes in a given slot of a given frame
  task xfer_in(longint unsigned frame, int target, mz_tb_apb_req req, string what);
    longint unsigned at = cycle_at(frame, target);
    req.gap = 0;
    if (env.cycle + 2 > at) begin
      tb_error($sformatf("testbench: %s wanted in frame %0d slot %0d, too late", what, frame, target
               ));
    end
    while (env.cycle + 2 < at) sync();
    xfer(req);
    if (req.done_cycle != at) tb_error($sformatf("testbench: %s completed in another cycle", what));
  endtask

  // Two transfers back to back that complete in given slots of a frame, at
  // least two slots apart
  task xfer_two_in(longint unsigned frame, int first_slot, mz_tb_apb_req first, int second_slot,
                   mz_tb_apb_req second, string what);
    longint unsigned at = cycle_at(frame, first_slot);
    first.gap  = 0;
    second.gap = second_slot - first_slot - 2;
    if (second.gap < 0 || env.cycle + 2 > at) begin
      tb_error($sformatf(
               "testbench: %s wanted in frame %0d slots %0d and %0d, not possible",
               what,
               frame,
               first_slot,
               second_slot
               ));
    end
    while (env.cycle + 2 < at) sync();
    env.apb.enqueue(first);
    env.apb.enqueue(second);
    do sync(); while (!second.done);
    if (first.done_cycle != at || second.done_cycle != cycle_at(frame, second_slot)) begin
      tb_error($sformatf("testbench: %s completed in other cycles", what));
    end
  endtask

  task read_in(longint unsigned frame, int target, logic [15:0] addr, output logic [31:0] data,
               output bit err, input string what);
    mz_tb_apb_req req = make_req(0, addr, '0, 4'h0, 0);
    xfer_in(frame, target, req, what);
    data = req.rdata;
    err  = req.err;
  endtask

  task write_in(longint unsigned frame, int target, logic [15:0] addr, logic [31:0] data,
                string what);
    mz_tb_apb_req req = make_req(1, addr, data, 4'hF, 0);
    xfer_in(frame, target, req, what);
    if (req.err) tb_error($sformatf("%s completed with PSLVERR", what));
  endtask

  // Read that completes in a given slot of a given frame, with the value expected there
  task read_expect_at(longint unsigned frame, int target, logic [15:0] addr, logic [31:0] expected,
                      logic [31:0] mask, string what);
    logic [31:0] data;
    bit err;
    read_in(frame, target, addr, data, err, what);
    expect_read(data, err, expected, mask, what, frame, target);
  endtask

  // Read data against the value expected in its slot, under a mask
  function void expect_read(logic [31:0] data, bit err, logic [31:0] expected, logic [31:0] mask,
                            string what, longint unsigned frame, int slot);
    tb_info($sformatf("%s: 0x%08h in frame %0d slot %0d", what, data, frame, slot));
    if (err || (data & mask) !== (expected & mask)) begin
      tb_error($sformatf(
               "%s in frame %0d slot %0d: PSLVERR %b data 0x%08h, expected 0x%08h under 0x%08h",
               what,
               frame,
               slot,
               err,
               data,
               expected,
               mask
               ));
    end
  endfunction

  // Register helpers
  task pair_cmd(int p, int unsigned bits);
    write_ok(pair_addr(p, REG_PAIR_CMD), 32'(bits));
  endtask

  task set_mode(int p, int state, bit manual = 1);
    write_ok(pair_addr(p, REG_MODE), {24'h0, 4'(state), 3'h0, manual});
  endtask

  task set_rate(int p, int tx_bits, int rx_bits = 6);
    write_ok(pair_addr(p, REG_RATE), {21'h0, 3'(rx_bits), 5'h0, 3'(tx_bits)});
  endtask

  task commit(int p);
    pair_cmd(p, 1 << CMD_COMMIT);
  endtask

  // Coefficient word with random bits above the coefficient
  function logic [31:0] coef_word(int value);
    return {16'($urandom()), 16'(value)};
  endfunction

  task write_pre_stage(int p, int taps[PRE_WORDS]);
    for (int k = 0; k < PRE_WORDS; k++) begin
      write_ok(pair_addr(p, WIN_PRE_STAGE + 4 * k), coef_word(taps[k]));
    end
  endtask

  task write_shaper(int p, int bank, int taps[SHP_WORDS]);
    int unsigned base = bank ? WIN_SHP1 : WIN_SHP0;
    for (int j = 0; j < SHP_WORDS; j++) write_ok(pair_addr(p, base + 4 * j), coef_word(taps[j]));
  endtask

  task write_export(int p, int taps[PRE_WORDS]);
    for (int k = 0; k < PRE_WORDS; k++) begin
      write_ok(pair_addr(p, WIN_EXPORT + 4 * k), coef_word(taps[k]));
    end
  endtask

  // Random precoder taps with a random spread
  function void random_precoder(output int taps[PRE_WORDS]);
    int unsigned spread = 1 << urand_range(9, 15);
    int unsigned used = urand_range(4, PRE_WORDS);
    foreach (taps[k]) begin
      taps[k] = k < used ? int'($urandom_range(2 * spread - 1, 0)) - int'(spread) : 0;
    end
  endfunction

  // Random shaper taps, now and then large enough to saturate
  function void random_shaper(output int taps[SHP_WORDS]);
    int unsigned spread = $urandom_range(99, 0) < 20 ? 16384 : 3072;
    foreach (taps[j]) taps[j] = int'($urandom_range(2 * spread - 1, 0)) - int'(spread);
  endfunction

  // Load the shaper bank not in use and swap to it, then fill the other bank
  task load_shaper(int p, int taps_first[SHP_WORDS], int taps_second[SHP_WORDS]);
    write_shaper(p, 1 - env.pairs[p].bank, taps_first);
    pair_cmd(p, 1 << CMD_SHP_SWAP);
    frames(1);
    write_shaper(p, 1 - env.pairs[p].bank, taps_second);
  endtask

  task load_precoder(int p, int taps[PRE_WORDS]);
    write_pre_stage(p, taps);
    pair_cmd(p, 1 << CMD_PRE_LOAD);
  endtask

  // Random coefficients in both shaper banks and the precoder
  task load_random(int p);
    int pre[PRE_WORDS];
    int first[SHP_WORDS];
    int second[SHP_WORDS];
    random_precoder(pre);
    random_shaper(first);
    random_shaper(second);
    load_precoder(p, pre);
    load_shaper(p, first, second);
  endtask

  task enter_state(int p, int state, int tx_bits);
    set_mode(p, state);
    set_rate(p, tx_bits, urand_range(3, 6));
    commit(p);
  endtask

  // Read the counters of a pair and compare with the expected values
  task check_counter(int p, int unsigned offset, int unsigned expected, string what);
    logic [31:0] data;
    read_ok(pair_addr(p, offset), data);
    if (data !== 32'(expected)) begin
      tb_error($sformatf("pair %0d: %s reads %0d, expected %0d", p, what, data, expected));
    end
  endtask
endclass
