// One chip on its testbench interface
module mz_tb_chip
  import mz_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned LANES = 16
) (
    mz_tb_if tb_if
);
  timeunit 1ps; timeprecision 1ps;

  // Hold the inputs idle and the reset released until the test drives them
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
  end

`ifdef MZ_GLS
  `include "mz_gls_dut.svh"
`else
  mz_top #(
      .NUM_PAIRS(NUM_PAIRS),
      .LANES    (LANES)
  ) u_top (
      .clk_i             (tb_if.clk_i),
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
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_observe
    assign tb_if.obs_sym[p] = u_top.gen_pair[p].u_pair.tx_shp_sym;
    assign tb_if.obs_echo[p] = u_top.gen_pair[p].u_pair.ec_rx_echo;
    assign tb_if.obs_residual[p] = u_top.gen_pair[p].u_pair.rx_nlms_residual;
    assign tb_if.obs_step[p] = u_top.gen_pair[p].u_pair.nlms_ec_step;
    assign tb_if.obs_count[p] = u_top.gen_pair[p].u_pair.ec_ctl_count;
    assign tb_if.obs_status[p] = u_top.gen_pair[p].u_pair.nlms_ctl_status;
    assign tb_if.obs_z[p] = u_top.gen_pair[p].u_pair.rx_tcs_z;
    assign tb_if.obs_dec[p] = u_top.gen_pair[p].u_pair.tcs_rx_dec;
    assign tb_if.obs_err[p] = u_top.gen_pair[p].u_pair.tcs_nlms_err;
    assign tb_if.obs_xf[p] = u_top.gen_pair[p].u_pair.rx_ec_xf;
    assign tb_if.obs_pre_wr[p] = u_top.gen_pair[p].u_pair.tcs_tx_pre_wr;
    assign tb_if.obs_dfe_export[p] = u_top.gen_pair[p].u_pair.tcs_tx_dfe_export;
    assign tb_if.obs_tcs_status[p] = u_top.gen_pair[p].u_pair.tcs_status_o;
    assign tb_if.obs_tcs_event[p] = u_top.gen_pair[p].u_pair.tcs_event_o;
    assign tb_if.obs_state[p] = u_top.gen_pair[p].u_pair.ctl_cfg_i.state;
  end
`endif
endmodule
