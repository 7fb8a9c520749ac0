// Decision unit types and constants
package mz_tcs_pkg;

  import mz_pkg::*;

  // Slots of frame n
  localparam slot_t TCS_INDEX_SLOT = slot_t'(39);
  localparam slot_t DFE_SUM_SLOT = slot_t'(8);

  // Slicer formats, Q4.15
  localparam int unsigned Y_FRAC = 15;
  localparam res_t A_PLUS_HALF = res_t'(1 << (Y_FRAC - 1));
  localparam res_t A_MINUS_HALF = -A_PLUS_HALF;

  // Feedback equalizer, coefficients Q2.21 and the sum S in units of 2^-22
  localparam int unsigned DFE_TAP_W = PRE_TAP_W;
  localparam int unsigned DFE_LANES = 8;
  localparam int unsigned DFE_GROUPS = DFE_TAPS / DFE_LANES;
  localparam int unsigned DFE_GROUP_W = $clog2(DFE_GROUPS);
  localparam int unsigned DFE_SUM_LANES = 4;
  localparam int unsigned DFE_SUM_GROUPS = DFE_TAPS / DFE_SUM_LANES;
  localparam int unsigned DFE_SUM_GROUP_W = $clog2(DFE_SUM_GROUPS);
  localparam int unsigned DFE_HIST = DFE_TAPS + 1;
  localparam int unsigned DFE_SUM_W = DFE_COEF_W + 7;
  localparam int unsigned DFE_SUM_SHIFT = 7;
  localparam int unsigned DFE_STEP_W = ERR_W;
  localparam int unsigned DFE_ERR_SHIFT = 5;
  localparam int unsigned EXPORT_SHIFT = 8;
  localparam int unsigned DFE_FB_W = DFE_SUM_W - DFE_SUM_SHIFT;
  typedef logic signed [DFE_SUM_W-1:0] dfe_sum_t;
  typedef logic signed [DFE_FB_W-1:0] dfe_fb_t;
  typedef logic signed [DFE_STEP_W-1:0] dfe_step_t;

  // Deframer
  typedef enum logic [1:0] {
    DF_SEARCH   = 2'd0,
    DF_RECEIVE  = 2'd1,
    DF_POSITION = 2'd2
  } deframer_e;

  localparam int unsigned EXPORT_FRAME_BITS =
      EXPORT_SYNC_BITS + EXPORT_HDR_BITS + EXPORT_COEF_BITS + EXPORT_CRC_BITS;
  localparam int unsigned EXPORT_BODY_BITS = EXPORT_HDR_BITS + EXPORT_COEF_BITS + EXPORT_CRC_BITS;
  localparam int unsigned DF_COUNT_W = 11;
  localparam int unsigned DF_ONES_W = 8;
  localparam int unsigned MARKER_ONES_MIN = 112;
  localparam int unsigned HDR_RATE_LSB = 5;
  localparam int unsigned HDR_ACK_BIT = 4;

  // Receive payload FIFO
  localparam int unsigned RX_FIFO_DEPTH = 16;
  localparam int unsigned RX_FIFO_PTR_W = 4;
  localparam int unsigned RX_FIFO_CNT_W = 5;

  // Decision of symbol n to the feedback equalizer and the deframer
  typedef struct packed {
    logic valid;
    logic data;
    logic plus;
  } tcs_bit_t;

endpackage
