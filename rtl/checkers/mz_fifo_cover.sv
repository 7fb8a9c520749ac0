// FIFO occupancy cover points
module mz_fifo_cover #(
    // Name each FIFO, because Verilator merges the cover points of instances
    // that share their parameters
    parameter string       FIFO    = "fifo",
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned DEPTH   = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               run_i,
    input logic [COUNT_W-1:0] count_i
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Both ends of the occupancy
  c_full :
  cover property (run_i && count_i == FULL_COUNT);
  c_empty :
  cover property (run_i && count_i == '0);

endmodule
