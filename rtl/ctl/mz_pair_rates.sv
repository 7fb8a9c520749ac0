// Active rates, indexed commits and DATA symbol tracking
module mz_pair_rates
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          boundary_i,
    input  cmd_t          cmd_i,
    input  logic          commit_now_i,
    input  logic          in_reset_i,
    input  logic          in_reset_d_i,
    input  pair_state_e   state_i,
    input  pair_state_e   state_d_i,
    input  bits_t         tx_bits_stage_i,
    input  bits_t         rx_bits_stage_i,
    input  bits_t         tx_bits_stage_d_i,
    input  bits_t         rx_bits_stage_d_i,
    input  logic          rate_load_i,
    input  bits_t         far_bits_i,
    input  data_index_t   commit_index_i,
    input  data_index_t   commit_index_prev_i,
    input  logic          commit_index_zero_i,
    input  tx_status_t    tx_status_i,
    input  data_index_t   rx_data_index_i,
    output bits_t         tx_bits_o,
    output bits_t         rx_bits_o,
    output logic          tx_index_pending_o,
    output logic          rx_index_pending_o,
    output marker_count_t marker_count_o,
    output logic          tx_next_data_o,
    output logic          tx_data_sent_o
);

  localparam marker_count_t MARKER_LAST = marker_count_t'(MARKER_BITS - 1);

  bits_t         tx_bits_q;
  bits_t         rx_bits_q;
  logic          tx_index_pending_q;
  logic          rx_index_pending_q;
  marker_count_t marker_count_q;
  logic          tx_data_sent_q;
  logic          rate_load_pending_q;
  bits_t         far_bits_q;
  data_index_t   index_target_q;
  data_index_t   index_target_prev_q;
  logic          index_target_zero_q;
  bits_t         index_tx_bits_q;
  bits_t         index_rx_bits_q;

  logic          rate_load_due;
  bits_t         far_bits;
  logic          marker_frame;
  logic          marker_last;
  logic          tx_next_data;
  logic          tx_commit_index_hit;
  logic          tx_target_hit;
  logic          rx_commit_index_hit;
  logic          rx_target_hit;
  bits_t         index_tx_bits;
  bits_t         index_rx_bits;
  logic          tx_index_req;
  logic          rx_index_req;
  logic          tx_index_hit;
  logic          rx_index_hit;

  // Keep the far end's rate for the active copy until the frame boundary
  assign rate_load_due = rate_load_i | rate_load_pending_q;
  assign far_bits = rate_load_i ? far_bits_i : far_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_load_pending_q <= 1'b0;
    end else if (in_reset_d_i || boundary_i) begin
      rate_load_pending_q <= 1'b0;
    end else if (rate_load_i) begin
      rate_load_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_bits_q <= BITS_RESET;
    end else if (rate_load_i) begin
      far_bits_q <= far_bits_i;
    end
  end

  // Take the index and rates of an indexed commit with its request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_target_q      <= '0;
      index_target_prev_q <= '1;
      index_target_zero_q <= 1'b1;
      index_tx_bits_q     <= BITS_RESET;
      index_rx_bits_q     <= BITS_RESET;
    end else if (cmd_i[CMD_COMMIT_AT_INDEX]) begin
      index_target_q      <= commit_index_i;
      index_target_prev_q <= commit_index_prev_i;
      index_target_zero_q <= commit_index_zero_i;
      index_tx_bits_q     <= tx_bits_stage_i;
      index_rx_bits_q     <= rx_bits_stage_i;
    end
  end

  // Count the marker symbols of a SWITCHOVER run as the transmitter does,
  // to know when its first DATA symbol follows. A SWITCHOVER frame that
  // sends neither export nor DATA symbols sends the marker.
  assign marker_frame = (state_i == ST_SWITCHOVER) & ~tx_status_i.export_busy &
                        ~tx_status_i.tx_data & ~in_reset_i;
  assign marker_last = marker_frame & (marker_count_q == MARKER_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_count_q <= '0;
    end else if (in_reset_i) begin
      marker_count_q <= '0;
    end else if (boundary_i) begin
      if (state_i != ST_SWITCHOVER) begin
        marker_count_q <= '0;
      end else if (marker_frame) begin
        marker_count_q <= marker_count_q + 1'b1;
      end
    end
  end

  // Find the DATA symbol formed in the next frame. The transmitter shows
  // the index of the symbol it forms in this frame, so a run goes on with
  // the next index or starts from zero. The transmitter takes the same
  // flag to end its index with the run.
  assign tx_next_data = ~in_reset_d_i & ((state_d_i == ST_DATA) |
                        ((state_d_i == ST_SWITCHOVER) & (state_i == ST_SWITCHOVER) &
                         (tx_status_i.tx_data | marker_last)));

  // Note whether the symbol sent in this frame is a DATA symbol. The
  // transmitter flags the symbol it forms for the next frame, and both
  // STATUS.TX_DATA and the move to DATA take the one that is sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_data_sent_q <= 1'b0;
    end else if (in_reset_i) begin
      tx_data_sent_q <= 1'b0;
    end else if (boundary_i) begin
      tx_data_sent_q <= tx_status_i.tx_data;
    end
  end

  // Load each half of an indexed commit for its DATA symbol, a request in
  // the boundary cycle included. The receiver shows the index of its next
  // DATA symbol, which is zero outside data mode.
  //
  // The next index is the shown one plus one, or zero. Compare the shown
  // index with the target less one, kept in registers, so that no increment
  // lies on the path from the transmitter. Both targets are compared, and the
  // request picks the result.
  assign tx_commit_index_hit = tx_status_i.tx_data ?
      (tx_status_i.tx_data_index == commit_index_prev_i) : commit_index_zero_i;
  assign tx_target_hit = tx_status_i.tx_data ?
      (tx_status_i.tx_data_index == index_target_prev_q) : index_target_zero_q;
  assign rx_commit_index_hit = (rx_data_index_i == commit_index_i);
  assign rx_target_hit = (rx_data_index_i == index_target_q);
  assign index_tx_bits = cmd_i[CMD_COMMIT_AT_INDEX] ? tx_bits_stage_i : index_tx_bits_q;
  assign index_rx_bits = cmd_i[CMD_COMMIT_AT_INDEX] ? rx_bits_stage_i : index_rx_bits_q;
  assign tx_index_req = tx_index_pending_q | cmd_i[CMD_COMMIT_AT_INDEX];
  assign rx_index_req = rx_index_pending_q | cmd_i[CMD_COMMIT_AT_INDEX];
  assign tx_index_hit = boundary_i & tx_index_req & tx_next_data &
                        (cmd_i[CMD_COMMIT_AT_INDEX] ? tx_commit_index_hit : tx_target_hit);
  assign rx_index_hit = boundary_i & rx_index_req & ~cmd_i[CMD_RESET] &
                        (cmd_i[CMD_COMMIT_AT_INDEX] ? rx_commit_index_hit : rx_target_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_index_pending_q <= 1'b0;
      rx_index_pending_q <= 1'b0;
    end else if (cmd_i[CMD_RESET] | commit_now_i) begin
      tx_index_pending_q <= 1'b0;
      rx_index_pending_q <= 1'b0;
    end else begin
      tx_index_pending_q <= tx_index_req & ~tx_index_hit;
      rx_index_pending_q <= rx_index_req & ~rx_index_hit;
    end
  end

  // Load the active rates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_bits_q <= BITS_RESET;
    end else if (commit_now_i) begin
      tx_bits_q <= tx_bits_stage_d_i;
    end else if (tx_index_hit) begin
      tx_bits_q <= index_tx_bits;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_bits_q <= BITS_RESET;
    end else if (boundary_i && rate_load_due && !in_reset_d_i) begin
      rx_bits_q <= far_bits;
    end else if (commit_now_i) begin
      rx_bits_q <= rx_bits_stage_d_i;
    end else if (rx_index_hit) begin
      rx_bits_q <= index_rx_bits;
    end
  end

  // Tie off the precoder load flag, shown in PAIR_CMD
  logic unused_status;

  assign unused_status      = tx_status_i.pre_load_pending;

  assign tx_bits_o          = tx_bits_q;
  assign rx_bits_o          = rx_bits_q;
  assign tx_index_pending_o = tx_index_pending_q;
  assign rx_index_pending_o = rx_index_pending_q;
  assign marker_count_o     = marker_count_q;
  assign tx_next_data_o     = tx_next_data;
  assign tx_data_sent_o     = tx_data_sent_q;

endmodule
