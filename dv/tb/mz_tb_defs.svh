// Testbench constants and model imports

localparam int unsigned TB_PAIRS = 4;
localparam int unsigned TB_LANES = 16;
localparam int unsigned TB_SLOTS = 48;
localparam longint unsigned TB_CLK_HALF_PS = 5208;

// Global registers
localparam int unsigned REG_ID = 'h000;
localparam int unsigned REG_VERSION = 'h004;
localparam int unsigned REG_CHIP_CTRL = 'h008;
localparam int unsigned REG_CHIP_STATUS = 'h00C;
localparam int unsigned REG_FRAME_COUNT = 'h010;
localparam int unsigned REG_IRQ_SUMMARY = 'h014;
localparam int unsigned REG_PAIRS = 'h018;

localparam logic [31:0] ID_VALUE = 32'h4D5A_4543;
localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
localparam logic [31:0] PAIRS_VALUE = 32'(TB_PAIRS) | (32'(TB_LANES) << 8);
localparam logic [31:0] CHIP_CTRL_RESET = 32'h0000_0008;

// Pair registers, offsets in the pair window
localparam int unsigned PAIR_STRIDE = 'h2000;
localparam int unsigned REG_MODE = 'h000;
localparam int unsigned REG_RATE = 'h004;
localparam int unsigned REG_PAIR_CMD = 'h008;
localparam int unsigned REG_COMMIT_INDEX = 'h00C;
localparam int unsigned REG_STATUS = 'h010;
localparam int unsigned REG_IRQ_STATUS = 'h014;
localparam int unsigned REG_IRQ_ENABLE = 'h018;
localparam int unsigned REG_TX_DATA_INDEX = 'h01C;
localparam int unsigned REG_RX_DATA_INDEX = 'h020;
localparam int unsigned REG_CNT_TX_UNDERRUN = 'h040;
localparam int unsigned REG_CNT_RX_OVERRUN = 'h044;
localparam int unsigned REG_CNT_DAC_UNDER = 'h048;
localparam int unsigned REG_CNT_ADC_OVER = 'h04C;
localparam int unsigned REG_CNT_ADC_UNDER = 'h050;

// Registers of the adaptive units, offsets in the pair window
localparam int unsigned REG_SEQ_CTRL = 'h02C;
localparam int unsigned REG_SNAP_SEL = 'h030;
localparam int unsigned REG_SEQ_STATUS = 'h034;
localparam int unsigned REG_SEQ_COUNT = 'h038;
localparam int unsigned REG_CNT_EC_ACC_SAT = 'h058;
localparam int unsigned REG_CNT_EC_COEF_SAT = 'h05C;
localparam int unsigned REG_CNT_EXPORT_GOOD = 'h060;
localparam int unsigned REG_CNT_EXPORT_BAD = 'h064;
localparam int unsigned REG_CNT_SIGNAL_LOST = 'h068;
localparam int unsigned REG_EC_PROD_LAST = 'h06C;
localparam int unsigned REG_EC_UPD_LAST = 'h070;
localparam int unsigned REG_EC_PROD_TOTAL = 'h074;
localparam int unsigned REG_EC_UPD_TOTAL = 'h078;
localparam int unsigned REG_EXPORT_STATUS = 'h080;
localparam int unsigned REG_EC_STATUS = 'h084;
localparam int unsigned REG_EC_CTRL = 'h104;
localparam int unsigned REG_NLMS_LEAK = 'h108;
localparam int unsigned REG_NLMS_EPS = 'h10C;
localparam int unsigned REG_NLMS_MU_TRACK = 'h110;
localparam int unsigned REG_NLMS_MU_GEAR0 = 'h114;
localparam int unsigned REG_NLMS_GEAR_LEN0 = 'h124;
localparam int unsigned REG_NLMS_P = 'h130;
localparam int unsigned REG_NLMS_G = 'h134;
localparam int unsigned REG_RX_GAIN = 'h140;
localparam int unsigned REG_RX_DC = 'h144;
localparam int unsigned NLMS_GEARS = 4;
localparam int unsigned NLMS_GEAR_LENS = 3;

localparam int unsigned REG_RX_FFE_CTRL = 'h148;
localparam int unsigned REG_RX_FFE_REF = 'h14C;
localparam int unsigned REG_RX_DFE_CTRL = 'h150;
localparam int unsigned REG_RX_TIMING = 'h154;
localparam int unsigned REG_RX_PHASE = 'h158;
localparam int unsigned REG_RX_TIMING_INT = 'h15C;
localparam int unsigned REG_MON_CTRL = 'h180;
localparam int unsigned REG_MON_PWR_D = 'h184;
localparam int unsigned REG_MON_PWR_R = 'h188;
localparam int unsigned REG_MON_PWR_E = 'h18C;
localparam int unsigned REG_MON_PWR_ED = 'h190;
localparam int unsigned REG_MON_PM_GROWTH = 'h194;
localparam int unsigned REG_SEQ_QUIET = 'h1C0;
localparam int unsigned REG_SEQ_SEG2 = 'h1C4;
localparam int unsigned REG_SEQ_SEG3 = 'h1C8;
localparam int unsigned REG_SEQ_SEG4 = 'h1CC;
localparam int unsigned REG_SEQ_SEG5 = 'h1D0;
localparam int unsigned REG_SEQ_GUARD = 'h1D4;
localparam int unsigned REG_SEQ_EXPORT_TIMEOUT = 'h1D8;
localparam int unsigned REG_SEQ_SILENCE_TIMEOUT = 'h1DC;
localparam int unsigned REG_SEQ_ED_LEVEL = 'h1E0;
localparam int unsigned REG_SEQ_ERLE_MIN = 'h1E4;
localparam int unsigned REG_SEQ_MSE_MAX = 'h1E8;
localparam int unsigned REG_SEQ_LOS_METRIC = 'h1EC;
localparam int unsigned REG_SEQ_LOS_COUNT = 'h1F0;

// Sequencer, receiver and monitor settings: how a write takes effect
typedef enum int {
  TAKE_DIRECT,
  TAKE_BOUNDARY,
  TAKE_COMMIT
} take_e;

typedef struct {
  int unsigned offset;
  logic [31:0] reset;
  take_e take;
} seq_reg_t;

localparam int unsigned SEQ_REGS = 20;
const
seq_reg_t
SEQ_REG_LIST[SEQ_REGS] = '{
    '{'h02C, 32'h0000_0000, TAKE_BOUNDARY},
    '{'h030, 32'h0000_0000, TAKE_DIRECT},
    '{'h148, 32'h1000_0A0A, TAKE_COMMIT},
    '{'h14C, 32'h0004_0000, TAKE_COMMIT},
    '{'h150, 32'h0000_000A, TAKE_COMMIT},
    '{'h154, 32'h0001_040C, TAKE_COMMIT},
    '{'h180, 32'h0000_060A, TAKE_COMMIT},
    '{'h1C0, 32'd2048, TAKE_COMMIT},
    '{'h1C4, 32'd16384, TAKE_COMMIT},
    '{'h1C8, 32'd16384, TAKE_COMMIT},
    '{'h1CC, 32'd32768, TAKE_COMMIT},
    '{'h1D0, 32'd32768, TAKE_COMMIT},
    '{'h1D4, 32'd1024, TAKE_COMMIT},
    '{'h1D8, 32'd65536, TAKE_COMMIT},
    '{'h1DC, 32'd524288, TAKE_COMMIT},
    '{'h1E0, 32'h0000_4000, TAKE_COMMIT},
    '{'h1E4, 32'd31623, TAKE_COMMIT},
    '{'h1E8, 32'h0004_0000, TAKE_COMMIT},
    '{'h1EC, 32'h0001_9000, TAKE_COMMIT},
    '{'h1F0, 32'd256, TAKE_COMMIT}
};

// Read-only registers of the sequencer, receiver and monitors
localparam int unsigned SEQ_RO_REGS = 13;
localparam int unsigned SEQ_RO_LIST[SEQ_RO_REGS] = '{
    'h034,
    'h038,
    'h060,
    'h064,
    'h068,
    'h080,
    'h158,
    'h15C,
    'h184,
    'h188,
    'h18C,
    'h190,
    'h194
};

// SEQ_STATUS fields
localparam int unsigned SEQ_SEGMENT_MASK = 'hF;
localparam int unsigned SEQ_ONSET_WAIT = 4;
localparam int unsigned SEQ_ENERGY = 5;
localparam int unsigned SEQ_GUARD_BIT = 6;
localparam int unsigned SEQ_RX_DATA = 7;
localparam int unsigned SEQ_FAIL_CAUSE_LSB = 8;
localparam int unsigned SEQ_FFE_ON = 11;
localparam int unsigned SEQ_COUNT_MAX = (1 << 20) - 1;

// Monitors as the model numbers them
localparam int MON_PWR_D = 0;
localparam int MON_PWR_R = 1;
localparam int MON_PWR_E = 2;
localparam int MON_PWR_ED = 3;
localparam int MON_PM_GROWTH = 4;
localparam int MONITORS = 5;
localparam int unsigned MON_UPDATE_SLOT = 44;
localparam int unsigned RX_INDEX_SLOT = 39;
localparam int unsigned RX_DECISION_SLOT = 39;
localparam int unsigned RX_THETA_SLOT = 43;
localparam int unsigned RX_LOOP_GAIN_SLOT = 42;

// Sequencer events of a boundary
localparam int SEQ_EVENT_FAIL = 1;
localparam int SEQ_EVENT_SIGNAL_LOST = 2;
localparam int SEQ_EVENT_EXPORT_ENTRY = 4;
localparam int SEQ_EVENT_SWITCH_ENTRY = 8;

// SNAP_SEL bits
localparam int SNAP_EC = 0;
localparam int SNAP_FFE = 1;
localparam int SNAP_DFE = 2;

// Coefficient widths of the receiver windows
localparam int unsigned FFE_COEF_W = 24;
localparam int unsigned DFE_COEF_W = 24;

// Reset values of the modelled adaptive registers
localparam int NLMS_LEAK_RESET = 8;
localparam int NLMS_EPS_RESET = 16;
localparam int NLMS_MU_TRACK_RESET = 683;
localparam int NLMS_MU_GEAR_RESET[NLMS_GEARS] = '{43690, 21845, 10923, 5461};
localparam int NLMS_GEAR_LEN_RESET[NLMS_GEAR_LENS] = '{4096, 4096, 8192};
localparam int RX_GAIN_RESET = 'h2000;
localparam int RX_DC_RESET = 16;

// Echo canceller
localparam int unsigned EC_TAPS = 384;
localparam int unsigned EC_COEF_W = 26;
localparam int unsigned EC_STATUS_UPDATING = 3;
localparam int unsigned EC_STATUS_DECISION = 2;

// Coefficient windows
localparam int unsigned WIN_PRE_STAGE = 'h0400;
localparam int unsigned WIN_PRE_ACTIVE = 'h0500;
localparam int unsigned WIN_EXPORT = 'h0600;
localparam int unsigned WIN_DFE = 'h0700;
localparam int unsigned WIN_FFE = 'h0800;
localparam int unsigned WIN_SHP0 = 'h0A00;
localparam int unsigned WIN_SHP1 = 'h0C00;
localparam int unsigned WIN_EC = 'h1000;
localparam int unsigned PRE_WORDS = 64;
localparam int unsigned DFE_WORDS = 64;
localparam int unsigned FFE_WORDS = 32;
localparam int unsigned SHP_WORDS = 96;
localparam int unsigned EC_WORDS = 768;

// PAIR_CMD bits
localparam int unsigned CMD_COMMIT = 0;
localparam int unsigned CMD_COMMIT_AT_INDEX = 1;
localparam int unsigned CMD_SHP_SWAP = 2;
localparam int unsigned CMD_PRE_LOAD = 3;
localparam int unsigned CMD_CLEAR_COUNTERS = 4;
localparam int unsigned CMD_RESET = 5;
localparam int unsigned CMD_SNAP_REQ = 6;
localparam int unsigned CMD_SNAP_RELEASE = 7;
localparam logic [31:0] PAIR_CMD_REQUESTS = 32'(1 << CMD_COMMIT | 1 << CMD_COMMIT_AT_INDEX |
    1 << CMD_SHP_SWAP | 1 << CMD_PRE_LOAD | 1 << CMD_SNAP_REQ | 1 << CMD_SNAP_RELEASE);

// IRQ_STATUS bits
localparam int unsigned IRQ_ADC_OVER = 0;
localparam int unsigned IRQ_ADC_UNDER = 1;
localparam int unsigned IRQ_DAC_UNDER = 2;
localparam int unsigned IRQ_TX_UNDERRUN = 3;
localparam int unsigned IRQ_RX_OVERRUN = 4;
localparam int unsigned IRQ_FAIL = 5;
localparam int unsigned IRQ_SIGNAL_LOST = 6;
localparam int unsigned IRQ_STATE_CHANGE = 7;
localparam int unsigned IRQ_SATURATION = 8;
localparam int unsigned IRQ_W = 9;

// STATUS fields
localparam int unsigned STATUS_TX_BITS_LSB = 4;
localparam int unsigned STATUS_RX_BITS_LSB = 8;
localparam int unsigned STATUS_SHP_BANK = 12;
localparam int unsigned STATUS_IN_RESET = 13;
localparam int unsigned STATUS_SNAP_IN_FORCE = 14;
localparam int unsigned STATUS_DAC_STARTED = 15;
localparam int unsigned STATUS_ADC_STARTED = 16;
localparam int unsigned STATUS_TX_DATA = 17;

// Pair counters, in register order
typedef enum int {
  CNT_TX_UNDERRUN = 0,
  CNT_RX_OVERRUN  = 1,
  CNT_DAC_UNDER   = 2,
  CNT_ADC_OVER    = 3,
  CNT_ADC_UNDER   = 4,
  CNT_SIGNAL_LOST = 5
} counter_e;
localparam int unsigned COUNTERS = 6;

// Model symbol kinds
localparam int KIND_ZERO = 0;
localparam int KIND_TRAIN = 1;
localparam int KIND_EXPORT = 2;
localparam int KIND_MARKER = 3;
localparam int KIND_DATA = 4;

localparam int MARKER_LAST = 127;
localparam int EXPORT_FRAME_SYMBOLS = 1080;

// Fixed-point reference model
import "DPI-C" function void mz_model_init(input int num_pairs);
import "DPI-C" function void mz_model_pair_reset(input int pair);
import "DPI-C" function void mz_model_set_role(
  input int pair,
  input int role
);
import "DPI-C" function void mz_model_write_shp(
  input int pair,
  input int bank,
  input int tap,
  input int value
);
import "DPI-C" function void mz_model_write_pre_stage(
  input int pair,
  input int tap,
  input int value
);
import "DPI-C" function void mz_model_write_export(
  input int pair,
  input int tap,
  input int value
);
import "DPI-C" function void mz_model_pre_load(input int pair);
import "DPI-C" function void mz_model_tx_symbol(
  input  int pair,
  input  int state,
  input  int tx_bits,
  input  int export_ack,
  input  int beat_valid,
  input  int beat,
  input  int shp_bank,
  output int x,
  output int dac0,
  output int dac1,
  output int dac2,
  output int dac3,
  output int tx_data
);
import "DPI-C" function int mz_model_tx_kind(input int pair);
import "DPI-C" function int mz_model_export_pos(input int pair);
import "DPI-C" function int mz_model_marker_pos(input int pair);
import "DPI-C" function int mz_model_tx_data_index(input int pair);
import "DPI-C" function int mz_model_tx_level(input int pair);
import "DPI-C" function int mz_model_error_count();
import "DPI-C" function void mz_model_rx_symbol(
  input  int pair,
  input  int state,
  input  int d1,
  input  int d0,
  input  int adc_started,
  input  int e,
  input  int guard,
  input  int snap_ec,
  output int echo0,
  output int echo1,
  output int res0,
  output int res1,
  output int dg0,
  output int dg1,
  output int delta0,
  output int delta1,
  output int g,
  output int p,
  output int products,
  output int updates,
  output int acc_sat,
  output int coef_sat
);
import "DPI-C" function void mz_model_ec_set_leak(
  input int pair,
  input int leak_shift
);
import "DPI-C" function void mz_model_ec_set_eps(
  input int pair,
  input int eps
);
import "DPI-C" function void mz_model_ec_set_mu_track(
  input int pair,
  input int mu
);
import "DPI-C" function void mz_model_ec_set_mu_gear(
  input int pair,
  input int gear,
  input int mu
);
import "DPI-C" function void mz_model_ec_set_gear_len(
  input int pair,
  input int gear,
  input int length
);
import "DPI-C" function void mz_model_ec_set_freeze(
  input int pair,
  input int freeze
);
import "DPI-C" function void mz_model_rx_set_gain(
  input int pair,
  input int gain
);
import "DPI-C" function void mz_model_rx_set_dc_shift(
  input int pair,
  input int shift
);
import "DPI-C" function int mz_model_ec_read(
  input int pair,
  input int phase,
  input int tap
);
import "DPI-C" function void mz_model_ec_write(
  input int pair,
  input int phase,
  input int tap,
  input int value
);
import "DPI-C" function int mz_model_ec_status(input int pair);
import "DPI-C" function void mz_model_ec_totals(
  input  int pair,
  output int prod_total,
  output int upd_total,
  output int acc_sat_total,
  output int coef_sat_total
);

import "DPI-C" function void mz_model_seq_set(
  input int pair,
  input int offset,
  input int unsigned value
);
import "DPI-C" function int mz_model_seq_guard(input int pair);
import "DPI-C" function void mz_model_seq_symbol(
  input  int pair,
  input  int role,
  input  int manual,
  input  int manual_next,
  input  int forced,
  input  int dg0,
  input  int res0,
  input  int e,
  input  int growth_valid,
  input  int growth,
  input  int rx_data,
  input  int hold_far,
  input  int far_ack,
  input  int far_marker,
  input  int ack_sent,
  input  int tx_data,
  output int next_state,
  output int events
);
import "DPI-C" function int mz_model_seq_status(input int pair);
import "DPI-C" function int mz_model_seq_count(input int pair);
import "DPI-C" function int mz_model_seq_monitor(
  input int pair,
  input int which
);

// Error accounting
int unsigned tb_errors;
int unsigned tb_error_limit = 50;
string tb_test_name = "none";

function automatic void tb_error(string msg);
  tb_errors++;
  $error("%s", msg);
  if (tb_errors >= tb_error_limit) begin
    $display("TEST FAILED: %s (%0d errors, stopped at the error limit)", tb_test_name, tb_errors);
    $fatal(1, "error limit reached");
  end
endfunction

function automatic void tb_info(string msg);
  $display("[%0t] %s", $time, msg);
endfunction

// Byte address of a register in the window of a pair
function automatic logic [15:0] pair_addr(int pair, int unsigned offset);
  return 16'((pair + 1) * PAIR_STRIDE + offset);
endfunction

function automatic int sext16(longint value);
  return int'(signed'(16'(value)));
endfunction

function automatic int sext24(longint value);
  return int'(signed'(24'(value)));
endfunction

function automatic int sext12(longint value);
  return int'(signed'(12'(value)));
endfunction

function automatic int unsigned urand_range(int unsigned low, int unsigned high);
  return $urandom_range(high, low);
endfunction
