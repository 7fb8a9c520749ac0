// Export frame receiver
module mz_tcs_deframer
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      clear_i,
    input  logic      start_i,
    input  logic      run_i,
    input  logic      far_master_i,
    input  tcs_bit_t  bit_i,
    output pre_wr_t   pre_wr_o,
    output logic      marker_o,
    output logic      good_o,
    output logic      bad_o,
    output logic      rate_load_o,
    output deframer_e state_o,
    output logic      hold_far_o,
    output logic      far_ack_o,
    output logic      far_marker_o,
    output logic      locked_o,
    output bits_t     far_bits_o
);

  localparam int unsigned COEF_START = EXPORT_HDR_BITS;
  localparam int unsigned CRC_START = EXPORT_HDR_BITS + EXPORT_COEF_BITS;
  localparam int unsigned COEF_BIT_W = $clog2(PRE_COEF_W);
  localparam logic [DF_COUNT_W-1:0] BODY_LAST = DF_COUNT_W'(EXPORT_BODY_BITS - 1);
  localparam logic [DF_COUNT_W-1:0] SYNC_LAST = DF_COUNT_W'(EXPORT_SYNC_BITS - 1);
  localparam logic [DF_COUNT_W-1:0] MARKER_LAST = DF_COUNT_W'(MARKER_BITS - 1);
  localparam logic [DF_COUNT_W-1:0] FRAME_LAST = DF_COUNT_W'(EXPORT_FRAME_BITS - 1);
  localparam logic [DF_COUNT_W-1:0] COEF_FIRST = DF_COUNT_W'(COEF_START);
  localparam logic [DF_COUNT_W-1:0] CRC_FIRST = DF_COUNT_W'(CRC_START);
  localparam logic [DF_ONES_W-1:0] ONES_MIN = DF_ONES_W'(MARKER_ONES_MIN);

  // Descramble with the far end's training polynomial, every symbol
  logic [TRAIN_LFSR_W-1:0] df_scr_q;
  logic                    scr_tap;
  logic                    data_bit;

  assign scr_tap  = far_master_i ? df_scr_q[TRAIN_TAP_MASTER-1] : df_scr_q[TRAIN_TAP_SLAVE-1];
  assign data_bit = bit_i.plus ^ scr_tap ^ df_scr_q[TRAIN_LFSR_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_scr_q <= '0;
    end else if (clear_i) begin
      df_scr_q <= '0;
    end else if (bit_i.valid) begin
      df_scr_q <= {df_scr_q[TRAIN_LFSR_W-2:0], bit_i.plus};
    end
  end

  // Take the training bits of the export states
  logic take;

  assign take = bit_i.valid && run_i && !bit_i.data;

  // Keep the last 32 bits for the sync word
  logic [EXPORT_SYNC_BITS-2:0] df_sync_q;
  logic [EXPORT_SYNC_BITS-1:0] sync_window;
  logic                        sync_match;

  assign sync_window = {df_sync_q, data_bit};
  assign sync_match  = (sync_window == EXPORT_SYNC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_sync_q <= '0;
    end else if (clear_i) begin
      df_sync_q <= '0;
    end else if (take) begin
      df_sync_q <= sync_window[EXPORT_SYNC_BITS-2:0];
    end
  end

  // Frame fields and flags
  logic                                 df_hold_far_q;
  logic                                 df_far_ack_q;
  logic                                 df_far_marker_q;
  logic                                 df_locked_q;
  bits_t                                df_far_bits_q;
  deframer_e                            df_state_q;
  logic      [          DF_COUNT_W-1:0] df_count_q;
  logic      [     EXPORT_HDR_BITS-1:0] df_header_q;
  logic      [          PRE_COEF_W-2:0] df_coef_q;
  logic      [     EXPORT_CRC_BITS-1:0] df_crc_q;
  logic      [           DF_ONES_W-1:0] df_ones_q;
  logic      [COEF_BIT_W+PRE_TAP_W-1:0] coef_offset;
  logic      [     EXPORT_CRC_BITS-1:0] crc_d;
  logic      [           DF_ONES_W-1:0] ones_d;
  bits_t                                header_rate;
  logic                                 header_rate_ok;
  logic                                 in_header;
  logic                                 in_coef;
  logic                                 coef_done;
  logic                                 body_done;
  logic                                 frame_good;

  assign in_header = (df_count_q < COEF_FIRST);
  assign in_coef = !in_header && (df_count_q < CRC_FIRST);
  assign coef_offset = (COEF_BIT_W + PRE_TAP_W)'(df_count_q - COEF_FIRST);
  assign coef_done = in_coef && (coef_offset[COEF_BIT_W-1:0] == '1);
  assign body_done = (df_count_q == BODY_LAST);
  assign header_rate = df_header_q[HDR_RATE_LSB+:BITS_W];
  assign header_rate_ok = (header_rate >= bits_t'(MIN_BITS)) && (header_rate <= bits_t'(MAX_BITS));
  assign ones_d = df_ones_q + DF_ONES_W'(data_bit);

  // Run the CRC over the received CRC too, which leaves zero on a match
  always_comb begin
    crc_d = {df_crc_q[EXPORT_CRC_BITS-2:0], 1'b0};
    if (df_crc_q[EXPORT_CRC_BITS-1] ^ data_bit) begin
      crc_d = crc_d ^ EXPORT_CRC_POLY;
    end
  end

  assign frame_good = (crc_d == '0) && header_rate_ok;

  // Next state
  deframer_e                  state_d;
  logic      [DF_COUNT_W-1:0] count_d;
  logic                       marker_found;
  logic                       frame_end;

  always_comb begin
    state_d      = df_state_q;
    count_d      = df_count_q + 1'b1;
    marker_found = 1'b0;
    frame_end    = 1'b0;
    case (df_state_q)
      DF_SEARCH: begin
        count_d = '0;
        if (sync_match) begin
          state_d = DF_RECEIVE;
        end
      end
      DF_RECEIVE: begin
        if (body_done) begin
          state_d   = DF_POSITION;
          count_d   = '0;
          frame_end = 1'b1;
        end
      end
      DF_POSITION: begin
        if ((df_count_q == SYNC_LAST) && sync_match) begin
          state_d = DF_RECEIVE;
          count_d = '0;
        end else if ((df_count_q == MARKER_LAST) && (ones_d >= ONES_MIN)) begin
          marker_found = 1'b1;
        end else if ((df_count_q == MARKER_LAST) && !df_locked_q) begin
          state_d = DF_SEARCH;
        end else if (df_count_q == FRAME_LAST) begin
          count_d = '0;
        end
      end
      default: begin
        state_d = DF_SEARCH;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_state_q <= DF_SEARCH;
      df_count_q <= '0;
    end else if (clear_i || start_i) begin
      df_state_q <= DF_SEARCH;
      df_count_q <= '0;
    end else if (take) begin
      df_state_q <= state_d;
      df_count_q <= count_d;
    end
  end

  // Shift the header and the coefficient bits in, and run the CRC from the
  // header on
  logic receiving;

  assign receiving = (df_state_q == DF_RECEIVE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_header_q <= '0;
      df_coef_q   <= '0;
      df_crc_q    <= EXPORT_CRC_INIT;
    end else if (clear_i || start_i) begin
      df_header_q <= '0;
      df_coef_q   <= '0;
      df_crc_q    <= EXPORT_CRC_INIT;
    end else if (take) begin
      if (receiving && in_header) begin
        df_header_q <= {df_header_q[EXPORT_HDR_BITS-2:0], data_bit};
      end
      if (receiving && in_coef) begin
        df_coef_q <= {df_coef_q[PRE_COEF_W-3:0], data_bit};
      end
      df_crc_q <= (receiving && !body_done) ? crc_d : EXPORT_CRC_INIT;
    end
  end

  // Count the ones from each frame position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_ones_q <= '0;
    end else if (clear_i || start_i) begin
      df_ones_q <= '0;
    end else if (take) begin
      if ((df_state_q == DF_POSITION) && (df_count_q < MARKER_LAST)) begin
        df_ones_q <= ones_d;
      end else begin
        df_ones_q <= '0;
      end
    end
  end

  // Flags, set by the receiver and cleared when the pair enters DFE_EXPORT
  logic good;
  logic first_good;

  assign good = take && frame_end && frame_good;
  assign first_good = good && !df_hold_far_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_hold_far_q   <= 1'b0;
      df_far_ack_q    <= 1'b0;
      df_far_marker_q <= 1'b0;
      df_locked_q     <= 1'b0;
    end else if (clear_i || start_i) begin
      df_hold_far_q   <= 1'b0;
      df_far_ack_q    <= 1'b0;
      df_far_marker_q <= 1'b0;
      df_locked_q     <= 1'b0;
    end else begin
      if (first_good) begin
        df_hold_far_q <= 1'b1;
        df_locked_q   <= 1'b1;
      end
      if (good && df_header_q[HDR_ACK_BIT]) begin
        df_far_ack_q <= 1'b1;
      end
      if (take && marker_found) begin
        df_far_marker_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_far_bits_q <= '0;
    end else if (clear_i || start_i) begin
      df_far_bits_q <= '0;
    end else if (good) begin
      df_far_bits_q <= header_rate;
    end
  end

  // Events, one cycle each
  logic df_good_q;
  logic df_bad_q;
  logic df_rate_load_q;
  logic df_marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_good_q      <= 1'b0;
      df_bad_q       <= 1'b0;
      df_rate_load_q <= 1'b0;
      df_marker_q    <= 1'b0;
    end else if (clear_i) begin
      df_good_q      <= 1'b0;
      df_bad_q       <= 1'b0;
      df_rate_load_q <= 1'b0;
      df_marker_q    <= 1'b0;
    end else begin
      df_good_q      <= good;
      df_bad_q       <= take && frame_end && !frame_good;
      df_rate_load_q <= first_good;
      df_marker_q    <= take && marker_found;
    end
  end

  // Write each coefficient of a frame into the staging bank until the first
  // good frame
  logic                      df_wr_valid_q;
  logic      [PRE_TAP_W-1:0] df_wr_tap_q;
  pre_coef_t                 df_wr_coef_q;
  logic                      coef_wr;

  assign coef_wr = take && receiving && coef_done && !df_hold_far_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_wr_valid_q <= 1'b0;
    end else if (clear_i) begin
      df_wr_valid_q <= 1'b0;
    end else begin
      df_wr_valid_q <= coef_wr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      df_wr_tap_q  <= '0;
      df_wr_coef_q <= '0;
    end else if (clear_i) begin
      df_wr_tap_q  <= '0;
      df_wr_coef_q <= '0;
    end else if (coef_wr) begin
      df_wr_tap_q  <= coef_offset[COEF_BIT_W+:PRE_TAP_W];
      df_wr_coef_q <= {df_coef_q, data_bit};
    end
  end

  assign pre_wr_o     = '{valid: df_wr_valid_q, tap: df_wr_tap_q, coef: df_wr_coef_q};
  assign marker_o     = df_marker_q;
  assign good_o       = df_good_q;
  assign bad_o        = df_bad_q;
  assign rate_load_o  = df_rate_load_q;
  assign state_o      = df_state_q;
  assign hold_far_o   = df_hold_far_q;
  assign far_ack_o    = df_far_ack_q;
  assign far_marker_o = df_far_marker_q;
  assign locked_o     = df_locked_q;
  assign far_bits_o   = df_far_bits_q;

endmodule
