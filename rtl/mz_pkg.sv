// Musanze-EC shared types and constants
package mz_pkg;

  // Frame
  localparam int unsigned SLOTS = 48;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned LAST_SLOT = SLOTS - 1;
  typedef logic [SLOT_W-1:0] slot_t;

  // Converter and symbol formats
  localparam int unsigned SYM_W = 12;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned BEAT_W = 6;
  localparam int unsigned BITS_W = 3;
  localparam int unsigned MIN_BITS = 3;
  localparam int unsigned MAX_BITS = 6;
  localparam int unsigned DAC_PER_SYM = 4;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_CNT_W = 4;
  localparam int unsigned OWED_W = 4;
  localparam int unsigned DAC_START_LEVEL = 4;
  localparam int unsigned ADC_START_LEVEL = 4;

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BITS_W-1:0] bits_t;

  // Fixed slots of the transmit path and converters
  localparam slot_t TX_BEAT_LAST_SLOT = slot_t'(31);
  localparam slot_t TX_MAP_SLOT = slot_t'(32);
  localparam slot_t SHP_PUSH_SLOT = slot_t'(28);
  localparam slot_t ADC_DRAIN1_SLOT = slot_t'(8);
  localparam slot_t ADC_DRAIN0_SLOT = slot_t'(20);

  // Precoder, export and shaper coefficients
  localparam int unsigned PRE_TAPS = 64;
  localparam int unsigned PRE_COEF_W = 16;
  localparam int unsigned PRE_FRAC = 13;
  localparam int unsigned SHP_PHASES = 4;
  localparam int unsigned SHP_TAPS_PER_PHASE = 24;
  localparam int unsigned SHP_TAPS = SHP_PHASES * SHP_TAPS_PER_PHASE;
  localparam int unsigned SHP_COEF_W = 16;
  localparam int unsigned SHP_SHIFT = 10;
  typedef logic signed [PRE_COEF_W-1:0] pre_coef_t;
  typedef logic signed [SHP_COEF_W-1:0] shp_coef_t;

  // Echo canceller
  localparam int unsigned EC_COEF_W = 26;
  localparam int unsigned EC_ACC_W = 40;
  localparam int unsigned EC_ROWS = 48;
  localparam int unsigned EC_ROWS_PER_PHASE = 24;

  // Role polynomials
  localparam int unsigned TRAIN_LFSR_W = 15;
  localparam int unsigned TRAIN_TAP_MASTER = 14;
  localparam int unsigned TRAIN_TAP_SLAVE = 11;
  localparam int unsigned SCR_W = 23;
  localparam int unsigned SCR_TAP_MASTER = 18;
  localparam int unsigned SCR_TAP_SLAVE = 5;
  localparam int unsigned TRELLIS_W = 4;

  // Export frame
  localparam logic [31:0] EXPORT_SYNC = 32'h1ACF_FC1D;
  localparam int unsigned EXPORT_SYNC_BITS = 32;
  localparam int unsigned EXPORT_HDR_BITS = 8;
  localparam int unsigned EXPORT_COEF_BITS = PRE_TAPS * PRE_COEF_W;
  localparam int unsigned EXPORT_CRC_BITS = 16;
  localparam logic [15:0] EXPORT_CRC_POLY = 16'h1021;
  localparam logic [15:0] EXPORT_CRC_INIT = 16'hFFFF;
  localparam int unsigned MARKER_BITS = 128;

  // Two-level symbols
  localparam sym_t SYM_PLUS_HALF = sym_t'(12'h400);
  localparam sym_t SYM_MINUS_HALF = sym_t'(12'hC00);

  // Pair states, encoded as in the MODE and STATUS registers
  typedef enum logic [3:0] {
    ST_IDLE         = 4'd0,
    ST_SILENCE      = 4'd1,
    ST_ECHO_TRAIN   = 4'd2,
    ST_FAR_TRAIN    = 4'd3,
    ST_DUPLEX_TRAIN = 4'd4,
    ST_DFE_EXPORT   = 4'd5,
    ST_SWITCHOVER   = 4'd6,
    ST_DATA         = 4'd7,
    ST_FAIL         = 4'd8
  } pair_state_e;

  typedef enum logic {
    ROLE_MASTER = 1'b0,
    ROLE_SLAVE  = 1'b1
  } role_e;

  // Frame timer to every unit
  typedef struct packed {
    slot_t slot;
    logic  last;
  } frame_t;

  // Control unit to one pair
  typedef struct packed {
    pair_state_e state;
    role_e       role;
    bits_t       tx_bits;
    bits_t       rx_bits;
    logic        in_reset;
    // The pair is in reset in the next cycle. It follows a RESET write
    // within the cycle, so it may only clear flops.
    logic        in_reset_next;
    logic        shp_swap_req;
    logic        pre_load_req;
    logic        export_load;
    logic        export_ack;
    // The transmitter forms a DATA symbol in the next frame, valid in slot 47
    logic        tx_data_next;
  } pair_ctl_t;

  // One-cycle event pulses from a pair
  typedef struct packed {
    logic adc_over;
    logic adc_under;
    logic dac_under;
    logic tx_underrun;
    logic rx_overrun;
    logic saturation;
    logic ack_sent;
  } pair_event_t;

  // Transmitter state seen by the control unit
  typedef struct packed {
    logic        tx_data;
    logic [31:0] tx_data_index;
    logic        pre_load_pending;
    logic        export_busy;
  } tx_status_t;

  // Shaper state seen by the control unit
  typedef struct packed {
    logic bank;
    logic swap_pending;
  } shp_status_t;

  // Converter FIFO state seen by the control unit
  typedef struct packed {
    logic dac_started;
    logic adc_started;
  } fifo_status_t;

  // Transmitter to shaper, echo canceller and NLMS, current for one frame
  typedef struct packed {
    sym_t x;
    logic on;
  } tx_sym_t;

  // Shaper to DAC FIFO
  typedef struct packed {
    logic    valid;
    sample_t sample;
  } dac_wr_t;

  // ADC FIFO to receiver
  typedef struct packed {
    logic    valid;
    logic    phase;
    sample_t sample;
  } adc_rd_t;

  // Receive, echo and step formats
  localparam int unsigned RES_W = 20;
  localparam int unsigned ERR_W = 16;
  localparam int unsigned XF_W = 16;
  localparam int unsigned DELTA_W = 24;
  localparam int unsigned MU_W = 16;
  localparam int unsigned EPS_W = 16;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned GAIN_W = 28;
  localparam int unsigned GEARS = 4;
  localparam int unsigned GEAR_LEN_W = 20;
  localparam int unsigned LEAK_W = 4;
  localparam int unsigned RX_GAIN_W = 16;
  localparam int unsigned DC_SHIFT_W = 5;
  localparam int unsigned TX_ON_W = 9;
  localparam int unsigned PASS_COUNT_W = 10;
  typedef logic signed [RES_W-1:0] res_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [XF_W-1:0] xf_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // Echo canceller to receiver, one pulse per estimate
  typedef struct packed {
    logic valid;
    logic phase;
    res_t echo;
  } ec_echo_t;

  // Receiver front end to step control and monitors
  typedef struct packed {
    logic valid;
    logic phase;
    res_t residual;
    res_t dg;
  } rx_residual_t;

  // Decision unit to step control, slicer error of symbol n
  typedef struct packed {
    logic valid;
    err_t e;
  } tcs_err_t;

  // Equalizer to echo canceller, filtered symbols of symbol n
  typedef struct packed {
    logic valid;
    xf_t  xf0;
    xf_t  xf1;
  } rx_xf_t;

  // Echo canceller to step control, the filtered symbols that the pass of
  // frame n shifts in, xf_0(n-1) and xf_1(n-2)
  typedef struct packed {
    xf_t xf0;
    xf_t xf1;
  } ec_xf_t;

  // Step control to echo canceller; update and decision hold for the pass
  // that the phase-0 load starts
  typedef struct packed {
    logic   load0;
    logic   load1;
    delta_t delta;
    logic   update;
    logic   decision;
  } nlms_ec_step_t;

  // Echo canceller work counts, one pulse per completed pass
  typedef struct packed {
    logic                    valid;
    logic [PASS_COUNT_W-1:0] products;
    logic [PASS_COUNT_W-1:0] updates;
    logic [1:0]              acc_sat;
    logic [PASS_COUNT_W-1:0] coef_sat;
  } ec_count_t;

  // Step control state seen by the control unit
  typedef struct packed {
    logic [1:0]         gear;
    logic               decision;
    logic               updating;
    logic [TX_ON_W-1:0] tx_on;
    logic [POWER_W-1:0] power;
    logic [GAIN_W-1:0]  gain;
  } nlms_status_t;

  // Control unit to echo canceller, step control and receiver front end
  typedef struct packed {
    logic                             freeze;
    logic                             guard;
    logic                             snap_ec;
    logic [LEAK_W-1:0]                leak_shift;
    logic [EPS_W-1:0]                 eps;
    logic [MU_W-1:0]                  mu_track;
    logic [GEARS-1:0][MU_W-1:0]       mu_gear;
    logic [GEARS-2:0][GEAR_LEN_W-1:0] gear_len;
    logic [RX_GAIN_W-1:0]             rx_gain;
    logic [DC_SHIFT_W-1:0]            dc_shift;
  } adapt_cfg_t;

  // Decision unit slicer to trellis decoder, one pulse per receive DATA symbol
  localparam int unsigned PM_GROWTH_W = 13;
  typedef struct packed {
    logic  valid;
    logic  first;
    bits_t bits;
    res_t  y;
  } vit_sym_t;

  // Decoded payload beat with its bit count
  typedef struct packed {
    logic  valid;
    beat_t data;
    bits_t bits;
  } rx_beat_t;

  // Equalizer, feedback equalizer and timing loop formats
  localparam int unsigned FFE_TAPS = 32;
  localparam int unsigned FFE_TAP_W = 5;
  localparam int unsigned FFE_COEF_W = 24;
  localparam int unsigned DFE_TAPS = PRE_TAPS;
  localparam int unsigned DFE_COEF_W = 24;
  localparam int unsigned PRE_TAP_W = 6;
  localparam int unsigned MU_SHIFT_W = 5;
  localparam int unsigned LOOP_GAIN_W = 5;
  localparam int unsigned THETA_W = 32;
  localparam int unsigned DATA_INDEX_W = 32;
  typedef logic signed [FFE_COEF_W-1:0] ffe_coef_t;
  typedef logic signed [DFE_COEF_W-1:0] dfe_coef_t;
  typedef logic [DATA_INDEX_W-1:0] data_index_t;

  // Equalizer to decision unit, z(n) of symbol n
  typedef struct packed {
    logic valid;
    res_t z;
  } rx_z_t;

  // Decision unit to equalizer and timing loop, slicer result of symbol n
  typedef struct packed {
    logic valid;
    res_t y;
    res_t a;
    err_t e;
  } tcs_dec_t;

  // Control unit to equalizer, timing loop and feedback equalizer
  typedef struct packed {
    logic [FFE_TAP_W-1:0]   ffe_ref_tap;
    ffe_coef_t              ffe_ref_value;
    logic [MU_SHIFT_W-1:0]  ffe_mu_shift;
    logic                   ffe_on;
    logic                   snap_ffe;
    logic [MU_SHIFT_W-1:0]  dfe_mu_shift;
    logic                   snap_dfe;
    logic [LOOP_GAIN_W-1:0] kp;
    logic [LOOP_GAIN_W-1:0] ki;
    logic                   i_en;
  } rx_cfg_t;

  // Timing loop state seen by the control unit
  typedef struct packed {
    logic [THETA_W-1:0] theta;
    logic [THETA_W-1:0] integ;
  } rx_status_t;

  // Export receiver to precoder staging bank, tap index k - 1
  typedef struct packed {
    logic                 valid;
    logic [PRE_TAP_W-1:0] tap;
    pre_coef_t            coef;
  } pre_wr_t;

  // Decision unit state seen by the control unit
  typedef struct packed {
    logic        rx_data;
    data_index_t rx_data_index;
    logic        hold_far;
    logic        far_ack;
    logic        far_marker;
    logic        locked;
    logic [1:0]  deframer;
    bits_t       far_bits;
  } tcs_status_t;

  // One-cycle events of the decision unit
  typedef struct packed {
    logic                   export_good;
    logic                   export_bad;
    logic                   rate_load;
    logic                   growth_valid;
    logic [PM_GROWTH_W-1:0] growth;
  } tcs_event_t;

  // Coefficient access bus, control unit to the units of one pair
  localparam int unsigned COEF_INDEX_W = 10;
  localparam int unsigned DATA_W = 32;

  typedef enum logic [2:0] {
    CS_PRE_STAGE  = 3'd0,
    CS_PRE_ACTIVE = 3'd1,
    CS_EXPORT     = 3'd2,
    CS_DFE        = 3'd3,
    CS_FFE        = 3'd4,
    CS_SHP0       = 3'd5,
    CS_SHP1       = 3'd6,
    CS_EC         = 3'd7
  } coef_space_e;

  // A request is held until its response shows done, which may be in the
  // same cycle. A write takes effect at the edge that ends the done cycle.
  typedef struct packed {
    logic                    valid;
    logic                    write;
    coef_space_e             space;
    logic [COEF_INDEX_W-1:0] index;
    logic [DATA_W-1:0]       wdata;
  } coef_req_t;

  typedef struct packed {
    logic              done;
    logic              err;
    logic [DATA_W-1:0] rdata;
  } coef_rsp_t;

  // Rounding and saturation, on values sign-extended to ARITH_W bits
  localparam int unsigned ARITH_W = 64;
  typedef logic signed [ARITH_W-1:0] arith_t;

  // Round half up at bit shift. The half is added in the width of the
  // unit's own sum, so that a sum past its top wraps as the unit's adder
  // does and the result is the same for every register value.
  function automatic arith_t round_half_up(arith_t value, int unsigned width, int unsigned shift);
    arith_t sum;
    sum = value + (arith_t'(1) <<< (shift - 1));
    sum = (sum <<< (ARITH_W - width)) >>> (ARITH_W - width);
    return sum >>> shift;
  endfunction

  // Check that a value fits in width bits
  function automatic logic in_range(arith_t value, int unsigned width);
    arith_t limit;
    limit = arith_t'(1) <<< (width - 1);
    return (value < limit) && (value >= -limit);
  endfunction

  // Clamp to the range of width bits
  function automatic arith_t saturate(arith_t value, int unsigned width);
    arith_t limit;
    arith_t result;
    limit = arith_t'(1) <<< (width - 1);
    if (value >= limit) begin
      result = limit - arith_t'(1);
    end else if (value < -limit) begin
      result = -limit;
    end else begin
      result = value;
    end
    return result;
  endfunction

  // Round half up at bit shift, then saturate to out_width bits
  function automatic arith_t round_sat(arith_t value, int unsigned width, int unsigned shift,
                                       int unsigned out_width);
    return saturate(round_half_up(value, width, shift), out_width);
  endfunction

endpackage
