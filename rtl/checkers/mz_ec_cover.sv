// Echo canceller cover points
module mz_ec_cover
  import mz_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      in_reset,
    input logic      round_en,
    input logic      round_over,
    input logic      round_negative,
    input logic      lane_acc_sat,
    input logic      lane_coef_sat,
    input coef_req_t coef_req_i,
    input coef_rsp_t coef_rsp_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic ec_req;

  assign ec_req = coef_req_i.valid && coef_req_i.space == CS_EC;

  // Saturation of the estimate, the lane sums and the coefficients
  c_estimate_top :
  cover property (round_en && round_over && !round_negative);
  c_estimate_bottom :
  cover property (round_en && round_over && round_negative);
  c_lane_sum_saturated :
  cover property (lane_acc_sat);
  c_coef_saturated :
  cover property (lane_coef_sat);

  // A pair reset that meets an access waiting for its row
  c_reset_overtakes_access :
  cover property (ec_req && !coef_rsp_o.done && !in_reset ##1 ec_req && in_reset);
  c_access_refused_in_reset :
  cover property (ec_req && in_reset && coef_rsp_o.err);

endmodule
