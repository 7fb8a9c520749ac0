// Control unit types and register map
package mz_ctl_pkg;

  import mz_pkg::*;

  // APB port
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_STRB_W = 4;
  localparam int unsigned APB_PROT_W = 3;
  localparam int unsigned BYTE_OFFSET_W = 2;
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;
  typedef logic [APB_STRB_W-1:0] strb_t;

  // Global registers in window 0, pair p in window p + 1
  localparam int unsigned WINDOW_W = 13;
  localparam int unsigned WINDOW_SEL_W = APB_ADDR_W - WINDOW_W;
  typedef logic [WINDOW_W-1:0] offset_t;
  typedef logic [WINDOW_SEL_W-1:0] window_sel_t;

  // Register request from the APB slave
  typedef struct packed {
    logic  valid;
    logic  write;
    addr_t addr;
    word_t wdata;
  } reg_req_t;

  // Register request to one pair
  typedef struct packed {
    logic    valid;
    logic    write;
    offset_t offset;
    word_t   wdata;
  } pair_req_t;

  // Response, ready may stay low while a coefficient access waits
  typedef struct packed {
    logic  ready;
    logic  err;
    word_t rdata;
  } reg_rsp_t;

  // Global register offsets
  localparam offset_t OFS_ID = 13'h000;
  localparam offset_t OFS_VERSION = 13'h004;
  localparam offset_t OFS_CHIP_CTRL = 13'h008;
  localparam offset_t OFS_CHIP_STATUS = 13'h00C;
  localparam offset_t OFS_FRAME_COUNT = 13'h010;
  localparam offset_t OFS_IRQ_SUMMARY = 13'h014;
  localparam offset_t OFS_PAIRS = 13'h018;

  localparam word_t ID_VALUE = 32'h4D5A_4543;
  localparam word_t VERSION_VALUE = 32'h0001_0000;

  // CHIP_CTRL, CHIP_STATUS and PAIRS fields
  localparam int unsigned REF_PAIR_W = 2;
  localparam int unsigned REF_PAIRS = 2 ** REF_PAIR_W;
  typedef logic [REF_PAIR_W-1:0] ref_pair_t;
  localparam int unsigned CHIP_CTRL_ROLE_BIT = 0;
  localparam int unsigned CHIP_CTRL_REF_PAIR_LSB = 1;
  localparam int unsigned CHIP_CTRL_REF_AUTO_BIT = 3;
  localparam int unsigned CHIP_STATUS_REF_LSB = 0;
  localparam int unsigned CHIP_STATUS_HOLD_BIT = 2;
  localparam int unsigned PAIRS_NUM_LSB = 0;
  localparam int unsigned PAIRS_NUM_W = 4;
  localparam int unsigned PAIRS_LANES_LSB = 8;
  localparam int unsigned PAIRS_LANES_W = 5;

  // Pair register offsets
  localparam offset_t OFS_MODE = 13'h000;
  localparam offset_t OFS_RATE = 13'h004;
  localparam offset_t OFS_PAIR_CMD = 13'h008;
  localparam offset_t OFS_COMMIT_INDEX = 13'h00C;
  localparam offset_t OFS_STATUS = 13'h010;
  localparam offset_t OFS_IRQ_STATUS = 13'h014;
  localparam offset_t OFS_IRQ_ENABLE = 13'h018;
  localparam offset_t OFS_TX_DATA_INDEX = 13'h01C;
  localparam offset_t OFS_RX_DATA_INDEX = 13'h020;
  localparam offset_t OFS_CNT_TX_UNDERRUN = 13'h040;
  localparam offset_t OFS_CNT_RX_OVERRUN = 13'h044;
  localparam offset_t OFS_CNT_DAC_UNDER = 13'h048;
  localparam offset_t OFS_CNT_ADC_OVER = 13'h04C;
  localparam offset_t OFS_CNT_ADC_UNDER = 13'h050;

  // Adaptive unit register offsets
  localparam offset_t OFS_CNT_EC_ACC_SAT = 13'h058;
  localparam offset_t OFS_CNT_EC_COEF_SAT = 13'h05C;
  localparam offset_t OFS_EC_PROD_LAST = 13'h06C;
  localparam offset_t OFS_EC_UPD_LAST = 13'h070;
  localparam offset_t OFS_EC_PROD_TOTAL = 13'h074;
  localparam offset_t OFS_EC_UPD_TOTAL = 13'h078;
  localparam offset_t OFS_EC_STATUS = 13'h084;
  localparam offset_t OFS_EC_CTRL = 13'h104;
  localparam offset_t OFS_NLMS_LEAK = 13'h108;
  localparam offset_t OFS_NLMS_EPS = 13'h10C;
  localparam offset_t OFS_NLMS_MU_TRACK = 13'h110;
  localparam offset_t OFS_NLMS_MU_GEAR0 = 13'h114;
  localparam offset_t OFS_NLMS_GEAR_LEN0 = 13'h124;
  localparam offset_t OFS_NLMS_P = 13'h130;
  localparam offset_t OFS_NLMS_G = 13'h134;
  localparam offset_t OFS_RX_GAIN = 13'h140;
  localparam offset_t OFS_RX_DC = 13'h144;
  localparam int unsigned WORD_BYTES = 4;

  // Sequencer, snapshot, receiver and monitor register offsets
  localparam offset_t OFS_SEQ_CTRL = 13'h02C;
  localparam offset_t OFS_SNAP_SEL = 13'h030;
  localparam offset_t OFS_SEQ_STATUS = 13'h034;
  localparam offset_t OFS_SEQ_COUNT = 13'h038;
  localparam offset_t OFS_CNT_EXPORT_GOOD = 13'h060;
  localparam offset_t OFS_CNT_EXPORT_BAD = 13'h064;
  localparam offset_t OFS_CNT_SIGNAL_LOST = 13'h068;
  localparam offset_t OFS_EXPORT_STATUS = 13'h080;
  localparam offset_t OFS_RX_FFE_CTRL = 13'h148;
  localparam offset_t OFS_RX_FFE_REF = 13'h14C;
  localparam offset_t OFS_RX_DFE_CTRL = 13'h150;
  localparam offset_t OFS_RX_TIMING = 13'h154;
  localparam offset_t OFS_RX_PHASE = 13'h158;
  localparam offset_t OFS_RX_TIMING_INT = 13'h15C;
  localparam offset_t OFS_MON_CTRL = 13'h180;
  localparam offset_t OFS_MON_PWR_D = 13'h184;
  localparam offset_t OFS_MON_PWR_R = 13'h188;
  localparam offset_t OFS_MON_PWR_E = 13'h18C;
  localparam offset_t OFS_MON_PWR_ED = 13'h190;
  localparam offset_t OFS_MON_PM_GROWTH = 13'h194;
  localparam offset_t OFS_SEQ_QUIET = 13'h1C0;
  localparam offset_t OFS_SEQ_SEG2 = 13'h1C4;
  localparam offset_t OFS_SEQ_GUARD = 13'h1D4;
  localparam offset_t OFS_SEQ_EXPORT_TIMEOUT = 13'h1D8;
  localparam offset_t OFS_SEQ_SILENCE_TIMEOUT = 13'h1DC;
  localparam offset_t OFS_SEQ_ED_LEVEL = 13'h1E0;
  localparam offset_t OFS_SEQ_ERLE_MIN = 13'h1E4;
  localparam offset_t OFS_SEQ_MSE_MAX = 13'h1E8;
  localparam offset_t OFS_SEQ_LOS_METRIC = 13'h1EC;
  localparam offset_t OFS_SEQ_LOS_COUNT = 13'h1F0;

  // MODE and RATE fields
  localparam int unsigned STATE_W = 4;
  localparam int unsigned MODE_MANUAL_BIT = 0;
  localparam int unsigned MODE_STATE_LSB = 4;
  localparam int unsigned RATE_TX_LSB = 0;
  localparam int unsigned RATE_RX_LSB = 8;
  localparam bits_t BITS_RESET = bits_t'(MAX_BITS);

  // PAIR_CMD bits
  localparam int unsigned CMD_W = 8;
  localparam int unsigned CMD_COMMIT = 0;
  localparam int unsigned CMD_COMMIT_AT_INDEX = 1;
  localparam int unsigned CMD_SHP_SWAP = 2;
  localparam int unsigned CMD_PRE_LOAD = 3;
  localparam int unsigned CMD_CLEAR_COUNTERS = 4;
  localparam int unsigned CMD_RESET = 5;
  localparam int unsigned CMD_SNAP_REQ = 6;
  localparam int unsigned CMD_SNAP_RELEASE = 7;
  typedef logic [CMD_W-1:0] cmd_t;
  typedef logic [$clog2(MARKER_BITS + 1)-1:0] marker_count_t;
  localparam cmd_t CMD_RESET_ONLY = cmd_t'(1) << CMD_RESET;
  localparam cmd_t CMD_IN_RESET_ALLOWED = CMD_RESET_ONLY | (cmd_t'(1) << CMD_CLEAR_COUNTERS);

  // STATUS fields
  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_TX_BITS_LSB = 4;
  localparam int unsigned STATUS_RX_BITS_LSB = 8;
  localparam int unsigned STATUS_SHP_BANK_BIT = 12;
  localparam int unsigned STATUS_IN_RESET_BIT = 13;
  localparam int unsigned STATUS_SNAP_IN_FORCE_BIT = 14;
  localparam int unsigned STATUS_DAC_STARTED_BIT = 15;
  localparam int unsigned STATUS_ADC_STARTED_BIT = 16;
  localparam int unsigned STATUS_TX_DATA_BIT = 17;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned IRQ_ADC_OVER = 0;
  localparam int unsigned IRQ_ADC_UNDER = 1;
  localparam int unsigned IRQ_DAC_UNDER = 2;
  localparam int unsigned IRQ_TX_UNDERRUN = 3;
  localparam int unsigned IRQ_RX_OVERRUN = 4;
  localparam int unsigned IRQ_FAIL = 5;
  localparam int unsigned IRQ_SIGNAL_LOST = 6;
  localparam int unsigned IRQ_STATE_CHANGE = 7;
  localparam int unsigned IRQ_SATURATION = 8;
  typedef logic [IRQ_W-1:0] irq_t;

  // Counters, in register order from CNT_TX_UNDERRUN
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned COUNTERS = 5;
  localparam int unsigned COUNT_TX_UNDERRUN = 0;
  localparam int unsigned COUNT_RX_OVERRUN = 1;
  localparam int unsigned COUNT_DAC_UNDER = 2;
  localparam int unsigned COUNT_ADC_OVER = 3;
  localparam int unsigned COUNT_ADC_UNDER = 4;
  typedef logic [COUNT_W-1:0] count_t;

  // Echo canceller counters, in register order
  localparam int unsigned EC_COUNTERS = 6;
  localparam int unsigned EC_COUNT_ACC_SAT = 0;
  localparam int unsigned EC_COUNT_COEF_SAT = 1;
  localparam int unsigned EC_COUNT_PROD_LAST = 2;
  localparam int unsigned EC_COUNT_UPD_LAST = 3;
  localparam int unsigned EC_COUNT_PROD_TOTAL = 4;
  localparam int unsigned EC_COUNT_UPD_TOTAL = 5;

  // EC_CTRL and EC_STATUS fields
  localparam int unsigned EC_CTRL_FREEZE_BIT = 0;
  localparam int unsigned EC_STATUS_GEAR_LSB = 0;
  localparam int unsigned EC_STATUS_GEAR_W = 2;
  localparam int unsigned EC_STATUS_DECISION_BIT = 2;
  localparam int unsigned EC_STATUS_UPDATING_BIT = 3;
  localparam int unsigned EC_STATUS_TX_ON_LSB = 16;

  // Step control and receiver fields, ranges and reset values
  localparam int unsigned NLMS_LEAK_LSB = 0;
  localparam int unsigned NLMS_LEAK_MIN = 6;
  localparam int unsigned NLMS_LEAK_MAX = 8;
  localparam int unsigned NLMS_LEAK_RESET = 8;
  localparam int unsigned NLMS_EPS_MIN = 1;
  localparam int unsigned NLMS_EPS_RESET = 16;
  localparam int unsigned NLMS_MU_TRACK_RESET = 683;
  localparam logic [GEARS-1:0][MU_W-1:0] NLMS_MU_GEAR_RESET = {
    16'd5461, 16'd10923, 16'd21845, 16'd43690
  };
  localparam logic [GEARS-2:0][GEAR_LEN_W-1:0] NLMS_GEAR_LEN_RESET = {20'd8192, 20'd4096, 20'd4096};
  localparam int unsigned RX_GAIN_RESET = 'h2000;
  localparam int unsigned RX_DC_SHIFT_LSB = 0;
  localparam int unsigned RX_DC_SHIFT_MIN = 8;
  localparam int unsigned RX_DC_SHIFT_MAX = 24;
  localparam int unsigned RX_DC_SHIFT_RESET = 16;

  // SEQ_CTRL, SNAP_SEL, SEQ_STATUS and EXPORT_STATUS fields
  localparam int unsigned SEQ_CTRL_ENABLE_BIT = 0;
  localparam int unsigned SNAP_SETS = 3;
  localparam int unsigned SNAP_EC_BIT = 0;
  localparam int unsigned SNAP_FFE_BIT = 1;
  localparam int unsigned SNAP_DFE_BIT = 2;
  typedef logic [SNAP_SETS-1:0] snap_sel_t;
  localparam int unsigned SEGMENT_W = 4;
  localparam int unsigned CAUSE_W = 3;
  localparam int unsigned SEQ_STATUS_SEGMENT_LSB = 0;
  localparam int unsigned SEQ_STATUS_ONSET_WAIT_BIT = 4;
  localparam int unsigned SEQ_STATUS_ENERGY_BIT = 5;
  localparam int unsigned SEQ_STATUS_GUARD_BIT = 6;
  localparam int unsigned SEQ_STATUS_RX_DATA_BIT = 7;
  localparam int unsigned SEQ_STATUS_FAIL_CAUSE_LSB = 8;
  localparam int unsigned SEQ_STATUS_FFE_ON_BIT = 11;
  localparam int unsigned EXPORT_HOLD_FAR_BIT = 0;
  localparam int unsigned EXPORT_FAR_ACK_BIT = 1;
  localparam int unsigned EXPORT_FAR_MARKER_BIT = 2;
  localparam int unsigned EXPORT_ACK_SENT_BIT = 3;
  localparam int unsigned EXPORT_LOCKED_BIT = 4;
  localparam int unsigned EXPORT_DEFRAMER_LSB = 5;
  localparam int unsigned EXPORT_DEFRAMER_W = 2;
  localparam int unsigned EXPORT_FAR_BITS_LSB = 8;

  // Segments of the startup table, 0 outside the sequence
  typedef enum logic [SEGMENT_W-1:0] {
    SEG_NONE    = 4'd0,
    SEG_SILENCE = 4'd1,
    SEG_TRAIN2  = 4'd2,
    SEG_TRAIN3  = 4'd3,
    SEG_TRAIN4  = 4'd4,
    SEG_DUPLEX  = 4'd5,
    SEG_EXPORT  = 4'd6,
    SEG_DATA    = 4'd7
  } segment_e;

  // SEQ_STATUS.FAIL_CAUSE
  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_NONE    = 3'd0,
    CAUSE_SILENCE = 3'd1,
    CAUSE_ERLE    = 3'd2,
    CAUSE_MSE     = 3'd3,
    CAUSE_EXPORT  = 3'd4
  } fail_cause_e;

  // Receiver, sequencer and monitor fields, ranges and reset values
  localparam int unsigned SEQ_LEN_W = 20;
  localparam int unsigned SEQ_GUARD_W = 16;
  localparam int unsigned SEQ_LOS_COUNT_W = 16;
  localparam int unsigned ERLE_MIN_W = 20;
  localparam int unsigned GROWTH_AVG_W = 24;
  localparam int unsigned FFE_START_W = 16;
  localparam int unsigned MON_SHIFT_W = 5;
  typedef logic [SEQ_LEN_W-1:0] seq_len_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [GROWTH_AVG_W-1:0] growth_avg_t;

  localparam int unsigned RX_FFE_REF_TAP_LSB = 0;
  localparam int unsigned RX_FFE_MU_LSB = 8;
  localparam int unsigned RX_FFE_START_LSB = 16;
  localparam int unsigned RX_FFE_MU_MIN = 2;
  localparam int unsigned RX_FFE_MU_MAX = 24;
  localparam int unsigned RX_FFE_REF_TAP_RESET = 10;
  localparam int unsigned RX_FFE_MU_RESET = 10;
  localparam int unsigned RX_FFE_START_RESET = 4096;
  localparam int unsigned RX_FFE_REF_RESET = 'h04_0000;
  localparam int unsigned RX_DFE_MU_LSB = 0;
  localparam int unsigned RX_DFE_MU_MIN = 6;
  localparam int unsigned RX_DFE_MU_MAX = 20;
  localparam int unsigned RX_DFE_MU_RESET = 10;
  localparam int unsigned RX_TIMING_KP_LSB = 0;
  localparam int unsigned RX_TIMING_KI_LSB = 8;
  localparam int unsigned RX_TIMING_I_EN_BIT = 16;
  localparam int unsigned RX_LOOP_GAIN_MAX = 16;
  localparam int unsigned RX_TIMING_KP_RESET = 12;
  localparam int unsigned RX_TIMING_KI_RESET = 4;
  localparam int unsigned MON_SHIFT_LSB = 0;
  localparam int unsigned MON_ED_SHIFT_LSB = 8;
  localparam int unsigned MON_SHIFT_MIN = 4;
  localparam int unsigned MON_SHIFT_MAX = 16;
  localparam int unsigned MON_SHIFT_RESET = 10;
  localparam int unsigned MON_ED_SHIFT_MIN = 2;
  localparam int unsigned MON_ED_SHIFT_MAX = 12;
  localparam int unsigned MON_ED_SHIFT_RESET = 6;
  localparam int unsigned SEQ_QUIET_RESET = 2048;
  localparam int unsigned SEQ_SEG2_RESET = 16384;
  localparam int unsigned SEQ_SEG3_RESET = 16384;
  localparam int unsigned SEQ_SEG4_RESET = 32768;
  localparam int unsigned SEQ_SEG5_RESET = 32768;
  localparam int unsigned SEQ_GUARD_RESET = 1024;
  localparam int unsigned SEQ_EXPORT_TIMEOUT_RESET = 65536;
  localparam int unsigned SEQ_SILENCE_TIMEOUT_RESET = 524288;
  localparam int unsigned SEQ_ED_LEVEL_RESET = 'h0000_4000;
  localparam int unsigned SEQ_ERLE_MIN_RESET = 31623;
  localparam int unsigned SEQ_MSE_MAX_RESET = 'h0004_0000;
  localparam int unsigned SEQ_LOS_METRIC_RESET = 'h01_9000;
  localparam int unsigned SEQ_LOS_COUNT_RESET = 256;

  // Staged sequencer, receiver and monitor settings
  typedef struct packed {
    logic [FFE_TAP_W-1:0]       ffe_ref_tap;
    logic [MU_SHIFT_W-1:0]      ffe_mu_shift;
    logic [FFE_START_W-1:0]     ffe_start;
    ffe_coef_t                  ffe_ref_value;
    logic [MU_SHIFT_W-1:0]      dfe_mu_shift;
    logic [LOOP_GAIN_W-1:0]     kp;
    logic [LOOP_GAIN_W-1:0]     ki;
    logic                       i_en;
    logic [MON_SHIFT_W-1:0]     mon_shift;
    logic [MON_SHIFT_W-1:0]     ed_shift;
    seq_len_t                   quiet;
    seq_len_t [3:0]             seg_len;
    logic [SEQ_GUARD_W-1:0]     guard;
    seq_len_t                   export_timeout;
    seq_len_t                   silence_timeout;
    power_t                     ed_level;
    logic [ERLE_MIN_W-1:0]      erle_min;
    power_t                     mse_max;
    growth_avg_t                los_metric;
    logic [SEQ_LOS_COUNT_W-1:0] los_count;
  } seq_cfg_t;

  localparam seq_cfg_t SEQ_CFG_RESET = '{
      ffe_ref_tap: FFE_TAP_W'(RX_FFE_REF_TAP_RESET),
      ffe_mu_shift: MU_SHIFT_W'(RX_FFE_MU_RESET),
      ffe_start: FFE_START_W'(RX_FFE_START_RESET),
      ffe_ref_value: FFE_COEF_W'(RX_FFE_REF_RESET),
      dfe_mu_shift: MU_SHIFT_W'(RX_DFE_MU_RESET),
      kp: LOOP_GAIN_W'(RX_TIMING_KP_RESET),
      ki: LOOP_GAIN_W'(RX_TIMING_KI_RESET),
      i_en: 1'b1,
      mon_shift: MON_SHIFT_W'(MON_SHIFT_RESET),
      ed_shift: MON_SHIFT_W'(MON_ED_SHIFT_RESET),
      quiet: SEQ_LEN_W'(SEQ_QUIET_RESET),
      seg_len: {
        SEQ_LEN_W'(SEQ_SEG5_RESET),
        SEQ_LEN_W'(SEQ_SEG4_RESET),
        SEQ_LEN_W'(SEQ_SEG3_RESET),
        SEQ_LEN_W'(SEQ_SEG2_RESET)
      },
      guard: SEQ_GUARD_W'(SEQ_GUARD_RESET),
      export_timeout: SEQ_LEN_W'(SEQ_EXPORT_TIMEOUT_RESET),
      silence_timeout: SEQ_LEN_W'(SEQ_SILENCE_TIMEOUT_RESET),
      ed_level: SEQ_ED_LEVEL_RESET,
      erle_min: ERLE_MIN_W'(SEQ_ERLE_MIN_RESET),
      mse_max: SEQ_MSE_MAX_RESET,
      los_metric: GROWTH_AVG_W'(SEQ_LOS_METRIC_RESET),
      los_count: SEQ_LOS_COUNT_W'(SEQ_LOS_COUNT_RESET)
  };

  // Monitor values
  typedef struct packed {
    power_t      pwr_d;
    power_t      pwr_r;
    power_t      pwr_e;
    power_t      pwr_ed;
    growth_avg_t growth;
  } mon_t;

  // Frame and DATA symbol counters
  localparam int unsigned FRAME_COUNT_W = 32;

  // Coefficient windows in a pair window
  localparam int unsigned COEF_SPACES = 8;
  typedef logic [COEF_SPACES-1:0] space_mask_t;

  function automatic offset_t coef_base(coef_space_e space);
    case (space)
      CS_PRE_STAGE:  return 13'h0400;
      CS_PRE_ACTIVE: return 13'h0500;
      CS_EXPORT:     return 13'h0600;
      CS_DFE:        return 13'h0700;
      CS_FFE:        return 13'h0800;
      CS_SHP0:       return 13'h0A00;
      CS_SHP1:       return 13'h0C00;
      default:       return 13'h1000;
    endcase
  endfunction

  // Words of a window, the echo window grows with the lanes
  function automatic int unsigned coef_words(coef_space_e space, int unsigned lanes);
    case (space)
      CS_PRE_STAGE, CS_PRE_ACTIVE, CS_EXPORT: return PRE_TAPS;
      CS_DFE:                                 return DFE_TAPS;
      CS_FFE:                                 return FFE_TAPS;
      CS_SHP0, CS_SHP1:                       return SHP_TAPS;
      default:                                return EC_ROWS * lanes;
    endcase
  endfunction

  // Spaces answered by a built unit
  localparam space_mask_t COEF_SPACES_BUILT =
      space_mask_t'((1 << CS_PRE_STAGE) | (1 << CS_PRE_ACTIVE) | (1 << CS_EXPORT) |
                    (1 << CS_DFE) | (1 << CS_FFE) | (1 << CS_SHP0) | (1 << CS_SHP1) |
                    (1 << CS_EC));

endpackage
