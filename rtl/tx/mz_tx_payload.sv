// Transmit beat window
module mz_tx_payload
  import mz_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   clear_i,
    input  frame_t frame_i,
    input  logic   data_i,
    input  bits_t  tx_bits_i,
    input  logic   valid_i,
    input  beat_t  beat_i,
    output logic   ready_o,
    output bits_t  bits_o,
    output beat_t  beat_o,
    output logic   underrun_o
);

  logic  window;
  logic  ready;
  logic  accept;
  logic  taken_q;
  logic  taken_en;
  beat_t beat_q;
  logic  underrun_q;
  logic  underrun_d;

  // Decode the window and its last slot one slot ahead. The timer leaves
  // reset in slot 0, inside the window.
  logic  window_q;
  logic  window_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q      <= 1'b1;
      window_last_q <= 1'b0;
    end else begin
      window_q      <= frame_i.last || (frame_i.slot < TX_BEAT_LAST_SLOT);
      window_last_q <= (frame_i.slot == TX_BEAT_LAST_SLOT - slot_t'(1));
    end
  end

  // Offer the window until a beat is taken
  assign window = window_q;
  assign ready = data_i && window && !taken_q;
  assign accept = ready && valid_i;

  assign taken_en = accept || frame_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else if (clear_i) begin
      taken_q <= 1'b0;
    end else if (taken_en) begin
      taken_q <= accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (clear_i) begin
      beat_q <= '0;
    end else if (accept) begin
      beat_q <= beat_i;
    end
  end

  // Flag a window that closes empty
  assign underrun_d = data_i && window_last_q && !taken_q && !accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      underrun_q <= 1'b0;
    end else if (clear_i) begin
      underrun_q <= 1'b0;
    end else begin
      underrun_q <= underrun_d;
    end
  end

  assign ready_o    = ready;
  assign bits_o     = ready ? tx_bits_i : '0;
  assign beat_o     = taken_q ? beat_q : '0;
  assign underrun_o = underrun_q;

endmodule
