// Control unit checker, one per pair
module mz_ctl_checker
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input frame_t                                    frame_i,
    input pair_req_t                                 req_i,
    input reg_rsp_t                                  rsp_o,
    input pair_ctl_t                                 cfg_o,
    input adapt_cfg_t                                adapt_cfg_o,
    input coef_req_t                                 coef_req_o,
    input coef_rsp_t                                 coef_rsp_i,
    input logic        [                  CMD_W-1:0] cmd,
    input logic                                      commit_pending_q,
    input logic                                      tx_index_pending_q,
    input logic                                      rx_index_pending_q,
    input logic                                      reset_pending_q,
    input logic                                      in_reset_q,
    input irq_t                                      irq_event,
    input irq_t                                      irq_status_q,
    input count_t      [               COUNTERS-1:0] count_q,
    input logic        [$clog2(MARKER_BITS + 1)-1:0] marker_count_q,
    input rx_cfg_t                                   rx_cfg_o,
    input pair_state_e                               state_q,
    input pair_state_e                               state_d,
    input logic                                      manual_commit,
    input logic                                      in_reset_d,
    input logic                                      seq_move,
    input logic                                      seq_fail,
    input logic                                      seq_lost,
    input logic                                      snap_in_force,
    input logic                                      snap_req_pending,
    input logic                                      snap_release_pending,
    input snap_sel_t                                 snap_wait
);

  // IRQ_STATUS bit of each counter's event
  function automatic int unsigned count_irq(int unsigned c);
    case (c)
      COUNT_TX_UNDERRUN: return IRQ_TX_UNDERRUN;
      COUNT_RX_OVERRUN:  return IRQ_RX_OVERRUN;
      COUNT_DAC_UNDER:   return IRQ_DAC_UNDER;
      COUNT_ADC_OVER:    return IRQ_ADC_OVER;
      default:           return IRQ_ADC_UNDER;
    endcase
  endfunction

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic boundary;
  logic in_reset;
  logic commit_due;
  logic unused_inputs;

  assign boundary = frame_i.last;
  assign in_reset = in_reset_q;
  assign commit_due = commit_pending_q | cmd[CMD_COMMIT];
  assign unused_inputs = ^{rsp_o.rdata, cfg_o.export_ack};

  // Slot counter
  a_slot_range :
  assert property (frame_i.slot <= slot_t'(LAST_SLOT))
  else $error("slot beyond the frame");

  a_last_flag :
  assert property (boundary == (frame_i.slot == slot_t'(LAST_SLOT)))
  else $error("last flag disagrees with the slot");

  a_slot_step :
  assert property (!boundary |=> frame_i.slot == $past(frame_i.slot) + 1'b1)
  else $error("slot did not advance by one");

  a_slot_wrap :
  assert property (boundary |=> frame_i.slot == '0)
  else $error("slot did not wrap to 0");

  // Global reset values, which frame 0 starts from
  a_global_reset :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |->
      frame_i.slot == '0 && !boundary && in_reset && cfg_o.state == ST_IDLE &&
      !commit_pending_q && !reset_pending_q && irq_status_q == '0 && count_q == '0)
  else $error("wrong value under the global reset");

  // Pending flags
  a_commit_set :
  assert property (cmd[CMD_COMMIT] && !cmd[CMD_RESET] && !boundary |=> commit_pending_q)
  else $error("COMMIT not pending after its write");

  a_commit_held :
  assert property (commit_pending_q && !boundary && !cmd[CMD_RESET] |=> commit_pending_q)
  else $error("COMMIT left before the frame boundary");

  a_commit_done :
  assert property (boundary |=> !commit_pending_q && !reset_pending_q)
  else $error("request still pending after the frame boundary");

  a_commit_cancels_index :
  assert property (boundary && commit_due |=> !tx_index_pending_q && !rx_index_pending_q)
  else $error("COMMIT did not cancel the indexed commit");

  a_index_needs_request :
  assert property (!tx_index_pending_q && !cmd[CMD_COMMIT_AT_INDEX] |=> !tx_index_pending_q)
  else $error("indexed commit pending without a request");

  a_index_held :
  assert property (tx_index_pending_q && !boundary && !cmd[CMD_RESET] |=> tx_index_pending_q)
  else $error("indexed commit left between frame boundaries");

  a_rx_index_held :
  assert property (rx_index_pending_q && !boundary && !cmd[CMD_RESET] |=> rx_index_pending_q)
  else $error("receive half of the indexed commit left between frame boundaries");

  a_marker_range :
  assert property (marker_count_q <= MARKER_BITS)
  else $error("marker count beyond the marker");

  // Pair reset
  a_reset_cancels :
  assert property (cmd[CMD_RESET] |=> !commit_pending_q && !tx_index_pending_q &&
      !rx_index_pending_q)
  else $error("pair reset left a commit pending");

  a_reset_alone :
  assert property (cmd[CMD_RESET] |-> cmd == CMD_RESET_ONLY)
  else $error("other command bits taken with RESET");

  a_no_command_in_reset :
  assert property (in_reset |-> cmd == '0)
  else $error("command taken by a pair in reset");

  a_command_error_in_reset :
  assert property (in_reset && req_i.valid && req_i.write && req_i.offset == OFS_PAIR_CMD |->
      rsp_o.ready && rsp_o.err == |(req_i.wdata[CMD_W-1:0] & ~CMD_IN_RESET_ALLOWED))
  else $error("wrong response to a command written in reset");

  a_reset_start :
  assert property (cmd[CMD_RESET] |=> in_reset)
  else $error("pair not in reset after RESET");

  a_reset_pending_in_reset :
  assert property (reset_pending_q |-> in_reset)
  else $error("RESET pending outside reset");

  a_reset_frame_whole :
  assert property (in_reset && !boundary |=> in_reset)
  else $error("pair left reset inside a frame");

  a_reset_end :
  assert property (in_reset && boundary && !reset_pending_q && !cmd[CMD_RESET] |=> !in_reset)
  else $error("pair stayed in reset after its clearing frame");

  a_reset_clear :
  assert property (in_reset |-> cfg_o.state == ST_IDLE && irq_status_q == '0 && count_q == '0)
  else $error("state, flags or counters not at reset values in reset");

  a_reset_no_coef :
  assert property (in_reset |-> !coef_req_o.valid)
  else $error("coefficient request to a pair in reset");

  // Pair configuration
  a_rate_range :
  assert property (cfg_o.tx_bits >= bits_t'(MIN_BITS) && cfg_o.tx_bits <= bits_t'(MAX_BITS) &&
      cfg_o.rx_bits >= bits_t'(MIN_BITS) && cfg_o.rx_bits <= bits_t'(MAX_BITS))
  else $error("active rate out of range");

  a_state_range :
  assert property (cfg_o.state <= ST_FAIL)
  else $error("active state out of range");

  a_state_at_boundary :
  assert property (!boundary |=> $stable(cfg_o.state) || in_reset)
  else $error("state changed inside a frame");

  a_role_at_boundary :
  assert property (!boundary |=> $stable(cfg_o.role))
  else $error("role changed inside a frame");

  a_rate_at_boundary :
  assert property (!boundary |=> $stable(cfg_o.tx_bits) && $stable(cfg_o.rx_bits))
  else $error("rate changed inside a frame");

  a_swap_pulse :
  assert property (cfg_o.shp_swap_req |=> !cfg_o.shp_swap_req)
  else $error("shaper swap request longer than one cycle");

  // The sequencer's load at a boundary may meet a PRE_LOAD written in slot 0
  a_load_pulse :
  assert property (cfg_o.pre_load_req && !boundary |=> !cfg_o.pre_load_req)
  else $error("precoder load request longer than one cycle");

  // Adaptive unit configuration
  a_adapt_at_boundary :
  assert property (!boundary |=> $stable(adapt_cfg_o) || in_reset)
  else $error("adaptive configuration changed inside a frame");

  a_adapt_ranges :
  assert property (adapt_cfg_o.leak_shift >= LEAK_W'(NLMS_LEAK_MIN) &&
      adapt_cfg_o.leak_shift <= LEAK_W'(NLMS_LEAK_MAX) &&
      adapt_cfg_o.eps >= EPS_W'(NLMS_EPS_MIN) &&
      adapt_cfg_o.dc_shift >= DC_SHIFT_W'(RX_DC_SHIFT_MIN) &&
      adapt_cfg_o.dc_shift <= DC_SHIFT_W'(RX_DC_SHIFT_MAX))
  else $error("adaptive configuration out of range");

  // Sequencer
  a_state_source :
  assert property (state_d != state_q |-> in_reset_d || manual_commit || seq_move)
  else $error("state changed without a reset, a manual commit or the sequencer");

  a_fail_entry :
  assert property (state_d == ST_FAIL && state_q != ST_FAIL && !manual_commit |-> seq_fail)
  else $error("FAIL entered without the sequencer's failure");

  a_fail_flag :
  assert property (seq_fail |=> irq_status_q[IRQ_FAIL])
  else $error("IRQ_STATUS.FAIL not set on a failure");

  a_lost_flag :
  assert property (seq_lost |-> state_q == ST_DATA && state_d == ST_SILENCE)
  else $error("loss of signal outside DATA or without the move to SILENCE");

  a_lost_count :
  assert property (seq_lost |=> irq_status_q[IRQ_SIGNAL_LOST])
  else $error("IRQ_STATUS.SIGNAL_LOST not set on a loss");

  // Flags and counters take an event at the edge that ends it
  a_event_flag :
  assert property (!in_reset_d |=> (irq_status_q & $past(irq_event)) == $past(irq_event))
  else $error("IRQ_STATUS bit not set at the edge that ends its event");

  for (genvar c = 0; c < COUNTERS; c++) begin : gen_count
    a_count_step :
    assert property (!in_reset_d && !cmd[CMD_CLEAR_COUNTERS] |=> count_q[c] == $past(
        count_q[c]
    ) + count_t'($past(
        irq_event[count_irq(c)]
    )))
    else $error("pair counter %0d not stepped at the edge that sets its flag", c);
  end

  a_guard_state :
  assert property (adapt_cfg_o.guard |-> state_q inside {ST_ECHO_TRAIN, ST_FAR_TRAIN,
                                                          ST_DUPLEX_TRAIN})
  else $error("guard outside ECHO_TRAIN, FAR_TRAIN and DUPLEX_TRAIN");

  a_ffe_on_state :
  assert property (rx_cfg_o.ffe_on |-> !(state_q inside {ST_IDLE, ST_SILENCE, ST_FAIL}))
  else $error("equalizer started in IDLE, SILENCE or FAIL");

  a_ffe_on_start :
  assert property ($rose(rx_cfg_o.ffe_on) |-> state_q == ST_FAR_TRAIN)
  else $error("equalizer started outside FAR_TRAIN");

  a_export_load :
  assert property (cfg_o.export_load |-> boundary && state_q == ST_DUPLEX_TRAIN &&
      state_d == ST_DFE_EXPORT)
  else $error("export bank loaded outside the move into DFE_EXPORT");

  a_rx_cfg_at_boundary :
  assert property (!boundary |=> $stable(rx_cfg_o) || in_reset)
  else $error("receiver configuration changed inside a frame");

  // Snapshots
  a_snap_after_request :
  assert property ($rose(
      snap_in_force
  ) |-> $past(
      boundary && (snap_req_pending || cmd[CMD_SNAP_REQ]) && !cmd[CMD_SNAP_RELEASE]
  ))
  else $error("snapshot in force without a request");

  a_snap_at_boundary :
  assert property (!boundary |=> $stable(snap_in_force) || in_reset)
  else $error("snapshot started or ended inside a frame");

  a_snap_release_ends :
  assert property (boundary && snap_release_pending |=> !snap_in_force)
  else $error("snapshot still in force after its release");

  a_snap_holds :
  assert property ((adapt_cfg_o.snap_ec || rx_cfg_o.snap_ffe || rx_cfg_o.snap_dfe) |->
      snap_in_force)
  else $error("set held without a snapshot in force");

  a_snap_reset :
  assert property (in_reset |-> !snap_in_force && !snap_req_pending)
  else $error("snapshot in a pair in reset");

  a_snap_wait :
  assert property (coef_req_o.valid |-> !(coef_req_o.space == CS_EC && snap_wait[SNAP_EC_BIT]) &&
      !(!coef_req_o.write && coef_req_o.space == CS_FFE && snap_wait[SNAP_FFE_BIT]) &&
      !(!coef_req_o.write && coef_req_o.space == CS_DFE && snap_wait[SNAP_DFE_BIT]))
  else $error("access to a set passed before its snapshot is in force");

  // Register and coefficient handshakes
  a_rsp_needs_req :
  assert property (rsp_o.ready |-> req_i.valid)
  else $error("response without a request");

  a_rsp_error_ready :
  assert property (rsp_o.err |-> rsp_o.ready)
  else $error("error without ready");

  // A pair reset ends a waiting access at once
  a_coef_hold :
  assert property (coef_req_o.valid && !coef_rsp_i.done |=> (coef_req_o.valid && $stable(
      coef_req_o
  )) || in_reset)
  else $error("coefficient request dropped or changed before done");

  a_coef_idle_zero :
  assert property (!coef_req_o.valid |-> coef_rsp_i == '0)
  else $error("coefficient response without a request");

  a_coef_done_ready :
  assert property (coef_req_o.valid && coef_rsp_i.done |-> rsp_o.ready)
  else $error("coefficient done did not complete the access");

  // Request coverage
  c_commit :
  cover property (boundary && commit_pending_q);
  c_commit_last_slot :
  cover property (boundary && cmd[CMD_COMMIT]);
  c_index_hit :
  cover property (tx_index_pending_q ##1 !tx_index_pending_q && !commit_pending_q);
  c_reset_last_slot :
  cover property (boundary && cmd[CMD_RESET]);
  c_coef_error_in_reset :
  cover property (in_reset && req_i.valid && rsp_o.err);
  c_echo_wait :
  cover property (coef_req_o.valid && coef_req_o.space == CS_EC && !coef_rsp_i.done);
  c_echo_done :
  cover property (coef_req_o.valid && coef_req_o.space == CS_EC && coef_rsp_i.done &&
      !coef_rsp_i.err);

endmodule
