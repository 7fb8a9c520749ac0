// Transmitter
module mz_tx
  import mz_pkg::*;
  import mz_tx_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  frame_t                    frame_i,
    input  pair_ctl_t                 ctl_cfg_i,
    input  logic                      payload_valid_i,
    input  beat_t                     payload_data_i,
    output logic                      payload_ready_o,
    output bits_t                     payload_bits_o,
    output tx_sym_t                   sym_o,
    output tx_status_t                status_o,
    output logic                      underrun_o,
    output logic                      ack_sent_o,
    input  pre_wr_t                   pre_wr_i,
    input  pre_coef_t  [PRE_TAPS-1:0] dfe_export_i,
    input  coef_req_t                 coef_req_i,
    output coef_rsp_t                 coef_rsp_o
);

  logic                         clear;
  logic                         boundary;
  logic                         map_slot_q;

  tx_kind_e                     kind;
  logic                         data_symbol;
  logic                         export_symbol;
  logic                         export_restart;
  logic                         export_open;
  logic                         export_ack_last;
  logic                         ack_pending_q;
  logic      [DATA_INDEX_W-1:0] data_index;

  beat_t                        beat;
  logic      [      BEAT_W-1:0] code;
  logic      [             1:0] subset;
  sym_t                         level;
  sym_t                         train_sym;
  sym_t                         pre_sym;
  sym_t                         head_sym;
  sym_t                         next_sym;
  logic                         on_q;
  logic                         pre_load_pending;

  pre_coef_t                    export_q         [PRE_TAPS];
  logic      [ PRE_INDEX_W-1:0] export_tap;
  pre_coef_t                    export_word;

  logic                         req_ours;
  logic                         req_index_ok;
  logic      [ PRE_INDEX_W-1:0] req_index;
  pre_coef_t                    req_wdata;
  logic                         req_err;
  logic                         stage_we;
  logic                         export_we;
  pre_coef_t                    stage_rdata;
  pre_coef_t                    active_rdata;
  pre_coef_t                    read_word;
  logic                         unused_ctl;

  // Tie off the fields that other units use
  assign unused_ctl = ^{ctl_cfg_i.rx_bits, ctl_cfg_i.shp_swap_req, ctl_cfg_i.in_reset_next};

  assign clear = ctl_cfg_i.in_reset;
  assign boundary = frame_i.last;
  // Decode the mapping slot one slot ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_slot_q <= 1'b0;
    end else begin
      map_slot_q <= (frame_i.slot == TX_MAP_SLOT - slot_t'(1));
    end
  end

  // Ready, payload bits and status follow ctl_cfg_i.state within the cycle,
  // because the state of a frame is known only from its slot 0. The control
  // unit must drive the state from a flop.
  mz_tx_mode u_mode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .boundary_i      (boundary),
      .state_i         (ctl_cfg_i.state),
      .export_open_i   (export_open),
      .data_next_i     (ctl_cfg_i.tx_data_next),
      .kind_o          (kind),
      .export_restart_o(export_restart),
      .data_index_o    (data_index)
  );

  assign data_symbol   = (kind == KIND_DATA);
  assign export_symbol = (kind == KIND_EXPORT);

  // Take the payload beat
  mz_tx_payload u_payload (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .frame_i   (frame_i),
      .data_i    (data_symbol),
      .tx_bits_i (ctl_cfg_i.tx_bits),
      .valid_i   (payload_valid_i),
      .beat_i    (payload_data_i),
      .ready_o   (payload_ready_o),
      .bits_o    (payload_bits_o),
      .beat_o    (beat),
      .underrun_o(underrun_o)
  );

  // Scramble, code and map
  mz_tx_scrambler u_scrambler (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .boundary_i(boundary),
      .data_i    (data_symbol),
      .role_i    (ctl_cfg_i.role),
      .tx_bits_i (ctl_cfg_i.tx_bits),
      .beat_i    (beat),
      .code_o    (code)
  );

  mz_tx_trellis u_trellis (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .boundary_i(boundary),
      .data_i    (data_symbol),
      .code_i    (code[0]),
      .subset_o  (subset)
  );

  mz_tx_mapper u_mapper (
      .tx_bits_i(ctl_cfg_i.tx_bits),
      .code_i   (code[BEAT_W-1:1]),
      .subset_i (subset),
      .level_o  (level)
  );

  // Generate training, export and marker symbols
  mz_tx_training u_training (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .boundary_i       (boundary),
      .map_slot_i       (map_slot_q),
      .kind_i           (kind),
      .export_restart_i (export_restart),
      .role_i           (ctl_cfg_i.role),
      .tx_bits_i        (ctl_cfg_i.tx_bits),
      .export_ack_i     (ctl_cfg_i.export_ack),
      .export_word_i    (export_word),
      .export_tap_o     (export_tap),
      .export_open_o    (export_open),
      .export_ack_last_o(export_ack_last),
      .sym_o            (train_sym)
  );

  // Pick x(n) for the boundary
  always_comb begin
    case (kind)
      KIND_DATA: next_sym = pre_sym;
      KIND_TRAIN, KIND_EXPORT, KIND_MARKER: next_sym = train_sym;
      KIND_SILENT: next_sym = '0;
      default: next_sym = '0;
    endcase
  end

  // Precode and keep the transmitted symbols
  mz_tx_precoder u_precoder (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .frame_i           (frame_i),
      .run_i             (data_symbol),
      .map_slot_i        (map_slot_q),
      .level_i           (level),
      .line_i            (next_sym),
      .head_o            (head_sym),
      .sym_o             (pre_sym),
      .pre_load_req_i    (ctl_cfg_i.pre_load_req),
      .pre_load_pending_o(pre_load_pending),
      .deframe_we_i      (pre_wr_i.valid),
      .deframe_tap_i     (pre_wr_i.tap),
      .deframe_coef_i    (pre_wr_i.coef),
      .stage_we_i        (stage_we),
      .coef_index_i      (req_index),
      .coef_wdata_i      (req_wdata),
      .stage_rdata_o     (stage_rdata),
      .active_rdata_o    (active_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q <= 1'b0;
    end else if (clear) begin
      on_q <= 1'b0;
    end else if (boundary) begin
      on_q <= (kind != KIND_SILENT);
    end
  end

  assign sym_o = '{x: head_sym, on: on_q};

  // Decode the coefficient bus
  assign req_ours = coef_req_i.valid &&
      ((coef_req_i.space == CS_PRE_STAGE) || (coef_req_i.space == CS_PRE_ACTIVE) ||
       (coef_req_i.space == CS_EXPORT));
  assign req_index_ok = (coef_req_i.index < COEF_INDEX_W'(PRE_TAPS));
  assign req_index = coef_req_i.index[PRE_INDEX_W-1:0];
  assign req_wdata = pre_coef_t'(coef_req_i.wdata[PRE_COEF_W-1:0]);

  always_comb begin
    req_err = clear || !req_index_ok;
    if (coef_req_i.write) begin
      if (coef_req_i.space == CS_PRE_ACTIVE) begin
        req_err = 1'b1;
      end
      if ((coef_req_i.space == CS_EXPORT) && export_symbol) begin
        req_err = 1'b1;
      end
    end
  end

  assign stage_we  = req_ours && coef_req_i.write && !req_err && (coef_req_i.space == CS_PRE_STAGE);
  assign export_we = req_ours && coef_req_i.write && !req_err && (coef_req_i.space == CS_EXPORT);

  always_comb begin
    case (coef_req_i.space)
      CS_PRE_STAGE:                            read_word = stage_rdata;
      CS_PRE_ACTIVE:                           read_word = active_rdata;
      CS_EXPORT:                               read_word = export_q[req_index];
      CS_DFE, CS_FFE, CS_SHP0, CS_SHP1, CS_EC: read_word = '0;
      default:                                 read_word = '0;
    endcase
  end

  always_comb begin
    coef_rsp_o = '0;
    if (req_ours) begin
      coef_rsp_o.done = 1'b1;
      coef_rsp_o.err  = req_err;
      if (!req_err && !coef_req_i.write) begin
        coef_rsp_o.rdata = {{(DATA_W - PRE_COEF_W) {read_word[PRE_COEF_W-1]}}, read_word};
      end
    end
  end

  // Hold the export bank, loaded whole from the feedback equalizer at the
  // boundary with export_load
  logic export_load;

  assign export_load = boundary && ctl_cfg_i.export_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      export_q <= '{default: '0};
    end else if (clear) begin
      export_q <= '{default: '0};
    end else if (export_load) begin
      for (int unsigned tap = 0; tap < PRE_TAPS; tap++) begin
        export_q[tap] <= dfe_export_i[tap];
      end
    end else if (export_we) begin
      export_q[req_index] <= req_wdata;
    end
  end

  // Note an acknowledged export frame whose last symbol goes out in the next
  // frame, and report it at the end of that frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_pending_q <= 1'b0;
    end else if (clear) begin
      ack_pending_q <= 1'b0;
    end else if (boundary) begin
      ack_pending_q <= export_ack_last;
    end
  end

  assign ack_sent_o = ack_pending_q && boundary;

  assign export_word = export_q[export_tap];

  // Report to the control unit
  assign status_o = '{
          tx_data: data_symbol,
          tx_data_index: data_index,
          pre_load_pending: pre_load_pending,
          export_busy: export_symbol
      };

endmodule
