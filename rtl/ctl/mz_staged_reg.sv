// Staged register and its active copy
module mz_staged_reg #(
    parameter int unsigned             WIDTH = 1,
    parameter logic        [WIDTH-1:0] RESET = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             wr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             load_i,
    output logic [WIDTH-1:0] stage_o,
    output logic [WIDTH-1:0] active_o
);

  logic [WIDTH-1:0] stage_q;
  logic [WIDTH-1:0] active_q;
  logic [WIDTH-1:0] stage_d;

  // Forward a write in the load cycle into the active copy
  assign stage_d = wr_i ? wdata_i : stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= RESET;
    end else if (wr_i) begin
      stage_q <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= RESET;
    end else if (load_i) begin
      active_q <= stage_d;
    end
  end

  assign stage_o  = stage_q;
  assign active_o = active_q;

endmodule
