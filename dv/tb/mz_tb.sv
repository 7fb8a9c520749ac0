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

  // Clock
  initial clk_i = 1'b0;
  always #(TB_CLK_HALF_PS) clk_i = ~clk_i;

  mz_tb_if #(.NUM_PAIRS(TB_PAIRS)) tb_if (.clk_i(clk_i));

`ifdef MZ_GLS
  `include "mz_gls_dut.svh"
`else
  mz_top #(
      .NUM_PAIRS(TB_PAIRS),
      .LANES    (TB_LANES)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (tb_if.rst_ni),
      .apb_psel_i        (tb_if.apb_psel_i),
      .apb_penable_i     (tb_if.apb_penable_i),
      .apb_pwrite_i      (tb_if.apb_pwrite_i),
      .apb_paddr_i       (tb_if.apb_paddr_i),
      .apb_pwdata_i      (tb_if.apb_pwdata_i),
      .apb_pstrb_i       (tb_if.apb_pstrb_i),
      .apb_pprot_i       (tb_if.apb_pprot_i),
      .apb_prdata_o      (tb_if.apb_prdata_o),
      .apb_pready_o      (tb_if.apb_pready_o),
      .apb_pslverr_o     (tb_if.apb_pslverr_o),
      .irq_o             (tb_if.irq_o),
      .dac_strobe_i      (tb_if.dac_strobe_i),
      .dac_data_o        (tb_if.dac_data_o),
      .adc_strobe_i      (tb_if.adc_strobe_i),
      .adc_data_i        (tb_if.adc_data_i),
      .pll_phase_o       (tb_if.pll_phase_o),
      .pll_ref_pair_o    (tb_if.pll_ref_pair_o),
      .pll_ref_hold_o    (tb_if.pll_ref_hold_o),
      .tx_payload_valid_i(tb_if.tx_payload_valid_i),
      .tx_payload_data_i (tb_if.tx_payload_data_i),
      .tx_payload_ready_o(tb_if.tx_payload_ready_o),
      .tx_payload_bits_o (tb_if.tx_payload_bits_o),
      .rx_payload_valid_o(tb_if.rx_payload_valid_o),
      .rx_payload_data_o (tb_if.rx_payload_data_o),
      .rx_payload_bits_o (tb_if.rx_payload_bits_o),
      .rx_payload_ready_i(tb_if.rx_payload_ready_i)
  );

  // Observation points of each pair
  for (genvar p = 0; p < TB_PAIRS; p++) begin : gen_observe
    assign tb_if.obs_sym[p] = dut.gen_pair[p].u_pair.tx_shp_sym;
    assign tb_if.obs_echo[p] = dut.gen_pair[p].u_pair.ec_rx_echo;
    assign tb_if.obs_residual[p] = dut.gen_pair[p].u_pair.rx_nlms_residual;
    assign tb_if.obs_step[p] = dut.gen_pair[p].u_pair.nlms_ec_step;
    assign tb_if.obs_count[p] = dut.gen_pair[p].u_pair.ec_ctl_count;
    assign tb_if.obs_status[p] = dut.gen_pair[p].u_pair.nlms_ctl_status;
    assign tb_if.obs_z[p] = dut.gen_pair[p].u_pair.rx_tcs_z;
    assign tb_if.obs_dec[p] = dut.gen_pair[p].u_pair.tcs_rx_dec;
    assign tb_if.obs_err[p] = dut.gen_pair[p].u_pair.tcs_nlms_err;
    assign tb_if.obs_xf[p] = dut.gen_pair[p].u_pair.rx_ec_xf;
    assign tb_if.obs_pre_wr[p] = dut.gen_pair[p].u_pair.tcs_tx_pre_wr;
    assign tb_if.obs_dfe_export[p] = dut.gen_pair[p].u_pair.tcs_tx_dfe_export;
    assign tb_if.obs_tcs_status[p] = dut.gen_pair[p].u_pair.tcs_status_o;
    assign tb_if.obs_tcs_event[p] = dut.gen_pair[p].u_pair.tcs_event_o;
  end
`endif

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
    tb_if.rst_ni = 1'b1;
    tb_if.apb_psel_i = 1'b0;
    tb_if.apb_penable_i = 1'b0;
    tb_if.apb_pwrite_i = 1'b0;
    tb_if.apb_paddr_i = '0;
    tb_if.apb_pwdata_i = '0;
    tb_if.apb_pstrb_i = '0;
    tb_if.apb_pprot_i = '0;
    tb_if.dac_strobe_i = '0;
    tb_if.adc_strobe_i = '0;
    tb_if.adc_data_i = '0;
    tb_if.tx_payload_valid_i = '0;
    tb_if.tx_payload_data_i = '0;
    tb_if.rx_payload_ready_i = '0;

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
