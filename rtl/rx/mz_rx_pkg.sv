// Receive unit types and slots
package mz_rx_pkg;
  import mz_pkg::*;

  // Equalizer geometry
  localparam int unsigned HIST_LEN = FFE_TAPS / 2;
  localparam int unsigned HIST_W = $clog2(HIST_LEN);
  localparam int unsigned UPD_LANES = 4;
  localparam int unsigned UPD_STEPS = FFE_TAPS / UPD_LANES;
  localparam int unsigned UPD_STEP_W = $clog2(UPD_STEPS);
  localparam int unsigned UPD_LANE_W = $clog2(UPD_LANES);
  localparam int unsigned SYM_HIST_LEN = HIST_LEN - 1;

  // Formats
  localparam int unsigned FFE_FRAC_SHIFT = 21;
  localparam int unsigned XF_FRAC_SHIFT = 18;
  localparam int unsigned UPD_ROUND_BASE = 14;
  localparam int unsigned MU_SHIFT_MIN = 2;
  localparam int unsigned DET_SHIFT = 17;
  localparam int unsigned DET_W = 16;

  typedef logic signed [DET_W-1:0] det_t;

  // Update with e(n - 1), operands in slots 47 and 0 to 6, writes in 3 to 10
  localparam slot_t UPD_READ_FIRST_SLOT = slot_t'(LAST_SLOT);
  localparam slot_t UPD_READ_LAST_SLOT = slot_t'(6);
  localparam slot_t UPD_WRITE_FIRST_SLOT = slot_t'(3);
  localparam slot_t UPD_WRITE_LAST_SLOT = slot_t'(10);

  // Filter and filtered symbols, tap pair i read in slot 26 - i
  localparam slot_t PAIR_READ_FIRST_SLOT = slot_t'(11);
  localparam slot_t PAIR_READ_LAST_SLOT = slot_t'(26);
  localparam slot_t XF_ROUND_SLOT = slot_t'(30);
  localparam slot_t TAP0_SLOT = slot_t'(34);
  localparam slot_t Z_SUM_SLOT = slot_t'(36);
  localparam slot_t Z_ROUND_SLOT = slot_t'(37);

  // Timing loop
  localparam slot_t DEC_SLOT = slot_t'(40);
  localparam slot_t DET_SLOT = slot_t'(42);
  localparam slot_t LOOP_SLOT = slot_t'(43);
  localparam slot_t PHASE_SLOT = slot_t'(44);

  // Slot strobes, each high in the slots its name gives
  typedef struct packed {
    logic              read;
    logic [HIST_W-1:0] index;
    logic              mul1;
    logic              mul2;
    logic              acc;
    logic              first;
  } rx_pair_strobe_t;

  typedef struct packed {
    logic                  frame_end;
    logic                  frame_start;
    logic                  dec;
    logic                  upd_read;
    logic [UPD_STEP_W-1:0] upd_read_step;
    logic                  upd_mul1;
    logic                  upd_mul2;
    logic                  upd_delta;
    logic                  upd_write;
    logic [UPD_STEP_W-1:0] upd_write_step;
    rx_pair_strobe_t       pair;
    logic                  tap0_mul1;
    logic                  tap0_mul2;
    logic                  z_sum;
    logic                  z_round;
  } rx_ffe_strobe_t;

  typedef struct packed {
    logic            frame_end;
    rx_pair_strobe_t pair;
    logic            round;
  } rx_xf_strobe_t;

  typedef struct packed {
    logic dec;
    logic mul2;
    logic sum;
    logic loop;
    logic phase;
  } rx_loop_strobe_t;

endpackage
