// Decision unit
module mz_tcs
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  frame_t                     frame_i,
    input  pair_ctl_t                  ctl_cfg_i,
    input  adapt_cfg_t                 adapt_cfg_i,
    input  rx_cfg_t                    rx_cfg_i,
    input  rx_z_t                      z_i,
    output tcs_dec_t                   dec_o,
    output tcs_err_t                   err_o,
    output pre_wr_t                    pre_wr_o,
    output pre_coef_t   [DFE_TAPS-1:0] dfe_export_o,
    output tcs_status_t                status_o,
    output tcs_event_t                 event_o,
    output logic                       rx_overrun_o,
    // Receive payload
    output logic                       payload_valid_o,
    output beat_t                      payload_data_o,
    output bits_t                      payload_bits_o,
    input  logic                       payload_ready_i,
    // Coefficient access
    input  coef_req_t                  coef_req_i,
    output coef_rsp_t                  coef_rsp_o
);

  logic far_master;

  assign far_master = (ctl_cfg_i.role == ROLE_SLAVE);

  // Mode and index
  logic        clear;
  logic        data;
  logic        first;
  data_index_t data_index;
  logic        export_start;
  logic        export_run;
  logic        dfe_adapt;
  logic        deframer_marker;
  vit_sym_t    slicer_vit_sym;

  mz_tcs_mode u_mode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (frame_i.slot),
      .state_i       (ctl_cfg_i.state),
      .in_reset_i    (ctl_cfg_i.in_reset),
      .guard_i       (adapt_cfg_i.guard),
      .marker_i      (deframer_marker),
      .vit_take_i    (slicer_vit_sym.valid),
      .clear_o       (clear),
      .data_o        (data),
      .first_o       (first),
      .index_o       (data_index),
      .export_start_o(export_start),
      .export_run_o  (export_run),
      .dfe_adapt_o   (dfe_adapt)
  );

  // Slicer
  dfe_fb_t  dfe_slicer_feedback;
  tcs_bit_t slicer_bit;

  mz_tcs_slicer u_slicer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .z_i       (z_i),
      .data_i    (data),
      .feedback_i(dfe_slicer_feedback),
      .bits_i    (ctl_cfg_i.rx_bits),
      .first_i   (first),
      .vit_sym_o (slicer_vit_sym),
      .dec_o     (dec_o),
      .err_o     (err_o),
      .bit_o     (slicer_bit)
  );

  // Feedback equalizer
  mz_tcs_dfe u_dfe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .clear_i   (clear),
      .mu_shift_i(rx_cfg_i.dfe_mu_shift),
      .snap_i    (rx_cfg_i.snap_dfe),
      .dec_i     (slicer_bit),
      .e_i       (err_o.e),
      .adapt_i   (dfe_adapt),
      .ffe_on_i  (rx_cfg_i.ffe_on),
      .feedback_o(dfe_slicer_feedback),
      .export_o  (dfe_export_o),
      .coef_req_i(coef_req_i),
      .coef_rsp_o(coef_rsp_o)
  );

  // Export frame receiver
  deframer_e deframer_state;
  logic      deframer_good;
  logic      deframer_bad;
  logic      deframer_rate_load;
  logic      hold_far;
  logic      far_ack;
  logic      far_marker;
  logic      locked;
  bits_t     far_bits;

  mz_tcs_deframer u_deframer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .start_i     (export_start),
      .run_i       (export_run),
      .far_master_i(far_master),
      .bit_i       (slicer_bit),
      .pre_wr_o    (pre_wr_o),
      .marker_o    (deframer_marker),
      .good_o      (deframer_good),
      .bad_o       (deframer_bad),
      .rate_load_o (deframer_rate_load),
      .state_o     (deframer_state),
      .hold_far_o  (hold_far),
      .far_ack_o   (far_ack),
      .far_marker_o(far_marker),
      .locked_o    (locked),
      .far_bits_o  (far_bits)
  );

  // Trellis decoder, cleared outside data mode. A growth still in flight
  // when data mode ends in mid-frame is dropped with the symbol it belongs to.
  logic                       vit_clear;
  rx_beat_t                   vit_fifo_beat;
  logic     [PM_GROWTH_W-1:0] vit_growth;
  logic                       vit_growth_valid;

  assign vit_clear = !data;

  mz_tcs_viterbi u_viterbi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame_i),
      .clear_i       (vit_clear),
      .far_master_i  (far_master),
      .sym_i         (slicer_vit_sym),
      .beat_o        (vit_fifo_beat),
      .growth_o      (vit_growth),
      .growth_valid_o(vit_growth_valid)
  );

  // Receive payload. Empty the FIFO at the edge that starts a pair reset,
  // because valid must be low from the first cycle of the reset.
  mz_tcs_rx_fifo u_rx_fifo (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (ctl_cfg_i.in_reset_next),
      .beat_i   (vit_fifo_beat),
      .valid_o  (payload_valid_o),
      .data_o   (payload_data_o),
      .bits_o   (payload_bits_o),
      .ready_i  (payload_ready_i),
      .overrun_o(rx_overrun_o)
  );

  // Status and events for the control unit
  assign status_o = '{
          rx_data: data,
          rx_data_index: data_index,
          hold_far: hold_far,
          far_ack: far_ack,
          far_marker: far_marker,
          locked: locked,
          deframer: deframer_state,
          far_bits: far_bits
      };

  assign event_o = '{
          export_good: deframer_good,
          export_bad: deframer_bad,
          rate_load: deframer_rate_load,
          growth_valid: vit_growth_valid & data,
          growth: vit_growth
      };

  // Only these fields of the shared configuration reach the decision unit
  logic unused_cfg;

  assign unused_cfg = ^{
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.shp_swap_req,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_load,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    adapt_cfg_i.freeze,
    adapt_cfg_i.snap_ec,
    adapt_cfg_i.leak_shift,
    adapt_cfg_i.eps,
    adapt_cfg_i.mu_track,
    adapt_cfg_i.mu_gear,
    adapt_cfg_i.gear_len,
    adapt_cfg_i.rx_gain,
    adapt_cfg_i.dc_shift,
    rx_cfg_i.ffe_ref_tap,
    rx_cfg_i.ffe_ref_value,
    rx_cfg_i.ffe_mu_shift,
    rx_cfg_i.snap_ffe,
    rx_cfg_i.kp,
    rx_cfg_i.ki,
    rx_cfg_i.i_en
  };

endmodule
