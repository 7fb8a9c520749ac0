// Step control proof top
module mz_nlms_formal
  import mz_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input pair_ctl_t    ctl_cfg_i,
    input adapt_cfg_t   cfg_i,
    input tx_sym_t      sym_i,
    input rx_residual_t residual_i,
    input tcs_err_t     err_i,
    input ec_xf_t       pass_xf_i
);

  // Start every trace in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Run the frame timer
  frame_t frame;
  logic [mz_ctl_pkg::FRAME_COUNT_W-1:0] frame_count;

  mz_frame_timer u_frame_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_o      (frame),
      .frame_count_o(frame_count)
  );

  nlms_ec_step_t step;
  nlms_status_t  status;

  mz_nlms u_nlms (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .sym_i     (sym_i),
      .residual_i(residual_i),
      .err_i     (err_i),
      .pass_xf_i (pass_xf_i),
      .step_o    (step),
      .status_o  (status)
  );

  // Tie off the outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{frame_count, step, status};

endmodule
