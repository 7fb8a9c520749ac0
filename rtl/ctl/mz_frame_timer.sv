// Frame timer
module mz_frame_timer
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned COPIES = 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    output frame_t [COPIES-1:0]                  frame_o,
    output logic   [FRAME_COUNT_W-1:0]           frame_count_o
);

  logic                      last_q;
  logic  [FRAME_COUNT_W-1:0] count_q;

  // Keep one slot register per copy so that no slot flop fans out to every
  // pair. Each copy counts on its own from the same reset, so all agree.
  for (genvar c = 0; c < COPIES; c++) begin : gen_copy
    slot_t slot_q;
    logic  copy_last_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q      <= '0;
        copy_last_q <= 1'b0;
      end else begin
        slot_q      <= copy_last_q ? '0 : slot_q + slot_t'(1);
        copy_last_q <= (slot_q == slot_t'(LAST_SLOT - 1));
      end
    end

    assign frame_o[c].slot = slot_q;
    assign frame_o[c].last = copy_last_q;
  end

  // Count frame boundaries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
    end else begin
      last_q <= (frame_o[0].slot == slot_t'(LAST_SLOT - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (last_q) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign frame_count_o = count_q;

endmodule
