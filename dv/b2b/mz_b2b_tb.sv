// Back-to-back testbench
module mz_b2b_tb;
  timeunit 1ps; timeprecision 1ps;

  import mz_tb_pkg::*;
  import mz_b2b_pkg::*;

  logic clk_i;
  int unsigned seed;
  string test_name;
  mz_b2b_env env;
  mz_b2b_test test;
  bit sample_seeded;
  bit drive_seeded;

  mz_tb_clock u_clock (.clk_o(clk_i));

  mz_tb_if #(.NUM_PAIRS(TB_PAIRS)) master_if (.clk_i(clk_i));
  mz_tb_if #(.NUM_PAIRS(TB_PAIRS)) slave_if (.clk_i(clk_i));

  mz_tb_chip #(
      .NUM_PAIRS(TB_PAIRS),
      .LANES    (TB_LANES)
  ) master (
      .tb_if(master_if)
  );

  mz_tb_chip #(
      .NUM_PAIRS(TB_PAIRS),
      .LANES    (TB_LANES)
  ) slave (
      .tb_if(slave_if)
  );

  // Checks at the rising edge, stimulus at the falling edge, each process
  // with its own generator so that +SEED alone decides a run
  always @(posedge clk_i) begin
    if (env != null) begin
      if (!sample_seeded) begin
        void'($urandom(seed ^ 32'h5A5A_0101));
        sample_seeded = 1;
      end
      env.sample();
    end
  end

  always @(negedge clk_i) begin
    if (env != null) begin
      if (!drive_seeded) begin
        void'($urandom(seed ^ 32'h5A5A_0102));
        drive_seeded = 1;
      end
      env.drive();
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "b2b_data_short";
    void'($urandom(seed));
    tb_info($sformatf("seed %0d", seed));

    env  = new(master_if, slave_if, seed);
    test = mz_b2b_make_test(test_name, env);
    if (test == null) begin
      $display("TEST FAILED: %s (no such test)", test_name);
      $fatal(1, "unknown test %s", test_name);
    end

    // Assert the reset with an edge before the first clock edge, so that a
    // design started from random state sees it
    #(TB_CLK_HALF_PS / 2);
    master_if.rst_ni = 1'b0;
    slave_if.rst_ni  = 1'b0;
    test.run();
  end
endmodule
