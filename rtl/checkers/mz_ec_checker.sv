// Echo canceller checker
module mz_ec_checker
  import mz_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input frame_t                    frame_i,
    input pair_ctl_t                 ctl_cfg_i,
    input tx_sym_t                   sym_i,
    input nlms_ec_step_t             step_i,
    input ec_echo_t                  echo_o,
    input ec_count_t                 count_o,
    input coef_req_t                 coef_req_i,
    input coef_rsp_t                 coef_rsp_o,
    input logic                      ram_rd_en,
    input slot_t                     ram_rd_addr,
    input logic                      ram_wr_en,
    input slot_t                     ram_wr_addr,
    input logic                      row_valid_s4,
    input logic                      pass_clear_q,
    input logic                      pass_update_q,
    input logic                      row_valid_s1,
    input delta_t        [LANES-1:0] lane_delta_q,
    input logic          [      3:0] level_en,
    input logic                      round_en,
    input logic                      pass_done
);

  localparam int unsigned PASS_PRODUCTS = EC_ROWS * LANES;
  localparam int unsigned REDUCE_LEVELS = 4;
  localparam slot_t WRITE_DELAY = slot_t'(5);
  localparam slot_t MULT_DELAY = slot_t'(2);
  localparam slot_t DELTA0_SLOT = slot_t'(1);
  localparam slot_t DELTA1_SLOT = slot_t'(25);
  localparam slot_t ECHO0_SLOT = slot_t'(33);
  localparam slot_t ECHO1_SLOT = slot_t'(9);
  localparam slot_t COUNT_SLOT = slot_t'(4);
  localparam slot_t PASS_DONE_SLOT = slot_t'(3);
  localparam slot_t REDUCE0_SLOT = slot_t'(28);
  localparam slot_t REDUCE1_SLOT = slot_t'(4);
  localparam slot_t ROUND0_SLOT = slot_t'(32);
  localparam slot_t ROUND1_SLOT = slot_t'(8);
  localparam slot_t ACCESS_DONE_DELAY = slot_t'(2);
  localparam logic [PASS_COUNT_W-1:0] FULL_PASS = PASS_COUNT_W'(PASS_PRODUCTS);
  localparam logic [COEF_INDEX_W-1:0] WINDOW_END = COEF_INDEX_W'(PASS_PRODUCTS);

  typedef logic [SLOT_W:0] slot_count_t;
  typedef logic [SLOT_W:0] wait_t;

  localparam wait_t ACCESS_MAX_WAIT = wait_t'(49);
  localparam wait_t ACCESS_MIN_WAIT = wait_t'(2);

  localparam slot_count_t ROWS_PER_FRAME = slot_count_t'(EC_ROWS);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Step back through the frame
  function automatic slot_t slot_before(slot_t at, slot_t steps);
    return (at >= steps) ? at - steps : at + slot_t'(SLOTS) - steps;
  endfunction

  // Find the row of a window index
  function automatic slot_t index_row(logic [COEF_INDEX_W-1:0] index);
    slot_t row;
    row = '0;
    for (int unsigned r = 1; r < EC_ROWS; r++) begin
      if (index >= COEF_INDEX_W'(r * LANES)) row = slot_t'(r);
    end
    return row;
  endfunction

  logic  in_reset;
  logic  ec_req;
  slot_t slot;
  logic  unused_inputs;

  assign in_reset = ctl_cfg_i.in_reset;
  assign slot = frame_i.slot;
  assign ec_req = coef_req_i.valid & (coef_req_i.space == CS_EC);
  assign unused_inputs = ^{sym_i, step_i.update, step_i.decision, echo_o.echo,
                           coef_req_i.wdata, ctl_cfg_i.state, ctl_cfg_i.role, ctl_cfg_i.tx_bits,
                           ctl_cfg_i.rx_bits, ctl_cfg_i.shp_swap_req, ctl_cfg_i.pre_load_req,
                           ctl_cfg_i.export_ack, ctl_cfg_i.tx_data_next};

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

  // Schedule invariants, one expression each so that a proof can take them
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

  a_delta0_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_i.load0 || slot == DELTA0_SLOT);

  a_delta1_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_i.load1 || slot == DELTA1_SLOT);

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

  a_write_back_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !row_valid_s4 || ram_wr_addr == slot_before(
      slot, WRITE_DELAY
  ));

  a_echo_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !echo_o.valid || (slot == ECHO0_SLOT && !echo_o.phase) ||
                   (slot == ECHO1_SLOT && echo_o.phase));

  a_count_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_o.valid || slot == COUNT_SLOT);

  // The flags of a pass are both in force from the slot after the delta load
  a_clear_no_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(pass_clear_q && pass_update_q && slot != DELTA0_SLOT));

  // Check that every running frame gives its estimates and counts
  a_echo0_each_frame :
  assert property (slot == ECHO0_SLOT && !in_reset |-> echo_o.valid);

  a_echo1_each_frame :
  assert property (slot == ECHO1_SLOT && !in_reset && seen_boundary_q |-> echo_o.valid);

  a_count_each_frame :
  assert property (slot == COUNT_SLOT && !in_reset && seen_boundary_q |-> count_o.valid);

  // Check the counts of a pass
  a_products :
  assert property (count_o.valid |-> count_o.products == '0 || count_o.products == FULL_PASS);

  a_updates_bound :
  assert property (count_o.valid |-> count_o.updates <= count_o.products);

  a_coef_sat_bound :
  assert property (count_o.valid |-> count_o.coef_sat <= count_o.updates);

  a_acc_sat_bound :
  assert property (count_o.valid |-> count_o.acc_sat <= 2'd2);

  // Keep the two delta registers of the specification
  delta_t ref_delta0_q;
  delta_t ref_delta1_q;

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

  // Check that every lane multiplies by the delta of its row's half. Row t
  // starts its multiplies in slot t + 2.
  slot_t  mult_row;
  delta_t mult_delta;

  assign mult_row   = slot_before(slot, MULT_DELAY);
  assign mult_delta = (mult_row >= slot_t'(EC_ROWS_PER_PHASE)) ? ref_delta1_q : ref_delta0_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_delta
    a_lane_delta :
    assert property (row_valid_s1 |-> lane_delta_q[lane] == mult_delta);
  end

  // Check the coefficient bus
  wait_t wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (ec_req && !coef_rsp_o.done) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  a_done_own_space :
  assert property (coef_rsp_o.done |-> ec_req);

  a_other_space_quiet :
  assert property (!ec_req |-> coef_rsp_o == '0);

  a_err_zero_data :
  assert property (coef_rsp_o.err |-> coef_rsp_o.done && coef_rsp_o.rdata == '0);

  a_err_reset :
  assert property (ec_req && in_reset |-> coef_rsp_o.done && coef_rsp_o.err);

  a_err_index :
  assert property (ec_req && coef_req_i.index >= WINDOW_END |-> coef_rsp_o.done && coef_rsp_o.err);

  a_access_bound :
  assert property (ec_req |-> wait_q <= ACCESS_MAX_WAIT);

  a_access_min :
  assert property (coef_rsp_o.done && !coef_rsp_o.err |-> wait_q >= ACCESS_MIN_WAIT);

  a_access_slot :
  assert property (coef_rsp_o.done && !coef_rsp_o.err |-> slot_before(
      slot, ACCESS_DONE_DELAY
  ) == index_row(
      coef_req_i.index
  ));

  a_write_no_data :
  assert property (coef_rsp_o.done && coef_req_i.write |-> coef_rsp_o.rdata == '0);

  a_read_sign_extend :
  assert property (coef_rsp_o.done && !coef_rsp_o.err && !coef_req_i.write |->
                   coef_rsp_o.rdata[DATA_W-1:EC_COEF_W-1] == '0 ||
                   coef_rsp_o.rdata[DATA_W-1:EC_COEF_W-1] == '1);

  // Check the environment
  a_request_held :
  assert property (ec_req && !coef_rsp_o.done |=> ec_req && $stable(coef_req_i));

  a_reset_ends_at_boundary :
  assert property ($fell(in_reset) |-> slot == '0);

  a_slot_steps :
  assert property (!frame_i.last |=> slot == $past(slot) + 1'b1);

  a_slot_wraps :
  assert property (frame_i.last |=> slot == '0);

  a_last_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_i.last == (slot == slot_t'(SLOTS - 1)));

  // A pair reset clears the transmitter in mid-frame
  a_symbol_per_frame :
  assert property (!frame_i.last && !in_reset |=> $stable(sym_i.x));

endmodule
