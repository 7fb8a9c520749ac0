// Top-level testbench
module mz_tb;
  timeunit 1ps; timeprecision 1ps;

  import mz_tb_pkg::*;

  logic clk_i;
  int unsigned seed;
  string test_name;
  mz_tb_env env;
  mz_tb_test test;
  bit sample_seeded;
  bit drive_seeded;

  mz_tb_clock u_clock (.clk_o(clk_i));

  mz_tb_if #(.NUM_PAIRS(TB_PAIRS)) tb_if (.clk_i(clk_i));

  mz_tb_chip #(
      .NUM_PAIRS(TB_PAIRS),
      .LANES    (TB_LANES)
  ) dut (
      .tb_if(tb_if)
  );

  // Reference and checks at the rising edge, stimulus at the falling edge.
  // Each process seeds its own generator so that +SEED alone decides a run.
  always @(posedge clk_i) begin
    if (env != null) begin
      if (!sample_seeded) begin
        void'($urandom(seed ^ 32'h5A5A_0001));
        sample_seeded = 1;
      end
      env.sample();
    end
  end

  always @(negedge clk_i) begin
    if (env != null) begin
      if (!drive_seeded) begin
        void'($urandom(seed ^ 32'h5A5A_0002));
        drive_seeded = 1;
      end
      env.drive();
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tx_pam_all";
    void'($value$plusargs("ERROR_LIMIT=%d", tb_error_limit));
    void'($urandom(seed));
    tb_info($sformatf("seed %0d", seed));

    env  = new(tb_if);
    test = mz_tb_make_test(test_name, env);
    if (test == null) begin
      $display("TEST FAILED: %s (no such test)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end

    // Assert the reset with an edge before the first clock edge, so that a
    // design started from random state sees it
    #(TB_CLK_HALF_PS / 2);
    tb_if.rst_ni = 1'b0;
    test.run();
  end
endmodule
