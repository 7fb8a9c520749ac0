// Step control checker
module mz_nlms_checker
  import mz_pkg::*;
#(
    parameter int unsigned DIV_W = 24
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input frame_t                    frame_i,
    input pair_ctl_t                 ctl_cfg_i,
    input adapt_cfg_t                cfg_i,
    input tx_sym_t                   sym_i,
    input rx_residual_t              residual_i,
    input tcs_err_t                  err_i,
    input nlms_ec_step_t             step_o,
    input nlms_status_t              status_o,
    input logic          [DIV_W-1:0] nlms_divisor
);

  localparam int unsigned FULL_LANES = 16;
  localparam logic [TX_ON_W-1:0] TX_ON_FULL = TX_ON_W'(EC_ROWS_PER_PHASE * FULL_LANES);
  localparam logic [POWER_W-1:0] POWER_MAX = {1'b1, {(POWER_W - 1) {1'b0}}};
  localparam slot_t PASS_SLOT = slot_t'(0);
  localparam slot_t LOAD0_SLOT = slot_t'(1);
  localparam slot_t POWER_SLOT = slot_t'(2);
  localparam slot_t DIVISOR_SLOT = slot_t'(3);
  localparam slot_t STATUS_SLOT = slot_t'(4);
  localparam slot_t GAIN_SLOT = slot_t'(20);
  localparam slot_t LOAD1_SLOT = slot_t'(25);

  logic in_reset;
  logic unused_inputs;

  assign in_reset = ctl_cfg_i.in_reset;
  assign unused_inputs = ^{
    ctl_cfg_i.state,
    ctl_cfg_i.role,
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.shp_swap_req,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    cfg_i.freeze,
    cfg_i.guard,
    cfg_i.snap_ec,
    cfg_i.leak_shift,
    cfg_i.mu_track,
    cfg_i.mu_gear,
    cfg_i.gear_len,
    cfg_i.rx_gain,
    cfg_i.dc_shift,
    sym_i.x,
    residual_i,
    err_i,
    status_o.gear,
    status_o.decision
  };

  // Keep the eps that formed D, the last g and the run of symbols sent
  // with the transmitter on. The reset is synchronous because the
  // assertions sample rst_ni, and it gives the formal properties a known
  // start.
  logic [  EPS_W-1:0] eps_q;
  logic [ GAIN_W-1:0] gain_last_q;
  logic               gain_free_q;
  logic [TX_ON_W-1:0] on_run_q;
  logic               in_reset_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      eps_q <= '0;
    end else if (frame_i.slot == DIVISOR_SLOT) begin
      eps_q <= cfg_i.eps;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gain_last_q     <= '0;
      gain_free_q     <= 1'b1;
      in_reset_last_q <= 1'b1;
    end else begin
      gain_last_q     <= status_o.gain;
      gain_free_q     <= in_reset | (frame_i.slot == GAIN_SLOT);
      in_reset_last_q <= in_reset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      on_run_q <= '0;
    end else if (in_reset) begin
      on_run_q <= '0;
    end else if (frame_i.last) begin
      if (!sym_i.on) begin
        on_run_q <= '0;
      end else if (on_run_q != TX_ON_FULL) begin
        on_run_q <= on_run_q + 1'b1;
      end
    end
  end

  // Formal form, one clocked expression each
  logic gain_kept;
  logic load0_placed;
  logic load1_placed;

  assign gain_kept = gain_free_q | (status_o.gain == gain_last_q);
  assign load0_placed = ~step_o.load0 | (frame_i.slot == LOAD0_SLOT);
  assign load1_placed = ~step_o.load1 | (frame_i.slot == LOAD1_SLOT);

  f_divisor_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nlms_divisor >= DIV_W'(eps_q));

  f_power_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_o.power <= POWER_MAX);

  f_gain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gain_kept);

  f_load0_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load0_placed);

  f_load1_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load1_placed);

  f_no_update_after_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(step_o.load0 && step_o.update) || on_run_q == TX_ON_FULL);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Divisor and power
  a_divisor_floor :
  assert property (frame_i.slot == DIVISOR_SLOT |=> nlms_divisor >= DIV_W'($past(cfg_i.eps)))
  else $error("D below eps");

  a_power_bound :
  assert property (!in_reset |=> status_o.power <= POWER_MAX)
  else $error("P above 2^31");

  a_power_held :
  assert property (frame_i.slot != POWER_SLOT && !in_reset |=> $stable(status_o.power))
  else $error("P changed outside slot 2");

  a_power_copies_steady :
  assert property (frame_i.slot == POWER_SLOT && !in_reset |-> $stable(
      ctl_cfg_i.state
  ) && $stable(
      cfg_i.leak_shift
  ))
  else $error("state or leak shift changed in slot 2, after the power update copied them");

  // Gain hold
  a_gain_copy_steady :
  assert property (frame_i.slot == GAIN_SLOT && !in_reset |-> $stable(ctl_cfg_i.state))
  else $error("state changed in slot 20, after the reciprocal copied it");

  a_gain_held :
  assert property (frame_i.slot != GAIN_SLOT && !in_reset |=> $stable(status_o.gain))
  else $error("g changed between its writes");

  // Load pulses
  a_load0_slot :
  assert property (step_o.load0 |-> frame_i.slot == LOAD0_SLOT && !in_reset_last_q)
  else $error("load0 outside slot 1");

  a_load1_slot :
  assert property (step_o.load1 |-> frame_i.slot == LOAD1_SLOT && !in_reset_last_q)
  else $error("load1 outside slot 25");

  a_load0_every_frame :
  assert property (frame_i.slot == PASS_SLOT && !in_reset |=> step_o.load0)
  else $error("no load0 in slot 1");

  a_load1_every_frame :
  assert property (frame_i.slot == LOAD1_SLOT - slot_t'(1) && !in_reset |=> step_o.load1)
  else $error("no load1 in slot 25");

  // Update conditions
  a_no_update_after_on :
  assert property (step_o.load0 && step_o.update |-> on_run_q == TX_ON_FULL)
  else $error("update within 384 symbols of the transmitter turning on");

  a_flags_out_of_reset :
  assert property (step_o.update || step_o.decision |-> !in_reset_last_q)
  else $error("pass flags set in reset");

  a_flags_held :
  assert property (frame_i.slot != PASS_SLOT && !in_reset |=> $stable(
      step_o.update
  ) && $stable(
      step_o.decision
  ))
  else $error("pass flags changed inside the pass");

  a_reset_quiet :
  assert property (in_reset |=> !step_o.update && !step_o.load0 && !step_o.load1 &&
                   step_o.delta == '0 && status_o.gain == '0 && status_o.power == '0)
  else $error("step control not cleared in reset");

  // EC_STATUS
  a_status_held :
  assert property (frame_i.slot != STATUS_SLOT && !in_reset |=> $stable(
      status_o.updating
  ) && $stable(
      status_o.tx_on
  ))
  else $error("EC_STATUS changed outside slot 4");

  a_tx_on_range :
  assert property (status_o.tx_on <= TX_ON_FULL)
  else $error("TX_ON above 384");

  // Environment
  a_reset_ends_at_boundary :
  assert property ($fell(in_reset) |-> frame_i.slot == '0)
  else $error("pair reset ended inside a frame");

  a_eps_floor :
  assert property (!in_reset |-> cfg_i.eps != '0)
  else $error("eps is zero");

endmodule
