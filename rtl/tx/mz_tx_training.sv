// Training generator and export framer
module mz_tx_training
  import mz_pkg::*;
  import mz_tx_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        boundary_i,
    input  logic                        map_slot_i,
    input  tx_kind_e                    kind_i,
    input  logic                        export_restart_i,
    input  role_e                       role_i,
    input  bits_t                       tx_bits_i,
    input  logic                        export_ack_i,
    input  pre_coef_t                   export_word_i,
    output logic      [PRE_INDEX_W-1:0] export_tap_o,
    output logic                        export_open_o,
    output logic                        export_ack_last_o,
    output sym_t                        sym_o
);

  localparam int unsigned SYNC_INDEX_W = $clog2(EXPORT_SYNC_BITS);
  localparam int unsigned HEADER_INDEX_W = $clog2(EXPORT_HDR_BITS);
  localparam int unsigned COEF_BIT_W = $clog2(PRE_COEF_W);
  localparam int unsigned HEADER_PAD_W = EXPORT_HDR_BITS - BITS_W - 1;

  localparam logic [EXPORT_COUNT_W-1:0] SYNC_LAST = EXPORT_COUNT_W'(EXPORT_SYNC_BITS - 1);
  localparam logic [EXPORT_COUNT_W-1:0] HEADER_LAST = EXPORT_COUNT_W'(EXPORT_HDR_BITS - 1);
  localparam logic [EXPORT_COUNT_W-1:0] COEF_LAST = EXPORT_COUNT_W'(EXPORT_COEF_BITS - 1);
  localparam logic [EXPORT_COUNT_W-1:0] CRC_LAST = EXPORT_COUNT_W'(EXPORT_CRC_BITS - 1);

  localparam logic [SYNC_INDEX_W-1:0] SYNC_TOP = SYNC_INDEX_W'(EXPORT_SYNC_BITS - 1);
  localparam logic [HEADER_INDEX_W-1:0] HEADER_TOP = HEADER_INDEX_W'(EXPORT_HDR_BITS - 1);
  localparam logic [COEF_BIT_W-1:0] COEF_TOP = COEF_BIT_W'(PRE_COEF_W - 1);

  export_field_e                       field_q;
  export_field_e                       field_cur;
  export_field_e                       field_d;
  logic          [ EXPORT_COUNT_W-1:0] count_q;
  logic          [ EXPORT_COUNT_W-1:0] count_cur;
  logic          [ EXPORT_COUNT_W-1:0] count_d;
  logic          [ EXPORT_COUNT_W-1:0] field_end;
  logic                                first_sync;

  logic          [   TRAIN_LFSR_W-1:0] lfsr_q;
  logic          [   TRAIN_LFSR_W-1:0] lfsr_d;
  logic                                lfsr_en;
  logic                                lfsr_tap;
  logic                                seq_bit;

  logic          [EXPORT_HDR_BITS-1:0] header_q;
  logic          [EXPORT_HDR_BITS-1:0] header_d;
  logic                                header_en;

  logic          [EXPORT_CRC_BITS-1:0] crc_q;
  logic          [EXPORT_CRC_BITS-1:0] crc_d;
  logic                                crc_en;
  logic                                crc_feedback;

  logic          [     PRE_COEF_W-1:0] coef_bits;
  logic                                export_bit;
  logic                                data_bit;

  // Locate the bit formed in this frame
  assign field_cur = export_restart_i ? FIELD_SYNC : field_q;
  assign count_cur = export_restart_i ? '0 : count_q;
  assign first_sync = (field_cur == FIELD_SYNC) && (count_cur == '0);

  assign export_open_o = (field_q != FIELD_SYNC) || (count_q != '0);

  // Flag the last symbol of a frame that carries the acknowledge
  assign export_ack_last_o = (kind_i == KIND_EXPORT) && (field_cur == FIELD_CRC) &&
      (count_cur == CRC_LAST) && header_q[HEADER_PAD_W];
  assign export_tap_o = count_cur[COEF_BIT_W+:PRE_INDEX_W];

  // Pick the export bit
  assign coef_bits = $unsigned(export_word_i);

  always_comb begin
    case (field_cur)
      FIELD_SYNC:   export_bit = EXPORT_SYNC[SYNC_TOP-count_cur[SYNC_INDEX_W-1:0]];
      FIELD_HEADER: export_bit = header_q[HEADER_TOP-count_cur[HEADER_INDEX_W-1:0]];
      FIELD_COEF:   export_bit = coef_bits[COEF_TOP-count_cur[COEF_BIT_W-1:0]];
      FIELD_CRC:    export_bit = crc_q[EXPORT_CRC_BITS-1];
      default:      export_bit = 1'b0;
    endcase
  end

  // Select the bit e(n) of the sequence
  always_comb begin
    case (kind_i)
      KIND_EXPORT: data_bit = export_bit;
      KIND_MARKER: data_bit = 1'b1;
      KIND_SILENT, KIND_TRAIN, KIND_DATA: data_bit = 1'b0;
      default: data_bit = 1'b0;
    endcase
  end

  // Form s(n) and its 2-PAM symbol
  assign lfsr_tap = (role_i == ROLE_SLAVE) ? lfsr_q[TRAIN_TAP_SLAVE-1] : lfsr_q[TRAIN_TAP_MASTER-1];
  assign seq_bit = data_bit ^ lfsr_tap ^ lfsr_q[TRAIN_LFSR_W-1];
  assign sym_o = seq_bit ? SYM_PLUS_HALF : SYM_MINUS_HALF;

  // Advance the generator on every 2-PAM symbol
  assign lfsr_en = boundary_i &&
      ((kind_i == KIND_TRAIN) || (kind_i == KIND_EXPORT) || (kind_i == KIND_MARKER));
  assign lfsr_d = {lfsr_q[TRAIN_LFSR_W-2:0], seq_bit};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= '1;
    end else if (clear_i) begin
      lfsr_q <= '1;
    end else if (lfsr_en) begin
      lfsr_q <= lfsr_d;
    end
  end

  // Step to the next frame position
  always_comb begin
    case (field_cur)
      FIELD_SYNC:   field_end = SYNC_LAST;
      FIELD_HEADER: field_end = HEADER_LAST;
      FIELD_COEF:   field_end = COEF_LAST;
      FIELD_CRC:    field_end = CRC_LAST;
      default:      field_end = CRC_LAST;
    endcase
  end

  always_comb begin
    field_d = FIELD_SYNC;
    count_d = '0;
    if (kind_i == KIND_EXPORT) begin
      field_d = field_cur;
      count_d = count_cur + 1'b1;
      if (count_cur == field_end) begin
        count_d = '0;
        case (field_cur)
          FIELD_SYNC:   field_d = FIELD_HEADER;
          FIELD_HEADER: field_d = FIELD_COEF;
          FIELD_COEF:   field_d = FIELD_CRC;
          FIELD_CRC:    field_d = FIELD_SYNC;
          default:      field_d = FIELD_SYNC;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_q <= FIELD_SYNC;
      count_q <= '0;
    end else if (clear_i) begin
      field_q <= FIELD_SYNC;
      count_q <= '0;
    end else if (boundary_i) begin
      field_q <= field_d;
      count_q <= count_d;
    end
  end

  // Capture the header with the first sync bit
  assign header_en = map_slot_i && (kind_i == KIND_EXPORT) && first_sync;
  assign header_d  = {tx_bits_i, export_ack_i, HEADER_PAD_W'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
    end else if (clear_i) begin
      header_q <= '0;
    end else if (header_en) begin
      header_q <= header_d;
    end
  end

  // Run the CRC over header and coefficients, then shift it out
  assign crc_feedback = crc_q[EXPORT_CRC_BITS-1] ^ export_bit;
  assign crc_en = boundary_i && (kind_i == KIND_EXPORT);

  always_comb begin
    case (field_cur)
      FIELD_SYNC: crc_d = EXPORT_CRC_INIT;
      FIELD_HEADER, FIELD_COEF: begin
        crc_d = {crc_q[EXPORT_CRC_BITS-2:0], 1'b0};
        if (crc_feedback) begin
          crc_d = crc_d ^ EXPORT_CRC_POLY;
        end
      end
      FIELD_CRC: crc_d = {crc_q[EXPORT_CRC_BITS-2:0], 1'b0};
      default: crc_d = EXPORT_CRC_INIT;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= EXPORT_CRC_INIT;
    end else if (clear_i) begin
      crc_q <= EXPORT_CRC_INIT;
    end else if (crc_en) begin
      crc_q <= crc_d;
    end
  end

endmodule
