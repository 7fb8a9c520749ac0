// NLMS step control
module mz_nlms
  import mz_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  frame_t        frame_i,
    input  pair_ctl_t     ctl_cfg_i,
    input  adapt_cfg_t    cfg_i,
    input  tx_sym_t       sym_i,
    input  rx_residual_t  residual_i,
    input  ec_xf_t        pass_xf_i,
    input  tcs_err_t      err_i,
    output nlms_ec_step_t step_o,
    output nlms_status_t  status_o
);

  localparam int unsigned DIV_W = 24;
  localparam int unsigned GEAR_W = $clog2(GEARS);

  localparam slot_t PASS_SLOT = slot_t'(0);
  localparam slot_t STATUS_SLOT = slot_t'(4);

  typedef logic [GEAR_W-1:0] gear_t;
  typedef logic [TX_ON_W-1:0] tx_on_t;

  logic in_reset;

  assign in_reset = ctl_cfg_i.in_reset;

  // Track P(n) and form D(n). The state of frame n chooses the operand.
  logic [POWER_W-1:0] nlms_power;
  logic [  DIV_W-1:0] nlms_divisor;
  logic               nlms_decision_now;

  mz_nlms_power #(
      .DIV_W(DIV_W)
  ) u_power (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (frame_i.slot),
      .in_reset_i  (in_reset),
      .sym_x_i     (sym_i.x),
      .decision_i  (nlms_decision_now),
      .pass_xf_i   (pass_xf_i),
      .leak_shift_i(cfg_i.leak_shift),
      .eps_i       (cfg_i.eps),
      .power_o     (nlms_power),
      .divisor_o   (nlms_divisor)
  );

  // Select mu(n) from the gear schedule
  logic          [MU_W-1:0] nlms_mu;
  gear_t                    nlms_pass_gear;
  nlms_ec_step_t            nlms_step;

  mz_nlms_gear u_gear (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .frame_i    (frame_i),
      .in_reset_i (in_reset),
      .state_i    (ctl_cfg_i.state),
      .update_i   (nlms_step.update),
      .mu_track_i (cfg_i.mu_track),
      .mu_gear_i  (cfg_i.mu_gear),
      .gear_len_i (cfg_i.gear_len),
      .mu_o       (nlms_mu),
      .pass_gear_o(nlms_pass_gear)
  );

  // Form g(n) = mu 2^31 / D
  logic [GAIN_W-1:0] nlms_gain;

  mz_nlms_recip #(
      .DIV_W(DIV_W)
  ) u_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_i    (frame_i.slot),
      .in_reset_i(in_reset),
      .divisor_i (nlms_divisor),
      .mu_i      (nlms_mu),
      .decision_i(nlms_decision_now),
      .gain_o    (nlms_gain)
  );

  // Form the deltas and decide each pass
  tx_on_t nlms_tx_on;

  mz_nlms_delta u_delta (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame_i),
      .in_reset_i    (in_reset),
      .state_i       (ctl_cfg_i.state),
      .freeze_i      (cfg_i.freeze),
      .guard_i       (cfg_i.guard),
      .snap_ec_i     (cfg_i.snap_ec),
      .sym_on_i      (sym_i.on),
      .gain_i        (nlms_gain),
      .residual_i    (residual_i),
      .err_i         (err_i),
      .step_o        (nlms_step),
      .decision_now_o(nlms_decision_now),
      .tx_on_o       (nlms_tx_on)
  );

  assign step_o = nlms_step;

  // Slot before a given one, for the strobes decoded one slot ahead
  function automatic slot_t slot_ahead(slot_t target);
    return (target == '0) ? slot_t'(LAST_SLOT) : target - slot_t'(1);
  endfunction

  // Decode the slot strobes one slot ahead. The timer leaves reset in slot 0,
  // so a slot-0 strobe resets high.
  logic pass_slot_q;
  logic status_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_slot_q   <= 1'b1;
      status_slot_q <= 1'b0;
    end else begin
      pass_slot_q   <= (frame_i.slot == slot_ahead(PASS_SLOT));
      status_slot_q <= (frame_i.slot == slot_ahead(STATUS_SLOT));
    end
  end

  // Keep the flags of the pass that ends, F(n) beside them
  gear_t  last_gear_q;
  logic   last_decision_q;
  logic   last_updating_q;
  tx_on_t last_tx_on_q;
  logic   last_en;

  assign last_en = in_reset | pass_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gear_q     <= '0;
      last_decision_q <= 1'b0;
      last_updating_q <= 1'b0;
      last_tx_on_q    <= '0;
    end else if (last_en) begin
      last_gear_q     <= in_reset ? '0 : nlms_pass_gear;
      last_decision_q <= ~in_reset & nlms_step.decision;
      last_updating_q <= ~in_reset & nlms_step.update;
      last_tx_on_q    <= in_reset ? '0 : nlms_tx_on;
    end
  end

  // Load EC_STATUS after the last write of the pass
  gear_t  status_gear_q;
  logic   status_decision_q;
  logic   status_updating_q;
  tx_on_t status_tx_on_q;
  logic   status_en;

  assign status_en = in_reset | status_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_gear_q     <= '0;
      status_decision_q <= 1'b0;
      status_updating_q <= 1'b0;
      status_tx_on_q    <= '0;
    end else if (status_en) begin
      status_gear_q     <= in_reset ? '0 : last_gear_q;
      status_decision_q <= ~in_reset & last_decision_q;
      status_updating_q <= ~in_reset & last_updating_q;
      status_tx_on_q    <= in_reset ? '0 : last_tx_on_q;
    end
  end

  assign status_o.gear     = status_gear_q;
  assign status_o.decision = status_decision_q;
  assign status_o.updating = status_updating_q;
  assign status_o.tx_on    = status_tx_on_q;
  assign status_o.power    = nlms_power;
  assign status_o.gain     = nlms_gain;

  // Tie off the fields that other units use
  logic unused_cfg;

  assign unused_cfg = ^{
    ctl_cfg_i.role,
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.shp_swap_req,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_load,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    ctl_cfg_i.in_reset_next,
    cfg_i.rx_gain,
    cfg_i.dc_shift
  };

endmodule
