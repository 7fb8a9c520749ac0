// Echo canceller schedule properties
module mz_ec_schedule_props
  import mz_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input frame_t              frame_i,
    input logic                in_reset,
    input nlms_ec_step_t       step_i,
    input ec_echo_t            echo_o,
    input ec_count_t           count_o,
    input logic                ram_rd_en,
    input slot_t               ram_rd_addr,
    input logic                ram_wr_en,
    input slot_t               ram_wr_addr,
    input logic                row_valid_s1,
    input logic                row_phase_s1,
    input logic                row_valid_s4,
    input logic                pass_clear_q,
    input logic                pass_update_q,
    input delta_t              lane_delta,
    input logic          [3:0] level_en,
    input logic                round_en,
    input logic                pass_done
);

  localparam int unsigned REDUCE_LEVELS = 4;
  localparam slot_t WRITE_DELAY = slot_t'(5);
  localparam slot_t DELTA0_SLOT = slot_t'(1);
  localparam slot_t DELTA1_SLOT = slot_t'(25);
  localparam slot_t DELTA0_FIRST_USE = slot_t'(2);
  localparam slot_t DELTA0_LAST_USE = slot_t'(25);
  localparam slot_t DELTA1_FIRST_USE = slot_t'(26);
  localparam slot_t DELTA1_LAST_USE = slot_t'(1);
  localparam slot_t ECHO0_SLOT = slot_t'(33);
  localparam slot_t ECHO1_SLOT = slot_t'(9);
  localparam slot_t COUNT_SLOT = slot_t'(4);
  localparam slot_t PASS_DONE_SLOT = slot_t'(3);
  localparam slot_t REDUCE0_SLOT = slot_t'(28);
  localparam slot_t REDUCE1_SLOT = slot_t'(4);
  localparam slot_t ROUND0_SLOT = slot_t'(32);
  localparam slot_t ROUND1_SLOT = slot_t'(8);
  localparam slot_t LAST_SLOT_VALUE = slot_t'(SLOTS - 1);

  typedef logic [SLOT_W:0] slot_count_t;

  localparam slot_count_t ROWS_PER_FRAME = slot_count_t'(EC_ROWS);

  // Step back through the frame
  function automatic slot_t slot_before(slot_t at, slot_t steps);
    return (at >= steps) ? at - steps : at + slot_t'(SLOTS) - steps;
  endfunction

  slot_t slot;

  assign slot = frame_i.slot;

  // Note the first frame boundary and the first whole write window
  logic seen_boundary_q;
  logic seen_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_boundary_q <= 1'b0;
      seen_window_q   <= 1'b0;
    end else begin
      if (frame_i.last) seen_boundary_q <= 1'b1;
      if (seen_boundary_q && slot == COUNT_SLOT) seen_window_q <= 1'b1;
    end
  end

  // Count the reads of each frame and the writes of each pass
  slot_count_t reads_q;
  slot_count_t writes_q;
  slot_count_t reads_d;
  slot_count_t writes_d;

  assign reads_d  = reads_q + slot_count_t'(ram_rd_en);
  assign writes_d = writes_q + slot_count_t'(ram_wr_en);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q  <= frame_i.last ? '0 : reads_d;
      writes_q <= (slot == COUNT_SLOT) ? '0 : writes_d;
    end
  end

  // Keep the previous cycle for the hold and step properties
  logic   past_valid_q;
  slot_t  past_slot_q;
  logic   past_last_q;
  logic   past_in_reset_q;
  delta_t ref_delta0_q;
  delta_t ref_delta1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q    <= 1'b0;
      past_slot_q     <= '0;
      past_last_q     <= 1'b0;
      past_in_reset_q <= 1'b0;
    end else begin
      past_valid_q    <= 1'b1;
      past_slot_q     <= slot;
      past_last_q     <= frame_i.last;
      past_in_reset_q <= in_reset;
    end
  end

  // Frame timer
  a_last_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_i.last == (slot == LAST_SLOT_VALUE));

  a_slot_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !past_valid_q || past_last_q || slot == past_slot_q + slot_t'(1));

  a_slot_wraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !past_valid_q || !past_last_q || slot == '0);

  // Reads and writes of the coefficient RAM
  a_read_every_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_rd_en && ram_rd_addr == slot);

  a_write_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ram_wr_en || ram_wr_addr == slot_before(
      slot, WRITE_DELAY
  ));

  a_write_every_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seen_boundary_q || ram_wr_en);

  a_no_read_write_same_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ram_rd_en && ram_wr_en && ram_rd_addr == ram_wr_addr));

  a_reads_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !frame_i.last || reads_d == ROWS_PER_FRAME);

  a_writes_per_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(seen_window_q && slot == COUNT_SLOT) || writes_d == ROWS_PER_FRAME);

  a_write_back_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !row_valid_s4 || ram_wr_addr == slot_before(
      slot, WRITE_DELAY
  ));

  // Delta loads, holds and uses
  a_delta0_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_i.load0 || slot == DELTA0_SLOT);

  a_delta1_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_i.load1 || slot == DELTA1_SLOT);

  // The lane multiplies by the delta of its row's half, as loaded into the
  // two delta registers of the specification
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_delta0_q <= '0;
      ref_delta1_q <= '0;
    end else if (in_reset) begin
      ref_delta0_q <= '0;
      ref_delta1_q <= '0;
    end else begin
      if (step_i.load0) ref_delta0_q <= step_i.delta;
      if (step_i.load1) ref_delta1_q <= step_i.delta;
    end
  end

  a_lane_delta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !row_valid_s1 || lane_delta == (row_phase_s1 ? ref_delta1_q : ref_delta0_q));

  a_delta0_use_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(row_valid_s1 && !row_phase_s1) ||
                   (slot >= DELTA0_FIRST_USE && slot <= DELTA0_LAST_USE));

  a_delta1_use_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(row_valid_s1 && row_phase_s1) ||
                   slot >= DELTA1_FIRST_USE || slot <= DELTA1_LAST_USE);

  // Reduction, rounding and outputs
  for (genvar level = 0; level < REDUCE_LEVELS; level++) begin : g_level
    localparam slot_t LEVEL0_SLOT = REDUCE0_SLOT + slot_t'(level);
    localparam slot_t LEVEL1_SLOT = REDUCE1_SLOT + slot_t'(level);

    a_reduce_slots :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !level_en[level] || slot == LEVEL0_SLOT || slot == LEVEL1_SLOT);
  end

  a_round_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !round_en || slot == ROUND0_SLOT || slot == ROUND1_SLOT);

  a_pass_done_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pass_done || slot == PASS_DONE_SLOT);

  a_echo_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !echo_o.valid || (slot == ECHO0_SLOT && !echo_o.phase) ||
                   (slot == ECHO1_SLOT && echo_o.phase));

  a_echo0_each_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(slot == ECHO0_SLOT && !in_reset) || echo_o.valid);

  a_echo1_each_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(slot == ECHO1_SLOT && !in_reset && seen_boundary_q) || echo_o.valid);

  a_count_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_o.valid || slot == COUNT_SLOT);

  a_count_each_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(slot == COUNT_SLOT && !in_reset && seen_boundary_q) || count_o.valid);

  a_clear_no_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(pass_clear_q && pass_update_q && slot != DELTA0_SLOT));

endmodule
