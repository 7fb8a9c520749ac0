// Receiver checker
module mz_rx_checker
  import mz_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input frame_t                      frame_i,
    input pair_ctl_t                   ctl_cfg_i,
    input adapt_cfg_t                  cfg_i,
    input rx_cfg_t                     rx_cfg_i,
    input adc_rd_t                     adc_i,
    input ec_echo_t                    echo_i,
    input tx_sym_t                     sym_i,
    input tcs_dec_t                    dec_i,
    input rx_residual_t                residual_o,
    input rx_z_t                       z_o,
    input rx_xf_t                      xf_o,
    input phase_t                      phase_o,
    input rx_status_t                  status_o,
    input coef_req_t                   coef_req_i,
    input coef_rsp_t                   coef_rsp_o,
    input logic         [FFE_TAPS-1:0] lms_write
);

  localparam slot_t ECHO1_SLOT = slot_t'(9);
  localparam slot_t RES1_SLOT = slot_t'(14);
  localparam slot_t ECHO0_SLOT = slot_t'(33);
  localparam slot_t RES0_SLOT = slot_t'(34);
  localparam logic [DC_SHIFT_W-1:0] DC_SHIFT_MIN = DC_SHIFT_W'(8);
  localparam logic [DC_SHIFT_W-1:0] DC_SHIFT_MAX = DC_SHIFT_W'(24);

  typedef logic signed [RES_W:0] res_wide_t;

  localparam res_wide_t RES_MAX = res_wide_t'({1'b0, {(RES_W - 1) {1'b1}}});
  localparam res_wide_t RES_MIN = -RES_MAX - res_wide_t'(1);

  localparam slot_t Z_VALID_SLOT = slot_t'(38);
  localparam slot_t XF_VALID_SLOT = slot_t'(31);
  localparam slot_t DEC_SLOT = slot_t'(40);
  localparam slot_t LOOP_SLOT = slot_t'(43);
  localparam slot_t STATUS_SLOT = slot_t'(44);
  localparam slot_t PHASE_SLOT = slot_t'(45);
  localparam slot_t LMS_LAST_SLOT = slot_t'(10);
  localparam logic [MU_SHIFT_W-1:0] MU_SHIFT_MIN = MU_SHIFT_W'(2);
  localparam logic [MU_SHIFT_W-1:0] MU_SHIFT_MAX = MU_SHIFT_W'(24);
  localparam logic [LOOP_GAIN_W-1:0] LOOP_GAIN_MAX = LOOP_GAIN_W'(16);

  logic in_reset;
  logic unused_inputs;

  assign in_reset = ctl_cfg_i.in_reset;
  assign unused_inputs = ^{
    ctl_cfg_i.role,
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.shp_swap_req,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    cfg_i.freeze,
    cfg_i.snap_ec,
    cfg_i.leak_shift,
    cfg_i.eps,
    cfg_i.mu_track,
    cfg_i.mu_gear,
    cfg_i.gear_len,
    cfg_i.rx_gain,
    frame_i.last,
    adc_i.sample,
    rx_cfg_i.dfe_mu_shift,
    rx_cfg_i.snap_dfe,
    rx_cfg_i.snap_ffe,
    rx_cfg_i.ffe_ref_value,
    dec_i.y,
    dec_i.a,
    dec_i.e,
    sym_i.on,
    ctl_cfg_i.export_load,
    xf_o.xf0,
    xf_o.xf1,
    coef_req_i.wdata
  };

  // Keep the estimates that the residuals must use, reset synchronously
  // because the assertions sample rst_ni
  res_t echo0_used;
  res_t echo0_q;
  res_t echo1_q;

  assign echo0_used = (echo_i.valid && !echo_i.phase) ? echo_i.echo : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      echo0_q <= '0;
    end else begin
      echo0_q <= echo0_used;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      echo1_q <= '0;
    end else if (in_reset) begin
      echo1_q <= '0;
    end else if (echo_i.valid && echo_i.phase) begin
      echo1_q <= echo_i.echo;
    end
  end

  // Subtract and saturate as the front end must
  res_wide_t residual_diff;
  res_t      residual_expected;

  always_comb begin
    residual_diff = res_wide_t'(residual_o.dg) - res_wide_t'(echo0_q);
    if (residual_o.phase) residual_diff = res_wide_t'(residual_o.dg) - res_wide_t'(echo1_q);
    if (residual_diff > RES_MAX) begin
      residual_expected = res_t'(RES_MAX);
    end else if (residual_diff < RES_MIN) begin
      residual_expected = res_t'(RES_MIN);
    end else begin
      residual_expected = res_t'(residual_diff);
    end
  end

  logic residual_due;

  assign residual_due = (frame_i.slot == RES1_SLOT - slot_t'(1)) |
                        (frame_i.slot == RES0_SLOT - slot_t'(1));

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Residual pulses
  a_residual_slots :
  assert property (residual_o.valid |-> frame_i.slot == RES1_SLOT || frame_i.slot == RES0_SLOT)
  else $error("residual outside slots 14 and 34");

  a_residual_phase :
  assert property (residual_o.valid |-> residual_o.phase == (frame_i.slot == RES1_SLOT))
  else $error("residual phase disagrees with its slot");

  a_residual_every_frame :
  assert property (residual_due && !in_reset |=> residual_o.valid)
  else $error("residual missing");

  a_residual_reset :
  assert property (in_reset |=> !residual_o.valid)
  else $error("residual in reset");

  a_residual_value :
  assert property (residual_o.valid |-> residual_o.residual == residual_expected)
  else $error("residual is not sat(dg - echo)");

  // Environment
  a_adc_slots :
  assert property (adc_i.valid |->
                   (frame_i.slot == ADC_DRAIN1_SLOT && adc_i.phase) ||
                   (frame_i.slot == ADC_DRAIN0_SLOT && !adc_i.phase))
  else $error("ADC sample outside its drain slot");

  a_echo_slots :
  assert property (echo_i.valid |->
                   (frame_i.slot == ECHO1_SLOT && echo_i.phase) ||
                   (frame_i.slot == ECHO0_SLOT && !echo_i.phase))
  else $error("echo estimate outside slots 9 and 33");

  a_dc_shift_range :
  assert property (!in_reset |-> cfg_i.dc_shift >= DC_SHIFT_MIN && cfg_i.dc_shift <= DC_SHIFT_MAX)
  else $error("DC_SHIFT out of range");

  a_reset_ends_at_boundary :
  assert property ($fell(in_reset) |-> frame_i.slot == '0)
  else $error("pair reset ended inside a frame");

  // Loop and update rules of the pair state
  logic loop_runs;
  logic loop_clears;
  logic loop_holds;
  logic ffe_request;
  logic ref_request;

  always_comb begin
    loop_runs   = 1'b0;
    loop_clears = 1'b0;
    case (ctl_cfg_i.state)
      ST_FAR_TRAIN, ST_DUPLEX_TRAIN, ST_DFE_EXPORT, ST_SWITCHOVER, ST_DATA:
      loop_runs = ~cfg_i.guard;
      ST_ECHO_TRAIN: loop_runs = 1'b0;
      default: loop_clears = 1'b1;
    endcase
  end

  assign loop_holds  = ~loop_runs & ~loop_clears;
  assign ffe_request = coef_req_i.valid && (coef_req_i.space == CS_FFE);
  assign ref_request = ffe_request && (coef_req_i.index == COEF_INDEX_W'(rx_cfg_i.ffe_ref_tap));

  // Equalizer output
  a_z_slot :
  assert property (z_o.valid |-> frame_i.slot == Z_VALID_SLOT)
  else $error("z outside slot 38");

  a_z_every_frame :
  assert property (frame_i.slot == Z_VALID_SLOT - slot_t'(1) && !in_reset |=> z_o.valid)
  else $error("z missing");

  a_z_reset :
  assert property (in_reset |=> !z_o.valid)
  else $error("z in reset");

  a_z_held :
  assert property ($changed(z_o.z) |-> z_o.valid || $past(in_reset))
  else $error("z changed without its pulse");

  // Filtered symbols
  a_xf_slot :
  assert property (xf_o.valid |-> frame_i.slot == XF_VALID_SLOT)
  else $error("xf outside slot 31");

  a_xf_every_frame :
  assert property (frame_i.slot == XF_VALID_SLOT - slot_t'(1) && !in_reset |=> xf_o.valid)
  else $error("xf missing");

  a_xf_reset :
  assert property (in_reset |=> !xf_o.valid)
  else $error("xf in reset");

  // Equalizer update
  a_lms_slots :
  assert property (|lms_write |-> frame_i.slot <= LMS_LAST_SLOT && !in_reset)
  else $error("equalizer update outside slots 0 to 10");

  a_lms_not_reference :
  assert property (!lms_write[rx_cfg_i.ffe_ref_tap])
  else $error("equalizer update wrote the reference tap");

  a_lms_not_snapshot :
  assert property (|lms_write |-> !rx_cfg_i.snap_ffe)
  else $error("equalizer update under a snapshot");

  a_lms_not_window :
  assert property (ffe_request && coef_req_i.write && !coef_rsp_o.err |->
                   !lms_write[coef_req_i.index[FFE_TAP_W-1:0]])
  else $error("equalizer update wrote over a window write");

  // Coefficient window
  a_window_done :
  assert property (ffe_request |-> coef_rsp_o.done)
  else $error("FFE window access not done in its cycle");

  a_window_only_ffe :
  assert property (coef_rsp_o.done |-> ffe_request)
  else $error("FFE window answered another request");

  a_window_done_once :
  assert property (coef_rsp_o.done |=> !coef_rsp_o.done)
  else $error("FFE window done in two cycles in a row");

  a_window_ref_write :
  assert property (ref_request && coef_req_i.write |-> coef_rsp_o.err)
  else $error("write to the reference tap accepted");

  a_window_ref_read :
  assert property (ref_request && !coef_req_i.write && !in_reset |->
                   !coef_rsp_o.err &&
                   coef_rsp_o.rdata == $unsigned(
      DATA_W'(rx_cfg_i.ffe_ref_value)
  ))
  else $error("reference tap read does not return its value");

  a_window_rdata_zero :
  assert property (!coef_rsp_o.done || coef_rsp_o.err || coef_req_i.write |->
                   coef_rsp_o.rdata == '0)
  else $error("FFE window data without a good read");

  a_window_sign :
  assert property (coef_rsp_o.done |->
                   coef_rsp_o.rdata[DATA_W-1:FFE_COEF_W] ==
                   {(DATA_W - FFE_COEF_W){coef_rsp_o.rdata[FFE_COEF_W-1]}})
  else $error("FFE window read not sign-extended");

  // Timing loop
  a_loop_changes :
  assert property ($changed(status_o) |-> frame_i.slot == STATUS_SLOT || $past(in_reset))
  else $error("timing loop state changed outside slot 44");

  a_loop_holds :
  assert property (frame_i.slot == LOOP_SLOT && !in_reset && loop_holds |=> $stable(status_o))
  else $error("timing loop moved while it holds");

  a_loop_clears :
  assert property (frame_i.slot == LOOP_SLOT && loop_clears |=> status_o == '0)
  else $error("timing loop not cleared");

  // The integrator enable also carries the timing reference, which a master
  // can move in any cycle, so only the gains are steady here
  a_loop_gains_steady :
  assert property (frame_i.slot == LOOP_SLOT |-> $stable({rx_cfg_i.kp, rx_cfg_i.ki}))
  else $error("loop gains changed in slot 43, after the loop copied them");

  a_loop_no_integ :
  assert property (frame_i.slot == LOOP_SLOT && !$past(
      rx_cfg_i.i_en
  ) |=> status_o.integ == '0 || $stable(
      status_o.integ
  ))
  else $error("integrator moved with I_EN clear or off the timing reference");

  a_loop_integ_off :
  assert property (frame_i.slot == LOOP_SLOT && !in_reset && loop_runs && !$past(
      rx_cfg_i.i_en
  ) |=> status_o.integ == '0)
  else $error("integrator not zero on a running loop off the timing reference");

  a_loop_reset :
  assert property (in_reset |=> status_o == '0 && phase_o == '0)
  else $error("timing loop not cleared in reset");

  a_phase_changes :
  assert property ($changed(phase_o) |-> frame_i.slot == PHASE_SLOT || $past(in_reset))
  else $error("phase word changed outside slot 45");

  a_phase_value :
  assert property (frame_i.slot == PHASE_SLOT && !$past(
      in_reset
  ) |-> phase_o == $past(
      status_o.theta[THETA_W-1:THETA_W-PHASE_W]
  ))
  else $error("phase word is not Theta[31:16]");

  // Receiver environment
  a_dec_slot :
  assert property (dec_i.valid |-> frame_i.slot == DEC_SLOT)
  else $error("decision outside slot 40");

  a_sym_frame :
  assert property (!in_reset && $changed(sym_i.x) |-> frame_i.slot == '0)
  else $error("transmit symbol changed inside a frame");

  a_loop_gain_range :
  assert property (frame_i.slot == LOOP_SLOT && !in_reset && loop_runs |->
                   rx_cfg_i.kp <= LOOP_GAIN_MAX && rx_cfg_i.ki <= LOOP_GAIN_MAX)
  else $error("KP or KI out of range");

  a_ffe_mu_range :
  assert property (rx_cfg_i.ffe_on && !in_reset |->
                   rx_cfg_i.ffe_mu_shift >= MU_SHIFT_MIN && rx_cfg_i.ffe_mu_shift <= MU_SHIFT_MAX)
  else $error("FFE MU_SHIFT out of range");

endmodule
