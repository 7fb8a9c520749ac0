// Register test

class mz_tb_apb_regs extends mz_tb_test;
  function new(mz_tb_env env);
    super.new("apb_regs", env);
    budget = 600 * TB_SLOTS + 400000;
  endfunction

  function logic [15:0] random_unmapped();
    int unsigned pair_offsets[] = '{
        'h024,
        'h028,
        'h03C,
        'h054,
        'h100,
        'h3FC,
        'h880,
        'h9FC,
        'hB80,
        'hD80,
        'hE00,
        'hFFC,
        'h1C00,
        'h1FFC
    };
    int unsigned global_offsets[] = '{'h01C, 'h020, 'h100, 'h1000, 'h1FFC};
    case (urand_range(
        0, 2
    ))
      0: return 16'(global_offsets[urand_range(0, global_offsets.size()-1)]);
      1:
      return pair_addr(
          urand_range(0, TB_PAIRS - 1), pair_offsets[urand_range(0, pair_offsets.size()-1)]
      );
      default: return 16'(PAIR_STRIDE * (TB_PAIRS + 1) + 4 * urand_range(0, 2047));
    endcase
  endfunction

  task body();
    logic [31:0] data;
    logic [31:0] previous;
    logic [15:0] addr;
    bit err;
    int index;
    int taps[PRE_WORDS];
    int unsigned ro_global[] = '{
        REG_ID,
        REG_VERSION,
        REG_CHIP_STATUS,
        REG_FRAME_COUNT,
        REG_IRQ_SUMMARY,
        REG_PAIRS
    };
    int unsigned ro_pair[] = '{
        REG_STATUS,
        REG_TX_DATA_INDEX,
        REG_RX_DATA_INDEX,
        REG_CNT_TX_UNDERRUN,
        REG_CNT_RX_OVERRUN,
        REG_CNT_DAC_UNDER,
        REG_CNT_ADC_OVER,
        REG_CNT_ADC_UNDER
    };
    int unsigned rw_pair[] = '{REG_MODE, REG_RATE, REG_COMMIT_INDEX, REG_IRQ_ENABLE};

    // Reset values, first in frame 0 with every pair in reset
    env.strobes.place_random(longint'(env.cycle));
    reset_dut(urand_range(3, 12));
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_expect(pair_addr(p, REG_STATUS),
                  1 << STATUS_IN_RESET | 6 << STATUS_TX_BITS_LSB | 6 << STATUS_RX_BITS_LSB,
                  32'h0000_3FFF, 0);
    end
    check(env.frame == 0, "testbench: reset values not read in frame 0");
    read_expect(REG_ID, ID_VALUE);
    read_expect(REG_VERSION, VERSION_VALUE);
    read_expect(REG_CHIP_CTRL, CHIP_CTRL_RESET);
    read_expect(REG_CHIP_STATUS, 0);
    read_expect(REG_PAIRS, PAIRS_VALUE);
    read_expect(REG_IRQ_SUMMARY, 0);
    frames(1);
    read_expect(REG_FRAME_COUNT, 32'(env.frame), 32'hFFFF_FFF0);
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_expect(pair_addr(p, REG_MODE), 0);
      read_expect(pair_addr(p, REG_RATE), 32'h0000_0606);
      read_expect(pair_addr(p, REG_PAIR_CMD), 0, 32'h0000_001F);
      read_expect(pair_addr(p, REG_COMMIT_INDEX), 0);
      read_expect(pair_addr(p, REG_STATUS), 6 << STATUS_TX_BITS_LSB | 6 << STATUS_RX_BITS_LSB,
                  32'h0000_3FFF);
      read_expect(pair_addr(p, REG_IRQ_STATUS), 0);
      read_expect(pair_addr(p, REG_IRQ_ENABLE), 0);
      read_expect(pair_addr(p, REG_TX_DATA_INDEX), 0);
      read_expect(pair_addr(p, REG_RX_DATA_INDEX), 0);
      for (int offset = REG_CNT_TX_UNDERRUN; offset <= REG_CNT_ADC_UNDER; offset += 4) begin
        read_expect(pair_addr(p, offset), 0);
      end
    end

    // Read and write fields
    tb_info("read-write fields");
    repeat (6) begin
      data = {28'h0, 4'($urandom()) & 4'hE};
      write_ok(REG_CHIP_CTRL, data);
      read_expect(REG_CHIP_CTRL, data);
      read_ok(REG_CHIP_STATUS, previous);
    end
    write_ok(REG_CHIP_CTRL, CHIP_CTRL_RESET);
    for (int p = 0; p < TB_PAIRS; p++) begin
      repeat (4) begin
        data = {24'h0, 4'(urand_range(0, 8)), 3'h0, 1'($urandom())};
        write_ok(pair_addr(p, REG_MODE), data);
        read_expect(pair_addr(p, REG_MODE), data);
        data = {21'h0, 3'(urand_range(3, 6)), 5'h0, 3'(urand_range(3, 6))};
        write_ok(pair_addr(p, REG_RATE), data);
        read_expect(pair_addr(p, REG_RATE), data);
        data = $urandom();
        write_ok(pair_addr(p, REG_COMMIT_INDEX), data);
        read_expect(pair_addr(p, REG_COMMIT_INDEX), data);
        data = 32'($urandom()) & ((1 << IRQ_W) - 1);
        write_ok(pair_addr(p, REG_IRQ_ENABLE), data);
        read_expect(pair_addr(p, REG_IRQ_ENABLE), data);
      end
      read_expect(pair_addr(p, REG_STATUS), 6 << STATUS_TX_BITS_LSB | 6 << STATUS_RX_BITS_LSB,
                  32'h0000_37FF);
      write_ok(pair_addr(p, REG_IRQ_ENABLE), 0);
    end

    // Values out of a field's range change nothing
    tb_info("out-of-range values");
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_ok(pair_addr(p, REG_MODE), previous);
      write_error(pair_addr(p, REG_MODE), {24'h0, 4'(urand_range(9, 15)), 3'h0, 1'b1});
      read_expect(pair_addr(p, REG_MODE), previous);
      read_ok(pair_addr(p, REG_RATE), previous);
      for (int bad = 0; bad < 8; bad++) begin
        if (bad inside {[3 : 6]}) continue;
        write_error(pair_addr(p, REG_RATE), {21'h0, 3'd4, 5'h0, 3'(bad)});
        write_error(pair_addr(p, REG_RATE), {21'h0, 3'(bad), 5'h0, 3'd4});
      end
      read_expect(pair_addr(p, REG_RATE), previous);
    end

    // Read-only registers
    tb_info("read-only registers");
    foreach (ro_global[i]) begin
      read_ok(16'(ro_global[i]), previous);
      write_error(16'(ro_global[i]), $urandom());
    end
    read_expect(REG_ID, ID_VALUE);
    for (int p = 0; p < TB_PAIRS; p++) begin
      foreach (ro_pair[i]) write_error(pair_addr(p, ro_pair[i]), $urandom());
      write_error(pair_addr(p, WIN_PRE_ACTIVE + 4 * urand_range(0, PRE_WORDS - 1)), $urandom());
    end

    // Partial strobes
    tb_info("partial strobes");
    repeat (16) begin
      int p = urand_range(0, TB_PAIRS - 1);
      logic [3:0] strb = 4'(urand_range(0, 14));
      addr = urand_range(0, 3) == 0 ? 16'(REG_CHIP_CTRL) :
          pair_addr(p, rw_pair[urand_range(0, rw_pair.size()-1)]);
      read_ok(addr, previous);
      write_error(addr, $urandom(), strb);
      read_expect(addr, previous);
    end
    for (int p = 0; p < TB_PAIRS; p++) begin
      addr = pair_addr(p, WIN_PRE_STAGE + 4 * urand_range(0, PRE_WORDS - 1));
      write_error(addr, $urandom(), 4'(urand_range(0, 14)));
      read_expect(addr, 0);
    end

    // Unaligned and unmapped addresses
    tb_info("unaligned and unmapped addresses");
    repeat (24) begin
      int p = urand_range(0, TB_PAIRS - 1);
      addr = urand_range(0, 1) ? 16'(REG_ID) : pair_addr(p, rw_pair[urand_range(0, 3)]);
      addr = addr | 16'(urand_range(1, 3));
      read_error(addr);
      write_error(addr, 32'h0000_0003);
      addr = random_unmapped();
      read_error(addr);
      write_error(addr, $urandom());
    end
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_expect(pair_addr(p, REG_MODE), 0, 32'hFFFF_FF0E);
      read_expect(pair_addr(p, REG_COMMIT_INDEX), 0, 0);
    end

    // Coefficient windows round trip, with random bits above each coefficient
    tb_info("coefficient windows");
    for (int p = 0; p < TB_PAIRS; p++) begin
      int shp[SHP_WORDS];
      random_precoder(taps);
      write_pre_stage(p, taps);
      for (int k = 0; k < PRE_WORDS; k += 7)
      read_expect(pair_addr(p, WIN_PRE_STAGE + 4 * k), 32'(taps[k]));
      write_at_slot(urand_range(0, 36), pair_addr(p, REG_PAIR_CMD), 1 << CMD_PRE_LOAD, err);
      read_expect(pair_addr(p, REG_PAIR_CMD), 1 << CMD_PRE_LOAD, 1 << CMD_PRE_LOAD, 0);
      frames(1);
      read_expect(pair_addr(p, REG_PAIR_CMD), 0, 1 << CMD_PRE_LOAD);
      for (int k = 0; k < PRE_WORDS; k += 5)
      read_expect(pair_addr(p, WIN_PRE_ACTIVE + 4 * k), 32'(taps[k]));
      random_shaper(shp);
      write_shaper(p, 1, shp);
      for (int j = 0; j < SHP_WORDS; j += 11)
      read_expect(pair_addr(p, WIN_SHP1 + 4 * j), 32'(shp[j]));
      random_precoder(taps);
      write_export(p, taps);
      for (int k = 0; k < PRE_WORDS; k += 9)
      read_expect(pair_addr(p, WIN_EXPORT + 4 * k), 32'(taps[k]));
    end

    // Commit: staged values read back at once, the active copy changes at the boundary
    tb_info("commit");
    load_random(1);
    env.apb.max_gap = 1;
    env.apb.long_gap_percent = 0;
    set_mode(1, ST_DATA);
    set_rate(1, 4, 5);
    read_expect(pair_addr(1, REG_MODE), {24'h0, 4'(ST_DATA), 4'h1});
    read_expect(pair_addr(1, REG_STATUS), 32'(ST_IDLE), 32'h0000_000F);
    write_ok(pair_addr(1, REG_IRQ_STATUS), 1 << IRQ_STATE_CHANGE);
    write_at_slot(10, pair_addr(1, REG_PAIR_CMD), 1 << CMD_COMMIT, err);
    read_expect(pair_addr(1, REG_PAIR_CMD), 1 << CMD_COMMIT, 1 << CMD_COMMIT);
    read_expect(pair_addr(1, REG_STATUS), 32'(ST_IDLE) | 6 << STATUS_TX_BITS_LSB, 32'h0000_007F);
    write_at_slot(30, pair_addr(1, REG_RATE), {21'h0, 3'd5, 5'h0, 3'd5}, err);
    check(env.slot > 30, "testbench: the RATE write left the frame of the COMMIT");
    read_expect_at(env.frame, TB_SLOTS - 3, pair_addr(1, REG_IRQ_STATUS), 0, 1 << IRQ_STATE_CHANGE,
                   "IRQ_STATUS before the state changes");
    read_expect_at(env.frame + 1, 0, pair_addr(1, REG_IRQ_STATUS), 1 << IRQ_STATE_CHANGE,
                   1 << IRQ_STATE_CHANGE, "IRQ_STATUS in the first frame of the new state");
    to_slot(2);
    env.apb.max_gap = 3;
    env.apb.long_gap_percent = 5;
    read_expect(pair_addr(1, REG_PAIR_CMD), 0, 1 << CMD_COMMIT);
    read_expect(pair_addr(1, REG_STATUS),
                32'(ST_DATA) | 5 << STATUS_TX_BITS_LSB | 5 << STATUS_RX_BITS_LSB, 32'h0000_07FF);
    read_expect(pair_addr(1, REG_IRQ_STATUS), 1 << IRQ_STATE_CHANGE, 1 << IRQ_STATE_CHANGE);
    write_ok(pair_addr(1, REG_IRQ_STATUS), 1 << IRQ_STATE_CHANGE);
    read_expect(pair_addr(1, REG_IRQ_STATUS), 0);
    frames(20);

    // Indexed commit of the transmit rate
    tb_info("commit at index");
    // Read the index in every slot, each checked by the register reference
    for (int target = 0; target < TB_SLOTS; target++) begin
      read_at_slot(target, pair_addr(1, REG_TX_DATA_INDEX), data, err);
      check(!err, "TX_DATA_INDEX read failed");
    end
    tb_info($sformatf("TX_DATA_INDEX read in every slot, last value %0d", data));
    index = env.pairs[1].last_data_index + 30;
    write_ok(pair_addr(1, REG_COMMIT_INDEX), 32'(index));
    set_rate(1, 3, 5);
    pair_cmd(1, 1 << CMD_COMMIT_AT_INDEX);
    read_expect(pair_addr(1, REG_PAIR_CMD), 1 << CMD_COMMIT_AT_INDEX, 1 << CMD_COMMIT_AT_INDEX);
    read_expect(pair_addr(1, REG_STATUS), 5 << STATUS_TX_BITS_LSB, 7 << STATUS_TX_BITS_LSB);
    frames(40);
    check(env.pairs[1].data_at_bits[3] > 0 && env.pairs[1].first_index_at_bits[3] == index,
          $sformatf(
          "first DATA symbol at 3 bits has index %0d, COMMIT_INDEX %0d",
          env.pairs[1].first_index_at_bits[3],
          index
          ));
    read_expect(pair_addr(1, REG_STATUS), 3 << STATUS_TX_BITS_LSB, 7 << STATUS_TX_BITS_LSB);

    // COMMIT cancels an indexed commit that still waits
    index = env.pairs[1].last_data_index + 40;
    write_ok(pair_addr(1, REG_COMMIT_INDEX), 32'(index));
    set_rate(1, 6, 5);
    pair_cmd(1, 1 << CMD_COMMIT_AT_INDEX);
    set_rate(1, 4, 5);
    commit(1);
    frames(60);
    read_expect(pair_addr(1, REG_PAIR_CMD), 0, 1 << CMD_COMMIT_AT_INDEX | 1 << CMD_COMMIT);
    read_expect(pair_addr(1, REG_STATUS), 4 << STATUS_TX_BITS_LSB, 7 << STATUS_TX_BITS_LSB);
    check(env.pairs[1].data_at_bits[6] == 0, "a cancelled indexed commit took effect");
    check(env.pairs[1].data_at_bits[4] > 40, "the COMMIT rate did not take effect");

    // Counters and sticky flags
    tb_info("counters and flags");
    write_ok(pair_addr(1, REG_IRQ_STATUS), (1 << IRQ_W) - 1);
    read_expect(pair_addr(1, REG_IRQ_STATUS), 0);
    pair_cmd(1, 1 << CMD_CLEAR_COUNTERS);
    read_expect(pair_addr(1, REG_PAIR_CMD), 0, 1 << CMD_CLEAR_COUNTERS);
    read_expect(pair_addr(1, REG_CNT_TX_UNDERRUN), 0);
    repeat (8) begin
      read_ok(REG_FRAME_COUNT, data);
      cycles(urand_range(1, 60));
    end
    for (int p = 0; p < TB_PAIRS; p++) begin
      read_ok(pair_addr(p, REG_STATUS), data);
      read_ok(REG_IRQ_SUMMARY, data);
    end
  endtask
endclass

class mz_tb_tx_data_index extends mz_tb_test;
  function new(mz_tb_env env);
    super.new("tx_data_index", env);
    budget = 200 * TB_SLOTS + 100000;
  endfunction

  // Commit completing in slot 10, which returns the first frame of the new state
  task commit_at(int p, output longint unsigned from_frame);
    mz_tb_apb_req req = make_req(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, 4'hF, 0);
    xfer_at_slot(10, req);
    check(!req.err, "COMMIT failed");
    from_frame = env.frame_of(req.done_cycle) + 1;
  endtask

  task index_at(int p, longint unsigned frame, int slot, int unsigned expected, string what);
    read_expect_at(frame, slot, pair_addr(p, REG_TX_DATA_INDEX), 32'(expected), '1, what);
  endtask

  task body();
    int p = urand_range(0, TB_PAIRS - 1);
    longint unsigned data_frame;
    longint unsigned idle_frame;

    start();
    for (int q = 0; q < TB_PAIRS; q++) load_random(q);
    tb_info($sformatf("transmit DATA index of pair %0d", p));

    // First frames of a run count from zero
    set_mode(p, ST_DATA);
    set_rate(p, urand_range(3, 6), urand_range(3, 6));
    commit_at(p, data_frame);
    index_at(p, data_frame - 1, TB_SLOTS - 2, 0, "TX_DATA_INDEX before the run");
    index_at(p, data_frame, 1, 0, "TX_DATA_INDEX in the first DATA frame");
    index_at(p, data_frame, TB_SLOTS - 1, 0, "TX_DATA_INDEX in slot 47 of the first DATA frame");
    index_at(p, data_frame + 1, 2, 1, "TX_DATA_INDEX in the second DATA frame");
    index_at(p, data_frame + 20, urand_range(0, TB_SLOTS - 1), 20,
             "TX_DATA_INDEX in the 21st DATA frame");

    // Zero from the first frame that forms no DATA symbol
    set_mode(p, ST_IDLE);
    commit_at(p, idle_frame);
    index_at(p, idle_frame - 1, TB_SLOTS - 2, int'(idle_frame - 1 - data_frame),
             "TX_DATA_INDEX in the last DATA frame");
    index_at(p, idle_frame, 1, 0, "TX_DATA_INDEX in the first frame after the run");
    index_at(p, idle_frame, TB_SLOTS - 1, 0, "TX_DATA_INDEX in slot 47 after the run");
    index_at(p, idle_frame + 1, 2, 0, "TX_DATA_INDEX in the second frame after the run");

    // A new run counts from zero again
    set_mode(p, ST_DATA);
    commit_at(p, data_frame);
    index_at(p, data_frame, 1, 0, "TX_DATA_INDEX in the first frame of the new run");
    index_at(p, data_frame + 1, 1, 1, "TX_DATA_INDEX in the second frame of the new run");
    frames(5);
  endtask
endclass
