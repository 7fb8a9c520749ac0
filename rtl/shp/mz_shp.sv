// Polyphase transmit shaper
module mz_shp
  import mz_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  frame_t      frame_i,
    input  pair_ctl_t   ctl_cfg_i,
    input  tx_sym_t     sym_i,
    output dac_wr_t     dac_wr_o,
    output shp_status_t status_o,
    input  coef_req_t   coef_req_i,
    output coef_rsp_t   coef_rsp_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned STEP_W = $clog2(SHP_TAPS_PER_PHASE);
  localparam int unsigned LANE_W = $clog2(SHP_PHASES);
  localparam int unsigned TAP_W = STEP_W + LANE_W;
  localparam int unsigned LINE_LEN = SHP_TAPS_PER_PHASE - 1;
  localparam int unsigned ACC_W = SHP_COEF_W + SYM_W + STEP_W;
  localparam int unsigned STEP_SPAN = 2 ** STEP_W;
  localparam int unsigned TAP_SPAN = 2 ** TAP_W;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [TAP_W-1:0] tap_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  localparam step_t LAST_STEP = step_t'(SHP_TAPS_PER_PHASE - 1);
  localparam lane_t LAST_LANE = lane_t'(SHP_PHASES - 1);
  localparam shp_coef_t COEF_ZERO = '0;
  localparam sym_t SYM_ZERO = '0;

  logic in_reset;
  logic frame_end;

  assign in_reset  = ctl_cfg_i.in_reset;
  assign frame_end = frame_i.last;

  // Select the bank and hold a swap request
  logic bank_q;
  logic bank_d;
  logic bank_en;
  logic swap_pending_q;
  logic swap_pending_d;
  logic swap_due;

  assign swap_due = swap_pending_q | ctl_cfg_i.shp_swap_req;
  assign bank_en  = in_reset | (frame_end & swap_due);
  assign bank_d   = in_reset ? 1'b0 : ~bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (bank_en) begin
      bank_q <= bank_d;
    end
  end

  // A request in slot 47 is served by the swap at the same edge, so it is
  // not left pending.
  assign swap_pending_d = ~in_reset & ~frame_end & swap_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_pending_q <= 1'b0;
    end else begin
      swap_pending_q <= swap_pending_d;
    end
  end

  assign status_o.bank = bank_q;
  assign status_o.swap_pending = swap_pending_q;

  // Decode the coefficient request
  logic coef_hit;
  logic coef_bank;
  logic coef_index_ok;
  logic coef_bank_busy;
  logic coef_err;
  logic coef_wr_en;
  tap_t coef_tap;
  shp_coef_t coef_bank_d;

  assign coef_hit = coef_req_i.valid &
                    ((coef_req_i.space == CS_SHP0) | (coef_req_i.space == CS_SHP1));
  assign coef_bank = (coef_req_i.space == CS_SHP1);
  assign coef_index_ok = (coef_req_i.index < COEF_INDEX_W'(SHP_TAPS));
  assign coef_bank_busy = coef_req_i.write & (coef_bank == bank_q);
  assign coef_err = coef_hit & (in_reset | ~coef_index_ok | coef_bank_busy);
  assign coef_wr_en = coef_hit & coef_req_i.write & ~coef_err;
  assign coef_tap = coef_index_ok ? coef_req_i.index[TAP_W-1:0] : '0;
  assign coef_bank_d = in_reset ? COEF_ZERO : shp_coef_t'(coef_req_i.wdata[SHP_COEF_W-1:0]);

  // Write the coefficient banks
  shp_coef_t coef_bank_q[BANKS][SHP_TAPS];
  logic [BANKS-1:0][SHP_TAPS-1:0] coef_bank_en;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned tap = 0; tap < SHP_TAPS; tap++) begin
        coef_bank_en[bank][tap] = in_reset |
            (coef_wr_en & (coef_bank == bank[0]) & (coef_tap == tap_t'(tap)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_bank_q <= '{default: '0};
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned tap = 0; tap < SHP_TAPS; tap++) begin
          if (coef_bank_en[bank][tap]) coef_bank_q[bank][tap] <= coef_bank_d;
        end
      end
    end
  end

  // Pad the banks to a power of two for the read multiplexers
  shp_coef_t coef_view[BANKS][TAP_SPAN];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_view_bank
    for (genvar tap = 0; tap < TAP_SPAN; tap++) begin : g_view_tap
      if (tap < SHP_TAPS) begin : g_coef
        assign coef_view[bank][tap] = coef_bank_q[bank][tap];
      end else begin : g_pad
        assign coef_view[bank][tap] = COEF_ZERO;
      end
    end
  end

  // Answer the coefficient request
  logic coef_rd_en;

  assign coef_rd_en = coef_hit & ~coef_req_i.write & ~coef_err;

  assign coef_rsp_o.done = coef_hit;
  assign coef_rsp_o.err = coef_err;
  assign coef_rsp_o.rdata = coef_rd_en ? $unsigned(DATA_W'(coef_view[coef_bank][coef_tap])) : '0;

  // Shift the symbol delay line, x(n-1) first
  sym_t sym_line_q  [LINE_LEN];
  logic sym_line_en;

  assign sym_line_en = in_reset | frame_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_line_q <= '{default: '0};
    end else if (sym_line_en) begin
      for (int unsigned age = 0; age < LINE_LEN; age++) begin
        if (in_reset) begin
          sym_line_q[age] <= '0;
        end else if (age == 0) begin
          sym_line_q[age] <= sym_i.x;
        end else begin
          sym_line_q[age] <= sym_line_q[age-1];
        end
      end
    end
  end

  // Fetch tap step k in slot k. x(n) is taken straight from the transmitter,
  // which holds it for the whole frame.
  sym_t sym_hist[STEP_SPAN];
  logic fetch_en;
  step_t fetch_step;
  sym_t fetch_sym;

  for (genvar age = 0; age < STEP_SPAN; age++) begin : g_hist
    if (age == 0) begin : g_new
      assign sym_hist[age] = sym_i.x;
    end else if (age < SHP_TAPS_PER_PHASE) begin : g_old
      assign sym_hist[age] = sym_line_q[age-1];
    end else begin : g_pad
      assign sym_hist[age] = SYM_ZERO;
    end
  end

  // Decode the fetch slots and the step one slot ahead. The timer leaves
  // reset in slot 0, the first fetch slot.
  logic  fetch_en_q;
  step_t fetch_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_en_q   <= 1'b1;
      fetch_step_q <= '0;
    end else begin
      fetch_en_q <= frame_i.last || (frame_i.slot < SLOT_W'(SHP_TAPS_PER_PHASE - 1));
      fetch_step_q <= (frame_i.slot < SLOT_W'(SHP_TAPS_PER_PHASE - 1)) ?
          STEP_W'(frame_i.slot + slot_t'(1)) : '0;
    end
  end

  assign fetch_en   = fetch_en_q;
  assign fetch_step = fetch_step_q;
  assign fetch_sym  = sym_hist[fetch_step];

  // Register the operands
  sym_t tap_sym_s1;
  shp_coef_t tap_coef_s1[SHP_PHASES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_sym_s1  <= '0;
      tap_coef_s1 <= '{default: '0};
    end else if (fetch_en) begin
      tap_sym_s1 <= fetch_sym;
      for (int unsigned lane = 0; lane < SHP_PHASES; lane++) begin
        tap_coef_s1[lane] <= coef_view[bank_q][{fetch_step, lane_t'(lane)}];
      end
    end
  end

  // Pipeline the tap flags. The datapath runs on in a pair reset and only its
  // writes are dropped. A reset ends at a frame boundary, so nothing computed
  // in it reaches a later frame.
  logic tap_valid_s1;
  logic tap_valid_s2;
  logic tap_valid_s3;
  logic tap_first_s1;
  logic tap_first_s2;
  (* keep *) logic [SHP_PHASES-1:0] lane_first_s3;
  logic tap_last_s1;
  logic tap_last_s2;
  logic tap_last_s3;
  logic acc_done_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_s1  <= 1'b0;
      tap_valid_s2  <= 1'b0;
      tap_valid_s3  <= 1'b0;
      tap_first_s1  <= 1'b0;
      tap_first_s2  <= 1'b0;
      lane_first_s3 <= '0;
      tap_last_s1   <= 1'b0;
      tap_last_s2   <= 1'b0;
      tap_last_s3   <= 1'b0;
      acc_done_s4   <= 1'b0;
    end else begin
      tap_valid_s1  <= fetch_en;
      tap_valid_s2  <= tap_valid_s1;
      tap_valid_s3  <= tap_valid_s2;
      tap_first_s1  <= fetch_en & (fetch_step == '0);
      tap_first_s2  <= tap_first_s1;
      lane_first_s3 <= {SHP_PHASES{tap_first_s2}};
      tap_last_s1   <= fetch_en & (fetch_step == LAST_STEP);
      tap_last_s2   <= tap_last_s1;
      tap_last_s3   <= tap_last_s2;
      acc_done_s4   <= tap_valid_s3 & tap_last_s3;
    end
  end

  // Multiply and accumulate per phase. Each lane has its own copy of the
  // restart flag, kept apart in synthesis, to keep its fan-out off the
  // accumulators.
  acc_t lane_acc[SHP_PHASES];

  for (genvar lane = 0; lane < SHP_PHASES; lane++) begin : g_lane
    mz_shp_lane #(
        .ACC_W(ACC_W)
    ) u_lane (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .part_en_i(tap_valid_s1),
        .prod_en_i(tap_valid_s2),
        .acc_en_i(tap_valid_s3),
        .acc_load_i(lane_first_s3[lane]),
        .coef_s1_i(tap_coef_s1[lane]),
        .sym_s1_i(tap_sym_s1),
        .acc_o(lane_acc[lane])
    );
  end

  // Round one phase per cycle, phase 0 first
  logic  round_active;
  lane_t round_phase_q;
  lane_t round_phase_d;

  assign round_active  = acc_done_s4 | (round_phase_q != '0);
  assign round_phase_d = (round_phase_q == LAST_LANE) ? '0 : round_phase_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_phase_q <= '0;
    end else if (round_active) begin
      round_phase_q <= round_phase_d;
    end
  end

  // Round half up and saturate
  sample_t round_sample;

  assign round_sample = sample_t'(round_sat(
      arith_t'(lane_acc[round_phase_q]), ACC_W, SHP_SHIFT, SAMPLE_W
  ));

  // Register the DAC write
  logic shp_dac_valid_q;
  sample_t shp_dac_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shp_dac_valid_q <= 1'b0;
    end else begin
      shp_dac_valid_q <= round_active;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shp_dac_sample_q <= '0;
    end else if (round_active) begin
      shp_dac_sample_q <= round_sample;
    end
  end

  // Drop every write during a pair reset
  assign dac_wr_o.valid  = shp_dac_valid_q & ~in_reset;
  assign dac_wr_o.sample = shp_dac_sample_q;

  // Tie off unused inputs
  logic unused_inputs;

  assign unused_inputs = ^{
    ctl_cfg_i.state,
    ctl_cfg_i.role,
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_load,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    ctl_cfg_i.in_reset_next,
    sym_i.on,
    coef_req_i.wdata[DATA_W-1:SHP_COEF_W]
  };

endmodule
