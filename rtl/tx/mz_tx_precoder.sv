// Tomlinson-Harashima precoder
module mz_tx_precoder
  import mz_pkg::*;
  import mz_tx_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  frame_t                      frame_i,
    input  logic                        run_i,
    input  logic                        map_slot_i,
    input  sym_t                        level_i,
    input  sym_t                        line_i,
    output sym_t                        head_o,
    output sym_t                        sym_o,
    input  logic                        pre_load_req_i,
    output logic                        pre_load_pending_o,
    input  logic                        deframe_we_i,
    input  logic      [PRE_INDEX_W-1:0] deframe_tap_i,
    input  pre_coef_t                   deframe_coef_i,
    input  logic                        stage_we_i,
    input  logic      [PRE_INDEX_W-1:0] coef_index_i,
    input  pre_coef_t                   coef_wdata_i,
    output pre_coef_t                   stage_rdata_o,
    output pre_coef_t                   active_rdata_o
);

  // Two lanes cover taps 1 to 32 and 33 to 64, operands taken in slots 0 to 31
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned STEP_W = PRE_INDEX_W - LANE_W;
  localparam slot_t PRODUCT_LAST_SLOT = slot_t'(PRE_TAPS / LANES - 1);

  // Split x into a signed high half and an unsigned low half
  localparam int unsigned LOW_W = SYM_W / 2;
  localparam int unsigned HIGH_W = SYM_W - LOW_W;
  localparam int unsigned LOW_PRODUCT_W = PRE_COEF_W + LOW_W + 1;
  localparam int unsigned HIGH_PRODUCT_W = PRE_COEF_W + HIGH_W;
  localparam int unsigned PRODUCT_W = PRE_COEF_W + SYM_W;
  localparam int unsigned ACC_W = PRODUCT_W + $clog2(PRE_TAPS);
  localparam int unsigned SUM_W = ACC_W + 1;

  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t ROUND_HALF = sum_t'(1) <<< (PRE_FRAC - 1);

  pre_coef_t                  stage_q        [PRE_TAPS];
  pre_coef_t                  stage_d        [PRE_TAPS];
  pre_coef_t                  active_q       [PRE_TAPS];
  sym_t                       line_q         [PRE_TAPS];
  logic                       load;
  logic                       pending_q;
  logic                       pending_en;

  logic          [STEP_W-1:0] step_q;
  logic                       opd_slot_q;
  logic                       opd_first_q;
  logic                       opd_last_q;
  logic                       opd_take;
  pre_coef_t                  opd_coef_s0    [   LANES];
  sym_t                       opd_x_s0       [   LANES];
  logic                       opd_valid_s0;
  logic                       opd_first_s0;
  logic                       opd_last_s0;
  low_product_t               mul_add_low_s1 [   LANES];
  high_product_t              mul_add_high_s1[   LANES];
  logic                       mul_valid_s1;
  logic                       mul_first_s1;
  logic                       mul_last_s1;
  product_t                   mul_acc_prod_s2[   LANES];
  logic                       mul_valid_s2;
  logic                       mul_first_s2;
  logic                       mul_last_s2;
  acc_t                       acc_q;
  acc_t                       acc_base;
  logic                       acc_done_s3;

  sym_t                       level_q;
  sum_t                       target;
  sum_t                       sum;
  // The modulo wrap keeps only the low bits of the rounded sum.
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t                       rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t                       sym_q;

  // Apply the staging writes, which a same-cycle load also copies. The
  // deframer wins over a bus write of the same tap.
  always_comb begin
    stage_d = stage_q;
    if (stage_we_i) begin
      stage_d[coef_index_i] = coef_wdata_i;
    end
    if (deframe_we_i) begin
      stage_d[deframe_tap_i] = deframe_coef_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '{default: '0};
    end else if (clear_i) begin
      stage_q <= '{default: '0};
    end else if (stage_we_i || deframe_we_i) begin
      stage_q <= stage_d;
    end
  end

  // Load the active bank at the boundary after PRE_LOAD
  assign load = frame_i.last && (pending_q || pre_load_req_i);
  assign pending_en = pre_load_req_i || load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
    end else if (pending_en) begin
      pending_q <= !load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '{default: '0};
    end else if (clear_i) begin
      active_q <= '{default: '0};
    end else if (load) begin
      active_q <= stage_d;
    end
  end

  // Shift every transmitted symbol into the delay line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '{default: '0};
    end else if (clear_i) begin
      line_q <= '{default: '0};
    end else if (frame_i.last) begin
      line_q[0] <= line_i;
      for (int unsigned k = 1; k < PRE_TAPS; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end
  end

  // Read for the coefficient bus
  assign stage_rdata_o  = stage_q[coef_index_i];
  assign active_rdata_o = active_q[coef_index_i];

  // Decode the operand slots and the tap step one slot ahead. The timer
  // leaves reset in slot 0, so the slot-0 decodes reset high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= '0;
      opd_slot_q  <= 1'b1;
      opd_first_q <= 1'b1;
      opd_last_q  <= 1'b0;
    end else begin
      step_q      <= frame_i.last ? '0 : STEP_W'(frame_i.slot + slot_t'(1));
      opd_slot_q  <= frame_i.last || (frame_i.slot < PRODUCT_LAST_SLOT);
      opd_first_q <= frame_i.last;
      opd_last_q  <= (frame_i.slot == PRODUCT_LAST_SLOT - slot_t'(1));
    end
  end

  assign opd_take = run_i && opd_slot_q;

  // Register the coefficient and delay-line entry of each lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opd_valid_s0 <= 1'b0;
      opd_first_s0 <= 1'b0;
      opd_last_s0  <= 1'b0;
    end else if (clear_i) begin
      opd_valid_s0 <= 1'b0;
      opd_first_s0 <= 1'b0;
      opd_last_s0  <= 1'b0;
    end else begin
      opd_valid_s0 <= opd_take;
      opd_first_s0 <= opd_take && opd_first_q;
      opd_last_s0  <= opd_take && opd_last_q;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_operand
    logic [PRE_INDEX_W-1:0] index;

    assign index = {LANE_W'(lane), step_q};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opd_coef_s0[lane] <= '0;
        opd_x_s0[lane]    <= '0;
      end else if (clear_i) begin
        opd_coef_s0[lane] <= '0;
        opd_x_s0[lane]    <= '0;
      end else if (opd_take) begin
        opd_coef_s0[lane] <= active_q[index];
        opd_x_s0[lane]    <= line_q[index];
      end
    end
  end

  // Form partial products (multiply stage 1)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_s1 <= 1'b0;
      mul_first_s1 <= 1'b0;
      mul_last_s1  <= 1'b0;
    end else if (clear_i) begin
      mul_valid_s1 <= 1'b0;
      mul_first_s1 <= 1'b0;
      mul_last_s1  <= 1'b0;
    end else begin
      mul_valid_s1 <= opd_valid_s0;
      mul_first_s1 <= opd_first_s0;
      mul_last_s1  <= opd_last_s0;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pre_coef_t coef;
    sym_t      x;

    assign coef = opd_coef_s0[lane];
    assign x    = opd_x_s0[lane];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mul_add_low_s1[lane]  <= '0;
        mul_add_high_s1[lane] <= '0;
      end else if (clear_i) begin
        mul_add_low_s1[lane]  <= '0;
        mul_add_high_s1[lane] <= '0;
      end else if (opd_valid_s0) begin
        mul_add_low_s1[lane] <= low_product_t'(coef) * low_product_t'($signed(
            {1'b0, x[LOW_W-1:0]}
        ));
        mul_add_high_s1[lane] <= high_product_t'(coef) * high_product_t'($signed(x[SYM_W-1:LOW_W]));
      end
    end

    // Add the partial products (multiply stage 2)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mul_acc_prod_s2[lane] <= '0;
      end else if (clear_i) begin
        mul_acc_prod_s2[lane] <= '0;
      end else if (mul_valid_s1) begin
        mul_acc_prod_s2[lane] <= (product_t'(mul_add_high_s1[lane]) <<< LOW_W) +
            product_t'(mul_add_low_s1[lane]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_s2 <= 1'b0;
      mul_first_s2 <= 1'b0;
      mul_last_s2  <= 1'b0;
    end else if (clear_i) begin
      mul_valid_s2 <= 1'b0;
      mul_first_s2 <= 1'b0;
      mul_last_s2  <= 1'b0;
    end else begin
      mul_valid_s2 <= mul_valid_s1;
      mul_first_s2 <= mul_first_s1;
      mul_last_s2  <= mul_last_s1;
    end
  end

  // Accumulate both lanes at full precision (stage 3)
  assign acc_base = mul_first_s2 ? acc_t'(0) : acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (clear_i) begin
      acc_q <= '0;
    end else if (mul_valid_s2) begin
      acc_q <= acc_base + acc_t'(mul_acc_prod_s2[0]) + acc_t'(mul_acc_prod_s2[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_done_s3 <= 1'b0;
    end else if (clear_i) begin
      acc_done_s3 <= 1'b0;
    end else begin
      acc_done_s3 <= mul_valid_s2 && mul_last_s2;
    end
  end

  // Hold a(n) from the mapping slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (clear_i) begin
      level_q <= '0;
    end else if (run_i && map_slot_i) begin
      level_q <= level_i;
    end
  end

  // Subtract, round and wrap to Q0.11
  assign target  = sum_t'(level_q) <<< PRE_FRAC;
  assign sum     = target - sum_t'(acc_q);
  assign rounded = (sum + ROUND_HALF) >>> PRE_FRAC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_q <= '0;
    end else if (clear_i) begin
      sym_q <= '0;
    end else if (acc_done_s3) begin
      sym_q <= sym_t'(rounded[SYM_W-1:0]);
    end
  end

  assign head_o             = line_q[0];
  assign sym_o              = sym_q;
  assign pre_load_pending_o = pending_q;

endmodule
