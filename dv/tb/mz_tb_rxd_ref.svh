// Decision-side scoreboard of one pair

import "DPI-C" function void mz_model_rxd_enable(
  input int pair,
  input int enable
);
import "DPI-C" function void mz_model_rxd_symbol(
  input  int pair,
  input  int ffe_on,
  input  int snap_ffe,
  input  int snap_dfe,
  input  int rx_bits,
  output int z,
  output int y,
  output int a,
  output int e,
  output int xf0,
  output int xf1,
  output int theta,
  output int integ,
  output int rx_data
);
import "DPI-C" function void mz_model_rxd_set_ffe(
  input int pair,
  input int ref_tap,
  input int ref_value,
  input int mu_shift
);
import "DPI-C" function void mz_model_rxd_set_dfe(
  input int pair,
  input int mu_shift
);
import "DPI-C" function void mz_model_rxd_set_timing(
  input int pair,
  input int kp,
  input int ki,
  input int i_en
);
import "DPI-C" function void mz_model_rxd_set_reference(
  input int pair,
  input int is_reference
);
import "DPI-C" function int mz_model_rxd_data_index(input int pair);
import "DPI-C" function int mz_model_rxd_beat(
  input  int pair,
  output int beat,
  output int bits
);
import "DPI-C" function int mz_model_rxd_growth(
  input  int pair,
  output int growth
);
import "DPI-C" function int mz_model_rxd_pre_wr(
  input  int pair,
  output int tap,
  output int value
);
import "DPI-C" function int mz_model_rxd_events(input int pair);
import "DPI-C" function int mz_model_rxd_export_status(input int pair);
import "DPI-C" function int mz_model_rxd_ffe(
  input int pair,
  input int tap
);
import "DPI-C" function int mz_model_rxd_dfe(
  input int pair,
  input int tap
);
import "DPI-C" function void mz_model_rxd_write_ffe(
  input int pair,
  input int tap,
  input int value
);
import "DPI-C" function void mz_model_rxd_write_dfe(
  input int pair,
  input int tap,
  input int value
);
import "DPI-C" function void mz_model_vit_ties(
  input  int pair,
  output int acs_ties,
  output int best_ties
);
import "DPI-C" function int mz_model_rxd_export_tap(
  input int pair,
  input int tap
);

localparam int unsigned RXD_PHASE_SLOT = 45;
localparam int unsigned RXD_STATUS_SLOT = 40;
localparam int unsigned RXD_FLAGS_SLOT = 47;
localparam int unsigned RXD_EXPORT_SLOT = 46;
localparam int unsigned RXD_EVENT_SLOT = 41;
localparam int unsigned RXD_BEAT_SLOT = 45;
localparam int unsigned RXD_WINDOW_FIRST_SLOT = 11;
localparam int unsigned RXD_FIFO_DEPTH = 16;
localparam int unsigned RXD_BACKLOG_LIMIT = 3;
localparam int unsigned RXD_EVENT_GOOD = 1;
localparam int unsigned RXD_EVENT_BAD = 2;
localparam int unsigned RXD_EVENT_RATE = 4;
localparam int RXD_FFE_UPDATE_SLOT = 3;
localparam int RXD_FFE_UPDATE_TAPS = 4;
localparam int RXD_FFE_READ_SLOT = 26;
localparam int RXD_DFE_UPDATE_TAPS = 8;
localparam int RXD_DFE_READ_SLOT = 8;
localparam int RXD_DFE_READ_TAPS = 4;
localparam int unsigned RXD_FLAG_FAR_MARKER = 2;
localparam int unsigned RXD_FLAG_ACK_SENT = 3;
localparam int RXD_TRACEBACK = 48;
localparam int unsigned RXD_REG_FRAMES = 64;

// Observation points of one pair in one cycle, filled by the testbench
typedef struct {
  rx_z_t z;
  tcs_dec_t dec;
  tcs_err_t err;
  rx_xf_t xf;
  pre_wr_t pre_wr;
  pre_coef_t [DFE_TAPS-1:0] dfe_export;
  tcs_status_t status;
  tcs_event_t event_pulse;
  phase_t phase;
  logic rx_valid;
  beat_t rx_data;
  bits_t rx_bits;
  logic rx_ready;
} mz_tb_rxd_obs_t;

// Pulse streams of the decision side, compared in order
typedef enum int {
  RXD_STREAM_Z,
  RXD_STREAM_DEC,
  RXD_STREAM_ERR,
  RXD_STREAM_XF,
  RXD_STREAM_PRE_WR,
  RXD_STREAM_GROWTH,
  RXD_STREAM_EXPORT,
  RXD_STREAM_BEAT,
  RXD_STREAMS
} mz_tb_rxd_stream_e;

typedef struct {
  longint value;
  longint extra;
  longint unsigned frame;
  int slot;
} mz_tb_rxd_item_t;

// Window read waiting for the model call of its frame
typedef struct {
  bit dfe;
  int tap;
  longint unsigned frame;
  int slot;
  logic [31:0] data;
} mz_tb_rxd_read_t;

typedef enum int {
  RXD_REG_PHASE,
  RXD_REG_INTEG,
  RXD_REG_FLAGS,
  RXD_REG_GOOD,
  RXD_REG_BAD
} mz_tb_rxd_reg_e;

// Decision-side register values after the model call of one frame
typedef struct {
  int theta;
  int integ;
  int flags;
  int good;
  int bad;
} mz_tb_rxd_regs_t;

class mz_tb_rxd_ref;
  int pair;
  bit enabled;
  mz_tb_rxd_item_t expect_q[RXD_STREAMS][$];
  mz_tb_rxd_item_t observe_q[RXD_STREAMS][$];
  longint unsigned compared[RXD_STREAMS];
  longint unsigned mismatches;
  string stream_name[RXD_STREAMS] = '{
      "z",
      "y, a and e",
      "NLMS error",
      "filtered symbols",
      "staging write",
      "metric growth",
      "export event",
      "payload beat"
  };
  longint unsigned first_frame;

  // Slot of each pulse in its frame where the receiver specification names
  // it, -1 where only the frame is checked
  int due_slot[RXD_STREAMS] = '{-1, 40, -1, -1, 41, 45, 41, -1};

  // Phase word of each modelled frame, and the words seen before the model
  // call that decides them
  logic [PHASE_W-1:0] phase_of[longint unsigned];
  mz_tb_rxd_item_t phase_seen[$];
  longint unsigned phases_checked;

  // Receive FIFO: beats in it, the beat of this frame and whether it was
  // dropped, overruns
  int fifo_level;
  bit beat_entered;
  bit beat_dropped;
  longint unsigned overruns;
  int fifo_peak;

  // Decoder statistics of the model: tied add-compare-selects, symbols
  // whose best state tied, and the summed growth of the best metric
  longint unsigned acs_ties;
  longint unsigned best_tie_symbols;
  longint unsigned growth_sum;
  longint unsigned valid_checked;

  // Status, flags and export bus seen, compared after the model call
  tcs_status_t status_seen;
  tcs_status_t flags_seen;
  pre_coef_t [DFE_TAPS-1:0] export_seen;
  bit status_valid;
  bit flags_valid;
  bit export_valid;
  longint unsigned status_checked;

  // Window reads, and writes waiting for the model call of their frame
  mz_tb_rxd_read_t reads[$];
  longint unsigned reads_checked;
  longint unsigned reads_skipped;
  mz_tb_rxd_read_t writes[$];
  longint unsigned writes_applied;

  // Register values of each modelled frame, and the export frame counts
  mz_tb_rxd_regs_t regs_of[longint unsigned];
  int export_good;
  int export_bad;

  // Last model results
  int z;
  int y;
  int a;
  int e;
  int theta;
  int integ;
  int rx_data;
  int data_index;
  int growth_valid;
  int growth;
  int growth_before_valid;
  int growth_before;
  int flags;
  int events;

  function new(int pair);
    this.pair = pair;
    reset(0);
  endfunction

  // Enable the decision model; from then on it supplies e(n) to the echo
  // model, so call before the first receive pass of a run
  function void enable();
    enabled = 1;
    mz_model_rxd_enable(pair, 1);
  endfunction

  // Reset of the pair; the first decision call is for frame first
  function void reset(longint unsigned first);
    foreach (expect_q[s]) begin
      expect_q[s].delete();
      observe_q[s].delete();
    end
    first_frame = first;
    phase_of.delete();
    phase_seen.delete();
    fifo_level = 0;
    beat_entered = 0;
    beat_dropped = 0;
    fifo_peak = 0;
    status_valid = 0;
    flags_valid = 0;
    export_valid = 0;
    reads.delete();
    writes.delete();
    regs_of.delete();
    export_good = 0;
    export_bad = 0;
    e = 0;
    theta = 0;
    integ = 0;
    rx_data = 0;
    data_index = 0;
    growth_valid = 0;
    growth = 0;
    growth_before_valid = 0;
    growth_before = 0;
    flags = 0;
    events = 0;
  endfunction

  function void push_expected(mz_tb_rxd_stream_e s, longint value, longint extra,
                              longint unsigned frame);
    mz_tb_rxd_item_t item;
    item.value = value;
    item.extra = extra;
    item.frame = frame;
    expect_q[s].push_back(item);
    if (s == RXD_STREAM_BEAT) match(s);
  endfunction

  function void push_observed(mz_tb_rxd_stream_e s, longint value, longint extra,
                              longint unsigned frame, int slot);
    mz_tb_rxd_item_t item;
    item.value = value;
    item.extra = extra;
    item.frame = frame;
    item.slot  = slot;
    observe_q[s].push_back(item);
    if (s == RXD_STREAM_BEAT) match(s);
    else if (due_slot[s] >= 0 && slot != due_slot[s]) begin
      mismatches++;
      tb_error($sformatf(
               "pair %0d frame %0d: %s pulse in slot %0d, due in slot %0d",
               pair,
               frame,
               stream_name[s],
               slot,
               due_slot[s]
               ));
    end
  endfunction

  function void compare_item(mz_tb_rxd_stream_e s, mz_tb_rxd_item_t want, mz_tb_rxd_item_t seen);
    compared[s]++;
    if (seen.value != want.value || seen.extra != want.extra) begin
      mismatches++;
      tb_error($sformatf(
               "pair %0d symbol %0d: %s 0x%0h/0x%0h, model 0x%0h/0x%0h (frame %0d slot %0d)",
               pair,
               want.frame,
               stream_name[s],
               seen.value,
               seen.extra,
               want.value,
               want.extra,
               seen.frame,
               seen.slot
               ));
    end
  endfunction

  // Beats leave the FIFO at the sink's pace, so they are compared in order
  function void match(mz_tb_rxd_stream_e s);
    while (expect_q[s].size() != 0 && observe_q[s].size() != 0) begin
      compare_item(s, expect_q[s].pop_front(), observe_q[s].pop_front());
    end
  endfunction

  // Settle every pulse stream but the beats at the model call of a frame.
  // Each pulse of symbol n comes in frame n before slot 47, so whatever is
  // left over on either side now is a missing or an extra pulse.
  function void settle(longint unsigned frame);
    for (int s = 0; s < RXD_STREAMS; s++) begin
      mz_tb_rxd_stream_e stream = mz_tb_rxd_stream_e'(s);
      if (stream == RXD_STREAM_BEAT) continue;
      while (expect_q[s].size() != 0 && observe_q[s].size() != 0) begin
        compare_item(stream, expect_q[s].pop_front(), observe_q[s].pop_front());
      end
      for (int i = 0; i < observe_q[s].size(); i++) begin
        mismatches++;
        tb_error($sformatf(
                 "pair %0d frame %0d slot %0d: %s pulse 0x%0h/0x%0h that the model does not give for symbol %0d",
                 pair,
                 observe_q[s][i].frame,
                 observe_q[s][i].slot,
                 stream_name[s],
                 observe_q[s][i].value,
                 observe_q[s][i].extra,
                 frame
                 ));
      end
      for (int i = 0; i < expect_q[s].size(); i++) begin
        mismatches++;
        tb_error($sformatf(
                 "pair %0d frame %0d: no %s pulse, model 0x%0h/0x%0h for symbol %0d",
                 pair,
                 frame,
                 stream_name[s],
                 expect_q[s][i].value,
                 expect_q[s][i].extra,
                 expect_q[s][i].frame
                 ));
      end
      observe_q[s].delete();
      expect_q[s].delete();
    end
  endfunction

  // Observation points in the cycle that ends now
  function void observe(const ref mz_tb_rxd_obs_t obs, longint unsigned frame, int slot,
                        bit in_reset);
    if (!enabled) return;
    if (in_reset) begin
      if (obs.phase !== '0 || obs.rx_valid !== 1'b0) begin
        tb_error($sformatf(
                 "pair %0d: in reset, pll_phase_o 0x%04h and rx_payload_valid_o %b",
                 pair,
                 obs.phase,
                 obs.rx_valid
                 ));
      end
      return;
    end
    if (frame < first_frame) return;

    // Pulses
    if (obs.z.valid === 1'b1) push_observed(RXD_STREAM_Z, longint'(obs.z.z), 0, frame, slot);
    if (obs.dec.valid === 1'b1) begin
      push_observed(RXD_STREAM_DEC, longint'(obs.dec.y) | (longint'(obs.dec.a) << 24),
                    longint'(obs.dec.e), frame, slot);
    end
    if (obs.err.valid === 1'b1) push_observed(RXD_STREAM_ERR, longint'(obs.err.e), 0, frame, slot);
    if (obs.xf.valid === 1'b1) begin
      push_observed(RXD_STREAM_XF, longint'(obs.xf.xf0), longint'(obs.xf.xf1), frame, slot);
    end
    if (obs.pre_wr.valid === 1'b1) begin
      push_observed(RXD_STREAM_PRE_WR, longint'(obs.pre_wr.tap) + 1, longint'(obs.pre_wr.coef),
                    frame, slot);
    end
    if (obs.event_pulse.growth_valid === 1'b1) begin
      push_observed(RXD_STREAM_GROWTH, longint'(obs.event_pulse.growth), 0, frame, slot);
    end
    if (obs.event_pulse.export_good === 1'b1 || obs.event_pulse.export_bad === 1'b1 ||
        obs.event_pulse.rate_load === 1'b1) begin
      push_observed(RXD_STREAM_EXPORT,
                    (obs.event_pulse.export_good ? RXD_EVENT_GOOD : 0) |
                    (obs.event_pulse.export_bad ? RXD_EVENT_BAD : 0) |
                    (obs.event_pulse.rate_load ? RXD_EVENT_RATE : 0),
                    obs.event_pulse.rate_load ? longint'(obs.status.far_bits) : 0, frame, slot);
    end

    // Phase word, decided by the model call of this frame from slot 45 on
    phase_check(obs.phase, frame, slot);

    // Receive payload port: valid against the reference level, every pop
    // compared in order
    valid_checked++;
    if (obs.rx_valid !== (fifo_level > 0)) begin
      tb_error($sformatf(
               "pair %0d frame %0d slot %0d: rx_payload_valid_o %b with %0d beats in the FIFO",
               pair,
               frame,
               slot,
               obs.rx_valid,
               fifo_level
               ));
    end
    if (obs.rx_valid === 1'b1 && obs.rx_ready === 1'b1) begin
      push_observed(RXD_STREAM_BEAT, longint'(obs.rx_data), longint'(obs.rx_bits), frame, slot);
      fifo_level--;
    end

    // Status and flags for the model call at the end of the frame
    if (slot == RXD_STATUS_SLOT) begin
      status_seen  = obs.status;
      status_valid = 1;
    end
    if (slot == RXD_EXPORT_SLOT) begin
      export_seen  = obs.dfe_export;
      export_valid = 1;
    end
    if (slot == RXD_FLAGS_SLOT) begin
      flags_seen  = obs.status;
      flags_valid = 1;
    end
  endfunction

  function void phase_check(logic [PHASE_W-1:0] phase, longint unsigned frame, int slot);
    mz_tb_rxd_item_t item;
    longint unsigned from = slot >= RXD_PHASE_SLOT ? frame : frame - 1;
    if (frame == first_frame && slot < RXD_PHASE_SLOT) begin
      check_phase(phase, '0, frame, slot);
    end else if (phase_of.exists(from)) begin
      check_phase(phase, phase_of[from], frame, slot);
    end else begin
      item.value = longint'(phase);
      item.frame = frame;
      item.slot  = slot;
      phase_seen.push_back(item);
    end
  endfunction

  function void check_phase(logic [PHASE_W-1:0] seen, logic [PHASE_W-1:0] want,
                            longint unsigned frame, int slot);
    phases_checked++;
    if (seen !== want) begin
      tb_error($sformatf(
               "pair %0d frame %0d slot %0d: pll_phase_o 0x%04h, model 0x%04h",
               pair,
               frame,
               slot,
               seen,
               want
               ));
    end
  endfunction

  // FFE or DFE window read that completed in a slot of a frame; tap is 0 to
  // 31 for the FFE and 1 to 64 for the DFE. A set held by a snapshot keeps
  // the taps of the last model call through slots 0 to 10 too.
  function void window_read(bit dfe, int tap, longint unsigned frame, int slot, logic [31:0] data,
                            bit held = 0);
    mz_tb_rxd_read_t rd;
    if (!enabled) return;
    if (slot < RXD_WINDOW_FIRST_SLOT && held) begin
      compare_read(dfe, tap, frame, slot, data);
      return;
    end
    if (slot < RXD_WINDOW_FIRST_SLOT) begin
      reads_skipped++;
      return;
    end
    rd.dfe   = dfe;
    rd.tap   = tap;
    rd.frame = frame;
    rd.slot  = slot;
    rd.data  = data;
    reads.push_back(rd);
  endfunction

  // Whether a beat enters in slot 45 of the frame in progress. The call of
  // symbol n - 1 took symbol n - 48 out of the traceback, and the beat enters
  // in frame n unless that frame leaves data mode, which discards it.
  function bit beat_due(int state, int state_prev);
    bit export_run = state == ST_DFE_EXPORT && state_prev == ST_DFE_EXPORT;
    bit data_mode = state == ST_DATA ||
        (flags[RXD_FLAG_FAR_MARKER] && (state == ST_SWITCHOVER || export_run));
    return enabled && rx_data != 0 && data_index >= RXD_TRACEBACK - 1 && data_mode;
  endfunction

  // Beat entry at the edge that ends slot 45, after the pop of that cycle.
  // Returns 1 when the full FIFO drops the beat.
  function bit enter_beat(int state, int state_prev);
    beat_entered = beat_due(state, state_prev);
    beat_dropped = 0;
    if (!beat_entered) return 0;
    if (fifo_level >= RXD_FIFO_DEPTH) begin
      beat_dropped = 1;
      overruns++;
      return 1;
    end
    fifo_level++;
    if (fifo_level > fifo_peak) fifo_peak = fifo_level;
    return 0;
  endfunction

  // FFE or DFE window write that completed in a slot of a frame, same taps as a read
  function void window_write(bit dfe, int tap, longint unsigned frame, int slot, int value);
    mz_tb_rxd_read_t wr;
    if (!enabled) return;
    wr.dfe   = dfe;
    wr.tap   = tap;
    wr.frame = frame;
    wr.slot  = slot;
    wr.data  = 32'(value);
    writes.push_back(wr);
  endfunction

  // Slots of frame n in which a tap takes its update with e(n - 1) and is
  // read for z(n) or S(n)
  static function int update_slot(bit dfe, int tap);
    return dfe ? (tap - 1) / RXD_DFE_UPDATE_TAPS : RXD_FFE_UPDATE_SLOT + tap / RXD_FFE_UPDATE_TAPS;
  endfunction

  static function int read_slot(bit dfe, int tap);
    return dfe ? RXD_DFE_READ_SLOT + (tap - 1) / RXD_DFE_READ_TAPS : RXD_FFE_READ_SLOT - tap / 2;
  endfunction

  // Hand the queued writes of a frame to the model before its call. A write
  // before the tap's read slot goes in now, so the sum sees it. A write in or
  // after the tap's update slot goes in again after the call, in slot order,
  // because it replaces the updated value. The model cannot give a sum that
  // sees a write made after the update of a running loop, so tests write the
  // windows only where the loop holds or after slot 35.
  function void apply_early_writes(longint unsigned frame);
    mz_tb_rxd_read_t keep[$];
    foreach (writes[i]) begin
      mz_tb_rxd_read_t wr = writes[i];
      bit current = wr.frame == frame;
      if (!current || wr.slot < read_slot(wr.dfe, wr.tap)) write_model(wr);
      if (current && wr.slot >= update_slot(wr.dfe, wr.tap)) keep.push_back(wr);
    end
    writes = keep;
  endfunction

  function void write_model(mz_tb_rxd_read_t wr);
    if (wr.dfe) mz_model_rxd_write_dfe(pair, wr.tap, int'(wr.data));
    else mz_model_rxd_write_ffe(pair, wr.tap, int'(wr.data));
    writes_applied++;
  endfunction

  // Decision call of frame n, in slot 47 right after the receive call
  function void model_symbol(longint unsigned frame, bit ffe_on, bit snap_ffe, bit snap_dfe,
                             int rx_bits);
    int xf0, xf1, tap, value, beat, bits;
    bit given;
    mz_tb_rxd_read_t keep[$];
    mz_tb_rxd_item_t waiting[$];
    mz_tb_rxd_regs_t regs_now;
    if (!enabled) return;

    apply_early_writes(frame);
    mz_model_rxd_symbol(pair, int'(ffe_on), int'(snap_ffe), int'(snap_dfe), rx_bits, z, y, a, e,
                        xf0, xf1, theta, integ, rx_data);
    data_index = mz_model_rxd_data_index(pair);

    // Pulses of symbol n
    push_expected(RXD_STREAM_Z, z, 0, frame);
    push_expected(RXD_STREAM_DEC, longint'(y) | (longint'(a) << 24), e, frame);
    push_expected(RXD_STREAM_ERR, e, 0, frame);
    push_expected(RXD_STREAM_XF, xf0, xf1, frame);
    if (mz_model_rxd_pre_wr(pair, tap, value) != 0)
      push_expected(RXD_STREAM_PRE_WR, tap, value, frame);
    // The monitor update of frame n takes the growth of symbol n - 1
    growth_before_valid = growth_valid;
    growth_before = growth;
    growth_valid = mz_model_rxd_growth(pair, growth);
    if (growth_valid != 0) begin
      int acs, best;
      push_expected(RXD_STREAM_GROWTH, growth, 0, frame);
      mz_model_vit_ties(pair, acs, best);
      acs_ties += longint'(acs);
      if (best > 0) best_tie_symbols++;
      growth_sum += longint'(growth);
    end
    events = mz_model_rxd_events(pair);
    flags  = mz_model_rxd_export_status(pair);
    if ((events & RXD_EVENT_GOOD) != 0) export_good++;
    if ((events & RXD_EVENT_BAD) != 0) export_bad++;
    if (events != 0) begin
      push_expected(RXD_STREAM_EXPORT, events,
                    (events & RXD_EVENT_RATE) != 0 ? (mz_model_rxd_export_status(pair
                    ) >> 8) & 7 : 0, frame);
    end

    settle(frame);

    // Beat that entered or was dropped in slot 45 of this frame
    given = mz_model_rxd_beat(pair, beat, bits) != 0;
    if (given && beat_entered && !beat_dropped) push_expected(RXD_STREAM_BEAT, beat, bits, frame);
    if (given != beat_entered) begin
      tb_error($sformatf(
               "testbench: pair %0d frame %0d: the reference %s a beat in slot 45, the model %s",
               pair,
               frame,
               beat_entered ? "took" : "took no",
               given ? "gives one" : "gives none"
               ));
    end
    beat_entered = 0;
    beat_dropped = 0;

    // Phase word of this frame and the words that waited for it
    phase_of[frame] = PHASE_W'(theta >>> 16);
    if (phase_of.exists(frame - 2)) phase_of.delete(frame - 2);
    foreach (phase_seen[i]) begin
      longint unsigned from = phase_seen[i].slot >= RXD_PHASE_SLOT ? phase_seen[i].frame :
          phase_seen[i].frame - 1;
      if (phase_of.exists(from)) begin
        check_phase(PHASE_W'(phase_seen[i].value), phase_of[from], phase_seen[i].frame,
                    phase_seen[i].slot);
      end else begin
        waiting.push_back(phase_seen[i]);
      end
    end
    phase_seen = waiting;

    check_status(frame);

    // Register values of this frame; ACK_SENT is added by the transmitter side
    regs_now.theta = theta;
    regs_now.integ = integ;
    regs_now.flags = flags;
    regs_now.good  = export_good;
    regs_now.bad   = export_bad;
    regs_of[frame] = regs_now;
    if (regs_of.exists(frame - RXD_REG_FRAMES)) regs_of.delete(frame - RXD_REG_FRAMES);

    // Window reads and late writes of this frame in slot order, with the
    // export bus of slot 46 in its place; a read sees the writes of earlier slots
    for (int s = 0; s < TB_SLOTS; s++) begin
      foreach (reads[i]) begin
        if (reads[i].frame == frame && reads[i].slot == s) begin
          compare_read(reads[i].dfe, reads[i].tap, reads[i].frame, reads[i].slot, reads[i].data);
        end
      end
      if (s == RXD_EXPORT_SLOT) check_export(frame);
      foreach (writes[i])
      if (writes[i].frame == frame && writes[i].slot == s) write_model(writes[i]);
    end
    foreach (reads[i]) if (reads[i].frame > frame) keep.push_back(reads[i]);
    reads = keep;
    writes.delete();
  endfunction

  function void compare_read(bit dfe, int tap, longint unsigned frame, int slot, logic [31:0] data);
    logic [31:0] want = dfe ? 32'(mz_model_rxd_dfe(pair, tap)) : 32'(mz_model_rxd_ffe(pair, tap));
    reads_checked++;
    if (data !== want) begin
      tb_error($sformatf(
               "pair %0d: %s window read of tap %0d in frame %0d slot %0d returned 0x%08h, model 0x%08h",
               pair,
               dfe ? "DFE" : "FFE",
               tap,
               frame,
               slot,
               data,
               want
               ));
    end
  endfunction

  // Register value for a read in a slot of a frame from the frame records. A
  // read after last_slot sees its own frame's value, an earlier one that of
  // the frame before, and one in first_slot to last_slot either. Before the
  // first modelled frame it is the reset value.
  function bit reg_at(mz_tb_rxd_reg_e which, longint unsigned frame, int slot, int first_slot,
                      int last_slot, output logic [31:0] value, output logic [31:0] other);
    logic [31:0] now_value = '0;
    logic [31:0] previous = '0;
    if (regs_of.exists(frame)) now_value = reg_field(regs_of[frame], which);
    else return 0;
    if (regs_of.exists(frame - 1)) previous = reg_field(regs_of[frame-1], which);
    else if (frame != first_frame) return 0;
    value = slot > last_slot ? now_value : previous;
    other = slot >= first_slot && slot <= last_slot ? now_value : value;
    return 1;
  endfunction

  static function logic [31:0] reg_field(mz_tb_rxd_regs_t r, mz_tb_rxd_reg_e which);
    case (which)
      RXD_REG_PHASE: return 32'(r.theta);
      RXD_REG_INTEG: return 32'(r.integ);
      RXD_REG_FLAGS: return 32'(r.flags);
      RXD_REG_GOOD: return 32'(r.good);
      default: return 32'(r.bad);
    endcase
  endfunction

  // ACK_SENT at the end of a modelled frame
  function void set_ack_sent(longint unsigned frame);
    if (regs_of.exists(frame)) regs_of[frame].flags |= 1 << RXD_FLAG_ACK_SENT;
  endfunction

  function void check_status(longint unsigned frame);
    int flags = mz_model_rxd_export_status(pair);
    logic [31:0] index_want = rx_data != 0 ? 32'(data_index) + 1 : '0;
    if (status_valid) begin
      status_checked++;
      if (status_seen.rx_data !== 1'(rx_data) || status_seen.rx_data_index !== index_want) begin
        tb_error($sformatf(
                 "pair %0d frame %0d: rx_data %b index %0d in slot 40, model %0d and %0d",
                 pair,
                 frame,
                 status_seen.rx_data,
                 status_seen.rx_data_index,
                 rx_data,
                 index_want
                 ));
      end
    end
    if (flags_valid) begin
      if (flags_seen.hold_far !== 1'(flags) || flags_seen.far_ack !== 1'(flags >> 1) ||
          flags_seen.far_marker !== 1'(flags >> 2) || flags_seen.locked !== 1'(flags >> 4) ||
          flags_seen.deframer !== 2'(flags >> 5) ||
          ((flags & 1) != 0 && flags_seen.far_bits !== 3'(flags >> 8))) begin
        tb_error($sformatf(
                 "pair %0d frame %0d: export flags %p in slot 47, model EXPORT_STATUS 0x%03h",
                 pair,
                 frame,
                 flags_seen,
                 flags
                 ));
      end
    end
    status_valid = 0;
    flags_valid  = 0;
  endfunction

  function void check_export(longint unsigned frame);
    if (!export_valid) return;
    export_valid = 0;
    for (int k = 1; k <= DFE_TAPS; k++) begin
      if (int'(export_seen[k-1]) != mz_model_rxd_export_tap(pair, k)) begin
        tb_error($sformatf(
                 "pair %0d frame %0d: export bus tap %0d is %0d, model %0d",
                 pair,
                 frame,
                 k,
                 export_seen[k-1],
                 mz_model_rxd_export_tap(
                     pair, k
                 )
                 ));
        break;
      end
    end
  endfunction

  function void report();
    string line;
    if (!enabled) return;
    line = $sformatf("pair %0d decision side:", pair);
    foreach (compared[s]) line = {line, $sformatf(" %0d %s", compared[s], stream_name[s])};
    tb_info(line);
    tb_info($sformatf(
            "pair %0d: %0d phase words, %0d valid cycles and %0d status frames compared, %0d window reads checked and %0d skipped, %0d writes, %0d overruns",
            pair,
            phases_checked,
            valid_checked,
            status_checked,
            reads_checked,
            reads_skipped,
            writes_applied,
            overruns
            ));
    foreach (expect_q[s]) begin
      if (s == RXD_STREAM_BEAT && expect_q[s].size() > RXD_BACKLOG_LIMIT) begin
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
