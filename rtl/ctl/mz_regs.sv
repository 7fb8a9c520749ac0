// Global registers, timing reference and interrupt
module mz_regs
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned LANES     = 16
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            boundary_i,
    input  logic        [FRAME_COUNT_W-1:0] frame_count_i,
    input  reg_req_t                        req_i,
    output reg_rsp_t                        rsp_o,
    output pair_req_t   [    NUM_PAIRS-1:0] pair_req_o,
    input  reg_rsp_t    [    NUM_PAIRS-1:0] pair_rsp_i,
    input  pair_state_e [    NUM_PAIRS-1:0] pair_state_i,
    input  pair_state_e [    NUM_PAIRS-1:0] pair_state_next_i,
    input  logic        [    NUM_PAIRS-1:0] pair_irq_i,
    output role_e                           role_o,
    output ref_pair_t                       pll_ref_pair_o,
    output logic                            pll_ref_hold_o,
    output logic                            irq_o
);

  // CHIP_CTRL
  role_e                       role_q;
  role_e                       role_active_q;
  ref_pair_t                   ref_pair_q;
  logic                        ref_auto_q;

  // Reference in use
  ref_pair_t                   ref_q;
  ref_pair_t                   ref_cur;
  logic                        slave_start_q;
  logic                        hold_q;
  logic                        release_q;
  ref_pair_t                   ref_d;
  logic                        hold_d;
  logic                        release_d;

  logic                        irq_q;

  window_sel_t                 window_sel;
  offset_t                     offset;
  logic                        global_sel;
  logic                        global_mapped;
  logic                        global_ro;
  logic                        global_err;
  word_t                       global_rdata;
  word_t                       chip_ctrl_word;
  word_t                       chip_status_word;
  word_t                       pairs_word;
  word_t                       irq_summary_word;
  logic                        ref_pair_range_err;
  logic                        chip_ctrl_wr;
  role_e                       role_next;
  logic                        pair_hit;
  logic        [NUM_PAIRS-1:0] pair_sel;

  logic        [REF_PAIRS-1:0] pair_usable;
  logic        [REF_PAIRS-1:0] pair_usable_next;
  logic        [REF_PAIRS-1:0] pair_candidate;
  logic        [REF_PAIRS-1:0] pair_first;
  logic        [REF_PAIRS-1:0] pair_older_q        [REF_PAIRS];
  logic        [REF_PAIRS-1:0] pair_older_d        [REF_PAIRS];
  logic                        ref_usable;
  logic                        ref_usable_next;
  logic                        preferred_candidate;
  logic                        move_found;
  ref_pair_t                   move_pair;
  logic                        boundary;

  assign window_sel = req_i.addr[APB_ADDR_W-1:WINDOW_W];
  assign offset     = req_i.addr[WINDOW_W-1:0];
  assign global_sel = (window_sel == '0);
  assign boundary   = boundary_i;

  // Route pair windows
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_pair_req
    assign pair_sel[p]          = (window_sel == window_sel_t'(p + 1));
    assign pair_req_o[p].valid  = req_i.valid & pair_sel[p];
    assign pair_req_o[p].write  = req_i.write;
    assign pair_req_o[p].offset = offset;
    assign pair_req_o[p].wdata  = req_i.wdata;
  end

  // Assemble read words
  always_comb begin
    chip_ctrl_word = '0;
    chip_ctrl_word[CHIP_CTRL_ROLE_BIT] = role_q;
    chip_ctrl_word[CHIP_CTRL_REF_PAIR_LSB+:REF_PAIR_W] = ref_pair_q;
    chip_ctrl_word[CHIP_CTRL_REF_AUTO_BIT] = ref_auto_q;

    chip_status_word = '0;
    chip_status_word[CHIP_STATUS_REF_LSB+:REF_PAIR_W] = ref_q;
    chip_status_word[CHIP_STATUS_HOLD_BIT] = hold_q;

    pairs_word = '0;
    pairs_word[PAIRS_NUM_LSB+:PAIRS_NUM_W] = PAIRS_NUM_W'(NUM_PAIRS);
    pairs_word[PAIRS_LANES_LSB+:PAIRS_LANES_W] = PAIRS_LANES_W'(LANES);

    irq_summary_word = word_t'(pair_irq_i);
  end

  // Decode global registers
  always_comb begin
    global_mapped = 1'b1;
    global_ro     = 1'b1;
    global_rdata  = '0;
    case (offset)
      OFS_ID:          global_rdata = ID_VALUE;
      OFS_VERSION:     global_rdata = VERSION_VALUE;
      OFS_CHIP_CTRL: begin
        global_ro    = 1'b0;
        global_rdata = chip_ctrl_word;
      end
      OFS_CHIP_STATUS: global_rdata = chip_status_word;
      OFS_FRAME_COUNT: global_rdata = word_t'(frame_count_i);
      OFS_IRQ_SUMMARY: global_rdata = irq_summary_word;
      OFS_PAIRS:       global_rdata = pairs_word;
      default:         global_mapped = 1'b0;
    endcase
  end

  // Check the reference pair against the pairs built
  assign ref_pair_range_err = {1'b0, req_i.wdata[CHIP_CTRL_REF_PAIR_LSB+:REF_PAIR_W]} >=
                              (REF_PAIR_W + 1)'(NUM_PAIRS);
  assign global_err = ~global_mapped | (req_i.write & (global_ro | ref_pair_range_err));
  assign chip_ctrl_wr = req_i.valid & req_i.write & global_sel & (offset == OFS_CHIP_CTRL) &
                        ~global_err;

  // Select the response
  assign pair_hit = |pair_sel;
  always_comb begin
    rsp_o = '0;
    if (req_i.valid) begin
      if (global_sel) begin
        rsp_o.ready = 1'b1;
        rsp_o.err   = global_err;
        rsp_o.rdata = global_rdata;
      end else if (pair_hit) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (pair_sel[p]) rsp_o = pair_rsp_i[p];
        end
      end else begin
        rsp_o.ready = 1'b1;
        rsp_o.err   = 1'b1;
      end
    end
  end

  // Write CHIP_CTRL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q     <= ROLE_MASTER;
      ref_pair_q <= '0;
      ref_auto_q <= 1'b1;
    end else if (chip_ctrl_wr) begin
      role_q     <= role_e'(req_i.wdata[CHIP_CTRL_ROLE_BIT]);
      ref_pair_q <= req_i.wdata[CHIP_CTRL_REF_PAIR_LSB+:REF_PAIR_W];
      ref_auto_q <= req_i.wdata[CHIP_CTRL_REF_AUTO_BIT];
    end
  end

  // Apply the role at the frame boundary, a write in slot 47 included
  assign role_next = chip_ctrl_wr ? role_e'(req_i.wdata[CHIP_CTRL_ROLE_BIT]) : role_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_active_q <= ROLE_MASTER;
    end else if (boundary) begin
      role_active_q <= role_next;
    end
  end

  // Mark the first cycle of a slave after a master, in which the reference
  // in use is the REF_PAIR of the same CHIP_CTRL value as the role
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slave_start_q <= 1'b0;
    end else begin
      slave_start_q <= boundary & (role_active_q == ROLE_MASTER) & (role_next == ROLE_SLAVE);
    end
  end

  assign ref_cur = slave_start_q ? ref_pair_q : ref_q;

  // Find usable pairs and the candidates of a move. A candidate is usable
  // in slot 47 and after the boundary, so a pair reset written in slot 47,
  // a failure or a state left at the boundary keeps a pair out.
  always_comb begin
    pair_usable      = '0;
    pair_usable_next = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_usable[p] = (pair_state_i[p] inside {[ST_FAR_TRAIN : ST_DATA]});
      pair_usable_next[p] = (pair_state_next_i[p] inside {[ST_FAR_TRAIN : ST_DATA]});
    end
    pair_candidate = pair_usable & pair_usable_next;
  end

  // Order the usable pairs by the edge at which they became usable. Bit q
  // of row p is set while both are usable and p became usable first.
  always_comb begin
    for (int p = 0; p < REF_PAIRS; p++) begin
      for (int q = 0; q < REF_PAIRS; q++) begin
        pair_older_d[p][q] = pair_usable_next[p] & pair_usable_next[q] &
                             (pair_older_q[p][q] | (pair_usable[p] & ~pair_usable[q]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < REF_PAIRS; p++) pair_older_q[p] <= '0;
    end else begin
      for (int p = 0; p < REF_PAIRS; p++) pair_older_q[p] <= pair_older_d[p];
    end
  end

  // Pick the candidate usable longest, the lowest-numbered among equals
  always_comb begin
    for (int p = 0; p < REF_PAIRS; p++) begin
      pair_first[p] = pair_candidate[p];
      for (int q = 0; q < REF_PAIRS; q++) begin
        if (pair_candidate[q] && pair_older_q[q][p]) pair_first[p] = 1'b0;
      end
    end
  end

  assign ref_usable          = pair_usable[ref_cur];
  assign ref_usable_next     = pair_usable_next[ref_cur];
  assign preferred_candidate = pair_candidate[ref_pair_q];

  always_comb begin
    move_found = 1'b0;
    move_pair  = '0;
    if (preferred_candidate) begin
      move_found = 1'b1;
      move_pair  = ref_pair_q;
    end else if (ref_auto_q) begin
      for (int p = REF_PAIRS - 1; p >= 0; p--) begin
        if (pair_first[p]) begin
          move_found = 1'b1;
          move_pair  = ref_pair_t'(p);
        end
      end
    end
  end

  // Move the reference. Hold follows the pair in use with the state it has
  // after this edge, so it rises in the cycle the pair is lost and falls in
  // the cycle it is usable again. A move is decided at the first boundary
  // after the loss, and hold stays high for one more frame while the PLL
  // takes up the new pair's phase word.
  always_comb begin
    ref_d     = ref_cur;
    hold_d    = hold_q;
    release_d = release_q;
    if (role_active_q == ROLE_MASTER) begin
      ref_d     = ref_pair_q;
      hold_d    = 1'b0;
      release_d = 1'b0;
    end else if (!ref_usable_next) begin
      hold_d    = 1'b1;
      release_d = 1'b0;
      if (boundary && !ref_usable && move_found) begin
        ref_d     = move_pair;
        release_d = 1'b1;
      end
    end else if (hold_q && !release_q) begin
      hold_d = 1'b0;
    end else if (boundary) begin
      if (release_q) begin
        hold_d    = 1'b0;
        release_d = 1'b0;
      end
      if ((ref_cur != ref_pair_q) && preferred_candidate) begin
        ref_d = ref_pair_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q     <= '0;
      hold_q    <= 1'b0;
      release_q <= 1'b0;
    end else begin
      ref_q     <= ref_d;
      hold_q    <= hold_d;
      release_q <= release_d;
    end
  end

  // Register the interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |pair_irq_i;
    end
  end

  assign role_o         = role_active_q;
  assign pll_ref_pair_o = ref_q;
  assign pll_ref_hold_o = hold_q;
  assign irq_o          = irq_q;

endmodule
