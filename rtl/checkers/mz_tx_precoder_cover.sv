// Precoder cover points
module mz_tx_precoder_cover #(
    parameter int unsigned SUM_W = 24,
    parameter int unsigned SYM_W = 12
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    acc_done_s3,
    input logic signed [SUM_W-1:0] rounded
);

  localparam logic signed [SUM_W-1:0] PLUS_ONE = SUM_W'(1) <<< (SYM_W - 1);
  localparam logic signed [SUM_W-1:0] MINUS_ONE = -PLUS_ONE;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Modulo wrap of the rounded sum, and +1.0 and -1.0 exactly
  c_wrap_down :
  cover property (acc_done_s3 && rounded > PLUS_ONE);
  c_wrap_up :
  cover property (acc_done_s3 && rounded < MINUS_ONE);
  c_plus_one :
  cover property (acc_done_s3 && rounded == PLUS_ONE);
  c_minus_one :
  cover property (acc_done_s3 && rounded == MINUS_ONE);

endmodule
