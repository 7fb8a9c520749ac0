// Gate-level top and observation points

// Instantiate the netlist, which is built for TB_PAIRS and TB_LANES and takes
// no parameters
mz_top u_top (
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

// The netlist keeps each pair and its units with the ports of the text, but
// names the pair instances by escaped identifiers and drops the nets between
// the units, so the testbench reads the units' own ports in every pair.

// Pair 0
assign tb_if.obs_sym[0] = u_top.\gen_pair[0].u_pair .u_tx.sym_o;
assign tb_if.obs_echo[0] = u_top.\gen_pair[0].u_pair .u_ec.echo_o;
assign tb_if.obs_residual[0] = u_top.\gen_pair[0].u_pair .u_rx.residual_o;
assign tb_if.obs_step[0] = u_top.\gen_pair[0].u_pair .u_nlms.step_o;
assign tb_if.obs_count[0] = u_top.\gen_pair[0].u_pair .u_ec.count_o;
assign tb_if.obs_status[0] = u_top.\gen_pair[0].u_pair .u_nlms.status_o;
assign tb_if.obs_z[0] = u_top.\gen_pair[0].u_pair .u_rx.z_o;
assign tb_if.obs_dec[0] = u_top.\gen_pair[0].u_pair .u_tcs.dec_o;
assign tb_if.obs_err[0] = u_top.\gen_pair[0].u_pair .u_tcs.err_o;
assign tb_if.obs_xf[0] = u_top.\gen_pair[0].u_pair .u_rx.xf_o;
assign tb_if.obs_pre_wr[0] = u_top.\gen_pair[0].u_pair .u_tcs.pre_wr_o;
assign tb_if.obs_dfe_export[0] = u_top.\gen_pair[0].u_pair .u_tcs.dfe_export_o;
assign tb_if.obs_tcs_status[0] = u_top.\gen_pair[0].u_pair .u_tcs.status_o;
assign tb_if.obs_tcs_event[0] = u_top.\gen_pair[0].u_pair .u_tcs.event_o;

// Pair 1
assign tb_if.obs_sym[1] = u_top.\gen_pair[1].u_pair .u_tx.sym_o;
assign tb_if.obs_echo[1] = u_top.\gen_pair[1].u_pair .u_ec.echo_o;
assign tb_if.obs_residual[1] = u_top.\gen_pair[1].u_pair .u_rx.residual_o;
assign tb_if.obs_step[1] = u_top.\gen_pair[1].u_pair .u_nlms.step_o;
assign tb_if.obs_count[1] = u_top.\gen_pair[1].u_pair .u_ec.count_o;
assign tb_if.obs_status[1] = u_top.\gen_pair[1].u_pair .u_nlms.status_o;
assign tb_if.obs_z[1] = u_top.\gen_pair[1].u_pair .u_rx.z_o;
assign tb_if.obs_dec[1] = u_top.\gen_pair[1].u_pair .u_tcs.dec_o;
assign tb_if.obs_err[1] = u_top.\gen_pair[1].u_pair .u_tcs.err_o;
assign tb_if.obs_xf[1] = u_top.\gen_pair[1].u_pair .u_rx.xf_o;
assign tb_if.obs_pre_wr[1] = u_top.\gen_pair[1].u_pair .u_tcs.pre_wr_o;
assign tb_if.obs_dfe_export[1] = u_top.\gen_pair[1].u_pair .u_tcs.dfe_export_o;
assign tb_if.obs_tcs_status[1] = u_top.\gen_pair[1].u_pair .u_tcs.status_o;
assign tb_if.obs_tcs_event[1] = u_top.\gen_pair[1].u_pair .u_tcs.event_o;

// Pair 2
assign tb_if.obs_sym[2] = u_top.\gen_pair[2].u_pair .u_tx.sym_o;
assign tb_if.obs_echo[2] = u_top.\gen_pair[2].u_pair .u_ec.echo_o;
assign tb_if.obs_residual[2] = u_top.\gen_pair[2].u_pair .u_rx.residual_o;
assign tb_if.obs_step[2] = u_top.\gen_pair[2].u_pair .u_nlms.step_o;
assign tb_if.obs_count[2] = u_top.\gen_pair[2].u_pair .u_ec.count_o;
assign tb_if.obs_status[2] = u_top.\gen_pair[2].u_pair .u_nlms.status_o;
assign tb_if.obs_z[2] = u_top.\gen_pair[2].u_pair .u_rx.z_o;
assign tb_if.obs_dec[2] = u_top.\gen_pair[2].u_pair .u_tcs.dec_o;
assign tb_if.obs_err[2] = u_top.\gen_pair[2].u_pair .u_tcs.err_o;
assign tb_if.obs_xf[2] = u_top.\gen_pair[2].u_pair .u_rx.xf_o;
assign tb_if.obs_pre_wr[2] = u_top.\gen_pair[2].u_pair .u_tcs.pre_wr_o;
assign tb_if.obs_dfe_export[2] = u_top.\gen_pair[2].u_pair .u_tcs.dfe_export_o;
assign tb_if.obs_tcs_status[2] = u_top.\gen_pair[2].u_pair .u_tcs.status_o;
assign tb_if.obs_tcs_event[2] = u_top.\gen_pair[2].u_pair .u_tcs.event_o;

// Pair 3
assign tb_if.obs_sym[3] = u_top.\gen_pair[3].u_pair .u_tx.sym_o;
assign tb_if.obs_echo[3] = u_top.\gen_pair[3].u_pair .u_ec.echo_o;
assign tb_if.obs_residual[3] = u_top.\gen_pair[3].u_pair .u_rx.residual_o;
assign tb_if.obs_step[3] = u_top.\gen_pair[3].u_pair .u_nlms.step_o;
assign tb_if.obs_count[3] = u_top.\gen_pair[3].u_pair .u_ec.count_o;
assign tb_if.obs_status[3] = u_top.\gen_pair[3].u_pair .u_nlms.status_o;
assign tb_if.obs_z[3] = u_top.\gen_pair[3].u_pair .u_rx.z_o;
assign tb_if.obs_dec[3] = u_top.\gen_pair[3].u_pair .u_tcs.dec_o;
assign tb_if.obs_err[3] = u_top.\gen_pair[3].u_pair .u_tcs.err_o;
assign tb_if.obs_xf[3] = u_top.\gen_pair[3].u_pair .u_rx.xf_o;
assign tb_if.obs_pre_wr[3] = u_top.\gen_pair[3].u_pair .u_tcs.pre_wr_o;
assign tb_if.obs_dfe_export[3] = u_top.\gen_pair[3].u_pair .u_tcs.dfe_export_o;
assign tb_if.obs_tcs_status[3] = u_top.\gen_pair[3].u_pair .u_tcs.status_o;
assign tb_if.obs_tcs_event[3] = u_top.\gen_pair[3].u_pair .u_tcs.event_o;
