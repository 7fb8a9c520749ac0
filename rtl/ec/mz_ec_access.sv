// Echo coefficient access on the pass
module mz_ec_access
  import mz_pkg::*;
#(
    parameter  int unsigned LANES  = 16,
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  slot_t                                      slot_i,
    input  logic                                       in_reset_i,
    input  coef_req_t                                  coef_req_i,
    output coef_rsp_t                                  coef_rsp_o,
    input  logic signed [    LANES-1:0][EC_COEF_W-1:0] rd_coef_s1_i,
    output logic        [    LANES-1:0]                replace_s4_o,
    output logic signed [EC_COEF_W-1:0]                replace_coef_s4_o
);

  localparam int unsigned WINDOW_WORDS = EC_ROWS * LANES;
  localparam bit LANES_POW2 = ((LANES & (LANES - 1)) == 0);

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [COEF_INDEX_W-1:0] index_t;
  typedef logic signed [EC_COEF_W-1:0] coef_t;

  localparam index_t WINDOW_END = index_t'(WINDOW_WORDS);

  // Decode the request
  logic  ec_req;
  logic  index_ok;
  logic  req_refused;
  slot_t req_row;
  lane_t req_lane;
  coef_t req_coef;

  assign ec_req = coef_req_i.valid & (coef_req_i.space == CS_EC);
  assign index_ok = (coef_req_i.index < WINDOW_END);
  assign req_refused = in_reset_i | ~index_ok;
  assign req_coef = coef_t'(coef_req_i.wdata[EC_COEF_W-1:0]);

  if (LANES_POW2) begin : g_row_shift
    assign req_row  = slot_t'(coef_req_i.index >> LANE_W);
    assign req_lane = lane_t'(coef_req_i.index);
  end else begin : g_row_compare
    // Compare against every row start, as the lane count is no power of two
    always_comb begin
      req_row = '0;
      for (int unsigned row = 1; row < EC_ROWS; row++) begin
        if (coef_req_i.index >= index_t'(row * LANES)) req_row = slot_t'(row);
      end
      req_lane = lane_t'(coef_req_i.index - index_t'(req_row * LANES));
    end
  end

  // Decode the read slot of every row one slot ahead
  function automatic slot_t slot_ahead(slot_t target);
    return (target == '0) ? slot_t'(LAST_SLOT) : target - slot_t'(1);
  endfunction

  localparam int unsigned ROW_STROBES = 2 ** $bits(slot_t);

  logic [    EC_ROWS-1:0] row_slot_q;
  logic [ROW_STROBES-1:0] row_strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_slot_q <= EC_ROWS'(1);
    end else begin
      for (int unsigned row = 0; row < EC_ROWS; row++) begin
        row_slot_q[row] <= (slot_i == slot_ahead(slot_t'(row)));
      end
    end
  end

  // Give every row number a strobe, so that the pick needs no range check
  assign row_strobe = ROW_STROBES'(row_slot_q);

  // Take the access at the read slot of its row
  logic busy_q;
  logic busy_en;
  logic take;
  logic done;

  assign take = ec_req & ~req_refused & ~busy_q & row_strobe[req_row];
  assign busy_en = take | done | ~ec_req | in_reset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (busy_en) begin
      busy_q <= take;
    end
  end

  // Follow the row to its registered read data
  logic  hit_s0;
  logic  hit_s1;
  logic  hit_write_s0;
  lane_t hit_lane_s0;
  coef_t hit_coef_s0;
  coef_t hit_rd_coef_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_s0 <= 1'b0;
      hit_s1 <= 1'b0;
    end else begin
      hit_s0 <= take;
      hit_s1 <= hit_s0 & ec_req & ~in_reset_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_write_s0 <= 1'b0;
      hit_lane_s0  <= '0;
      hit_coef_s0  <= '0;
    end else if (take) begin
      hit_write_s0 <= coef_req_i.write;
      hit_lane_s0  <= req_lane;
      hit_coef_s0  <= req_coef;
    end
  end

  // Pick the lane at the macro output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_rd_coef_s1 <= '0;
    end else if (hit_s0) begin
      hit_rd_coef_s1 <= rd_coef_s1_i[hit_lane_s0];
    end
  end

  // Complete two slots after the read slot. A refused access, or one that a
  // pair reset overtakes, completes at once with an error.
  logic  rsp_err;
  logic  rsp_read;
  coef_t rsp_coef;

  assign done = ec_req & (req_refused | hit_s1);
  assign rsp_err = ec_req & req_refused;
  assign rsp_read = done & ~rsp_err & ~hit_write_s0;
  assign rsp_coef = hit_rd_coef_s1;

  assign coef_rsp_o.done = done;
  assign coef_rsp_o.err = rsp_err;
  assign coef_rsp_o.rdata = rsp_read ? DATA_W'(rsp_coef) : '0;

  // Carry a completed write to the write-back of its row
  logic  wr_s2;
  logic  wr_s3;
  lane_t wr_lane_s2;
  lane_t wr_lane_s3;
  coef_t wr_coef_s2;
  coef_t wr_coef_s3;
  logic  wr_take;

  assign wr_take = done & ~rsp_err & hit_write_s0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_s2 <= 1'b0;
      wr_s3 <= 1'b0;
    end else begin
      wr_s2 <= wr_take;
      wr_s3 <= wr_s2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_lane_s2 <= '0;
      wr_coef_s2 <= '0;
    end else if (wr_take) begin
      wr_lane_s2 <= hit_lane_s0;
      wr_coef_s2 <= hit_coef_s0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_lane_s3 <= '0;
      wr_coef_s3 <= '0;
    end else if (wr_s2) begin
      wr_lane_s3 <= wr_lane_s2;
      wr_coef_s3 <= wr_coef_s2;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_replace
    assign replace_s4_o[lane] = wr_s3 & (wr_lane_s3 == lane_t'(lane));
  end

  assign replace_coef_s4_o = wr_coef_s3;

  // Tie off unused inputs
  logic unused_inputs;

  assign unused_inputs = ^coef_req_i.wdata[DATA_W-1:EC_COEF_W];

endmodule
