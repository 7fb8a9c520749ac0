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

  // Clock
  initial clk_i = 1'b0;
  always #(TB_CLK_HALF_PS) clk_i = ~clk_i;

  mz_tb_if #(.NUM_PAIRS(TB_PAIRS)) master_if (.clk_i(clk_i));
  mz_tb_if #(.NUM_PAIRS(TB_PAIRS)) slave_if (.clk_i(clk_i));
  mz_b2b_if #(
      .CHIPS    (B2B_CHIPS),
      .NUM_PAIRS(TB_PAIRS)
  ) obs_if (
      .clk_i(clk_i)
  );

  mz_top #(
      .NUM_PAIRS(TB_PAIRS),
      .LANES    (TB_LANES)
  ) master (
      .clk_i             (clk_i),
      .rst_ni            (master_if.rst_ni),
      .apb_psel_i        (master_if.apb_psel_i),
      .apb_penable_i     (master_if.apb_penable_i),
      .apb_pwrite_i      (master_if.apb_pwrite_i),
      .apb_paddr_i       (master_if.apb_paddr_i),
      .apb_pwdata_i      (master_if.apb_pwdata_i),
      .apb_pstrb_i       (master_if.apb_pstrb_i),
      .apb_pprot_i       (master_if.apb_pprot_i),
      .apb_prdata_o      (master_if.apb_prdata_o),
      .apb_pready_o      (master_if.apb_pready_o),
      .apb_pslverr_o     (master_if.apb_pslverr_o),
      .irq_o             (master_if.irq_o),
      .dac_strobe_i      (master_if.dac_strobe_i),
      .dac_data_o        (master_if.dac_data_o),
      .adc_strobe_i      (master_if.adc_strobe_i),
      .adc_data_i        (master_if.adc_data_i),
      .pll_phase_o       (master_if.pll_phase_o),
      .pll_ref_pair_o    (master_if.pll_ref_pair_o),
      .pll_ref_hold_o    (master_if.pll_ref_hold_o),
      .tx_payload_valid_i(master_if.tx_payload_valid_i),
      .tx_payload_data_i (master_if.tx_payload_data_i),
      .tx_payload_ready_o(master_if.tx_payload_ready_o),
      .tx_payload_bits_o (master_if.tx_payload_bits_o),
      .rx_payload_valid_o(master_if.rx_payload_valid_o),
      .rx_payload_data_o (master_if.rx_payload_data_o),
      .rx_payload_bits_o (master_if.rx_payload_bits_o),
      .rx_payload_ready_i(master_if.rx_payload_ready_i)
  );

  mz_top #(
      .NUM_PAIRS(TB_PAIRS),
      .LANES    (TB_LANES)
  ) slave (
      .clk_i             (clk_i),
      .rst_ni            (slave_if.rst_ni),
      .apb_psel_i        (slave_if.apb_psel_i),
      .apb_penable_i     (slave_if.apb_penable_i),
      .apb_pwrite_i      (slave_if.apb_pwrite_i),
      .apb_paddr_i       (slave_if.apb_paddr_i),
      .apb_pwdata_i      (slave_if.apb_pwdata_i),
      .apb_pstrb_i       (slave_if.apb_pstrb_i),
      .apb_pprot_i       (slave_if.apb_pprot_i),
      .apb_prdata_o      (slave_if.apb_prdata_o),
      .apb_pready_o      (slave_if.apb_pready_o),
      .apb_pslverr_o     (slave_if.apb_pslverr_o),
      .irq_o             (slave_if.irq_o),
      .dac_strobe_i      (slave_if.dac_strobe_i),
      .dac_data_o        (slave_if.dac_data_o),
      .adc_strobe_i      (slave_if.adc_strobe_i),
      .adc_data_i        (slave_if.adc_data_i),
      .pll_phase_o       (slave_if.pll_phase_o),
      .pll_ref_pair_o    (slave_if.pll_ref_pair_o),
      .pll_ref_hold_o    (slave_if.pll_ref_hold_o),
      .tx_payload_valid_i(slave_if.tx_payload_valid_i),
      .tx_payload_data_i (slave_if.tx_payload_data_i),
      .tx_payload_ready_o(slave_if.tx_payload_ready_o),
      .tx_payload_bits_o (slave_if.tx_payload_bits_o),
      .rx_payload_valid_o(slave_if.rx_payload_valid_o),
      .rx_payload_data_o (slave_if.rx_payload_data_o),
      .rx_payload_bits_o (slave_if.rx_payload_bits_o),
      .rx_payload_ready_i(slave_if.rx_payload_ready_i)
  );

  // Observation points of each pair
  for (genvar p = 0; p < TB_PAIRS; p++) begin : gen_observe
    assign obs_if.sym[0][p] = master.gen_pair[p].u_pair.tx_shp_sym;
    assign obs_if.residual[0][p] = master.gen_pair[p].u_pair.rx_nlms_residual;
    assign obs_if.z[0][p] = master.gen_pair[p].u_pair.rx_tcs_z;
    assign obs_if.dec[0][p] = master.gen_pair[p].u_pair.tcs_rx_dec;
    assign obs_if.err[0][p] = master.gen_pair[p].u_pair.tcs_nlms_err;
    assign obs_if.xf[0][p] = master.gen_pair[p].u_pair.rx_ec_xf;
    assign obs_if.state[0][p] = master.gen_pair[p].u_pair.ctl_cfg_i.state;
    assign obs_if.sym[1][p] = slave.gen_pair[p].u_pair.tx_shp_sym;
    assign obs_if.residual[1][p] = slave.gen_pair[p].u_pair.rx_nlms_residual;
    assign obs_if.z[1][p] = slave.gen_pair[p].u_pair.rx_tcs_z;
    assign obs_if.dec[1][p] = slave.gen_pair[p].u_pair.tcs_rx_dec;
    assign obs_if.err[1][p] = slave.gen_pair[p].u_pair.tcs_nlms_err;
    assign obs_if.xf[1][p] = slave.gen_pair[p].u_pair.rx_ec_xf;
    assign obs_if.state[1][p] = slave.gen_pair[p].u_pair.ctl_cfg_i.state;
  end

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
    master_if.rst_ni = 1'b1;
    slave_if.rst_ni  = 1'b1;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "b2b_data_short";
    void'($urandom(seed));
    tb_info($sformatf("seed %0d", seed));

    env  = new(master_if, slave_if, obs_if, seed);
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
