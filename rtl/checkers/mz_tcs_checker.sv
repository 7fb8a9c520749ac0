// Decision unit checker
module mz_tcs_checker
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input frame_t      frame_i,
    input pair_ctl_t   ctl_cfg_i,
    input rx_z_t       z_i,
    input tcs_dec_t    dec_o,
    input tcs_err_t    err_o,
    input pre_wr_t     pre_wr_o,
    input tcs_status_t status_o,
    input tcs_event_t  event_o,
    input logic        rx_overrun_o,
    input logic        payload_valid_o,
    input coef_req_t   coef_req_i,
    input coef_rsp_t   coef_rsp_o,
    input logic        data
);

  localparam slot_t Z_SLOT = slot_t'(38);
  localparam slot_t DEC_SLOT = slot_t'(40);
  localparam slot_t EVENT_SLOT = slot_t'(41);
  localparam slot_t BEAT_SLOT = slot_t'(45);
  localparam int unsigned WIDE_W = RES_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t E_MAX = wide_t'((1 << (ERR_W - 1)) - 1);
  localparam wide_t E_MIN = -E_MAX - wide_t'(1);

  logic in_reset;
  logic export_state;

  assign in_reset = ctl_cfg_i.in_reset;
  assign export_state = (ctl_cfg_i.state == ST_DFE_EXPORT) || (ctl_cfg_i.state == ST_SWITCHOVER);

  // Expected training error and the data-mode step h of the symbol's rate
  wide_t e_train;
  wide_t e_data;
  wide_t h;
  bits_t bits_s1_q;

  always_ff @(posedge clk_i) begin
    bits_s1_q <= ctl_cfg_i.rx_bits;
  end

  always_comb begin
    e_train = wide_t'(dec_o.y) - wide_t'(dec_o.a);
    if (e_train > E_MAX) e_train = E_MAX;
    if (e_train < E_MIN) e_train = E_MIN;
  end

  assign e_data = wide_t'(dec_o.y) - wide_t'(dec_o.a);
  assign h = wide_t'(1) <<< (Y_FRAC - 1 - int'(bits_s1_q));

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Cycle contract
  a_z_slot :
  assert property (z_i.valid |-> frame_i.slot == Z_SLOT)
  else $error("z outside slot 38");

  a_dec_slot :
  assert property (dec_o.valid |-> frame_i.slot == DEC_SLOT)
  else $error("decision outside slot 40");

  a_dec_follows_z :
  assert property (z_i.valid && !in_reset ##1 !in_reset |=> dec_o.valid)
  else $error("no decision two cycles after z");

  a_err_with_dec :
  assert property (err_o.valid == dec_o.valid && (dec_o.valid -> err_o.e == dec_o.e))
  else $error("error pulse differs from the decision pulse");

  // Slicers
  a_train_decision :
  assert property (dec_o.valid && !$past(
      data, 2
  ) |-> dec_o.a == (dec_o.y[RES_W-1] ? A_MINUS_HALF : A_PLUS_HALF) && wide_t'(dec_o.e) == e_train)
  else $error("training decision or error wrong");

  a_data_decision :
  assert property (dec_o.valid && $past(
      data, 2
  ) |-> wide_t'(dec_o.e) == e_data && e_data >= -h && e_data < h &&
      ((wide_t'(dec_o.a) & ((h <<< 1) - wide_t'(1))) == h))
  else $error("data-mode decision is not the nearest odd multiple of h");

  // Data mode and its index
  a_index_zero :
  assert property (!status_o.rx_data |-> status_o.rx_data_index == '0)
  else $error("RX_DATA_INDEX not zero outside data mode");

  a_index_step :
  assert property (status_o.rx_data && $past(
      status_o.rx_data
  ) |-> status_o.rx_data_index == $past(
      status_o.rx_data_index
  ) + data_index_t'(frame_i.slot == DEC_SLOT))
  else $error("RX_DATA_INDEX did not step at the edge that ends slot 39");

  a_marker_data :
  assert property ($rose(status_o.far_marker) && export_state && !in_reset |=> status_o.rx_data)
  else $error("data mode did not follow the far end's marker");

  a_growth_data :
  assert property (event_o.growth_valid |-> status_o.rx_data)
  else $error("metric growth outside data mode");

  // Export frame receiver
  a_deframer_state :
  assert property (status_o.deframer inside {DF_SEARCH, DF_RECEIVE, DF_POSITION})
  else $error("deframer state out of range");

  a_pre_wr_slot :
  assert property (pre_wr_o.valid |-> frame_i.slot == EVENT_SLOT && !$past(status_o.hold_far))
  else $error("staging write outside slot 41 or after HOLD_FAR");

  a_event_slot :
  assert property (event_o.export_good || event_o.export_bad || event_o.rate_load |->
                   frame_i.slot == EVENT_SLOT)
  else $error("export event outside slot 41");

  a_good_bad :
  assert property (!(event_o.export_good && event_o.export_bad))
  else $error("export frame both good and bad");

  a_rate_load :
  assert property (event_o.rate_load |-> event_o.export_good && status_o.hold_far && !$past(
      status_o.hold_far
  ) && status_o.far_bits >= bits_t'(MIN_BITS) && status_o.far_bits <= bits_t'(MAX_BITS))
  else $error("rate load without the first good frame");

  a_locked_hold :
  assert property (status_o.locked == status_o.hold_far)
  else $error("position locked apart from HOLD_FAR");

  // Coefficient window
  a_window_done :
  assert property (coef_req_i.valid && coef_req_i.space == CS_DFE |-> coef_rsp_o.done)
  else $error("DFE window access not done at once");

  a_window_quiet :
  assert property (!(coef_req_i.valid && coef_req_i.space == CS_DFE) |-> coef_rsp_o == '0)
  else $error("DFE window answers another space");

  // Receive payload
  a_overrun_slot :
  assert property (rx_overrun_o |-> frame_i.slot == BEAT_SLOT)
  else $error("receive overrun outside slot 45");

  // Pair reset
  a_reset_payload :
  assert property (in_reset |-> !payload_valid_o && !rx_overrun_o)
  else $error("receive beat offered or dropped by a pair in reset");

  a_reset_clear :
  assert property (in_reset |=> !dec_o.valid && !status_o.rx_data &&
                   status_o.deframer == DF_SEARCH && !status_o.hold_far && !status_o.far_ack &&
                   !status_o.far_marker && !pre_wr_o.valid)
  else $error("decision unit not cleared by the pair reset");

endmodule
