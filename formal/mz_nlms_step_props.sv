// Step control gain hold and load properties
module mz_nlms_step_props
  import mz_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input frame_t                     frame_i,
    input logic                       in_reset_i,
    input logic          [GAIN_W-1:0] gain_i,
    input logic                       mul_start_q,
    input nlms_ec_step_t              step_o
);

  localparam slot_t LOAD0_SLOT = slot_t'(1);
  localparam slot_t RES1_USE_SLOT = slot_t'(15);
  localparam slot_t GAIN_SLOT = slot_t'(20);
  localparam slot_t LOAD1_SLOT = slot_t'(25);
  localparam slot_t RES0_USE_SLOT = slot_t'(35);
  localparam slot_t DEC_USE_SLOT = slot_t'(41);

  // Keep the last g and whether it could have been written since
  logic [GAIN_W-1:0] gain_last_q;
  logic              gain_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_last_q <= '0;
      gain_free_q <= 1'b1;
    end else begin
      gain_last_q <= gain_i;
      gain_free_q <= in_reset_i | (frame_i.slot == GAIN_SLOT);
    end
  end

  // Gain hold and use
  f_gain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gain_free_q || gain_i == gain_last_q);

  f_gain_use_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !mul_start_q || frame_i.slot == RES1_USE_SLOT ||
                   frame_i.slot == RES0_USE_SLOT || frame_i.slot == DEC_USE_SLOT);

  // Load pulses
  f_load0_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !step_o.load0 || frame_i.slot == LOAD0_SLOT);

  f_load1_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !step_o.load1 || frame_i.slot == LOAD1_SLOT);

endmodule

// Check the gain and loads at the delta unit
bind mz_nlms_delta mz_nlms_step_props u_step_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .frame_i    (frame_i),
    .in_reset_i (in_reset_i),
    .gain_i     (gain_i),
    .mul_start_q(mul_start_q),
    .step_o     (step_o)
);
