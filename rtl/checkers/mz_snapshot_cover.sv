// Snapshot cover points, one per pair
module mz_snapshot_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic boundary_i,
    input logic in_reset_d_i,
    input logic req_i,
    input logic release_i,
    input logic req_take,
    input logic release_take,
    input logic in_force_q,
    input logic req_pending_q
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Requested, in force and released
  c_requested :
  cover property (req_take);
  c_request_in_boundary :
  cover property (req_take && boundary_i);
  c_in_force :
  cover property (!in_force_q ##1 in_force_q);
  c_release_requested :
  cover property (release_take);
  c_released :
  cover property (in_force_q && !in_reset_d_i ##1 !in_force_q);

  // Requests that meet
  c_request_with_release :
  cover property (req_i && release_i);
  c_request_in_force :
  cover property (req_i && !release_i && in_force_q);
  c_reset_in_force :
  cover property (in_force_q && in_reset_d_i);
  c_reset_with_request :
  cover property (req_pending_q && in_reset_d_i);

endmodule
