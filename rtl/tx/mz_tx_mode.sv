// Transmit symbol kind
module mz_tx_mode
  import mz_pkg::*;
  import mz_tx_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           boundary_i,
    input  pair_state_e                    state_i,
    input  logic                           export_open_i,
    input  logic                           data_next_i,
    output tx_kind_e                       kind_o,
    output logic                           export_restart_o,
    output logic        [DATA_INDEX_W-1:0] data_index_o
);

  localparam logic [MARKER_COUNT_W-1:0] MARKER_DONE = MARKER_COUNT_W'(MARKER_BITS);

  tx_kind_e                      kind;
  logic                          marker_done;
  logic                          export_run_q;
  logic     [MARKER_COUNT_W-1:0] marker_count_q;
  logic     [MARKER_COUNT_W-1:0] marker_count_d;
  logic     [  DATA_INDEX_W-1:0] data_index_q;
  logic     [  DATA_INDEX_W-1:0] data_index_d;

  assign marker_done = (marker_count_q == MARKER_DONE);

  // Choose the symbol from the state of this frame
  always_comb begin
    kind = KIND_SILENT;
    if (!clear_i) begin
      case (state_i)
        ST_ECHO_TRAIN, ST_DUPLEX_TRAIN: kind = KIND_TRAIN;
        ST_DFE_EXPORT: kind = KIND_EXPORT;
        ST_SWITCHOVER: begin
          if (export_open_i) begin
            kind = KIND_EXPORT;
          end else if (!marker_done) begin
            kind = KIND_MARKER;
          end else begin
            kind = KIND_DATA;
          end
        end
        ST_DATA: kind = KIND_DATA;
        ST_IDLE, ST_SILENCE, ST_FAR_TRAIN, ST_FAIL: kind = KIND_SILENT;
        default: kind = KIND_SILENT;
      endcase
    end
  end

  // A DFE_EXPORT run always opens with a fresh frame, also after SWITCHOVER
  // left one unfinished.
  assign export_restart_o = (state_i == ST_DFE_EXPORT) && !export_run_q;

  // Remember an export run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      export_run_q <= 1'b0;
    end else if (clear_i) begin
      export_run_q <= 1'b0;
    end else if (boundary_i) begin
      export_run_q <= (state_i == ST_DFE_EXPORT);
    end
  end

  // Count marker symbols of this SWITCHOVER run
  always_comb begin
    marker_count_d = marker_count_q;
    if (state_i != ST_SWITCHOVER) begin
      marker_count_d = '0;
    end else if (kind == KIND_MARKER) begin
      marker_count_d = marker_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_count_q <= '0;
    end else if (clear_i) begin
      marker_count_q <= '0;
    end else if (boundary_i) begin
      marker_count_q <= marker_count_d;
    end
  end

  // Count DATA symbols of this run. The control unit tells at the boundary
  // whether the next frame forms DATA, so that the index is zero through the
  // first frame after a run.
  always_comb begin
    data_index_d = '0;
    if (data_next_i && (kind == KIND_DATA)) begin
      data_index_d = data_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_index_q <= '0;
    end else if (clear_i) begin
      data_index_q <= '0;
    end else if (boundary_i) begin
      data_index_q <= data_index_d;
    end
  end

  assign kind_o       = kind;
  assign data_index_o = data_index_q;

endmodule
