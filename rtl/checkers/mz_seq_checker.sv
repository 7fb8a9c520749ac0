// Sequencer checker, one per pair
module mz_seq_checker
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input frame_t                    frame_i,
    input role_e                     role_i,
    input logic                      enable_i,
    input logic                      manual_i,
    input logic                      in_reset_i,
    input logic                      override_i,
    input pair_state_e               state_i,
    input logic                      move_o,
    input pair_state_e               move_state_o,
    input logic                      fail_o,
    input fail_cause_e               decide_cause,
    input fail_cause_e               fail_cause_q,
    input segment_e                  segment_q,
    input seq_len_t                  count_q,
    input logic                      guard_q,
    input logic                      quiet_done_q,
    input logic        [SEQ_LEN_W:0] quiet_next_q,
    input logic                      cond_en_q,
    input logic                      energy_q,
    input seq_cfg_t                  cfg_i,
    input mon_t                      mon_i,
    input segment_e                  segment,
    input seq_len_t                  export_count_q,
    input logic                      export_done,
    input logic                      far_segment,
    input logic                      far_check_q,
    input logic                      seg_end_q,
    input logic                      ack_sent_q
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned NEXT_COUNT_W = SEQ_LEN_W + 1;
  localparam int unsigned ERLE_PRODUCT_W = POWER_W + ERLE_MIN_W;

  logic                        boundary;
  logic                        running_boundary;
  logic     [NEXT_COUNT_W-1:0] count_next;
  logic     [NEXT_COUNT_W-1:0] export_next;
  logic     [     SEQ_LEN_W:0] quiet_figure;
  seq_len_t                    segment_length;
  logic                        segment_end;
  logic                        silence_due;
  logic                        export_due;
  logic                        quiet_reached;
  logic                        erle_pass;
  logic                        mse_pass;
  logic                        cause_due;

  assign boundary = frame_i.last;

  // Boundaries at which the sequence decides, with no pair reset or manual commit
  assign running_boundary = boundary && enable_i && !manual_i && !in_reset_i && !override_i;

  // Counts of the frame that ends, its own symbol included
  assign count_next = NEXT_COUNT_W'(count_q) + 1'b1;
  assign export_next = NEXT_COUNT_W'(export_count_q) + 1'b1;

  // Length of the training segment
  always_comb begin
    case (segment)
      SEG_TRAIN2: segment_length = cfg_i.seg_len[0];
      SEG_TRAIN3: segment_length = cfg_i.seg_len[1];
      SEG_TRAIN4: segment_length = cfg_i.seg_len[2];
      default:    segment_length = cfg_i.seg_len[3];
    endcase
  end

  // Ends and timeouts due at this boundary
  assign segment_end = count_next >= NEXT_COUNT_W'(segment_length);
  assign silence_due = count_next >= NEXT_COUNT_W'(cfg_i.silence_timeout);
  assign export_due = export_next >= NEXT_COUNT_W'(cfg_i.export_timeout);

  // Quiet figure of the role, reached now or earlier in SILENCE
  assign quiet_figure = (role_i == ROLE_MASTER) ? {cfg_i.quiet, 1'b0} : {1'b0, cfg_i.quiet};
  assign quiet_reached = quiet_done_q || quiet_next_q >= quiet_figure;

  // Checks of the monitors, as exact integers
  assign erle_pass = ERLE_PRODUCT_W'(mon_i.pwr_d) >=
      ERLE_PRODUCT_W'(mon_i.pwr_r) * ERLE_PRODUCT_W'(cfg_i.erle_min);
  assign mse_pass = mon_i.pwr_e <= cfg_i.mse_max;

  // Whether the cause of a failure was due
  always_comb begin
    case (decide_cause)
      CAUSE_SILENCE: cause_due = state_i == ST_SILENCE && silence_due && !quiet_reached;
      CAUSE_ERLE:
      cause_due = state_i == ST_ECHO_TRAIN && segment inside {SEG_TRAIN3, SEG_TRAIN4} &&
          segment_end && !erle_pass;
      CAUSE_MSE: cause_due = state_i == ST_DUPLEX_TRAIN && segment_end && !mse_pass;
      CAUSE_EXPORT: cause_due = state_i inside {ST_DFE_EXPORT, ST_SWITCHOVER} && export_due;
      default: cause_due = 1'b0;
    endcase
  end

  // Moves of the sequence
  function automatic bit legal_move(pair_state_e from, pair_state_e to, role_e role);
    case (from)
      ST_IDLE: return to == ST_SILENCE;
      ST_SILENCE:
      return to == ST_FAIL || to == ((role == ROLE_MASTER) ? ST_ECHO_TRAIN : ST_FAR_TRAIN);
      ST_ECHO_TRAIN: return to inside {ST_FAR_TRAIN, ST_DUPLEX_TRAIN, ST_FAIL};
      ST_FAR_TRAIN: return to inside {ST_ECHO_TRAIN, ST_DUPLEX_TRAIN, ST_SILENCE};
      ST_DUPLEX_TRAIN: return to inside {ST_DFE_EXPORT, ST_FAIL, ST_SILENCE};
      ST_DFE_EXPORT: return to inside {ST_SWITCHOVER, ST_FAIL};
      ST_SWITCHOVER: return to inside {ST_DATA, ST_FAIL};
      ST_DATA: return to == ST_SILENCE;
      default: return 1'b0;
    endcase
  endfunction

  a_move_at_boundary :
  assert property (move_o |-> boundary && !in_reset_i)
  else $error("sequencer moved inside a frame or in reset");

  a_move_legal :
  assert property (move_o |-> legal_move(state_i, move_state_o, role_i))
  else $error("sequencer moved from %0d to %0d", state_i, move_state_o);

  a_move_changes :
  assert property (move_o |-> move_state_o != state_i)
  else $error("sequencer move to the same state");

  // Failures
  a_fail_cause :
  assert property (fail_o |-> decide_cause != CAUSE_NONE)
  else $error("FAIL without a cause");

  a_fail_due :
  assert property (fail_o |-> cause_due)
  else
    $error(
        "FAIL with cause %0d from state %0d that was not due",
        $sampled(
            decide_cause
        ),
        $sampled(
            state_i
        )
    );

  // Failures due at a running boundary, taken unless a move comes first
  a_silence_timeout :
  assert property (running_boundary && state_i == ST_SILENCE && silence_due && !quiet_reached |->
                   fail_o && decide_cause == CAUSE_SILENCE)
  else
    $error(
        "silence timeout at SEQ_COUNT %0d with quiet count %0d not taken, move %0b to %0d",
        $sampled(
            count_q
        ),
        $sampled(
            quiet_next_q
        ),
        $sampled(
            move_o
        ),
        $sampled(
            move_state_o
        )
    );

  a_erle_check :
  assert property (running_boundary && state_i == ST_ECHO_TRAIN &&
                   segment inside {SEG_TRAIN3, SEG_TRAIN4} && segment_end && !erle_pass |->
                   fail_o && decide_cause == CAUSE_ERLE)
  else
    $error(
        "ERLE check failed in segment %0d, MON_PWR_D %0d, MON_PWR_R %0d, but move %0b to %0d",
        $sampled(
            segment
        ),
        $sampled(
            mon_i.pwr_d
        ),
        $sampled(
            mon_i.pwr_r
        ),
        $sampled(
            move_o
        ),
        $sampled(
            move_state_o
        )
    );

  // The master's far-end check comes first at the end of DUPLEX_TRAIN
  a_mse_check :
  assert property (running_boundary && state_i == ST_DUPLEX_TRAIN && segment_end && !mse_pass &&
                   (role_i == ROLE_SLAVE || energy_q) |-> fail_o && decide_cause == CAUSE_MSE)
  else
    $error(
        "MSE check failed in DUPLEX_TRAIN, MON_PWR_E %0d, but move %0b to %0d",
        $sampled(
            mon_i.pwr_e
        ),
        $sampled(
            move_o
        ),
        $sampled(
            move_state_o
        )
    );

  a_export_timeout :
  assert property (running_boundary && state_i == ST_DFE_EXPORT && export_due |->
                   fail_o && decide_cause == CAUSE_EXPORT)
  else
    $error(
        "DFE_EXPORT timeout at export count %0d not taken, export condition %0b, move %0b to %0d",
        $sampled(
            export_count_q
        ),
        $sampled(
            export_done
        ),
        $sampled(
            move_o
        ),
        $sampled(
            move_state_o
        )
    );

  a_switchover_timeout :
  assert property (running_boundary && state_i == ST_SWITCHOVER && export_due |->
                   (fail_o && decide_cause == CAUSE_EXPORT) || (move_o && move_state_o == ST_DATA))
  else
    $error(
        "SWITCHOVER timeout at export count %0d not taken, move %0b to %0d",
        $sampled(
            export_count_q
        ),
        $sampled(
            move_o
        ),
        $sampled(
            move_state_o
        )
    );

  a_cause_kept :
  assert property (fail_cause_q != CAUSE_NONE && !in_reset_i && !fail_o |=> $stable(
      fail_cause_q
  ) || in_reset_i)
  else $error("failure cause changed without a pair reset");

  a_cause_range :
  assert property (fail_cause_q <= CAUSE_EXPORT)
  else $error("failure cause out of range");

  // Segments, counts and flags
  a_segment_range :
  assert property (segment_q <= SEG_DATA)
  else $error("segment out of range");

  a_count_first :
  assert property (move_o |=> count_q == '0)
  else $error("segment count not 0 in the first frame of a state");

  a_count_step :
  assert property (!boundary && !in_reset_i |=> $stable(count_q) || in_reset_i)
  else $error("segment count changed inside a frame");

  a_guard_state :
  assert property (guard_q |-> state_i inside {ST_ECHO_TRAIN, ST_FAR_TRAIN, ST_DUPLEX_TRAIN})
  else $error("guard outside a training state");

  a_quiet_silence :
  assert property (quiet_done_q |-> state_i == ST_SILENCE)
  else $error("quiet count reached outside SILENCE");

  // Quiet count, guard and retry
  a_quiet_restart :
  assert property (cond_en_q && energy_q |=> quiet_next_q == '0)
  else $error("quiet count kept across a symbol with energy");

  a_master_wait :
  assert property (move_o && state_i == ST_SILENCE && role_i == ROLE_MASTER &&
                   move_state_o != ST_FAIL |-> quiet_next_q >= {cfg_i.quiet, 1'b0})
  else $error("master left SILENCE before 2 x SEQ_QUIET quiet symbols");

  a_slave_armed :
  assert property (move_o && state_i == ST_SILENCE && role_i == ROLE_SLAVE &&
                   move_state_o != ST_FAIL |-> quiet_done_q && energy_q)
  else $error("slave left SILENCE without armed onset and energy");

  a_slave_guard :
  assert property (role_i == ROLE_SLAVE && !in_reset_i ##1 $rose(
      quiet_done_q
  ) |-> $past(
      quiet_next_q
  ) >= {1'b0, $past(
      cfg_i.quiet
  )})
  else $error("slave armed before SEQ_QUIET quiet symbols");

  a_retry :
  assert property (move_o && state_i inside {ST_FAR_TRAIN, ST_DUPLEX_TRAIN} &&
                   move_state_o == ST_SILENCE |-> far_segment && !energy_q &&
                   (far_check_q || seg_end_q))
  else $error("return to SILENCE from training other than a quiet far-end check");

  a_far_heard :
  assert property (move_o && far_segment && move_state_o != ST_SILENCE |-> energy_q)
  else $error("training went on past a far-end check with the line quiet");

  a_ack_sent_clear :
  assert property (move_o && move_state_o == ST_DFE_EXPORT |=> !ack_sent_q)
  else $error("ACK_SENT not cleared on entry to DFE_EXPORT");

  // Coverage of the sequence
  c_echo_final :
  cover property (move_o && move_state_o == ST_DUPLEX_TRAIN);
  c_export :
  cover property (move_o && move_state_o == ST_SWITCHOVER);
  c_data :
  cover property (move_o && move_state_o == ST_DATA);
  c_lost :
  cover property (move_o && state_i == ST_DATA);
  c_fail :
  cover property (fail_o);
  c_retry :
  cover property (move_o && state_i == ST_FAR_TRAIN && move_state_o == ST_SILENCE);

endmodule
