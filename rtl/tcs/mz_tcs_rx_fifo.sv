// Receive payload FIFO
module mz_tcs_rx_fifo
  import mz_pkg::*;
  import mz_tcs_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clear_i,
    input  rx_beat_t beat_i,
    output logic     valid_o,
    output beat_t    data_o,
    output bits_t    bits_o,
    input  logic     ready_i,
    output logic     overrun_o
);

  localparam logic [RX_FIFO_CNT_W-1:0] FULL_COUNT = RX_FIFO_CNT_W'(RX_FIFO_DEPTH);

  typedef struct packed {
    beat_t data;
    bits_t bits;
  } entry_t;

  entry_t [RX_FIFO_DEPTH-1:0] fifo_mem_q;
  logic   [RX_FIFO_PTR_W-1:0] fifo_wr_ptr_q;
  logic   [RX_FIFO_PTR_W-1:0] fifo_rd_ptr_q;
  logic   [RX_FIFO_CNT_W-1:0] fifo_count_q;
  logic                       fifo_valid_q;
  entry_t                     fifo_head_q;

  // A beat leaving in the same cycle makes room for the new one
  logic                       pop;
  logic                       full;
  logic                       push;
  logic                       drop;
  logic   [RX_FIFO_CNT_W-1:0] count_kept;
  logic   [RX_FIFO_CNT_W-1:0] count_d;
  logic   [RX_FIFO_PTR_W-1:0] rd_ptr_d;
  entry_t                     entry_in;
  entry_t                     head_d;

  assign pop        = fifo_valid_q && ready_i;
  assign full       = (fifo_count_q == FULL_COUNT);
  assign push       = beat_i.valid && (!full || pop);
  assign drop       = beat_i.valid && full && !pop;
  assign count_kept = fifo_count_q - RX_FIFO_CNT_W'(pop);
  assign count_d    = count_kept + RX_FIFO_CNT_W'(push);
  assign rd_ptr_d   = fifo_rd_ptr_q + RX_FIFO_PTR_W'(pop);
  assign entry_in   = '{data: beat_i.data, bits: beat_i.bits};

  // Store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_mem_q <= '0;
    end else if (clear_i) begin
      fifo_mem_q <= '0;
    end else if (push) begin
      fifo_mem_q[fifo_wr_ptr_q] <= entry_in;
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else if (clear_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else begin
      if (push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      fifo_rd_ptr_q <= rd_ptr_d;
      fifo_count_q  <= count_d;
    end
  end

  // Register the head, so that the port is driven from flops
  assign head_d = (count_kept == '0) ? entry_in : fifo_mem_q[rd_ptr_d];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_valid_q <= 1'b0;
      fifo_head_q  <= '0;
    end else if (clear_i) begin
      fifo_valid_q <= 1'b0;
      fifo_head_q  <= '0;
    end else if (push || pop) begin
      fifo_valid_q <= (count_d != '0);
      fifo_head_q  <= head_d;
    end
  end

  assign valid_o = fifo_valid_q;
  assign data_o = fifo_head_q.data;
  assign bits_o = fifo_head_q.bits;

  // Report a drop in its own cycle, because the control unit registers it
  // into the overrun flag and counter
  assign overrun_o = drop;

endmodule
