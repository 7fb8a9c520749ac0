// Register and coefficient window reference

typedef enum {
  AREA_UNMAPPED,
  AREA_GLOBAL,
  AREA_PAIR
} area_e;

class mz_tb_regs;
  mz_tb_pair_ref pairs[TB_PAIRS];

  // Global registers
  bit role_stage;
  bit role_act;
  logic [1:0] ref_pair;
  bit ref_auto;

  // Reference outputs expected in this cycle, which CHIP_STATUS returns
  logic [1:0] ref_in_use;
  bit ref_hold;

  // Time of the cycle being checked
  longint unsigned frame;
  int slot;
  longint unsigned cycle;

  // Sequencer and monitor reads, checked once the frame's records are complete
  typedef struct {
    int pair;
    int unsigned offset;
    longint unsigned frame;
    int slot;
    bit in_reset;
    logic [31:0] data;
  } seq_read_t;
  seq_read_t seq_reads[$];
  longint unsigned seq_reads_unchecked;

  // Effect of the access that completed in this cycle
  bit effect_valid;
  logic [15:0] effect_addr;
  logic [31:0] effect_data;

  longint unsigned reads_checked;
  longint unsigned writes_checked;
  longint unsigned errors_expected;
  longint unsigned commands_in_reset;
  longint unsigned unchecked;

  function new(mz_tb_pair_ref pairs[TB_PAIRS]);
    this.pairs = pairs;
    reset();
  endfunction

  function void reset();
    role_stage = 0;
    role_act = 0;
    ref_pair = '0;
    ref_auto = 1;
    ref_in_use = '0;
    ref_hold = 0;
    effect_valid = 0;
    seq_reads.delete();
  endfunction

  // Word index inside a coefficient window, or -1
  static function int window_index(int unsigned offset, int unsigned base, int unsigned words);
    if (offset < base || offset >= base + 4 * words) return -1;
    return int'((offset - base) / 4);
  endfunction

  // Expected read data of a pair register in this cycle
  function logic [31:0] pair_read(int p, int unsigned offset, output logic [31:0] mask,
                                  output bit known);
    mz_tb_pair_ref pr = pairs[p];
    logic [31:0] value = '0;
    mask  = '1;
    known = 1;
    if (is_adaptive_rw(offset)) return adaptive_read(p, offset);
    if (is_seq_rw(offset)) return pr.seq_stage[offset];
    case (offset)
      REG_MODE: value = {24'h0, 4'(pr.state_stage), 3'h0, pr.manual_stage};
      REG_RATE: value = {21'h0, 3'(pr.rx_stage), 5'h0, 3'(pr.tx_stage)};
      REG_PAIR_CMD: begin
        value[CMD_COMMIT] = pr.commit_pend;
        value[CMD_COMMIT_AT_INDEX] = pr.cai_tx_pend | pr.cai_rx_pend;
        value[CMD_SHP_SWAP] = pr.swap_pend;
        value[CMD_PRE_LOAD] = pr.preload_pend;
        value[CMD_SNAP_REQ] = pr.snap_req_pend;
        value[CMD_SNAP_RELEASE] = pr.snap_rel_pend;
        value[CMD_RESET] = pr.in_reset && frame < pr.reset_end_frame;
        if (frame >= pr.cai_rx_frame - 1 && frame <= pr.cai_rx_frame) mask[CMD_COMMIT_AT_INDEX] = 0;
      end
      REG_COMMIT_INDEX: value = pr.commit_index;
      REG_STATUS: begin
        value[3:0] = pr.in_reset ? 4'(ST_IDLE) : 4'(pr.state_act);
        value[STATUS_TX_BITS_LSB+:3] = 3'(pr.tx_act);
        value[STATUS_RX_BITS_LSB+:3] = 3'(pr.rx_act);
        if (!pr.rate_known || frame < pr.rate_settle_frame) begin
          mask[STATUS_TX_BITS_LSB+:3] = '0;
          mask[STATUS_RX_BITS_LSB+:3] = '0;
        end
        value[STATUS_SHP_BANK] = pr.in_reset ? 1'b0 : 1'(pr.bank);
        value[STATUS_IN_RESET] = pr.in_reset;
        value[STATUS_SNAP_IN_FORCE] = pr.snap_force;
        value[STATUS_DAC_STARTED] = pr.dac_started_view;
        value[STATUS_ADC_STARTED] = pr.adc_started_view;
        if (pr.adc.start_ambiguous) mask[STATUS_ADC_STARTED] = 0;
        value[STATUS_TX_DATA] = pr.state_act == ST_DATA;
        if (pr.in_reset || pr.state_act != pr.state_prev || pr.state_prev != pr.state_prev2 ||
            !(pr.state_act inside {ST_IDLE, ST_DATA, ST_ECHO_TRAIN})) begin
          mask[STATUS_TX_DATA] = 0;
        end
      end
      REG_IRQ_STATUS: value = 32'(pr.irq_status);
      REG_IRQ_ENABLE: value = 32'(pr.irq_enable);
      REG_TX_DATA_INDEX: begin
        value = 32'(pr.tx_index_view);
        known = !pr.tx_index_open;
      end
      REG_RX_DATA_INDEX: begin
        if (pr.in_reset || !pr.rx_data_rec.exists(
                frame
            ) || !pr.rx_data_rec.exists(
                frame - 1
            ) || pr.rx_data_rec[frame] != pr.rx_data_rec[frame-1]) begin
          known = 0;
        end else if (pr.rx_data_rec[frame]) begin
          value = 32'(frame - pr.rx_data_frame) + 32'(slot > RX_INDEX_SLOT);
        end
      end
      REG_CNT_SIGNAL_LOST: value = pr.cnt[CNT_SIGNAL_LOST];
      REG_CNT_EXPORT_GOOD, REG_CNT_EXPORT_BAD: known = !pr.export_seen;
      REG_EXPORT_STATUS: begin
        known = !pr.export_seen;
        mask[10:8] = '0;
      end
      REG_RX_PHASE, REG_RX_TIMING_INT: begin
        known = pr.in_reset ||
            (pr.timing_clear_rec.exists(frame) && pr.timing_clear_rec.exists(frame - 1) &&
             pr.timing_clear_rec[frame] && pr.timing_clear_rec[frame-1]);
      end
      REG_CNT_TX_UNDERRUN: begin
        value = pr.cnt[CNT_TX_UNDERRUN];
        known = !pr.cnt_open[CNT_TX_UNDERRUN];
      end
      REG_CNT_RX_OVERRUN: value = pr.cnt[CNT_RX_OVERRUN];
      REG_CNT_DAC_UNDER: value = pr.cnt[CNT_DAC_UNDER];
      REG_CNT_ADC_OVER: begin
        value = pr.cnt[CNT_ADC_OVER];
        if (pr.adc.start_ambiguous) known = 0;
      end
      REG_CNT_ADC_UNDER: begin
        value = pr.cnt[CNT_ADC_UNDER];
        if (pr.adc.start_ambiguous) known = 0;
      end
      default: begin
        int k;
        // The deframer writes the staging bank in slot 41, and the reference
        // follows it only at the end of the frame
        k = window_index(offset, WIN_PRE_STAGE, PRE_WORDS);
        if (k >= 0) begin
          known = !(pr.state_act inside {ST_DFE_EXPORT, ST_SWITCHOVER} && slot > RXD_EVENT_SLOT);
          return 32'(pr.pre_stage[k]);
        end
        k = window_index(offset, WIN_PRE_ACTIVE, PRE_WORDS);
        if (k >= 0) return 32'(pr.pre_act[k]);
        k = window_index(offset, WIN_EXPORT, PRE_WORDS);
        if (k >= 0) return 32'(pr.export_bank[k]);
        k = window_index(offset, WIN_SHP0, SHP_WORDS);
        if (k >= 0) return 32'(pr.shp[0][k]);
        k = window_index(offset, WIN_SHP1, SHP_WORDS);
        if (k >= 0) return 32'(pr.shp[1][k]);
        k = window_index(offset, WIN_FFE, FFE_WORDS);
        if (k >= 0) begin
          known = pr.ffe_known;
          if (k == int'(pr.seq_act[REG_RX_FFE_CTRL][4:0])) begin
            known = 1;
            return 32'(sext24(pr.seq_act[REG_RX_FFE_REF]));
          end
          return 32'(pr.ffe[k]);
        end
        k = window_index(offset, WIN_DFE, DFE_WORDS);
        if (k >= 0) begin
          known = pr.dfe_known;
          return 32'(pr.dfe[k]);
        end
        known = 0;
      end
    endcase
    return value;
  endfunction

  function logic [31:0] global_read(int unsigned offset, output logic [31:0] mask,
                                    output bit known);
    logic [31:0] value = '0;
    mask  = '1;
    known = 1;
    case (offset)
      REG_ID: value = ID_VALUE;
      REG_VERSION: value = VERSION_VALUE;
      REG_CHIP_CTRL: value = {28'h0, ref_auto, ref_pair, role_stage};
      REG_CHIP_STATUS: value = {29'h0, ref_hold, ref_in_use};
      REG_FRAME_COUNT: value = 32'(frame);
      REG_IRQ_SUMMARY: begin
        for (int p = 0; p < TB_PAIRS; p++) value[p] = pairs[p].request();
      end
      REG_PAIRS: value = PAIRS_VALUE;
      default: known = 0;
    endcase
    return value;
  endfunction

  // Decode and error rule of one access
  function bit decode(logic [15:0] addr, output area_e area, output int p,
                      output int unsigned offset);
    p = -1;
    offset = 0;
    area = AREA_UNMAPPED;
    if (addr < PAIR_STRIDE) begin
      offset = addr;
      if (addr inside {REG_ID, REG_VERSION, REG_CHIP_CTRL, REG_CHIP_STATUS, REG_FRAME_COUNT,
                       REG_IRQ_SUMMARY, REG_PAIRS}) begin
        area = AREA_GLOBAL;
      end
      return 1;
    end
    p = int'(addr / PAIR_STRIDE) - 1;
    offset = addr % PAIR_STRIDE;
    if (p >= TB_PAIRS) return 1;
    if (offset inside {REG_MODE, REG_RATE, REG_PAIR_CMD, REG_COMMIT_INDEX, REG_STATUS,
                       REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_TX_DATA_INDEX, REG_RX_DATA_INDEX,
                       REG_CNT_TX_UNDERRUN, REG_CNT_RX_OVERRUN, REG_CNT_DAC_UNDER,
                       REG_CNT_ADC_OVER, REG_CNT_ADC_UNDER} || is_window(
            offset
        ) || is_adaptive_rw(
            offset
        ) || is_adaptive_ro(
            offset
        ) || is_seq_rw(
            offset
        ) || is_seq_ro(
            offset
        ) || offset == REG_CNT_SIGNAL_LOST) begin
      area = AREA_PAIR;
    end
    return 1;
  endfunction

  // Adaptive registers that the reference models
  static function bit is_adaptive_rw(int unsigned offset);
    return offset inside {REG_EC_CTRL, REG_NLMS_LEAK, REG_NLMS_EPS, REG_NLMS_MU_TRACK,
                          [REG_NLMS_MU_GEAR0 : REG_NLMS_MU_GEAR0 + 4 * (NLMS_GEARS - 1)],
                          [REG_NLMS_GEAR_LEN0 : REG_NLMS_GEAR_LEN0 + 4 * (NLMS_GEAR_LENS - 1)],
                          REG_RX_GAIN, REG_RX_DC} && offset[1:0] == 2'b00;
  endfunction

  static function bit is_adaptive_ro(int unsigned offset);
    return offset inside {REG_CNT_EC_ACC_SAT, REG_CNT_EC_COEF_SAT, REG_EC_PROD_LAST,
                          REG_EC_UPD_LAST, REG_EC_PROD_TOTAL, REG_EC_UPD_TOTAL, REG_EC_STATUS,
                          REG_NLMS_P, REG_NLMS_G};
  endfunction

  // Sequencer, receiver and monitor registers
  static function bit is_seq_rw(int unsigned offset);
    foreach (SEQ_REG_LIST[i]) if (offset == SEQ_REG_LIST[i].offset) return 1;
    return 0;
  endfunction

  static function bit is_seq_ro(int unsigned offset);
    foreach (SEQ_RO_LIST[i]) if (offset == SEQ_RO_LIST[i]) return 1;
    return 0;
  endfunction

  // Bits of each setting that a read returns
  static function logic [31:0] seq_field_mask(int unsigned offset);
    case (offset)
      REG_SEQ_CTRL: return 32'h0000_0001;
      REG_SNAP_SEL: return 32'h0000_0007;
      REG_RX_FFE_CTRL: return 32'hFFFF_1F1F;
      REG_RX_FFE_REF: return 32'h00FF_FFFF;
      REG_RX_DFE_CTRL: return 32'h0000_001F;
      REG_RX_TIMING: return 32'h0001_1F1F;
      REG_MON_CTRL: return 32'h0000_1F1F;
      REG_SEQ_GUARD, REG_SEQ_LOS_COUNT: return 32'h0000_FFFF;
      REG_SEQ_ED_LEVEL, REG_SEQ_MSE_MAX: return 32'hFFFF_FFFF;
      REG_SEQ_LOS_METRIC: return 32'h00FF_FFFF;
      default: return 32'h000F_FFFF;
    endcase
  endfunction

  // Range rule of a write to a setting
  static function bit seq_write_error(int unsigned offset, logic [31:0] data);
    case (offset)
      REG_RX_FFE_CTRL: return !(data[12:8] inside {[2 : 24]});
      REG_RX_DFE_CTRL: return !(data[4:0] inside {[6 : 20]});
      REG_RX_TIMING: return data[4:0] > 16 || data[12:8] > 16;
      REG_MON_CTRL: return !(data[4:0] inside {[4 : 16]}) || !(data[12:8] inside {[2 : 12]});
      REG_SEQ_QUIET, REG_SEQ_SEG2, REG_SEQ_SEG3, REG_SEQ_SEG4, REG_SEQ_SEG5,
          REG_SEQ_EXPORT_TIMEOUT, REG_SEQ_SILENCE_TIMEOUT:
      return data[19:0] == '0;
      REG_SEQ_LOS_COUNT: return data[15:0] == '0;
      default: return 0;
    endcase
  endfunction

  function void seq_write(int p, int unsigned offset, logic [31:0] data);
    mz_tb_pair_ref pr = pairs[p];
    pr.seq_stage[offset] = data & seq_field_mask(offset);
    if (offset == REG_SEQ_CTRL) pr.seq_ctrl_pend = 1;
  endfunction

  // Staged or written value of a modelled adaptive register
  function logic [31:0] adaptive_read(int p, int unsigned offset);
    mz_tb_pair_ref pr = pairs[p];
    case (offset)
      REG_EC_CTRL: return 32'(pr.ec_freeze);
      REG_NLMS_LEAK: return 32'(pr.nlms_leak);
      REG_NLMS_EPS: return 32'(pr.nlms_eps);
      REG_NLMS_MU_TRACK: return 32'(pr.nlms_mu_track);
      REG_RX_GAIN: return 32'(pr.rx_gain);
      REG_RX_DC: return 32'(pr.rx_dc);
      default: begin
        if (offset >= REG_NLMS_GEAR_LEN0)
          return 32'(pr.nlms_gear_len[(offset-REG_NLMS_GEAR_LEN0)/4]);
        return 32'(pr.nlms_mu_gear[(offset-REG_NLMS_MU_GEAR0)/4]);
      end
    endcase
  endfunction

  // Error rule of a write to a modelled adaptive register
  function bit adaptive_write_error(int p, int unsigned offset, logic [31:0] data);
    mz_tb_pair_ref pr = pairs[p];
    case (offset)
      REG_NLMS_LEAK: return !(data[3:0] inside {[6 : 8]});
      REG_NLMS_EPS: return data[15:0] == '0;
      REG_RX_DC: return !(data[4:0] inside {[8 : 24]});
      REG_RX_GAIN: return !pr.in_reset && !(pr.state_act inside {ST_IDLE, ST_SILENCE, ST_FAIL});
      default: return 0;
    endcase
  endfunction

  function void adaptive_write(int p, int unsigned offset, logic [31:0] data);
    mz_tb_pair_ref pr = pairs[p];
    case (offset)
      REG_EC_CTRL: begin
        pr.ec_freeze = data[0];
        pr.boundary_regs_pend = 1;
      end
      REG_NLMS_LEAK: pr.nlms_leak = int'(data[3:0]);
      REG_NLMS_EPS: pr.nlms_eps = int'(data[15:0]);
      REG_NLMS_MU_TRACK: pr.nlms_mu_track = int'(data[15:0]);
      REG_RX_GAIN: begin
        pr.rx_gain = int'(data[15:0]);
        pr.boundary_regs_pend = 1;
      end
      REG_RX_DC: pr.rx_dc = int'(data[4:0]);
      default: begin
        if (offset >= REG_NLMS_GEAR_LEN0) begin
          pr.nlms_gear_len[(offset-REG_NLMS_GEAR_LEN0)/4] = int'(data[19:0]);
        end else begin
          pr.nlms_mu_gear[(offset-REG_NLMS_MU_GEAR0)/4] = int'(data[15:0]);
        end
      end
    endcase
  endfunction

  static function bit is_window(int unsigned offset);
    int unsigned bases[] = '{
        WIN_PRE_STAGE,
        WIN_PRE_ACTIVE,
        WIN_EXPORT,
        WIN_DFE,
        WIN_FFE,
        WIN_SHP0,
        WIN_SHP1,
        WIN_EC
    };
    int unsigned words[] = '{
        PRE_WORDS,
        PRE_WORDS,
        PRE_WORDS,
        DFE_WORDS,
        FFE_WORDS,
        SHP_WORDS,
        SHP_WORDS,
        EC_WORDS
    };
    foreach (bases[i]) if (window_index(offset, bases[i], words[i]) >= 0) return 1;
    return 0;
  endfunction

  // Expected PSLVERR; known is clear where the outcome is open
  function bit expect_error(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output bit known);
    area_e area;
    int p;
    int unsigned offset;
    known = 1;
    void'(decode(addr, area, p, offset));
    if (addr[1:0] != 2'b00) return 1;
    if (area == AREA_UNMAPPED) return 1;
    if (write && strb != 4'hF) return 1;
    if (area == AREA_GLOBAL) begin
      return write && offset != REG_CHIP_CTRL;
    end
    if (is_adaptive_ro(offset) || is_seq_ro(offset) || offset == REG_CNT_SIGNAL_LOST) return write;
    if (is_seq_rw(offset)) return write && seq_write_error(offset, wdata);
    if (is_adaptive_rw(offset)) return write && adaptive_write_error(p, offset, wdata);
    if (is_window(offset)) begin
      mz_tb_pair_ref pr = pairs[p];
      if (pr.in_reset) return 1;
      if (!write) return 0;
      if (window_index(offset, WIN_PRE_ACTIVE, PRE_WORDS) >= 0) return 1;
      if (window_index(offset, WIN_SHP0, SHP_WORDS) >= 0) return pr.bank == 0;
      if (window_index(offset, WIN_SHP1, SHP_WORDS) >= 0) return pr.bank == 1;
      if (window_index(offset, WIN_EXPORT, PRE_WORDS) >= 0) return pr.export_busy(known);
      if (window_index(offset, WIN_FFE, FFE_WORDS) >= 0) begin
        return window_index(offset, WIN_FFE, FFE_WORDS) == int'(pr.seq_act[REG_RX_FFE_CTRL][4:0]);
      end
      return 0;
    end
    if (!write) return 0;
    case (offset)
      REG_MODE: return wdata[7:4] > 4'(ST_FAIL);
      REG_RATE: return !(wdata[2:0] inside {[3 : 6]}) || !(wdata[10:8] inside {[3 : 6]});
      REG_PAIR_CMD: return pairs[p].in_reset && (wdata & PAIR_CMD_REQUESTS) != 0;
      REG_COMMIT_INDEX, REG_IRQ_STATUS, REG_IRQ_ENABLE: return 0;
      default: return 1;
    endcase
  endfunction

  // Check one completed access against the reference
  function void complete(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         logic err, logic [31:0] rdata);
    bit known;
    bit exp_err = expect_error(write, addr, wdata, strb, known);

    if (!known) begin
      unchecked++;
      if (write) begin
        tb_error($sformatf("testbench: write to 0x%04h in a frame where its outcome is open", addr
                 ));
      end
      return;
    end
    if (err !== exp_err) begin
      tb_error($sformatf(
               "APB %s 0x%04h data 0x%08h strb %b: PSLVERR %b, expected %b (frame %0d slot %0d)",
               write ? "write" : "read",
               addr,
               wdata,
               strb,
               err,
               exp_err,
               frame,
               slot
               ));
    end
    if (exp_err) errors_expected++;

    if (write) begin
      writes_checked++;
      if (!exp_err) begin
        effect_valid = 1;
        effect_addr  = addr;
        effect_data  = wdata;
      end
      return;
    end

    if (!exp_err && addr >= PAIR_STRIDE && is_adaptive_ro(addr % PAIR_STRIDE)) begin
      pairs[int'(addr/PAIR_STRIDE)-1].rx.read_reg(addr % PAIR_STRIDE, frame, slot, rdata);
      return;
    end
    if (!exp_err && addr >= PAIR_STRIDE && decision_window_read(addr, rdata)) return;
    if (!exp_err && addr >= PAIR_STRIDE && deferred(
            int'(addr / PAIR_STRIDE) - 1, addr % PAIR_STRIDE
        )) begin
      seq_read_later(int'(addr / PAIR_STRIDE) - 1, addr % PAIR_STRIDE, rdata);
      return;
    end
    reads_checked++;
    if (exp_err) begin
      if (rdata !== '0) begin
        tb_error($sformatf(
                 "APB read 0x%04h completed with an error and returned 0x%08h, expected zero",
                 addr,
                 rdata
                 ));
      end
      return;
    end
    check_read(addr, rdata);
  endfunction

  // Compare read data with the reference of the read cycle
  function void check_read(logic [15:0] addr, logic [31:0] rdata);
    area_e area;
    int p;
    int unsigned offset;
    logic [31:0] mask;
    logic [31:0] value;
    bit known;

    void'(decode(addr, area, p, offset));
    if (area == AREA_GLOBAL) value = global_read(offset, mask, known);
    else value = pair_read(p, offset, mask, known);
    if (!known) begin
      unchecked++;
      return;
    end
    if ((rdata & mask) !== (value & mask)) begin
      tb_error($sformatf(
               "APB read 0x%04h: 0x%08h, expected 0x%08h under 0x%08h (frame %0d slot %0d)",
               addr,
               rdata,
               value & mask,
               mask,
               frame,
               slot
               ));
    end
  endfunction

  // Apply the write of this cycle at the edge that ends it
  function void apply();
    area_e area;
    int p;
    int unsigned offset;
    int k;
    logic [31:0] data = effect_data;

    if (!effect_valid) return;
    effect_valid = 0;
    void'(decode(effect_addr, area, p, offset));
    if (area == AREA_GLOBAL) begin
      if (offset == REG_CHIP_CTRL) begin
        role_stage = data[0];
        ref_pair   = data[2:1];
        ref_auto   = data[3];
      end
      return;
    end

    case (offset)
      REG_MODE: begin
        pairs[p].manual_stage = data[0];
        pairs[p].state_stage  = int'(data[7:4]);
      end
      REG_RATE: begin
        pairs[p].tx_stage = int'(data[2:0]);
        pairs[p].rx_stage = int'(data[10:8]);
      end
      REG_COMMIT_INDEX: pairs[p].commit_index = data;
      REG_IRQ_STATUS: pairs[p].clear_flags(data[IRQ_W-1:0]);
      REG_IRQ_ENABLE: pairs[p].irq_enable = data[IRQ_W-1:0];
      REG_PAIR_CMD: pair_command(p, data);
      default: begin
        if (is_adaptive_rw(offset)) begin
          adaptive_write(p, offset, data);
          return;
        end
        if (is_seq_rw(offset)) begin
          seq_write(p, offset, data);
          return;
        end
        k = window_index(offset, WIN_FFE, FFE_WORDS);
        if (k >= 0) begin
          pairs[p].ffe[k] = sext24(data);
          pairs[p].rxd.window_write(0, k, frame, slot, sext24(data));
        end
        k = window_index(offset, WIN_DFE, DFE_WORDS);
        if (k >= 0) begin
          pairs[p].dfe[k] = sext24(data);
          pairs[p].rxd.window_write(1, k + 1, frame, slot, sext24(data));
        end
        k = window_index(offset, WIN_PRE_STAGE, PRE_WORDS);
        if (k >= 0) begin
          pairs[p].pre_stage[k] = sext16(data);
          mz_model_write_pre_stage(p, k + 1, sext16(data));
        end
        k = window_index(offset, WIN_EXPORT, PRE_WORDS);
        if (k >= 0) begin
          pairs[p].export_bank[k] = sext16(data);
          mz_model_write_export(p, k + 1, sext16(data));
        end
        k = window_index(offset, WIN_SHP0, SHP_WORDS);
        if (k >= 0) begin
          pairs[p].shp[0][k] = sext16(data);
          mz_model_write_shp(p, 0, k, sext16(data));
        end
        k = window_index(offset, WIN_SHP1, SHP_WORDS);
        if (k >= 0) begin
          pairs[p].shp[1][k] = sext16(data);
          mz_model_write_shp(p, 1, k, sext16(data));
        end
      end
    endcase
  endfunction

  function void pair_command(int p, logic [31:0] data);
    mz_tb_pair_ref pr = pairs[p];
    if (data[CMD_RESET] && !pr.in_reset) begin
      // Settle this pair's queued reads first, because the reset drops the records they need
      check_seq_reads(frame, p);
      pr.pair_reset(frame, slot);
      return;
    end
    // In reset only RESET and CLEAR_COUNTERS pass, and they do nothing
    if (pr.in_reset) begin
      commands_in_reset++;
      return;
    end
    if (data[CMD_COMMIT]) pr.commit_pend = 1;
    if (data[CMD_COMMIT_AT_INDEX]) begin
      pr.cai_tx_pend = 1;
      pr.cai_rx_pend = 1;
      pr.cai_tx_bits = pr.tx_stage;
      pr.cai_rx_bits = pr.rx_stage;
      pr.cai_index   = pr.commit_index;
    end
    if (data[CMD_SHP_SWAP]) pr.swap_pend = 1;
    if (data[CMD_PRE_LOAD]) pr.preload_pend = 1;
    if (data[CMD_CLEAR_COUNTERS]) begin
      pr.clear_counters();
      pr.rx.totals_known = 0;
    end

    // Snapshot commands: the release wins over a request in the same write
    if (data[CMD_SNAP_RELEASE]) begin
      pr.snap_req_pend = 0;
      pr.snap_rel_pend = pr.snap_force;
    end else if (data[CMD_SNAP_REQ] && !pr.snap_force) begin
      pr.snap_req_pend = 1;
      pr.snap_sets = pr.seq_stage[REG_SNAP_SEL][2:0];
    end
  endfunction

  // Registers whose value is known only after the frame's monitor update
  static function bit is_seq_deferred(int unsigned offset);
    return offset inside {REG_SEQ_STATUS, REG_SEQ_COUNT, REG_MON_PWR_D, REG_MON_PWR_R,
                          REG_MON_PWR_E, REG_MON_PWR_ED, REG_MON_PM_GROWTH};
  endfunction

  // Decision-side registers wait for the model call of their frame too
  function bit deferred(int p, int unsigned offset);
    if (is_seq_deferred(offset)) return 1;
    return pairs[p].rxd.enabled && offset inside {REG_EXPORT_STATUS, REG_CNT_EXPORT_GOOD,
                                                  REG_CNT_EXPORT_BAD, REG_RX_PHASE,
                                                  REG_RX_TIMING_INT};
  endfunction

  // FFE and DFE reads after the loop first ran go to the decision scoreboard
  function bit decision_window_read(logic [15:0] addr, logic [31:0] rdata);
    int p = int'(addr / PAIR_STRIDE) - 1;
    int unsigned offset = addr % PAIR_STRIDE;
    int k;
    if (p >= TB_PAIRS || !pairs[p].rxd.enabled || pairs[p].in_reset) return 0;
    k = window_index(offset, WIN_FFE, FFE_WORDS);
    if (k >= 0 && !pairs[p].ffe_known && k != int'(pairs[p].seq_act[REG_RX_FFE_CTRL][4:0])) begin
      pairs[p].rxd.window_read(0, k, frame, slot, rdata,
                               pairs[p].snap_force && pairs[p].snap_sets[SNAP_FFE]);
      return 1;
    end
    k = window_index(offset, WIN_DFE, DFE_WORDS);
    if (k >= 0 && !pairs[p].dfe_known) begin
      pairs[p].rxd.window_read(1, k + 1, frame, slot, rdata,
                               pairs[p].snap_force && pairs[p].snap_sets[SNAP_DFE]);
      return 1;
    end
    return 0;
  endfunction

  function void seq_read_later(int p, int unsigned offset, logic [31:0] data);
    seq_read_t rd;
    rd.pair = p;
    rd.offset = offset;
    rd.frame = frame;
    rd.slot = slot;
    rd.in_reset = pairs[p].in_reset;
    rd.data = data;
    // The frame of a reset request mixes values from before and in the reset
    if (!rd.in_reset && frame + 1 == pairs[p].reset_end_frame) begin
      seq_reads_unchecked++;
      return;
    end
    seq_reads.push_back(rd);
  endfunction

  // Monitor value of a read in a slot of a frame
  function bit monitor_at(mz_tb_pair_ref pr, int which, longint unsigned f, int s,
                          output logic [31:0] value);
    longint unsigned from = s > MON_UPDATE_SLOT ? f : f - 1;
    value = '0;
    if (from < pr.seq_first_frame || f == 0) return 1;
    if (!pr.mon_rec.exists(from)) return 0;
    value = pr.mon_rec[from][which];
    return 1;
  endfunction

  function bit energy_at(mz_tb_pair_ref pr, longint unsigned f, int s, output bit value);
    longint unsigned from = s > MON_UPDATE_SLOT ? f : f - 1;
    value = 0;
    if (from < pr.seq_first_frame || f == 0) return 1;
    if (!pr.energy_rec.exists(from)) return 0;
    value = pr.energy_rec[from];
    return 1;
  endfunction

  // Check the queued reads whose frames have ended, or every read of one pair
  // that is about to be reset. A read of the reset frame that needs the
  // frame's own monitor update, or a decision-side read, is then left unchecked.
  function void check_seq_reads(longint unsigned now, int reset_pair = -1);
    seq_read_t keep[$];
    foreach (seq_reads[i]) begin
      seq_read_t rd = seq_reads[i];
      mz_tb_pair_ref pr = pairs[rd.pair];
      logic [31:0] value = '0;
      logic [31:0] mask = '1;
      logic [31:0] other;
      bit known = 1;
      bit other_ok = 0;

      if (reset_pair >= 0 ? rd.pair != reset_pair : rd.frame > now) begin
        keep.push_back(rd);
        continue;
      end

      // Leave the decision-side reads of a reset frame to the records that the reset keeps
      if (reset_pair >= 0 && !(rd.offset inside {REG_SEQ_STATUS, REG_SEQ_COUNT, REG_MON_PWR_D,
                                                 REG_MON_PWR_R, REG_MON_PWR_E, REG_MON_PWR_ED,
                                                 REG_MON_PM_GROWTH})) begin
        seq_reads_unchecked++;
        continue;
      end
      if (!rd.in_reset) begin
        case (rd.offset)
          REG_SEQ_COUNT: begin
            known = pr.seq_count_rec.exists(rd.frame);
            if (known) value = pr.seq_count_rec[rd.frame];
          end
          REG_SEQ_STATUS: begin
            bit energy;
            known = pr.seq_status_rec.exists(rd.frame) && pr.rx_data_rec.exists(rd.frame) &&
                energy_at(pr, rd.frame, rd.slot, energy);
            if (known) begin
              value = pr.seq_status_rec[rd.frame];
              value[SEQ_ENERGY] = energy;
              value[SEQ_RX_DATA] = pr.rx_data_rec[rd.frame];
              // FFE_ON and RX_DATA may change in the frame after the state does
              other = value;
              if (pr.seq_status_rec.exists(rd.frame - 1)) begin
                other[SEQ_FFE_ON] = pr.seq_status_rec[rd.frame-1][SEQ_FFE_ON];
              end
              if (pr.rx_data_rec.exists(rd.frame - 1)) begin
                other[SEQ_RX_DATA] = pr.rx_data_rec[rd.frame-1];
              end
              other_ok = 1;
            end
          end
          REG_MON_PWR_D: known = monitor_at(pr, MON_PWR_D, rd.frame, rd.slot, value);
          REG_MON_PWR_R: known = monitor_at(pr, MON_PWR_R, rd.frame, rd.slot, value);
          REG_MON_PWR_ED: known = monitor_at(pr, MON_PWR_ED, rd.frame, rd.slot, value);
          REG_MON_PWR_E: begin
            known = pr.rxd.enabled && monitor_at(pr, MON_PWR_E, rd.frame, rd.slot, value);
          end
          REG_MON_PM_GROWTH: begin
            if (pr.rxd.enabled) known = monitor_at(pr, MON_PM_GROWTH, rd.frame, rd.slot, value);
            else known = !pr.growth_seen;
          end
          REG_RX_PHASE: begin
            known = pr.rxd.reg_at(RXD_REG_PHASE, rd.frame, rd.slot, RX_THETA_SLOT + 1,
                                  RX_THETA_SLOT, value, other);
            other_ok = 1;
          end
          REG_RX_TIMING_INT: begin
            known = pr.rxd.reg_at(RXD_REG_INTEG, rd.frame, rd.slot, RX_THETA_SLOT + 1,
                                  RX_THETA_SLOT, value, other);
            other_ok = 1;
          end
          REG_EXPORT_STATUS: begin
            known = pr.rxd.reg_at(RXD_REG_FLAGS, rd.frame, rd.slot, RX_DECISION_SLOT, TB_SLOTS - 1,
                                  value, other);
            other_ok = 1;

            // FAR_BITS has no reset value and holds until the first good frame
            if (!value[0]) value[10:8] = rd.data[10:8];
            if (!other[0]) other[10:8] = rd.data[10:8];
          end
          REG_CNT_EXPORT_GOOD: begin
            known = pr.rxd.reg_at(RXD_REG_GOOD, rd.frame, rd.slot, RX_DECISION_SLOT, TB_SLOTS - 1,
                                  value, other);
            other_ok = 1;
          end
          REG_CNT_EXPORT_BAD: begin
            known = pr.rxd.reg_at(RXD_REG_BAD, rd.frame, rd.slot, RX_DECISION_SLOT, TB_SLOTS - 1,
                                  value, other);
            other_ok = 1;
          end
          default: known = 0;
        endcase
      end
      if (!known) begin
        seq_reads_unchecked++;
        continue;
      end
      pr.seq_reads_checked++;
      if (rd.data !== value && !(other_ok && rd.data === other)) begin
        tb_error($sformatf(
                 "pair %0d: read of 0x%03h in frame %0d slot %0d returned 0x%08h, model 0x%08h",
                 rd.pair,
                 rd.offset,
                 rd.frame,
                 rd.slot,
                 rd.data,
                 value
                 ));
      end
    end
    seq_reads = keep;
  endfunction
endclass
