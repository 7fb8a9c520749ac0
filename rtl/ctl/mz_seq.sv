// Pair sequencer
module mz_seq
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  frame_t                      frame_i,
    input  role_e                       role_i,
    input  logic                        enable_i,
    input  logic                        manual_i,
    input  logic                        in_reset_i,
    input  logic                        in_reset_d_i,
    input  logic                        override_i,
    input  pair_state_e                 state_i,
    input  pair_state_e                 state_d_i,
    input  seq_cfg_t                    cfg_i,
    input  mon_t                        mon_i,
    input  tcs_status_t                 tcs_status_i,
    input  logic                        tx_data_i,
    input  logic                        ack_sent_i,
    output logic                        move_o,
    output pair_state_e                 move_state_o,
    output logic                        fail_o,
    output logic                        lost_o,
    output logic                        export_load_o,
    output logic                        pre_load_o,
    output logic                        guard_o,
    output logic                        ffe_on_o,
    output logic                        ack_sent_o,
    output logic                        energy_o,
    output logic                        onset_wait_o,
    output logic        [SEGMENT_W-1:0] segment_o,
    output fail_cause_e                 fail_cause_o,
    output seq_len_t                    count_o
);

  // Conditions of the frame are settled in this slot, after the monitors
  localparam slot_t COND_SLOT = slot_t'(46);
  localparam int unsigned LEN_EXT_W = SEQ_LEN_W + 1;
  localparam int unsigned QUIET_W = SEQ_LEN_W + 1;
  localparam int unsigned ERLE_PROD_W = POWER_W + ERLE_MIN_W;
  localparam seq_len_t LEN_MAX = '1;
  localparam logic [QUIET_W-1:0] QUIET_MAX = '1;
  localparam logic [SEQ_LOS_COUNT_W-1:0] LOSS_MAX = '1;

  typedef logic [LEN_EXT_W-1:0] len_ext_t;
  typedef logic [QUIET_W-1:0] quiet_t;

  logic                              boundary;
  logic                              running;
  logic                              restart;
  logic                              state_change;
  logic                              cond_en_q;

  seq_len_t                          count_q;
  quiet_t                            quiet_count_q;
  quiet_t                            quiet_next_q;
  logic                              quiet_hit_q;
  logic                              quiet_done_q;
  seq_len_t                          export_count_q;
  logic        [SEQ_LOS_COUNT_W-1:0] loss_count_q;
  logic        [SEQ_LOS_COUNT_W-1:0] loss_next_q;
  logic                              loss_hit_q;
  logic                              seg_end_q;
  logic                              silence_end_q;
  logic                              export_end_q;
  logic                              guard_next_q;
  logic                              far_check_q;
  logic                              ffe_start_next_q;
  logic                              energy_q;
  logic                              energy_now;
  logic                              growth_high_q;
  logic                              mse_ok_q;
  segment_e                          segment_q;
  segment_e                          segment;
  fail_cause_e                       fail_cause_q;
  logic                              guard_q;
  logic                              ffe_on_q;
  logic                              ack_sent_q;
  logic                              rx_data_symbol_q;

  len_ext_t                          count_inc;
  len_ext_t                          export_inc;
  quiet_t                            quiet_inc;
  quiet_t                            quiet_target;
  logic        [SEQ_LOS_COUNT_W-1:0] loss_inc;
  seq_len_t                          seg_len;
  quiet_t                            quiet_next;
  logic        [SEQ_LOS_COUNT_W-1:0] loss_next;
  logic                              loss_symbol;
  logic        [    ERLE_PROD_W-1:0] erle_prod;
  logic                              erle_ok;
  logic                              ack_seen;
  logic                              export_done;
  logic                              quiet_reached;
  logic                              decide;
  pair_state_e                       decide_state;
  segment_e                          decide_segment;
  fail_cause_e                       decide_cause;
  logic                              in_sequence;
  logic                              guard_state;
  logic                              ffe_stop_state;
  logic                              ffe_start;
  logic                              unused_status;
  logic                              unused_cfg;
  len_ext_t                          far_check_count;
  logic                              far_segment;
  logic                              far_quiet;

  assign boundary = frame_i.last;
  assign running = enable_i & ~manual_i & ~in_reset_i;
  assign unused_status = ^{tcs_status_i.rx_data_index, tcs_status_i.locked,
                           tcs_status_i.deframer, tcs_status_i.far_bits};
  assign unused_cfg = ^{cfg_i.ffe_ref_tap, cfg_i.ffe_mu_shift, cfg_i.ffe_ref_value,
                        cfg_i.dfe_mu_shift, cfg_i.kp, cfg_i.ki, cfg_i.i_en, cfg_i.mon_shift};

  // A state starts afresh after a change and after a pair reset
  assign state_change = (state_d_i != state_i);
  assign restart = state_change | in_reset_i;

  // Decode the condition slot one slot ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_en_q <= 1'b0;
    end else begin
      cond_en_q <= (frame_i.slot == COND_SLOT - 1'b1);
    end
  end

  // Compare the monitors once they settle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_q      <= 1'b0;
      growth_high_q <= 1'b0;
      mse_ok_q      <= 1'b0;
    end else begin
      energy_q      <= energy_now;
      growth_high_q <= (mon_i.growth > cfg_i.los_metric);
      mse_ok_q      <= (mon_i.pwr_e <= cfg_i.mse_max);
    end
  end

  // Scale the residual power by the ERLE limit
  mz_staged_mul #(
      .A_W     (POWER_W),
      .B_W     (ERLE_MIN_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .PROD_W  (ERLE_PROD_W)
  ) u_erle_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_en_i(1'b1),
      .join_en_i(1'b1),
      .a_i      (mon_i.pwr_r),
      .b_i      (cfg_i.erle_min),
      .prod_o   (erle_prod)
  );

  assign erle_ok = (ERLE_PROD_W'(mon_i.pwr_d) >= erle_prod);

  // Pick the length of the training segment
  always_comb begin
    case (segment)
      SEG_TRAIN2: seg_len = cfg_i.seg_len[0];
      SEG_TRAIN3: seg_len = cfg_i.seg_len[1];
      SEG_TRAIN4: seg_len = cfg_i.seg_len[2];
      default:    seg_len = cfg_i.seg_len[3];
    endcase
  end

  // Count ahead of the frame boundary
  assign count_inc   = len_ext_t'(count_q) + 1'b1;
  assign export_inc  = len_ext_t'(export_count_q) + 1'b1;
  assign quiet_inc   = (quiet_count_q == QUIET_MAX) ? QUIET_MAX : quiet_count_q + 1'b1;
  assign quiet_next  = energy_q ? '0 : quiet_inc;
  assign loss_symbol = ~energy_q | growth_high_q;
  assign loss_inc    = (loss_count_q == LOSS_MAX) ? LOSS_MAX : loss_count_q + 1'b1;
  assign loss_next   = loss_symbol ? loss_inc : '0;

  // Check the far end once its signal and MON_PWR_ED have had time to rise
  assign far_check_count = len_ext_t'(cfg_i.guard) + (len_ext_t'(1) << cfg_i.ed_shift);

  // Wait twice the slave's guard on the master
  assign quiet_target = (role_i == ROLE_MASTER) ? {cfg_i.quiet, 1'b0} : {1'b0, cfg_i.quiet};

  // Settle the conditions of the frame in the condition slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_next_q     <= '0;
      quiet_hit_q      <= 1'b0;
      loss_next_q      <= '0;
      loss_hit_q       <= 1'b0;
      seg_end_q        <= 1'b0;
      silence_end_q    <= 1'b0;
      export_end_q     <= 1'b0;
      guard_next_q     <= 1'b0;
      far_check_q      <= 1'b0;
      ffe_start_next_q <= 1'b0;
    end else if (cond_en_q) begin
      quiet_next_q     <= quiet_next;
      quiet_hit_q      <= (quiet_next >= quiet_target);
      loss_next_q      <= loss_next;
      loss_hit_q       <= (loss_next >= cfg_i.los_count);
      seg_end_q        <= (count_inc >= len_ext_t'(seg_len));
      silence_end_q    <= (count_inc >= len_ext_t'(cfg_i.silence_timeout));
      export_end_q     <= (export_inc >= len_ext_t'(cfg_i.export_timeout));
      guard_next_q     <= (count_inc < len_ext_t'(cfg_i.guard));
      far_check_q      <= (len_ext_t'(count_q) == far_check_count);
      ffe_start_next_q <= (count_inc == len_ext_t'(cfg_i.ffe_start));
    end
  end

  // Decide the next state of the sequence
  assign ack_seen = ack_sent_q | ack_sent_i;
  assign export_done = tcs_status_i.hold_far & ack_seen &
                       (tcs_status_i.far_ack | tcs_status_i.far_marker);
  // The master moves on the quiet count of the boundary. The slave's arming
  // and the exemption from the silence timeout keep the figure once reached.
  assign quiet_reached = quiet_done_q | quiet_hit_q;

  // Segments in which the far end must be heard
  assign far_segment = (role_i == ROLE_MASTER) ?
      ((state_i == ST_FAR_TRAIN && segment == SEG_TRAIN3) || state_i == ST_DUPLEX_TRAIN) :
      (state_i == ST_FAR_TRAIN && (segment == SEG_TRAIN2 || segment == SEG_TRAIN4));
  assign far_quiet = far_segment & (far_check_q | seg_end_q) & ~energy_q;

  always_comb begin
    decide         = 1'b0;
    decide_state   = state_i;
    decide_segment = segment;
    decide_cause   = CAUSE_NONE;
    case (state_i)
      ST_IDLE: begin
        decide         = 1'b1;
        decide_state   = ST_SILENCE;
        decide_segment = SEG_SILENCE;
      end
      ST_SILENCE: begin
        if (role_i == ROLE_MASTER && quiet_hit_q) begin
          decide         = 1'b1;
          decide_state   = ST_ECHO_TRAIN;
          decide_segment = SEG_TRAIN2;
        end else if (role_i == ROLE_SLAVE && quiet_done_q && energy_q) begin
          decide         = 1'b1;
          decide_state   = ST_FAR_TRAIN;
          decide_segment = SEG_TRAIN2;
        end else if (!quiet_reached && silence_end_q) begin
          decide       = 1'b1;
          decide_state = ST_FAIL;
          decide_cause = CAUSE_SILENCE;
        end
      end
      ST_ECHO_TRAIN: begin
        if (seg_end_q) begin
          decide = 1'b1;
          if (segment == SEG_TRAIN2) begin
            decide_state   = ST_FAR_TRAIN;
            decide_segment = SEG_TRAIN3;
          end else if (!erle_ok) begin
            decide_state = ST_FAIL;
            decide_cause = CAUSE_ERLE;
          end else if (segment == SEG_TRAIN3) begin
            decide_state   = ST_FAR_TRAIN;
            decide_segment = SEG_TRAIN4;
          end else begin
            decide_state   = ST_DUPLEX_TRAIN;
            decide_segment = SEG_DUPLEX;
          end
        end
      end
      ST_FAR_TRAIN: begin
        if (far_quiet) begin
          decide         = 1'b1;
          decide_state   = ST_SILENCE;
          decide_segment = SEG_SILENCE;
        end else if (seg_end_q) begin
          decide = 1'b1;
          if (segment == SEG_TRAIN2) begin
            decide_state   = ST_ECHO_TRAIN;
            decide_segment = SEG_TRAIN3;
          end else if (segment == SEG_TRAIN3) begin
            decide_state   = ST_ECHO_TRAIN;
            decide_segment = SEG_TRAIN4;
          end else begin
            decide_state   = ST_DUPLEX_TRAIN;
            decide_segment = SEG_DUPLEX;
          end
        end
      end
      ST_DUPLEX_TRAIN: begin
        if (far_quiet) begin
          decide         = 1'b1;
          decide_state   = ST_SILENCE;
          decide_segment = SEG_SILENCE;
        end else if (seg_end_q) begin
          decide = 1'b1;
          if (mse_ok_q) begin
            decide_state   = ST_DFE_EXPORT;
            decide_segment = SEG_EXPORT;
          end else begin
            decide_state = ST_FAIL;
            decide_cause = CAUSE_MSE;
          end
        end
      end
      // The export timeout wins over the export condition: only the move to
      // DATA, made from SWITCHOVER, may take its boundary
      ST_DFE_EXPORT: begin
        if (export_end_q) begin
          decide       = 1'b1;
          decide_state = ST_FAIL;
          decide_cause = CAUSE_EXPORT;
        end else if (export_done) begin
          decide         = 1'b1;
          decide_state   = ST_SWITCHOVER;
          decide_segment = SEG_DATA;
        end
      end
      ST_SWITCHOVER: begin
        if (tx_data_i && rx_data_symbol_q) begin
          decide       = 1'b1;
          decide_state = ST_DATA;
        end else if (export_end_q) begin
          decide       = 1'b1;
          decide_state = ST_FAIL;
          decide_cause = CAUSE_EXPORT;
        end
      end
      ST_DATA: begin
        if (loss_hit_q) begin
          decide         = 1'b1;
          decide_state   = ST_SILENCE;
          decide_segment = SEG_SILENCE;
        end
      end
      default: ;
    endcase
  end

  // A commit with MANUAL set or a pair reset wins over the sequence
  assign move_o        = boundary & running & decide & ~override_i;
  assign move_state_o  = decide_state;
  assign fail_o        = move_o & (decide_state == ST_FAIL);
  assign lost_o        = move_o & (state_i == ST_DATA);
  assign export_load_o = move_o & (decide_state == ST_DFE_EXPORT);
  assign pre_load_o    = move_o & (decide_state == ST_SWITCHOVER);

  // Count symbols in the state, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (in_reset_d_i || (boundary && restart)) begin
      count_q <= '0;
    end else if (boundary && count_q != LEN_MAX) begin
      count_q <= count_inc[SEQ_LEN_W-1:0];
    end
  end

  // Count quiet symbols in SILENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
      quiet_done_q  <= 1'b0;
    end else if (in_reset_d_i || (boundary && (restart || state_i != ST_SILENCE))) begin
      quiet_count_q <= '0;
      quiet_done_q  <= 1'b0;
    end else if (boundary) begin
      quiet_count_q <= quiet_next_q;
      quiet_done_q  <= quiet_reached;
    end
  end

  // Count symbols since the pair entered DFE_EXPORT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      export_count_q <= '0;
    end else if (in_reset_d_i || (boundary && state_d_i == ST_DFE_EXPORT && restart)) begin
      export_count_q <= '0;
    end else if (boundary && export_count_q != LEN_MAX &&
                 (state_i == ST_DFE_EXPORT || state_i == ST_SWITCHOVER)) begin
      export_count_q <= export_inc[SEQ_LEN_W-1:0];
    end
  end

  // Count lost symbols in DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_count_q <= '0;
    end else if (in_reset_d_i || (boundary && (restart || state_i != ST_DATA))) begin
      loss_count_q <= '0;
    end else if (boundary) begin
      loss_count_q <= loss_next_q;
    end
  end

  // Track the segment. A commit with MANUAL set leaves it unset, and the
  // state set by hand then takes its later segment for the role of the
  // frame, which may have changed at the commit.
  function automatic segment_e state_segment(pair_state_e state, role_e role);
    case (state)
      ST_SILENCE:      return SEG_SILENCE;
      ST_ECHO_TRAIN:   return (role == ROLE_MASTER) ? SEG_TRAIN4 : SEG_TRAIN3;
      ST_FAR_TRAIN:    return (role == ROLE_MASTER) ? SEG_TRAIN3 : SEG_TRAIN4;
      ST_DUPLEX_TRAIN: return SEG_DUPLEX;
      ST_DFE_EXPORT:   return SEG_EXPORT;
      ST_SWITCHOVER:   return SEG_DATA;
      ST_DATA:         return SEG_DATA;
      default:         return SEG_NONE;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q <= SEG_NONE;
    end else if (in_reset_d_i) begin
      segment_q <= SEG_NONE;
    end else if (move_o) begin
      segment_q <= decide_segment;
    end else if (boundary && override_i) begin
      segment_q <= SEG_NONE;
    end
  end

  assign segment = (segment_q == SEG_NONE) ? state_segment(state_i, role_i) : segment_q;

  // Keep the failure cause until a pair reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_cause_q <= CAUSE_NONE;
    end else if (in_reset_d_i) begin
      fail_cause_q <= CAUSE_NONE;
    end else if (fail_o) begin
      fail_cause_q <= decide_cause;
    end
  end

  // Keep ACK_SENT from the transmitter's pulse until the next export
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_sent_q <= 1'b0;
    end else if (in_reset_d_i || (boundary && state_d_i == ST_DFE_EXPORT && restart)) begin
      ack_sent_q <= 1'b0;
    end else if (ack_sent_i) begin
      ack_sent_q <= 1'b1;
    end
  end

  // Note whether the symbol of this frame is a receive DATA symbol. RX_DATA
  // rises within the frame of the far end's marker, whose own symbol is not
  // a DATA symbol, so only the value at the frame's start counts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_data_symbol_q <= 1'b0;
    end else if (in_reset_d_i) begin
      rx_data_symbol_q <= 1'b0;
    end else if (boundary) begin
      rx_data_symbol_q <= tcs_status_i.rx_data;
    end
  end

  // Hold the loops in the first symbols of a training state
  assign guard_state = (state_d_i == ST_ECHO_TRAIN) | (state_d_i == ST_FAR_TRAIN) |
                       (state_d_i == ST_DUPLEX_TRAIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= 1'b0;
    end else if (in_reset_d_i) begin
      guard_q <= 1'b0;
    end else if (boundary) begin
      guard_q <= guard_state & (restart ? (cfg_i.guard != '0) : guard_next_q);
    end
  end

  // Start the equalizer in FAR_TRAIN, stop it in IDLE, SILENCE and FAIL
  assign ffe_stop_state = (state_d_i == ST_IDLE) | (state_d_i == ST_SILENCE) |
                          (state_d_i == ST_FAIL);
  assign ffe_start = (state_d_i == ST_FAR_TRAIN) &
                     (restart ? (cfg_i.ffe_start == '0) : ffe_start_next_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_on_q <= 1'b0;
    end else if (in_reset_d_i) begin
      ffe_on_q <= 1'b0;
    end else if (boundary) begin
      ffe_on_q <= ~ffe_stop_state & (ffe_on_q | ffe_start);
    end
  end

  // Show the sequence
  assign in_sequence  = ~manual_i & (state_i != ST_IDLE) & (state_i != ST_FAIL);
  assign segment_o    = in_sequence ? segment : SEG_NONE;
  assign onset_wait_o = running & (role_i == ROLE_SLAVE) & (state_i == ST_SILENCE) & quiet_done_q;
  // Show ENERGY in the cycle in which the monitor crosses the level
  assign energy_now   = (mon_i.pwr_ed >= cfg_i.ed_level);
  assign energy_o     = energy_now;
  assign fail_cause_o = fail_cause_q;
  assign count_o      = count_q;
  assign guard_o      = guard_q;
  assign ffe_on_o     = ffe_on_q;
  assign ack_sent_o   = ack_sent_q;

endmodule
