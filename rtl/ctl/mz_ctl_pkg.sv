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

  // Spaces answered by a built unit. The DFE and FFE windows answer with an
  // error until their units exist.
  localparam space_mask_t COEF_SPACES_BUILT =
      space_mask_t'((1 << CS_PRE_STAGE) | (1 << CS_PRE_ACTIVE) | (1 << CS_EXPORT) |
                    (1 << CS_SHP0) | (1 << CS_SHP1) | (1 << CS_EC));

endpackage
