// Receive schedule proof top
module mz_rx_formal
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input pair_ctl_t  ctl_cfg_i,
    input adapt_cfg_t cfg_i,
    input rx_cfg_t    rx_cfg_i,
    input adc_rd_t    adc_i,
    input ec_echo_t   echo_i,
    input tx_sym_t    sym_i,
    input coef_req_t  coef_req_i,
    input logic       marker_i,
    input logic       vit_take_i,
    input bits_t      bits_i,
    input res_t       z_value_i,
    input dfe_fb_t    feedback_i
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

  // Receive unit
  tcs_dec_t     dec;
  rx_residual_t residual;
  rx_z_t        z;
  rx_xf_t       xf;
  phase_t       phase;
  rx_status_t   rx_status;
  coef_rsp_t    rx_coef_rsp;

  mz_rx u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .ctl_cfg_i (ctl_cfg_i),
      .cfg_i     (cfg_i),
      .rx_cfg_i  (rx_cfg_i),
      .adc_i     (adc_i),
      .echo_i    (echo_i),
      .sym_i     (sym_i),
      .dec_i     (dec),
      .residual_o(residual),
      .z_o       (z),
      .xf_o      (xf),
      .phase_o   (phase),
      .status_o  (rx_status),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(rx_coef_rsp)
  );

  // The decision unit's top is still a placeholder, so its mode, slicer and
  // feedback equalizer are joined here as the receiver specification
  // connects them. The marker, the trellis decoder's take and the receive
  // rate are left free.
  //
  // The slicer takes z(n) with a free value and a free feedback sum. This
  // covers every value the equalizers can form and keeps their multipliers
  // out of the proof, which is about slots only.
  logic        clear;
  logic        data;
  logic        first;
  data_index_t index;
  logic        export_start;
  logic        export_run;
  logic        dfe_adapt;

  mz_tcs_mode u_mode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (frame.slot),
      .state_i       (ctl_cfg_i.state),
      .in_reset_i    (ctl_cfg_i.in_reset),
      .guard_i       (cfg_i.guard),
      .marker_i      (marker_i),
      .vit_take_i    (vit_take_i),
      .clear_o       (clear),
      .data_o        (data),
      .first_o       (first),
      .index_o       (index),
      .export_start_o(export_start),
      .export_run_o  (export_run),
      .dfe_adapt_o   (dfe_adapt)
  );

  rx_z_t    slicer_z;
  dfe_fb_t  feedback;
  vit_sym_t vit_sym;
  tcs_err_t err;
  tcs_bit_t dec_bit;

  assign slicer_z = '{valid: z.valid, z: z_value_i};

  mz_tcs_slicer u_slicer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .z_i       (slicer_z),
      .data_i    (data),
      .feedback_i(feedback_i),
      .bits_i    (bits_i),
      .first_i   (first),
      .vit_sym_o (vit_sym),
      .dec_o     (dec),
      .err_o     (err),
      .bit_o     (dec_bit)
  );

  pre_coef_t [DFE_TAPS-1:0] dfe_export;
  coef_rsp_t                dfe_coef_rsp;

  mz_tcs_dfe u_dfe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame),
      .clear_i   (clear),
      .mu_shift_i(rx_cfg_i.dfe_mu_shift),
      .snap_i    (rx_cfg_i.snap_dfe),
      .dec_i     (dec_bit),
      .e_i       (dec.e),
      .adapt_i   (dfe_adapt),
      .ffe_on_i  (rx_cfg_i.ffe_on),
      .feedback_o(feedback),
      .export_o  (dfe_export),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(dfe_coef_rsp)
  );

  // Tie off the outputs that no property reads
  logic unused_outputs;

  assign unused_outputs = ^{frame_count, z.z, feedback, residual, phase, rx_status, rx_coef_rsp, index,
                            export_start, export_run, vit_sym, dfe_export, dfe_coef_rsp};

endmodule

// Check the schedule inside the receive unit, with the decision unit's
// pulses as they reach it
bind mz_rx_formal mz_rx_schedule_props u_schedule_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_i      (frame),
    .in_reset     (ctl_cfg_i.in_reset),
    .z            (z),
    .xf           (xf),
    .dec          (dec),
    .err          (err),
    .ffe_write    (u_rx.lms_write),
    .ffe_mul_start(u_rx.ffe_strobe.upd_mul1),
    .ffe_e        (u_rx.u_ffe.e_q),
    .dfe_update   (u_dfe.update_en),
    .dfe_step_load(u_dfe.dfe_step_en_q),
    .feedback_load(u_dfe.dfe_round_en_q)
);
