// Echo canceller unit testbench
module mz_ec_tb;
  timeunit 1ps; timeprecision 1ps;

  import mz_pkg::*;
  import mz_ec_tb_pkg::*;

  parameter int unsigned LANES = 16;

  localparam time CLK_HALF = 5208ps;

  logic clk_i;
  mz_ec_tb_env env;
  string test_name;
  int unsigned seed;

  // Clock
  initial clk_i = 1'b0;
  always #(CLK_HALF) clk_i = ~clk_i;

  mz_ec_tb_if tb_if (.clk_i(clk_i));

  // The step control's copy of the filtered symbols is not checked here
  ec_xf_t pass_xf;
  logic   unused_pass_xf;

  assign unused_pass_xf = ^pass_xf;

  mz_ec #(
      .LANES(LANES)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (tb_if.rst_ni),
      .frame_i   (tb_if.frame_i),
      .ctl_cfg_i (tb_if.ctl_cfg_i),
      .cfg_i     (tb_if.cfg_i),
      .sym_i     (tb_if.sym_i),
      .xf_i      (tb_if.xf_i),
      .step_i    (tb_if.step_i),
      .echo_o    (tb_if.echo_o),
      .count_o   (tb_if.count_o),
      .pass_xf_o (pass_xf),
      .coef_req_i(tb_if.coef_req_i),
      .coef_rsp_o(tb_if.coef_rsp_o)
  );

  // Checks at the rising edge, stimulus at the falling edge
  always @(posedge clk_i) begin
    if (env != null) env.sample();
  end

  always @(negedge clk_i) begin
    if (env != null) env.drive();
  end

  initial begin
    longint limit;

    // Quiet inputs until the first falling edge
    tb_if.rst_ni = 1'b0;
    tb_if.frame_i = '0;
    tb_if.ctl_cfg_i = '0;
    tb_if.ctl_cfg_i.in_reset = 1'b1;
    tb_if.cfg_i = '0;
    tb_if.cfg_i.leak_shift = 4'd8;
    tb_if.cfg_i.eps = 16'd16;
    tb_if.sym_i = '0;
    tb_if.xf_i = '0;
    tb_if.step_i = '0;
    tb_if.coef_req_i = '0;

    // Test name and seed
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ec_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("[ec_tb] test %s, seed %0d, LANES %0d", test_name, seed, LANES);

    env = new(tb_if, test_name, LANES, seed);
    if (env.configure()) begin
      env.start();
      limit = env.cycle_limit();

      // Run until the test has its passes, with a cycle watchdog
      while (!env.finished && env.cycle < limit) @(posedge clk_i);
      if (!env.finished) env.fail($sformatf("watchdog: no end after %0d cycles", limit));
    end
    @(negedge clk_i);
    env.report();

    // End with a failing exit status where the simulator goes on after $error
    if (env.errors != 0) $fatal(1, "[ec_tb] %0d errors", env.errors);
    $finish;
  end
endmodule
