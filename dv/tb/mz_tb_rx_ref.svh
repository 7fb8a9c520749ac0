// Receive-side scoreboard of one pair

localparam int unsigned ERLE_WINDOW = 1000;
localparam int unsigned CLEARING_PULSE_LAST_SLOT = 12;
localparam int unsigned STATUS_CHECK_SLOT = 40;
localparam int unsigned BACKLOG_LIMIT = 3;
localparam int unsigned NLMS_P_SLOT = 3;
localparam int unsigned NLMS_G_SLOT = 21;
localparam int unsigned EC_LOAD_SLOT = 5;
localparam int unsigned ACCESS_DONE_SLOTS = 2;
localparam logic [27:0] NLMS_G_MAX = '1;

// Values of one pass as the model gives them
typedef struct {
  int p;
  int g;
  int status;
  int products;
  int updates;
  int prod_total;
  int upd_total;
  int acc_total;
  int coef_total;
} mz_tb_pass_rec_t;

// Observation point streams, compared in order
typedef enum int {
  STREAM_RES1,
  STREAM_RES0,
  STREAM_ECHO0,
  STREAM_ECHO1,
  STREAM_LOAD0,
  STREAM_LOAD1,
  STREAM_COUNT,
  STREAMS
} mz_tb_stream_e;

typedef struct {
  longint value;
  longint extra;
  bit known;
  longint unsigned pass;
  longint unsigned frame;
  int slot;
} mz_tb_item_t;

// Echo window access followed from its first access cycle
class mz_tb_ec_access;
  mz_tb_apb_req req;
  bit write;
  int phase;
  int tap;
  int value;
  longint unsigned pass;
  longint unsigned done_cycle;
  int first_slot;
  bit expected_known;
  int expected;
  bit done;
  bit processed;
  logic [31:0] rdata;
endclass

// Register read waiting for the passes that decide it
typedef struct {
  int unsigned offset;
  longint unsigned frame;
  int slot;
  logic [31:0] data;
} mz_tb_reg_read_t;

class mz_tb_rx_ref;
  int pair;
  mz_tb_item_t expect_q[STREAMS][$];
  mz_tb_item_t observe_q[STREAMS][$];
  longint unsigned compared[STREAMS];
  longint unsigned mismatches;
  string stream_name[STREAMS] = '{
      "residual_1",
      "residual_0",
      "echo_0",
      "echo_1",
      "phase-0 delta load",
      "phase-1 delta load",
      "pass count"
  };

  // Passes of the model, by frame
  mz_tb_pass_rec_t rec[longint unsigned];
  longint unsigned first_pass;
  longint unsigned passes;
  bit totals_known;

  // Observed counts of each pass, and their running sums
  int obs_products[longint unsigned];
  int obs_updates[longint unsigned];
  longint unsigned obs_prod_sum[longint unsigned];
  longint unsigned obs_upd_sum[longint unsigned];
  longint unsigned prod_running;
  longint unsigned upd_running;

  // Step control state seen in the status slot
  nlms_status_t status_seen;
  longint unsigned status_frame;
  bit status_valid;
  longint unsigned status_checked;

  // Symbol seen by the echo canceller
  int x_expected[longint unsigned];
  bit on_expected[longint unsigned];
  longint unsigned symbols_checked;

  // ERLE meter on dg_0 and residual_0
  bit erle_on;
  longint unsigned erle_count;
  longint obs_dg_power;
  longint obs_res_power;
  longint model_dg_power;
  longint model_res_power;
  real erle_db[$];
  longint obs_dg_window[$];
  longint obs_res_window[$];

  // dg_0 and residual_0 of the last pass, for the monitors
  int last_dg0;
  int last_res0;
  int last_saturations;

  // Register reads and echo window accesses in flight
  mz_tb_reg_read_t reg_reads[$];
  longint unsigned reg_reads_checked;
  mz_tb_ec_access accesses[$];
  longint unsigned access_reads_checked;
  longint unsigned access_writes;

  function new(int pair);
    this.pair = pair;
    reset(0);
  endfunction

  // Reset of the pair's receive side; the first pass runs in frame first
  function void reset(longint unsigned first);
    foreach (expect_q[s]) begin
      expect_q[s].delete();
      observe_q[s].delete();
    end
    rec.delete();
    obs_products.delete();
    obs_updates.delete();
    obs_prod_sum.delete();
    obs_upd_sum.delete();
    x_expected.delete();
    on_expected.delete();
    prod_running = 0;
    upd_running  = 0;
    first_pass   = first;
    status_valid = 0;
    totals_known = 1;
    reg_reads.delete();
    accesses.delete();
  endfunction

  function void erle_start();
    erle_on = 1;
    erle_count = 0;
    obs_dg_power = 0;
    obs_res_power = 0;
    model_dg_power = 0;
    model_res_power = 0;
    erle_db.delete();
    obs_dg_window.delete();
    obs_res_window.delete();
  endfunction

  static function real db(longint num, longint den);
    if (den <= 0) return 999.0;
    if (num <= 0) return -999.0;
    return 10.0 * $log10(real'(num) / real'(den));
  endfunction

  // ERLE over the last windows, from the observed powers
  function real erle_last(int windows);
    longint num = 0;
    longint den = 0;
    int n = obs_dg_window.size();
    for (int i = n - windows; i < n; i++) begin
      if (i < 0) continue;
      num += obs_dg_window[i];
      den += obs_res_window[i];
    end
    return db(num, den);
  endfunction

  function void push_expected(mz_tb_stream_e s, longint value, longint extra, bit known,
                              longint unsigned pass);
    mz_tb_item_t item;
    item.value = value;
    item.extra = extra;
    item.known = known;
    item.pass  = pass;
    expect_q[s].push_back(item);
    if (observe_q[s].size() > BACKLOG_LIMIT) begin
      tb_error($sformatf(
               "pair %0d: %0d %s pulses ahead of the passes (extra pulses)",
               pair,
               observe_q[s].size(),
               stream_name[s]
               ));
      observe_q[s].delete();
    end
    match(s);
  endfunction

  function void push_observed(mz_tb_stream_e s, longint value, longint extra,
                              longint unsigned frame, int slot);
    mz_tb_item_t item;
    item.value = value;
    item.extra = extra;
    item.frame = frame;
    item.slot  = slot;
    observe_q[s].push_back(item);
    match(s);
  endfunction

  // Compare the heads of a stream
  function void match(mz_tb_stream_e s);
    while (expect_q[s].size() != 0 && observe_q[s].size() != 0) begin
      mz_tb_item_t e = expect_q[s].pop_front();
      mz_tb_item_t o = observe_q[s].pop_front();
      compared[s]++;
      if (s == STREAM_COUNT) begin
        obs_products[e.pass] = int'(o.value & 'h3FF);
        obs_updates[e.pass]  = int'((o.value >> 10) & 'h3FF);
        prod_running += longint'(o.value & 'h3FF);
        upd_running += longint'((o.value >> 10) & 'h3FF);
        obs_prod_sum[e.pass] = prod_running;
        obs_upd_sum[e.pass]  = upd_running;
      end
      if (s == STREAM_RES0) erle_add(o, e);
      if (!e.known) continue;
      if (o.value != e.value || o.extra != e.extra) begin
        mismatches++;
        tb_error($sformatf(
                 "pair %0d pass %0d: %s 0x%0h/0x%0h, model 0x%0h/0x%0h (frame %0d slot %0d)",
                 pair,
                 e.pass,
                 stream_name[s],
                 o.value,
                 o.extra,
                 e.value,
                 e.extra,
                 o.frame,
                 o.slot
                 ));
      end
    end
  endfunction

  function void erle_add(mz_tb_item_t o, mz_tb_item_t e);
    real observed;
    real model;
    if (!erle_on) return;
    obs_res_power += o.value * o.value;
    obs_dg_power += o.extra * o.extra;
    model_res_power += e.value * e.value;
    model_dg_power += e.extra * e.extra;
    erle_count++;
    if (erle_count % ERLE_WINDOW != 0) return;
    observed = db(obs_dg_power, obs_res_power);
    model = db(model_dg_power, model_res_power);
    if (obs_dg_power != model_dg_power || obs_res_power != model_res_power) begin
      tb_error($sformatf(
               "pair %0d: ERLE %.2f dB measured, model %.2f dB (window ending at %0d)",
               pair,
               observed,
               model,
               erle_count
               ));
    end
    erle_db.push_back(observed);
    obs_dg_window.push_back(obs_dg_power);
    obs_res_window.push_back(obs_res_power);
    obs_dg_power = 0;
    obs_res_power = 0;
    model_dg_power = 0;
    model_res_power = 0;
  endfunction

  // Pulses of the observation points in the cycle that ends now
  function void observe(virtual mz_tb_if vif, longint unsigned frame, int slot, bit in_reset);
    rx_residual_t residual = vif.obs_residual[pair];
    ec_echo_t echo = vif.obs_echo[pair];
    nlms_ec_step_t step = vif.obs_step[pair];
    ec_count_t count = vif.obs_count[pair];
    tx_sym_t sym = vif.obs_sym[pair];
    bit clearing = frame == first_pass && slot <= CLEARING_PULSE_LAST_SLOT;

    if (in_reset || frame < first_pass) return;

    if (residual.valid === 1'b1) begin
      push_observed(residual.phase ? STREAM_RES1 : STREAM_RES0, longint'(residual.residual),
                    longint'(residual.dg), frame, slot);
    end

    // Pulses of the clearing pass must be zero and have no model call
    if (echo.valid === 1'b1 && echo.phase && clearing) begin
      if (echo.echo !== '0)
        tb_error($sformatf("pair %0d: clearing pass echo_1 %0d", pair, echo.echo));
    end else if (echo.valid === 1'b1) begin
      push_observed(echo.phase ? STREAM_ECHO1 : STREAM_ECHO0, longint'(echo.echo), 0, frame, slot);
    end
    if (count.valid === 1'b1 && clearing) begin
      if (count.products !== '0 || count.updates !== '0 || count.acc_sat !== '0 ||
          count.coef_sat !== '0) begin
        tb_error($sformatf("pair %0d: clearing pass counts %p", pair, count));
      end
    end else if (count.valid === 1'b1) begin
      push_observed(STREAM_COUNT, longint'(count.products) | (longint'(count.updates) << 10),
                    longint'(count.acc_sat) | (longint'(count.coef_sat) << 2), frame, slot);
    end

    if (step.load0 === 1'b1) begin
      push_observed(STREAM_LOAD0, longint'(step.delta), {step.update, step.decision}, frame, slot);
    end
    if (step.load1 === 1'b1) push_observed(STREAM_LOAD1, longint'(step.delta), 0, frame, slot);

    // Step control state and the symbol once per frame
    if (slot == STATUS_CHECK_SLOT) begin
      status_seen  = vif.obs_status[pair];
      status_frame = frame;
      status_valid = frame >= first_pass + 1;
      if (x_expected.exists(frame)) begin
        symbols_checked++;
        if (int'(sym.x) != x_expected[frame] || sym.on !== on_expected[frame]) begin
          tb_error($sformatf(
                   "pair %0d frame %0d: tx_shp_sym x %0d on %b, model x %0d on %0d",
                   pair,
                   frame,
                   sym.x,
                   sym.on,
                   x_expected[frame],
                   on_expected[frame]
                   ));
        end
        x_expected.delete(frame);
        on_expected.delete(frame);
      end
    end
  endfunction

  // x(n) and the on flag of the symbol current in a frame
  function void expect_symbol(longint unsigned frame, int x, bit on);
    x_expected[frame]  = sext12(x);
    on_expected[frame] = on;
  endfunction

  // Pass n of the model at the end of frame n, after every access it serves
  function void model_pass(longint unsigned frame, int state, int state_prev, int d1, int d0,
                           bit adc_started, bit guard, bit snap_ec);
    int echo0, echo1, res0, res1, dg0, dg1, delta0, delta1, g, p;
    int products, updates, acc_sat, coef_sat;
    mz_tb_pass_rec_t r;
    bit residual_source = state_prev == ST_ECHO_TRAIN;

    // Window accesses of this pass, reads first
    foreach (accesses[i]) begin
      mz_tb_ec_access a = accesses[i];
      if (a.pass != frame || a.write) continue;
      a.expected = sext_coef(mz_model_ec_read(pair, a.phase, a.tap));
      a.expected_known = 1;
      a.processed = 1;
      if (a.done) check_access_read(a);
    end
    foreach (accesses[i]) begin
      mz_tb_ec_access a = accesses[i];
      if (a.pass != frame || !a.write) continue;
      mz_model_ec_write(pair, a.phase, a.tap, a.value);
      a.processed = 1;
      access_writes++;
    end
    prune_accesses();

    mz_model_rx_symbol(pair, state, d1, d0, int'(adc_started), 0, int'(guard), int'(snap_ec), echo0,
                       echo1, res0, res1, dg0, dg1, delta0, delta1, g, p, products, updates,
                       acc_sat, coef_sat);
    last_dg0 = dg0;
    last_res0 = res0;
    last_saturations = acc_sat + coef_sat;
    passes++;
    r.p = p;
    r.g = g;
    r.status = mz_model_ec_status(pair);
    r.products = products;
    r.updates = updates;
    mz_model_ec_totals(pair, r.prod_total, r.upd_total, r.acc_total, r.coef_total);
    rec[frame] = r;

    push_expected(STREAM_RES1, res1, dg1, 1, frame);
    push_expected(STREAM_RES0, res0, dg0, 1, frame);
    push_expected(STREAM_ECHO0, echo0, 0, 1, frame);
    push_expected(STREAM_ECHO1, echo1, 0, 1, frame);
    push_expected(STREAM_LOAD0, residual_source ? delta0 : 0, {
                  r.status[EC_STATUS_UPDATING], r.status[EC_STATUS_DECISION]}, residual_source,
                  frame);
    push_expected(STREAM_LOAD1, delta1, 0, residual_source, frame);
    push_expected(STREAM_COUNT, longint'(products) | (longint'(updates) << 10),
                  longint'(acc_sat) | (longint'(coef_sat) << 2), 1, frame);

    // Step control state of this frame, EC_STATUS fields of the pass before
    if (status_valid && status_frame == frame) begin
      int prev_status = rec.exists(frame - 1) ? rec[frame-1].status : 0;
      status_checked++;
      if (status_seen.power !== 32'(p) || status_seen.gain !== 28'(g) ||
          status_seen.gear !== 2'(prev_status) ||
          status_seen.decision !== prev_status[EC_STATUS_DECISION] ||
          status_seen.updating !== prev_status[EC_STATUS_UPDATING] ||
          32'(status_seen.tx_on) !== 32'(prev_status >> 16)) begin
        tb_error($sformatf(
                 "pair %0d frame %0d: nlms_ctl_status %p, model P 0x%08h g 0x%07h EC_STATUS 0x%08h",
                 pair,
                 frame,
                 status_seen,
                 p,
                 g,
                 prev_status
                 ));
      end
    end

    check_reg_reads(frame);
  endfunction

  static function int sext_coef(int value);
    return int'(signed'(EC_COEF_W'(value)));
  endfunction

  // Values of the read-only registers in a slot of a frame
  function bit reg_value(int unsigned offset, longint unsigned frame, int slot,
                         output logic [31:0] value);
    longint unsigned from;
    mz_tb_pass_rec_t r;
    value = '0;
    if (frame < first_pass + 1) return 0;
    case (offset)
      REG_NLMS_P: from = slot >= NLMS_P_SLOT ? frame : frame - 1;
      REG_NLMS_G: from = slot >= NLMS_G_SLOT ? frame : frame - 1;
      default: from = slot >= EC_LOAD_SLOT ? frame - 1 : frame - 2;
    endcase
    if (rec.exists(from)) begin
      r = rec[from];
    end else if (from + 1 >= first_pass) begin
      r = '{default: 0};
    end else begin
      return 0;
    end
    case (offset)
      REG_NLMS_P: value = r.p;
      REG_NLMS_G: value = r.g;
      REG_EC_PROD_LAST: value = r.products;
      REG_EC_UPD_LAST: value = r.updates;
      REG_EC_PROD_TOTAL: value = r.prod_total;
      REG_EC_UPD_TOTAL: value = r.upd_total;
      REG_CNT_EC_ACC_SAT: value = r.acc_total;
      REG_CNT_EC_COEF_SAT: value = r.coef_total;
      REG_EC_STATUS: value = r.status;
      default: return 0;
    endcase
    if (!totals_known && offset inside {REG_EC_PROD_TOTAL, REG_EC_UPD_TOTAL, REG_CNT_EC_ACC_SAT,
                                        REG_CNT_EC_COEF_SAT}) begin
      return 0;
    end
    return 1;
  endfunction

  function void read_reg(int unsigned offset, longint unsigned frame, int slot, logic [31:0] data);
    mz_tb_reg_read_t rd;
    rd.offset = offset;
    rd.frame  = frame;
    rd.slot   = slot;
    rd.data   = data;
    reg_reads.push_back(rd);
  endfunction

  // Register reads whose passes have run
  function void check_reg_reads(longint unsigned frame);
    mz_tb_reg_read_t keep[$];
    foreach (reg_reads[i]) begin
      mz_tb_reg_read_t rd = reg_reads[i];
      logic [31:0] value;
      if (rd.frame > frame) begin
        keep.push_back(rd);
        continue;
      end
      if (!reg_value(rd.offset, rd.frame, rd.slot, value)) continue;
      reg_reads_checked++;
      if (rd.data !== value) begin
        tb_error($sformatf(
                 "pair %0d: read of 0x%03h in frame %0d slot %0d returned 0x%08h, model 0x%08h",
                 pair,
                 rd.offset,
                 rd.frame,
                 rd.slot,
                 rd.data,
                 value
                 ));
      end
    end
    reg_reads = keep;
  endfunction

  // Echo window access starting its access phase in a cycle of a frame
  function mz_tb_ec_access start_access(mz_tb_apb_req req, int index, longint unsigned cycle,
                                        longint unsigned frame, int slot, bit deferred = 0);
    mz_tb_ec_access a = new();
    int row;
    longint unsigned read_cycle;
    a.req = req;
    a.write = req.write;
    a.phase = index / EC_TAPS;
    a.tap = index % EC_TAPS;
    a.value = int'(req.wdata);
    a.first_slot = slot;
    row = EC_ROWS_PER_PHASE * a.phase + a.tap / TB_LANES;
    a.pass = slot <= row && !deferred ? frame : frame + 1;
    read_cycle = cycle + longint'(row - slot) + (a.pass == frame ? 0 : TB_SLOTS);
    a.done_cycle = read_cycle + ACCESS_DONE_SLOTS;
    accesses.push_back(a);
    return a;
  endfunction

  function void check_access_read(mz_tb_ec_access a);
    access_reads_checked++;
    if (a.rdata !== 32'(a.expected)) begin
      tb_error($sformatf(
               "pair %0d: echo window read of phase %0d tap %0d in pass %0d returned 0x%08h, model 0x%08h",
               pair,
               a.phase,
               a.tap,
               a.pass,
               a.rdata,
               32'(a.expected)
               ));
    end
  endfunction

  // Completion of a followed access
  function void complete_access(mz_tb_apb_req req, longint unsigned cycle, bit err,
                                logic [31:0] rdata);
    foreach (accesses[i]) begin
      mz_tb_ec_access a = accesses[i];
      if (a.req != req) continue;
      if (cycle != a.done_cycle) begin
        tb_error($sformatf(
                 "pair %0d: echo window %s of phase %0d tap %0d completed in cycle %0d, expected %0d (first access slot %0d)",
                 pair,
                 a.write ? "write" : "read",
                 a.phase,
                 a.tap,
                 cycle,
                 a.done_cycle,
                 a.first_slot
                 ));
      end
      a.done  = 1;
      a.rdata = rdata;
      if (err) begin
        accesses.delete(i);
        return;
      end
      if (!a.write && a.expected_known) check_access_read(a);
      prune_accesses();
      return;
    end
  endfunction

  // Forget accesses that completed and whose pass has run
  function void prune_accesses();
    mz_tb_ec_access keep[$];
    foreach (accesses[i])
    if (!(accesses[i].done && accesses[i].processed)) keep.push_back(accesses[i]);
    accesses = keep;
  endfunction

  function void report();
    string line = $sformatf("pair %0d: %0d passes,", pair, passes);
    foreach (compared[s]) line = {line, $sformatf(" %0d %s", compared[s], stream_name[s])};
    tb_info(line);
    tb_info($sformatf(
            "pair %0d: %0d symbols and %0d step control states compared, %0d register reads and %0d echo window reads checked, %0d window writes",
            pair,
            symbols_checked,
            status_checked,
            reg_reads_checked,
            access_reads_checked,
            access_writes
            ));
    foreach (expect_q[s]) begin
      if (expect_q[s].size() > BACKLOG_LIMIT) begin
        tb_error($sformatf(
                 "pair %0d: %0d %s values of the model never seen (missing pulses)",
                 pair,
                 expect_q[s].size(),
                 stream_name[s]
                 ));
      end
    end
  endfunction
endclass
