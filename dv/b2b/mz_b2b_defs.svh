// Back-to-back constants and imports

localparam int unsigned B2B_CHIPS = 2;
localparam string B2B_CASES = "dv/tests/cases/b2b";
localparam string B2B_SHAPER = "dv/tests/cases/shaper_kaiser.mem";

// Channel tables and time units (T / 196608, so one cycle is 4096 units)
localparam int B2B_TABLE_ECHO = 0;
localparam int B2B_TABLE_CHANNEL = 1;
localparam int B2B_TABLE_NEXT = 2;
localparam int B2B_TABLE_STEPS = 400 * 256;
localparam longint B2B_UNITS_PER_SYMBOL = 196608;
localparam longint B2B_UNITS_PER_THETA = 3;
localparam int B2B_TABLE_SHIFT = 17;
localparam int B2B_ADC_SHIFT = 5;
localparam int B2B_NOISE_SD = 32;
localparam real B2B_TABLE_ONE = 4194304.0;
localparam int B2B_DAC_PERIOD = 12;
localparam int B2B_ADC_PERIOD = 24;
localparam int B2B_SLAVE = 1;
// The PLL takes the reference word once it shows, from slot 45
localparam int B2B_PLL_SLOT = 46;
localparam int B2B_PLL_SHIFT = 10;

// Receive side formats
localparam real B2B_SLICER_ONE = 32768.0;
localparam real B2B_DFE_ONE = 2097152.0;
localparam real B2B_FFE_ONE = 262144.0;
localparam real B2B_MON_ONE = 1073741824.0;
localparam int B2B_DFE_TAPS = 64;
localparam int B2B_RX_FIFO_DEPTH = 16;
localparam int B2B_TRACEBACK = 48;
localparam int B2B_BEAT_ENTRY_SLOT = 45;
localparam int B2B_MODEL_PAIRS = 4;
localparam int B2B_SYM_SLOT = 40;
localparam int B2B_STATE_SLOT = 24;
localparam int B2B_REPORT_LIMIT = 5;
localparam int B2B_SNAP_EC = 1;
localparam int B2B_SNAP_FFE = 2;
localparam int B2B_SNAP_DFE = 4;
localparam int B2B_EXPORT_LAST = 1079;
localparam int B2B_HEADER_ACK = 'h10;

// Echo canceller products of a pass, and taps of one phase
localparam int unsigned B2B_EC_PRODUCTS = 768;
localparam int B2B_EC_HALF = 384;

// Drops: a burst inside the coefficient field of one export frame, or
// single symbols of the marker. The delay picks the frame whose ADC samples
// carry the far-end symbol to the slicer. On the short loop a symbol is
// decided 32 frames after it is formed, and its samples are written seven
// frames before the decision, ahead of the ADC FIFO and the equalizer's
// reference tap.
localparam int B2B_DROP_DELAY = 25;
localparam int B2B_DROP_KEEP = 64;

// Decision agreement report: symbols kept, lags searched, report window
localparam int B2B_AGREE_HISTORY = 128;
localparam int B2B_AGREE_LAGS = 96;
localparam int B2B_AGREE_WINDOW = 1000;
localparam int B2B_DROP_FIRST = 500;
localparam int B2B_DROP_SYMBOLS = 24;
localparam int B2B_MARKER_FIRST = 20;
localparam int B2B_MARKER_STRIDE = 8;
// The training descrambler turns each symbol error into three bit errors,
// so four symbols give 12 of the 16 errors that the marker detector accepts
localparam int B2B_MARKER_ERRORS = 4;

// Registers of the receive units
localparam int unsigned REG_RX_FFE_CTRL = 'h148;
localparam int unsigned REG_RX_FFE_REF = 'h14C;
localparam int unsigned REG_RX_DFE_CTRL = 'h150;
localparam int unsigned REG_MON_PWR_E = 'h18C;
localparam int unsigned REG_SEQ_GUARD = 'h1D4;
localparam int unsigned B2B_SHP_BANK0 = 'h0A00;
localparam int unsigned B2B_SHP_BANK1 = 'h0C00;

import "DPI-C" function int mz_model_export_header(input int pair);

// Channel
import "DPI-C" function int mz_b2b_table_load(
  input int    id,
  input string path
);
import "DPI-C" function int mz_b2b_table_peak_before(
  input int id,
  input int step
);
import "DPI-C" function int mz_b2b_table_symbol_peak(input int id);
import "DPI-C" function void mz_b2b_shaper_tap(
  input int j,
  input int value
);
import "DPI-C" function void mz_b2b_channel_reset();
import "DPI-C" function void mz_b2b_dac(
  input int     chip,
  input int     pair,
  input longint nominal_cycle,
  input int     value
);
import "DPI-C" function longint mz_b2b_dac_gaps(
  input int chip,
  input int pair
);
import "DPI-C" function void mz_b2b_adc(
  input  int     chip,
  input  int     pair,
  input  longint nominal_cycle,
  input  longint offset,
  input  int     with_next,
  output longint echo,
  output longint far,
  output longint next
);
import "DPI-C" function int mz_b2b_channel_errors();
import "DPI-C" function void mz_b2b_clock_offset(
  input int  chip,
  input real ppm,
  input int  shift
);
import "DPI-C" function void mz_b2b_pll_frame(
  input int     chip,
  input longint cycle,
  input int     ref_pair,
  input int     word,
  input int     hold
);
import "DPI-C" function real mz_b2b_pll_error(input int chip);
import "DPI-C" function real mz_b2b_clock_shift(
  input int     chip,
  input longint cycle
);
import "DPI-C" function longint mz_b2b_causal_misses();

// Floating-point equalizer
import "DPI-C" function void mz_b2b_float_reset(
  input int chip,
  input int pair
);
import "DPI-C" function void mz_b2b_float_symbol(
  input int chip,
  input int pair,
  input int residual0,
  input int residual1,
  input int ref_tap,
  input int ref_value,
  input int ffe_adapt,
  input int ffe_mu_shift,
  input int dfe_adapt,
  input int dfe_mu_shift,
  input int data_mode,
  input int bits
);
import "DPI-C" function real mz_b2b_float_e(
  input int chip,
  input int pair
);
import "DPI-C" function real mz_b2b_float_dfe(
  input int chip,
  input int pair,
  input int tap
);

// Floating-point receive chain of the model
import "DPI-C" function void mz_model_float_reset(input int pair);
import "DPI-C" function void mz_model_float_config(input int pair);
import "DPI-C" function void mz_model_float_symbol(
  input  int  pair,
  input  int  state,
  input  int  d1,
  input  int  d0,
  input  int  adc_started,
  input  int  x,
  input  int  on,
  input  int  guard,
  input  int  ffe_on,
  input  int  rx_bits,
  input  int  data_mode,
  output real y,
  output real e
);

// Put the check's name in brackets ahead of the message, with the end for a
// check of one end (payload.s3), so that a known failure can list its checks
function automatic void b2b_error(string check_name, string msg);
  tb_error($sformatf("[%s] %s", check_name, msg));
endfunction

// Figure of a power ratio that was never measured
localparam real B2B_NO_ERLE_DB = -999.0;

function automatic real b2b_db(real ratio);
  if (ratio <= 0.0) return B2B_NO_ERLE_DB;
  return 10.0 * $log10(ratio);
endfunction

function automatic string b2b_state_name(int state);
  case (state)
    ST_IDLE: return "IDLE";
    ST_SILENCE: return "SILENCE";
    ST_ECHO_TRAIN: return "ECHO_TRAIN";
    ST_FAR_TRAIN: return "FAR_TRAIN";
    ST_DUPLEX_TRAIN: return "DUPLEX_TRAIN";
    ST_DFE_EXPORT: return "DFE_EXPORT";
    ST_SWITCHOVER: return "SWITCHOVER";
    ST_DATA: return "DATA";
    default: return "FAIL";
  endcase
endfunction
