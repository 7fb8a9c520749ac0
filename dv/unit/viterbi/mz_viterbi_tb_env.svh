// Viterbi decoder testbench environment

localparam int TB_SLOTS = 48;
localparam int TB_SYM_SLOT = 39;
localparam int TB_BEAT_SLOT = 45;
localparam int TB_RX_PAIR = 0;
localparam int TB_TX_PAIR = 1;
localparam int TB_RESET_CYCLES = 5;
localparam int TB_PROGRESS_SYMBOLS = 1000;

localparam int TB_MIN_BITS = 3;
localparam int TB_MAX_BITS = 6;
localparam int TB_RATES = TB_MAX_BITS - TB_MIN_BITS + 1;
localparam int TB_PAYLOAD_MASK = 6'h3F;
localparam int TB_LEVEL_SHIFT = 4;
localparam int TB_H_SHIFT = 14;
localparam int TB_Y_MAX = 2 ** 19 - 1;
localparam int TB_Y_MIN = -(2 ** 19);
localparam int TB_TURN = 2 ** 16;
localparam int TB_MAX_TURNS = 7;
localparam int TB_SATURATE_PER_MILLE = 3;
localparam int TB_PM_WRAP = 2 ** 17;

// The beat of symbol n comes with the traceback of symbol n + 47.
localparam int TB_DEPTH = 47;

// Noise peaks are in sixteenths of h. A beat is compared with its payload
// when every symbol from 16 before it to the one that releases it was coded
// with a peak of h / 2 or less, because the descrambler carries errors of
// the previous 23 bits forward.
localparam int TB_NOISE_UNIT = 16;
localparam int TB_CLEAN_PEAK = 8;
localparam int TB_CLEAN_BEFORE = 16;
localparam int TB_OFFSET_UNCLEAN = 64;

// Noise sweeps and random noise levels, in sixteenths of h
localparam int TB_NOISE_MAX = 128;
localparam int TB_SWEEP_STEP = 8;
localparam int TB_NOISE_BAND = 16;
localparam int TB_NOISE_BANDS = TB_NOISE_MAX / TB_NOISE_BAND;

// Start path of vit_start, from mz_viterbi_start_path.py: the subsets of the
// first 17 symbols of a path from state 5, sent on their points. Every path
// from state 0 then costs 14304, which is below the start metric of the other
// states, so the best metric after symbol 16 is 14304 at every rate. A decoder
// that starts the other states below 14304 shows a smaller best metric.
localparam int TB_START_SYMBOLS = 17;
localparam int TB_START_SUBSETS[TB_START_SYMBOLS] = '{
    1,
    1,
    0,
    2,
    1,
    3,
    3,
    0,
    2,
    1,
    1,
    1,
    1,
    0,
    1,
    0,
    1
};
localparam int TB_START_BEST = 14304;

typedef enum int {
  Y_CODED,
  Y_HOLD,
  Y_PAIR,
  Y_GRID,
  Y_UNIFORM
} y_mode_e;

typedef enum int {
  RATE_STREAM,
  RATE_CHANGING
} rate_mode_e;

typedef enum int {
  NOISE_LIST,
  NOISE_SWEEP,
  NOISE_RANDOM
} noise_mode_e;

// Expected beat, kept by the frame of its release
typedef struct {
  int stream;
  int index;
  int data;
  int bits;
  bit check_payload;
  int payload;
} beat_exp_t;

typedef struct {
  longint cycle;
  int stream;
  int index;
  int growth;
} growth_exp_t;

class mz_viterbi_tb_env;
  virtual mz_viterbi_tb_if vif;
  string test_name;

  // Results
  int errors;
  bit finished;
  int symbols_sent;
  int beats_checked;
  int beats_per_rate[TB_RATES];
  int payload_per_rate[TB_RATES];
  int growth_checked;
  int acs_ties;
  int best_tie_symbols;
  longint growth_sum;
  int clears;
  int clears_discarding;
  int beats_discarded;
  int growth_unsure;
  int rate_steps;
  int last_beat_bits;
  int short_streams;
  int offset_starts;
  bit role_first;
  bit offset_start;
  int masters;
  int slaves;
  longint growth_latency;
  int noise_symbols[int];
  int start_paths;
  int start_growth;
  int band_symbols[TB_NOISE_BANDS];
  int sweeps;

  // Generator
  longint unsigned rng;

  // Frame timer of the cycle being driven
  longint cycle;
  int frame;
  int slot;
  int reset_left;

  // Test settings
  int streams_total;
  int length_min;
  int length_max;
  rate_mode_e rate_mode;
  y_mode_e y_modes[$];
  noise_mode_e noise_mode;
  int noise_levels[$];
  int fixed_rate;
  int turn_per_mille;
  int clear_delay_max;
  int gap_min;
  int gap_max;
  int regime_min;
  int regime_max;
  bit start_path;

  // Stream in progress
  int streams_started;
  bit in_stream;
  bit symbol_frame;
  int stream_id;
  int length;
  int index;
  bit far_master;
  int rate_of[int];
  int payload_of[int];
  bit clean_of[int];

  // Clear of data mode
  bit clear_now;
  bit clear_on_pending;
  int clear_on_frame;
  int clear_on_slot;
  bit clear_off_pending;
  int clear_off_slot;
  int gap_left;
  int clear_slots_seen[TB_SLOTS];
  int drain_left;

  // Stimulus regimes
  y_mode_e y_mode;
  int y_left;
  int noise;
  int noise_left;
  int rate;
  int rate_left;
  int sweep_level;
  int hold_y;
  bit clamped;

  beat_exp_t beats[int];
  growth_exp_t growth_q[$];
  growth_exp_t growth_maybe[$];

  function new(virtual mz_viterbi_tb_if vif, string test_name, int unsigned seed);
    this.vif = vif;
    this.test_name = test_name;
    rng = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'hD1B5_4A32_D192_ED03;
    if (rng == 0) rng = 1;
    growth_latency = -1;
    last_beat_bits = -1;
    mz_model_init(4);
  endfunction

  // Random numbers
  function int unsigned rand32();
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    return 32'(((rng * 64'h2545_F491_4F6C_DD1D) >> 32));
  endfunction

  function int range(int low, int high);
    longint span = longint'(high) - longint'(low) + 1;
    return int'(longint'(low) + longint'(rand32()) % span);
  endfunction

  function bit chance(int per_mille);
    return range(0, 999) < per_mille;
  endfunction

  function void fail(string what);
    errors++;
    $error("[vit_tb] frame %0d slot %0d: %s", frame, slot, what);
  endfunction

  // Settings of each test
  function bit configure();
    streams_total = 8;
    length_min = 1200;
    length_max = 1800;
    rate_mode = RATE_STREAM;
    y_modes = '{Y_CODED};
    noise_mode = NOISE_LIST;
    noise_levels = '{0, 0, 1, 2, 4, 8, 12, 16, 24, 32, 64, 128};
    fixed_rate = 0;
    turn_per_mille = 900;
    clear_delay_max = 3;
    gap_min = 1;
    gap_max = 4;
    regime_min = 30;
    regime_max = 300;
    start_path = 0;
    case (test_name)
      "vit_random": begin
      end
      "vit_ties": begin
        length_min = 700;
        length_max = 1000;
        y_modes = '{Y_CODED, Y_HOLD, Y_PAIR, Y_GRID};
        noise_levels = '{0};
        regime_min = 10;
        regime_max = 60;
      end
      "vit_wrap": begin
        streams_total = 1;
        length_min = 16000;
        length_max = 16000;
        y_modes = '{Y_CODED, Y_UNIFORM};
        noise_levels = '{32, 64, 128};
        rate_mode = RATE_CHANGING;
        regime_min = 200;
        regime_max = 2000;
      end
      "vit_rate_change": begin
        streams_total = 4;
        length_min = 1000;
        length_max = 1500;
        rate_mode = RATE_CHANGING;
        noise_levels = '{0, 0, 1, 2, 4, 8, 8, 32};
      end
      "vit_noise_random": begin
        noise_mode = NOISE_RANDOM;
      end
      "vit_noise_b3", "vit_noise_b4", "vit_noise_b5", "vit_noise_b6": begin
        streams_total = 3;
        length_min = 2000;
        length_max = 3000;
        fixed_rate = test_name.substr(test_name.len() - 1, test_name.len() - 1).atoi();
        noise_mode = NOISE_SWEEP;
        regime_min = 40;
        regime_max = 80;
      end
      "vit_start": begin
        streams_total = 24;
        length_min = 60;
        length_max = 300;
        noise_levels = '{0, 0, 2, 8, 32};
        regime_min = 10;
        regime_max = 80;
        start_path = 1;
      end
      "vit_clear": begin
        streams_total = 60;
        length_min = 1;
        length_max = 150;
        clear_delay_max = 1;
        noise_levels = '{0, 2, 8, 32};
        regime_min = 5;
        regime_max = 50;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
        return 0;
      end
    endcase
    reset_left = TB_RESET_CYCLES;
    role_first = chance(500);
    clear_now = 1;
    gap_left = range(gap_min, gap_max);
    frame = -1;
    slot = TB_SLOTS - 1;
    return 1;
  endfunction

  function longint cycle_limit();
    return longint'(streams_total) * (length_max + clear_delay_max + gap_max + 4) * TB_SLOTS +
        20 * TB_SLOTS;
  endfunction

  // Drive the inputs of the next cycle, at the falling edge
  function void drive();
    if (reset_left > 0) begin
      reset_left--;
      vif.rst_ni  = 1'b0;
      vif.clear_i = 1'b1;
      vif.frame_i = '0;
      vif.sym_i   = '0;
      return;
    end
    vif.rst_ni = 1'b1;
    cycle++;
    slot++;
    if (slot == TB_SLOTS) begin
      slot = 0;
      frame++;
    end
    if (slot == 0) plan_frame();

    // Clear of data mode
    if (clear_on_pending && frame == clear_on_frame && slot == clear_on_slot) start_clear();
    if (clear_off_pending && slot == clear_off_slot) begin
      clear_off_pending = 0;
      clear_now = 0;
    end

    vif.frame_i.slot = slot_t'(slot);
    vif.frame_i.last = slot == TB_SLOTS - 1;
    vif.clear_i = clear_now;
    vif.far_master_i = far_master;

    // Symbol pulse, other values between pulses
    vif.sym_i.valid = 1'b0;
    vif.sym_i.first = rand32() & 1;
    vif.sym_i.bits = bits_t'(rand32());
    vif.sym_i.y = res_t'(rand32());
    if (symbol_frame && slot == TB_SYM_SLOT) send_symbol();

    // End once the last stream has been cleared and drained
    if (drain_left > 0) begin
      drain_left--;
      if (drain_left == 0) finished = 1;
    end
  endfunction

  // Start a stream or count the gap, at the start of each frame
  function void plan_frame();
    symbol_frame = in_stream;
    if (in_stream || clear_on_pending || !clear_now || streams_started == streams_total) return;
    if (gap_left > 0) begin
      gap_left--;
      return;
    end

    // New stream from this frame, clear released before its first symbol
    streams_started++;
    stream_id++;
    in_stream = 1;
    symbol_frame = 1;
    index = 0;
    length = range(length_min, length_max);
    if (length <= TB_DEPTH) short_streams++;
    if (fixed_rate != 0) far_master = role_first ^ ((stream_id - 1) % 2 == 1);
    else far_master = role_first ^ (((stream_id - 1) / TB_RATES) % 2 == 1);
    if (far_master) masters++;
    else slaves++;
    rate_of.delete();
    payload_of.delete();
    clean_of.delete();
    growth_maybe.delete();
    clear_off_pending = 1;
    clear_off_slot = range(0, TB_SYM_SLOT - 1);
    rate = fixed_rate != 0 ? fixed_rate : (stream_id - 1) % TB_RATES + TB_MIN_BITS;
    rate_left = 0;
    y_left = 0;
    noise_left = 0;

    // Restart the far end's coder
    mz_model_set_role(TB_TX_PAIR, far_master ? 0 : 1);
    tx_step(int'(ST_IDLE), rate, 0);

    // Start some streams with the far end's coder already running, so that
    // the paths from the other states win on their start metrics
    offset_start = chance(300);
    if (offset_start) begin
      offset_starts++;
      for (int k = range(1, 40); k > 0; k--) begin
        tx_step(int'(ST_DATA), rate, range(0, TB_PAYLOAD_MASK));
      end
    end
    $display("[vit_tb] stream %0d of %0d: %0d symbols from frame %0d, far end %s", stream_id,
             streams_total, length, frame, far_master ? "master" : "slave");
  endfunction

  // Plan the clear after the last symbol, never in the beat slot, each
  // allowed slot once before any twice
  function void end_stream();
    int delay = chance(250) ? 0 : range(1, clear_delay_max);
    int first_slot = delay == 0 ? TB_SYM_SLOT + 1 : 0;
    int least = -1;
    int choices[$];

    in_stream = 0;
    clear_on_pending = 1;
    clear_on_frame = frame + delay;
    for (int s = first_slot; s < TB_SLOTS; s++) begin
      if (s != TB_BEAT_SLOT && (least < 0 || clear_slots_seen[s] < least))
        least = clear_slots_seen[s];
    end
    for (int s = first_slot; s < TB_SLOTS; s++) begin
      if (s != TB_BEAT_SLOT && clear_slots_seen[s] == least) choices.push_back(s);
    end
    clear_on_slot = choices[range(0, choices.size()-1)];
    gap_left = range(gap_min, gap_max);
  endfunction

  // Discard what the clear cuts off
  function void start_clear();
    int dropped = 0;
    int frames[$];

    clear_on_pending = 0;
    clear_now = 1;
    clears++;
    clear_slots_seen[slot]++;
    foreach (beats[f]) if (f > frame || (f == frame && slot < TB_BEAT_SLOT)) frames.push_back(f);
    foreach (frames[i]) begin
      beats.delete(frames[i]);
      dropped++;
    end
    beats_discarded += dropped;
    if (dropped > 0) clears_discarding++;

    // A growth overdue by more than the latency seen so far is missing
    foreach (growth_q[i]) begin
      if (growth_latency >= 0 && cycle - growth_q[i].cycle > growth_latency)
        fail($sformatf(
             "growth of stream %0d symbol %0d missing before the clear",
             growth_q[i].stream,
             growth_q[i].index
             ));
      else growth_maybe.push_back(growth_q[i]);
    end
    growth_q.delete();
    mz_model_vit_reset(TB_RX_PAIR);
    if (streams_started == streams_total) drain_left = 3 * TB_SLOTS;
  endfunction

  function void tx_step(int state, int bits, int payload);
    int x;
    int dac[4];
    int tx_data;
    mz_model_tx_symbol(TB_TX_PAIR, state, bits, 0, 1, payload, 0, x, dac[0], dac[1], dac[2], dac[3],
                       tx_data);
  endfunction

  function void next_regimes();
    if (rate_mode == RATE_CHANGING) begin
      if (rate_left == 0) begin
        rate = range(TB_MIN_BITS, TB_MAX_BITS);
        rate_left = range(1, 5);
      end
      rate_left--;
    end
    if (y_left == 0) begin
      y_mode = y_modes[range(0, y_modes.size()-1)];
      y_left = range(regime_min, regime_max);
      hold_y = 0;
    end
    y_left--;
    if (noise_left == 0) begin
      next_noise();
      noise_left = range(regime_min, regime_max);
    end
    noise_left--;
  endfunction

  // Take the noise peak of the next regime from the list, the sweep or a
  // draw. A quarter of the draws stay low enough for payload checks.
  function void next_noise();
    case (noise_mode)
      NOISE_SWEEP: begin
        noise = sweep_level;
        sweep_level += TB_SWEEP_STEP;
        if (sweep_level > TB_NOISE_MAX) begin
          sweep_level = 0;
          sweeps++;
          $display("[vit_tb] noise sweep %0d done at %0d bits", sweeps, rate);
        end
      end
      NOISE_RANDOM: noise = chance(250) ? range(0, TB_CLEAN_PEAK) : range(0, TB_NOISE_MAX);
      default: noise = noise_levels[range(0, noise_levels.size()-1)];
    endcase
  endfunction

  function int noise_band(int peak);
    return peak < TB_NOISE_MAX ? peak / TB_NOISE_BAND : TB_NOISE_BANDS - 1;
  endfunction

  // Sum of four uniform draws, peak as given
  function int draw_noise(int peak);
    int quarter = peak / 4;
    int sum = 0;
    if (peak == 0) return 0;
    for (int i = 0; i < 4; i++) sum += range(-quarter, quarter);
    return sum;
  endfunction

  function int level_of(int level_index, int bits);
    return (2 * level_index + 1 - 2 ** (bits + 1)) * 2 ** (TB_H_SHIFT - bits);
  endfunction

  // Slicer input on the extended constellation, saturated to 20 bits. A few
  // symbols go eight turns out, so that y saturates.
  function int draw_y(int level, int bits);
    int h = 2 ** (TB_H_SHIFT - bits);
    int turns = chance(turn_per_mille) ? range(-TB_MAX_TURNS, TB_MAX_TURNS) : 0;
    longint y;

    if (chance(TB_SATURATE_PER_MILLE)) turns = chance(500) ? TB_MAX_TURNS + 1 : -TB_MAX_TURNS - 1;

    case (y_mode)
      Y_HOLD: begin
        if (hold_y == 0) hold_y = level_of(range(0, 3), bits) + range(0, 1) * h;
        y = hold_y;
      end
      Y_PAIR: y = level_of(2 * range(0, 1), bits);
      Y_GRID: y = range(-2, 2) * h;
      Y_UNIFORM: y = range(TB_Y_MIN, TB_Y_MAX);
      default: y = level + draw_noise(h * noise / TB_NOISE_UNIT);
    endcase
    if (y_mode != Y_UNIFORM) y += longint'(turns) * TB_TURN;
    clamped = y > TB_Y_MAX || y < TB_Y_MIN;
    if (y > TB_Y_MAX) y = TB_Y_MAX;
    if (y < TB_Y_MIN) y = TB_Y_MIN;
    return int'(y);
  endfunction

  // One receive DATA symbol into the decoder and the model
  function void send_symbol();
    int payload = range(0, TB_PAYLOAD_MASK);
    int level;
    int y;
    int beat_valid;
    int beat;
    int beat_bits;
    int growth;
    int ties;
    int best_ties;
    growth_exp_t g;

    next_regimes();
    if (y_mode == Y_CODED) begin
      noise_symbols[noise]++;
      band_symbols[noise_band(noise)]++;
    end
    tx_step(int'(ST_DATA), rate, payload);
    level = mz_model_tx_level(TB_TX_PAIR) <<< TB_LEVEL_SHIFT;
    y = draw_y(level, rate);
    if (start_path && index < TB_START_SYMBOLS) begin
      y = level_of(TB_START_SUBSETS[index], rate);
      clamped = 0;
    end
    rate_of[index] = rate;
    payload_of[index] = payload;
    clean_of[index] = y_mode == Y_CODED && noise <= TB_CLEAN_PEAK && !clamped &&
        !(offset_start && index < TB_OFFSET_UNCLEAN) &&
        !(start_path && index < TB_START_SYMBOLS + TB_OFFSET_UNCLEAN);

    mz_model_vit_symbol(TB_RX_PAIR, y, rate, index == 0, far_master, beat_valid, beat, beat_bits,
                        growth);
    mz_model_vit_ties(TB_RX_PAIR, ties, best_ties);
    acs_ties += ties;
    if (best_ties > 0) best_tie_symbols++;
    growth_sum += growth;

    // Best metric at the end of the start path, as the sum of the growths
    if (start_path && index < TB_START_SYMBOLS) begin
      if (index == 0) start_growth = 0;
      start_growth = (start_growth + growth) % TB_PM_WRAP;
      if (index == TB_START_SYMBOLS - 1) begin
        start_paths++;
        if (start_growth != TB_START_BEST)
          fail($sformatf(
               "stream %0d: the model's best metric after the start path is %0d, expected %0d",
               stream_id,
               start_growth,
               TB_START_BEST
               ));
      end
    end
    g = '{cycle: cycle, stream: stream_id, index: index, growth: growth};
    growth_q.push_back(g);
    if (index == 0) growth_maybe.delete();

    if (beat_valid) expect_beat(beat, beat_bits);
    else if (index >= TB_DEPTH) fail($sformatf("the model released no beat at symbol %0d", index));

    vif.sym_i.valid = 1'b1;
    vif.sym_i.first = index == 0;
    vif.sym_i.bits = bits_t'(rate);
    vif.sym_i.y = res_t'(y);

    index++;
    symbols_sent++;
    if (symbols_sent % TB_PROGRESS_SYMBOLS == 0)
      $display(
          "[vit_tb] %0d symbols sent, %0d beats and %0d growths checked, %0d errors",
          symbols_sent,
          beats_checked,
          growth_checked,
          errors
      );
    if (index == length) end_stream();
  endfunction

  // Expect the beat of symbol index - 47 in slot 45 of the next frame
  function void expect_beat(int data, int bits);
    beat_exp_t e;
    int n = index - TB_DEPTH;
    bit clean = 1;

    for (int k = n - TB_CLEAN_BEFORE; k <= index; k++) if (k >= 0 && !clean_of[k]) clean = 0;
    e = '{
        stream: stream_id,
        index: n,
        data: data,
        bits: bits,
        check_payload: clean,
        payload: payload_of[n] & (2 ** rate_of[n] - 1)
    };
    if (bits != rate_of[n])
      fail($sformatf("the model gave symbol %0d %0d bits, it was sent with %0d", n, bits, rate_of[n]
           ));
    if (clean && data != e.payload)
      fail($sformatf(
           "the model decoded symbol %0d as %02h, the payload was %02h", n, data, e.payload));
    beats[frame+1] = e;
  endfunction

  // Compare the outputs of the cycle that ends at this rising edge
  function void sample ();
    bit due;
    beat_exp_t e;

    if (reset_left > 0 || frame < 0 || finished) return;
    if ($isunknown(vif.beat_o.valid) || $isunknown(vif.growth_valid_o)) begin
      fail("beat or growth valid unknown");
      return;
    end

    // Beats only in slot 45, exactly where expected
    due = slot == TB_BEAT_SLOT && beats.exists(frame);
    if (due) e = beats[frame];
    if (vif.beat_o.valid) begin
      if (!due)
        fail($sformatf(
             "beat %02h (%0d bits) released, none expected", vif.beat_o.data, vif.beat_o.bits));
      else check_beat(e);
    end else if (due) begin
      fail($sformatf(
           "beat of stream %0d symbol %0d missing, expected %02h (%0d bits)",
           e.stream,
           e.index,
           e.data,
           e.bits
           ));
    end
    if (due) beats.delete(frame);

    if (vif.growth_valid_o) check_growth();
  endfunction

  function void check_beat(beat_exp_t e);
    int data = int'(vif.beat_o.data);
    int bits = int'(vif.beat_o.bits);

    if ($isunknown(vif.beat_o)) begin
      fail($sformatf("beat of symbol %0d has unknown bits", e.index));
      return;
    end
    beats_checked++;
    beats_per_rate[e.bits-TB_MIN_BITS]++;
    if (last_beat_bits >= 0 && bits != last_beat_bits) rate_steps++;
    last_beat_bits = bits;
    if (data != e.data || bits != e.bits)
      fail($sformatf(
           "stream %0d symbol %0d: beat %02h with %0d bits, expected %02h with %0d bits",
           e.stream,
           e.index,
           data,
           bits,
           e.data,
           e.bits
           ));
    if (e.check_payload) begin
      payload_per_rate[e.bits-TB_MIN_BITS]++;
      if (data != e.payload)
        fail($sformatf(
             "stream %0d symbol %0d: beat %02h, payload sent %02h",
             e.stream,
             e.index,
             data,
             e.payload
             ));
    end
  endfunction

  // Growths in symbol order; those cut by a clear may or may not come
  function void check_growth();
    growth_exp_t g;
    int value = int'(vif.growth_o);

    if (growth_maybe.size() > 0) begin
      g = growth_maybe.pop_front();
      growth_unsure++;
    end else if (growth_q.size() > 0) begin
      g = growth_q.pop_front();
      if (cycle - g.cycle > growth_latency) growth_latency = cycle - g.cycle;
    end else begin
      fail($sformatf("growth %0d with no symbol waiting", value));
      return;
    end
    growth_checked++;
    if ($isunknown(vif.growth_o))
      fail($sformatf("growth of stream %0d symbol %0d unknown", g.stream, g.index));
    else if (value != g.growth)
      fail($sformatf(
           "stream %0d symbol %0d: growth %0d, expected %0d", g.stream, g.index, value, g.growth));
  endfunction

  function void report();
    int model_errors = mz_model_error_count();
    int clear_slots = 0;
    string bands;

    foreach (clear_slots_seen[s]) if (clear_slots_seen[s] != 0) clear_slots++;
    $display(
        "[vit_tb] %0d symbols in %0d streams (%0d with no beat), far end master %0d, slave %0d",
        symbols_sent, streams_started, short_streams, masters, slaves);
    $display("[vit_tb] %0d streams started with the far end's coder running", offset_starts);
    if (start_path)
      $display(
          "[vit_tb] %0d streams started on the start path, best metric %0d after it",
          start_paths,
          TB_START_BEST
      );
    $display("[vit_tb] %0d beats checked, at 3 to 6 bits: %0d %0d %0d %0d", beats_checked,
             beats_per_rate[0], beats_per_rate[1], beats_per_rate[2], beats_per_rate[3]);
    $display("[vit_tb] beats also checked against the payload, at 3 to 6 bits: %0d %0d %0d %0d",
             payload_per_rate[0], payload_per_rate[1], payload_per_rate[2], payload_per_rate[3]);
    $display("[vit_tb] %0d growths checked (%0d around a clear), latency %0d cycles",
             growth_checked, growth_unsure, growth_latency);
    $display("[vit_tb] %0d tied add-compare-selects, %0d symbols with a tied best state", acs_ties,
             best_tie_symbols);
    $display("[vit_tb] best metric wrapped %0d times", growth_sum / TB_PM_WRAP);
    $display("[vit_tb] %0d bit count changes between beats", rate_steps);
    bands = "";
    foreach (band_symbols[i]) bands = {bands, $sformatf(" %0d", band_symbols[i])};
    $display("[vit_tb] coded symbols by noise peak, in bands of %0d sixteenths of h:%s",
             TB_NOISE_BAND, bands);
    $display("[vit_tb] %0d clears in %0d slots, %0d of them discarding %0d beats", clears,
             clear_slots, clears_discarding, beats_discarded);
    if (model_errors != 0) fail($sformatf("the model refused %0d calls", model_errors));
    if (beats_checked == 0 || growth_checked == 0) fail("nothing was compared");
    if (growth_q.size() != 0) fail($sformatf("%0d growths never came", growth_q.size()));
    if (beats.size() != 0) fail($sformatf("%0d beats never came", beats.size()));
    case (test_name)
      "vit_random": begin
        foreach (beats_per_rate[r]) begin
          if (beats_per_rate[r] < 2000)
            fail($sformatf("%0d beats at %0d bits, 2000 needed", beats_per_rate[r], r + TB_MIN_BITS
                 ));
          if (payload_per_rate[r] == 0)
            fail($sformatf("no payload check at %0d bits", r + TB_MIN_BITS));
        end
        if (masters == 0 || slaves == 0) fail("both far-end roles are needed");
      end
      "vit_ties": begin
        if (acs_ties < 1000) fail($sformatf("%0d tied add-compare-selects, 1000 needed", acs_ties));
        if (best_tie_symbols < 100)
          fail($sformatf("%0d symbols with a tied best state, 100 needed", best_tie_symbols));
      end
      "vit_wrap": begin
        if (growth_sum / TB_PM_WRAP < 40)
          fail($sformatf("best metric wrapped %0d times, 40 needed", growth_sum / TB_PM_WRAP));
      end
      "vit_rate_change": begin
        if (rate_steps < 500) fail($sformatf("%0d bit count changes, 500 needed", rate_steps));
        foreach (payload_per_rate[r])
        if (payload_per_rate[r] == 0)
          fail($sformatf("no payload check at %0d bits", r + TB_MIN_BITS));
      end
      "vit_noise_random": begin
        foreach (beats_per_rate[r]) begin
          if (beats_per_rate[r] < 2000)
            fail($sformatf("%0d beats at %0d bits, 2000 needed", beats_per_rate[r], r + TB_MIN_BITS
                 ));
        end
        foreach (payload_per_rate[r]) begin
          if (payload_per_rate[r] == 0)
            fail($sformatf("no payload check at %0d bits", r + TB_MIN_BITS));
        end
        foreach (band_symbols[i]) begin
          if (band_symbols[i] < 200)
            fail($sformatf(
                 "%0d symbols with a noise peak in band %0d, 200 needed", band_symbols[i], i));
        end
      end
      "vit_noise_b3", "vit_noise_b4", "vit_noise_b5", "vit_noise_b6": begin
        foreach (beats_per_rate[r]) begin
          if (r + TB_MIN_BITS == fixed_rate && beats_per_rate[r] < 5000)
            fail($sformatf("%0d beats at %0d bits, 5000 needed", beats_per_rate[r], fixed_rate));
          if (r + TB_MIN_BITS != fixed_rate && beats_per_rate[r] != 0)
            fail($sformatf("%0d beats at %0d bits, none sent", beats_per_rate[r], r + TB_MIN_BITS));
        end
        if (payload_per_rate[fixed_rate-TB_MIN_BITS] == 0)
          fail($sformatf("no payload check at %0d bits", fixed_rate));
        for (int level = 0; level <= TB_NOISE_MAX; level += TB_SWEEP_STEP) begin
          int swept = noise_symbols.exists(level) ? noise_symbols[level] : 0;
          if (swept < 2 * regime_min)
            fail($sformatf(
                 "noise peak %0d swept over %0d symbols, %0d needed", level, swept, 2 * regime_min
                 ));
        end
      end
      "vit_start": begin
        if (start_paths != streams_total)
          fail($sformatf("%0d of %0d streams ran the start path", start_paths, streams_total));
        if (masters == 0 || slaves == 0) fail("both far-end roles are needed");
      end
      "vit_clear": begin
        if (clears_discarding < 10)
          fail($sformatf("%0d clears discarded beats, 10 needed", clears_discarding));
        if (short_streams == 0) fail("no stream shorter than the traceback");
        if (clear_slots < 30) fail($sformatf("clears in %0d slots, 30 needed", clear_slots));
      end
      default: ;
    endcase
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s (%0d errors)", test_name, errors);
  endfunction
endclass
