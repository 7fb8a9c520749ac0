// Transmitter checker
module mz_tx_checker
  import mz_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input frame_t                                  frame_i,
    input pair_ctl_t                               ctl_cfg_i,
    input logic                                    payload_valid_i,
    input beat_t                                   payload_data_i,
    input logic                                    payload_ready_o,
    input bits_t                                   payload_bits_o,
    input tx_sym_t                                 sym_o,
    input tx_status_t                              status_o,
    input logic                                    underrun_o,
    input coef_req_t                               coef_req_i,
    input coef_rsp_t                               coef_rsp_o,
    input logic                                    ack_sent_o,
    input pre_wr_t                                 pre_wr_i,
    input pre_coef_t  [              PRE_TAPS-1:0] dfe_export_i,
    input pre_coef_t                               export_q       [PRE_TAPS],
    input pre_coef_t                               pre_stage_q    [PRE_TAPS],
    input logic                                    stage_we,
    input logic       [mz_tx_pkg::PRE_INDEX_W-1:0] req_index,
    input pre_coef_t                               req_wdata,
    input logic                                    export_ack_last
);

  localparam logic [COEF_INDEX_W-1:0] TAP_COUNT = COEF_INDEX_W'(PRE_TAPS);
  localparam int unsigned SIGN_W = DATA_W - PRE_COEF_W + 1;

  logic in_reset;
  logic accept;
  logic req_ours;
  logic req_other;
  logic unused_inputs;

  assign in_reset = ctl_cfg_i.in_reset;
  assign accept = payload_valid_i && payload_ready_o;
  assign req_ours = coef_req_i.valid &&
      ((coef_req_i.space == CS_PRE_STAGE) || (coef_req_i.space == CS_PRE_ACTIVE) ||
       (coef_req_i.space == CS_EXPORT));
  assign req_other = coef_req_i.valid && !req_ours;
  assign unused_inputs = ^{
    payload_data_i,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.shp_swap_req,
    ctl_cfg_i.export_ack,
    coef_req_i.wdata
  };

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Frame timer and control inputs
  a_last_slot :
  assert property (frame_i.last == (frame_i.slot == slot_t'(LAST_SLOT)))
  else $error("frame_i.last disagrees with the slot");

  a_slot_step :
  assert property (!frame_i.last |=> frame_i.slot == $past(frame_i.slot) + 1'b1)
  else $error("frame slot skipped");

  a_slot_wrap :
  assert property (frame_i.last |=> frame_i.slot == '0)
  else $error("frame slot did not wrap");

  a_rate_range :
  assert property (ctl_cfg_i.tx_bits >= bits_t'(MIN_BITS) && ctl_cfg_i.tx_bits <= bits_t'(MAX_BITS))
  else $error("tx_bits out of range");

  a_ctl_frame_stable :
  assert property (!frame_i.last && !in_reset |=> in_reset || ($stable(
      ctl_cfg_i.state
  ) && $stable(
      ctl_cfg_i.tx_bits
  ) && $stable(
      ctl_cfg_i.role
  )))
  else $error("state, rate or role changed inside a frame");

  // Beat window
  a_ready_window :
  assert property (payload_ready_o |-> frame_i.slot <= TX_BEAT_LAST_SLOT)
  else $error("ready outside slots 0 to 31");

  a_ready_rise :
  assert property ($rose(payload_ready_o) |-> frame_i.slot == '0)
  else $error("ready rose after slot 0");

  a_ready_hold :
  assert property (payload_ready_o && !payload_valid_i && frame_i.slot < TX_BEAT_LAST_SLOT |=>
      payload_ready_o || in_reset)
  else $error("ready fell without a beat");

  a_one_beat :
  assert property (accept |=> !payload_ready_o)
  else $error("ready stayed high after a beat");

  a_ready_reset :
  assert property (in_reset |-> !payload_ready_o)
  else $error("ready high in reset");

  a_ready_data :
  assert property (payload_ready_o |-> status_o.tx_data)
  else $error("ready for a symbol that is not DATA");

  a_bits_range :
  assert property (payload_ready_o |->
      payload_bits_o >= bits_t'(MIN_BITS) && payload_bits_o <= bits_t'(MAX_BITS))
  else $error("payload_bits_o out of range while ready");

  a_bits_zero :
  assert property (!payload_ready_o |-> payload_bits_o == '0)
  else $error("payload_bits_o not zero while ready is low");

  a_underrun_slot :
  assert property (underrun_o |-> frame_i.slot == TX_MAP_SLOT)
  else $error("underrun pulse outside slot 32");

  a_underrun_pulse :
  assert property (underrun_o |=> !underrun_o)
  else $error("underrun longer than one cycle");

  // Symbol
  a_sym_boundary :
  assert property (!frame_i.last && !in_reset |=> $stable(sym_o))
  else $error("symbol changed inside a frame");

  a_sym_silent :
  assert property (!sym_o.on |-> sym_o.x == '0)
  else $error("silent symbol not zero");

  a_reset_clear :
  assert property (in_reset |=> sym_o == '0 && !underrun_o && !status_o.pre_load_pending &&
      status_o.tx_data_index == '0)
  else $error("state left after reset");

  // Status
  a_status_exclusive :
  assert property (!(status_o.tx_data && status_o.export_busy))
  else $error("DATA and export at once");

  a_status_stable :
  assert property (!frame_i.last && !in_reset |=> in_reset || ($stable(
      status_o.tx_data
  ) && $stable(
      status_o.export_busy
  ) && $stable(
      status_o.tx_data_index
  )))
  else $error("transmit status changed inside a frame");

  a_index_step :
  assert property (frame_i.last && status_o.tx_data && ctl_cfg_i.tx_data_next && !in_reset |=>
      status_o.tx_data_index == $past(
      status_o.tx_data_index
  ) + 1'b1)
  else $error("DATA index did not step");

  a_index_clear :
  assert property (frame_i.last && !(status_o.tx_data && ctl_cfg_i.tx_data_next) |=>
      status_o.tx_data_index == '0)
  else $error("DATA index not cleared outside DATA");

  a_data_next :
  assert property (frame_i.last |=> status_o.tx_data == $past(ctl_cfg_i.tx_data_next))
  else $error("DATA in the next frame not foreseen by the control unit");

  a_index_outside :
  assert property (!status_o.tx_data && !in_reset |-> status_o.tx_data_index == '0)
  else $error("DATA index not zero in a frame without DATA");

  a_pending_set :
  assert property (ctl_cfg_i.pre_load_req && !frame_i.last && !in_reset |=>
      status_o.pre_load_pending)
  else $error("PRE_LOAD not pending");

  a_pending_hold :
  assert property (status_o.pre_load_pending && !frame_i.last && !in_reset |=>
      status_o.pre_load_pending)
  else $error("PRE_LOAD pending dropped inside a frame");

  a_pending_load :
  assert property (frame_i.last |=> !status_o.pre_load_pending)
  else $error("PRE_LOAD still pending after the boundary");

  // Coefficient bus
  a_coef_done_valid :
  assert property (coef_rsp_o.done |-> coef_req_i.valid)
  else $error("coefficient done without a request");

  a_coef_err_done :
  assert property (coef_rsp_o.err |-> coef_rsp_o.done)
  else $error("coefficient error without done");

  a_coef_answer :
  assert property (req_ours |-> coef_rsp_o.done)
  else $error("coefficient request left waiting");

  a_coef_other :
  assert property (req_other |-> !coef_rsp_o.done && !coef_rsp_o.err && coef_rsp_o.rdata == '0)
  else $error("answered a request of another unit");

  a_coef_rdata :
  assert property (coef_rsp_o.rdata != '0 |->
      coef_rsp_o.done && !coef_rsp_o.err && !coef_req_i.write)
  else $error("read data outside a good read");

  a_coef_sign :
  assert property (coef_rsp_o.done && !coef_rsp_o.err |->
      (coef_rsp_o.rdata[DATA_W-1-:SIGN_W] == '0) || (coef_rsp_o.rdata[DATA_W-1-:SIGN_W] == '1))
  else $error("read data not sign-extended");

  a_coef_range :
  assert property (req_ours && coef_req_i.index >= TAP_COUNT |-> coef_rsp_o.err)
  else $error("index past tap 64 accepted");

  a_coef_active_ro :
  assert property (req_ours && coef_req_i.write && coef_req_i.space == CS_PRE_ACTIVE |->
      coef_rsp_o.err)
  else $error("write to the active bank accepted");

  a_coef_export_busy :
  assert property (req_ours && coef_req_i.write && coef_req_i.space == CS_EXPORT &&
      status_o.export_busy |-> coef_rsp_o.err)
  else $error("export bank written during export");

  a_coef_reset :
  assert property (req_ours && in_reset |-> coef_rsp_o.err)
  else $error("coefficient access accepted in reset");

  // Acknowledge sent
  a_ack_sent_end :
  assert property (ack_sent_o |-> frame_i.last && !in_reset)
  else $error("ack_sent_o outside the last slot of a frame");

  a_ack_sent_cause :
  assert property (ack_sent_o |-> $past(export_ack_last && frame_i.last, SLOTS))
  else $error("ack_sent_o without the last symbol of an acknowledged export frame");

  a_ack_sent_given :
  assert property (export_ack_last && frame_i.last && !in_reset ##1 !in_reset [* SLOTS - 1]
                   |=> ack_sent_o)
  else $error("ack_sent_o missing after an acknowledged export frame");

  // Export bank load and deframer writes
  for (genvar tap = 0; tap < PRE_TAPS; tap++) begin : g_tap
    a_export_load :
    assert property (frame_i.last && ctl_cfg_i.export_load && !in_reset |=> export_q[tap] == $past(
        dfe_export_i[tap]
    ))
    else $error("export bank tap %0d not loaded", tap);
  end

  a_deframe_write :
  assert property (pre_wr_i.valid && !in_reset |=> pre_stage_q[$past(
      pre_wr_i.tap
  )] == $past(
      pre_wr_i.coef
  ))
  else $error("deframer write lost");

  a_bus_write_distinct_tap :
  assert property (stage_we && !in_reset &&
                   !(pre_wr_i.valid && pre_wr_i.tap == req_index) |=>
                   pre_stage_q[$past(
      req_index
  )] == $past(
      req_wdata
  ))
  else $error("bus write to the staging bank lost");

endmodule
