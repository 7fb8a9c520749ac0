// Sequencer cover points, one per pair
module mz_seq_cover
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
    input pair_state_e               state_i,
    input logic                      export_done,
    input logic                      export_end_q,
    input seq_cfg_t                  cfg_i,
    input logic                      quiet_done_q,
    input logic        [SEQ_LEN_W:0] quiet_next_q,
    input logic                      move_o,
    input pair_state_e               move_state_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // States in force
  c_state_idle :
  cover property (!in_reset_i && state_i == ST_IDLE);
  c_state_silence :
  cover property (!in_reset_i && state_i == ST_SILENCE);
  c_state_echo_train :
  cover property (!in_reset_i && state_i == ST_ECHO_TRAIN);
  c_state_far_train :
  cover property (!in_reset_i && state_i == ST_FAR_TRAIN);
  c_state_duplex_train :
  cover property (!in_reset_i && state_i == ST_DUPLEX_TRAIN);
  c_state_dfe_export :
  cover property (!in_reset_i && state_i == ST_DFE_EXPORT);
  c_state_switchover :
  cover property (!in_reset_i && state_i == ST_SWITCHOVER);
  c_state_data :
  cover property (!in_reset_i && state_i == ST_DATA);
  c_state_fail :
  cover property (!in_reset_i && state_i == ST_FAIL);

  // Moves of the sequence
  c_idle_silence :
  cover property (move_o && state_i == ST_IDLE && move_state_o == ST_SILENCE);
  c_silence_echo_train :
  cover property (move_o && state_i == ST_SILENCE && move_state_o == ST_ECHO_TRAIN);
  c_silence_far_train :
  cover property (move_o && state_i == ST_SILENCE && move_state_o == ST_FAR_TRAIN);
  c_silence_fail :
  cover property (move_o && state_i == ST_SILENCE && move_state_o == ST_FAIL);
  c_echo_train_far_train :
  cover property (move_o && state_i == ST_ECHO_TRAIN && move_state_o == ST_FAR_TRAIN);
  c_echo_train_duplex_train :
  cover property (move_o && state_i == ST_ECHO_TRAIN && move_state_o == ST_DUPLEX_TRAIN);
  c_echo_train_fail :
  cover property (move_o && state_i == ST_ECHO_TRAIN && move_state_o == ST_FAIL);
  c_far_train_echo_train :
  cover property (move_o && state_i == ST_FAR_TRAIN && move_state_o == ST_ECHO_TRAIN);
  c_far_train_duplex_train :
  cover property (move_o && state_i == ST_FAR_TRAIN && move_state_o == ST_DUPLEX_TRAIN);
  c_duplex_train_dfe_export :
  cover property (move_o && state_i == ST_DUPLEX_TRAIN && move_state_o == ST_DFE_EXPORT);
  c_duplex_train_fail :
  cover property (move_o && state_i == ST_DUPLEX_TRAIN && move_state_o == ST_FAIL);
  c_dfe_export_switchover :
  cover property (move_o && state_i == ST_DFE_EXPORT && move_state_o == ST_SWITCHOVER);
  c_dfe_export_fail :
  cover property (move_o && state_i == ST_DFE_EXPORT && move_state_o == ST_FAIL);
  c_switchover_data :
  cover property (move_o && state_i == ST_SWITCHOVER && move_state_o == ST_DATA);
  c_switchover_fail :
  cover property (move_o && state_i == ST_SWITCHOVER && move_state_o == ST_FAIL);
  c_data_silence :
  cover property (move_o && state_i == ST_DATA && move_state_o == ST_SILENCE);

  // Export condition met at the boundary of the export timeout
  c_export_timeout_condition :
  cover property (move_o && state_i == ST_DFE_EXPORT && export_done && export_end_q);

  // Ways out of FAIL: a pair reset or a manual state
  c_fail_reset :
  cover property (!in_reset_i && state_i == ST_FAIL ##1 in_reset_i);
  c_fail_manual :
  cover property (!in_reset_i && state_i == ST_FAIL ##1 !in_reset_i && state_i != ST_FAIL);

  // A stopped master that keeps its quiet flag over a short quiet count
  c_master_stopped_quiet_kept :
  cover property (frame_i.last && !in_reset_i && (!enable_i || manual_i) &&
                  role_i == ROLE_MASTER && state_i == ST_SILENCE && quiet_done_q &&
                  quiet_next_q < {cfg_i.quiet, 1'b0});

  // Both roles through the sequence
  c_slave_sequence :
  cover property (move_o && role_i == ROLE_SLAVE);

endmodule
