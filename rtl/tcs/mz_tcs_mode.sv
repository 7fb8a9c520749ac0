// Receive mode and DATA symbol index
module mz_tcs_mode
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  slot_t       slot_i,
    input  pair_state_e state_i,
    input  logic        in_reset_i,
    input  logic        guard_i,
    input  logic        marker_i,
    input  logic        vit_take_i,
    output logic        clear_o,
    output logic        data_o,
    output logic        first_o,
    output data_index_t index_o,
    output logic        export_start_o,
    output logic        export_run_o,
    output logic        dfe_adapt_o
);

  pair_state_e state;
  logic        in_reset;

  assign state    = state_i;
  assign in_reset = in_reset_i;

  // Find the first frame of DFE_EXPORT
  pair_state_e mode_state_q;
  logic        export_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_state_q <= ST_IDLE;
    end else begin
      mode_state_q <= state;
    end
  end

  assign export_entry = (state == ST_DFE_EXPORT) && (mode_state_q != ST_DFE_EXPORT);

  // Data mode starts with the symbol after the far end's marker, or with
  // DATA, and ends when the pair leaves the export, switch-over and DATA
  // states or enters DFE_EXPORT again
  logic mode_data_q;
  logic data_kept;
  logic data;

  assign data_kept = (state == ST_SWITCHOVER) || (state == ST_DATA) ||
                     ((state == ST_DFE_EXPORT) && !export_entry);
  assign data = !in_reset && ((state == ST_DATA) || (mode_data_q && data_kept));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_data_q <= 1'b0;
    end else if (in_reset) begin
      mode_data_q <= 1'b0;
    end else begin
      mode_data_q <= data || marker_i;
    end
  end

  // Mark receive DATA symbol 0 of each run; the index wraps, so it cannot
  // tell the first symbol
  logic mode_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_first_q <= 1'b1;
    end else if (!data) begin
      mode_first_q <= 1'b1;
    end else if (vit_take_i) begin
      mode_first_q <= 1'b0;
    end
  end

  // Count receive DATA symbols at the edge that ends slot 39
  logic        mode_index_slot_q;
  data_index_t mode_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_index_slot_q <= 1'b0;
    end else begin
      mode_index_slot_q <= (slot_i == TCS_INDEX_SLOT - slot_t'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_index_q <= '0;
    end else if (!data) begin
      mode_index_q <= '0;
    end else if (mode_index_slot_q) begin
      mode_index_q <= mode_index_q + 1'b1;
    end
  end

  assign clear_o        = in_reset;
  assign data_o         = data;
  assign first_o        = mode_first_q;
  assign index_o        = data ? mode_index_q : '0;
  assign export_start_o = export_entry;
  assign export_run_o   = (state == ST_DFE_EXPORT) || (state == ST_SWITCHOVER);
  assign dfe_adapt_o    = ((state == ST_FAR_TRAIN) || (state == ST_DUPLEX_TRAIN)) && !guard_i;

endmodule
