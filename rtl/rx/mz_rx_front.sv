// Receiver front end
module mz_rx_front
  import mz_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  frame_t       frame_i,
    input  pair_ctl_t    ctl_cfg_i,
    input  adapt_cfg_t   cfg_i,
    input  adc_rd_t      adc_i,
    input  ec_echo_t     echo_i,
    output rx_residual_t residual_o
);

  localparam int unsigned DC_W = 32;
  localparam int unsigned DC_ROUND_SHIFT = DC_W - SAMPLE_W;
  localparam int unsigned DC_SUM_W = DC_W + 1;
  localparam int unsigned DC_MEAN_W = DC_SUM_W - DC_ROUND_SHIFT;
  localparam int unsigned DC_FREE_W = DC_MEAN_W + 1;
  localparam int unsigned GAIN_LO_W = RX_GAIN_W / 2;
  localparam int unsigned GAIN_HI_W = RX_GAIN_W - GAIN_LO_W;
  localparam int unsigned PART_HI_W = SAMPLE_W + GAIN_HI_W + 1;
  localparam int unsigned PART_LO_W = SAMPLE_W + GAIN_LO_W + 1;
  localparam int unsigned PROD_W = SAMPLE_W + RX_GAIN_W + 1;
  localparam int unsigned DG_SHIFT = 10;
  localparam int unsigned RES_WIDE_W = RES_W + 1;

  // Phase 1 runs in slots 8 to 13 and phase 0 in slots 20 to 33
  localparam slot_t DC1_SLOT = ADC_DRAIN1_SLOT + slot_t'(1);
  localparam slot_t PART1_SLOT = ADC_DRAIN1_SLOT + slot_t'(2);
  localparam slot_t JOIN1_SLOT = ADC_DRAIN1_SLOT + slot_t'(3);
  localparam slot_t GAIN1_SLOT = ADC_DRAIN1_SLOT + slot_t'(4);
  localparam slot_t RES1_SLOT = ADC_DRAIN1_SLOT + slot_t'(5);
  localparam slot_t DC0_SLOT = ADC_DRAIN0_SLOT + slot_t'(1);
  localparam slot_t PART0_SLOT = ADC_DRAIN0_SLOT + slot_t'(2);
  localparam slot_t JOIN0_SLOT = ADC_DRAIN0_SLOT + slot_t'(3);
  localparam slot_t GAIN0_SLOT = ADC_DRAIN0_SLOT + slot_t'(4);
  localparam slot_t RES0_SLOT = slot_t'(33);

  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [DC_SUM_W-1:0] dc_sum_t;
  typedef logic signed [DC_MEAN_W-1:0] dc_mean_t;
  typedef logic signed [DC_FREE_W-1:0] dc_free_t;
  typedef logic signed [PART_HI_W-1:0] part_hi_t;
  typedef logic signed [PART_LO_W-1:0] part_lo_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [RES_WIDE_W-1:0] res_wide_t;

  localparam dc_sum_t DC_HALF = dc_sum_t'(1) <<< (DC_ROUND_SHIFT - 1);
  localparam dc_free_t SAMPLE_MAX = dc_free_t'({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam dc_free_t SAMPLE_MIN = -SAMPLE_MAX - dc_free_t'(1);
  localparam res_wide_t RES_MAX = res_wide_t'({1'b0, {(RES_W - 1) {1'b1}}});
  localparam res_wide_t RES_MIN = -RES_MAX - res_wide_t'(1);

  logic in_reset;
  logic drain_slot_q;
  logic dc_slot_q;
  logic part_slot_q;
  logic join_slot_q;
  logic gain_slot_q;
  logic res1_slot_q;
  logic res0_slot_q;

  assign in_reset = ctl_cfg_i.in_reset;

  // Decode each slot in the one before it, to keep the frame timer off the
  // datapath. The slot only steps by one, and none of these is slot 0.
  function automatic logic slot_before(slot_t slot, slot_t target);
    return slot == target - slot_t'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_slot_q <= 1'b0;
      dc_slot_q    <= 1'b0;
      part_slot_q  <= 1'b0;
      join_slot_q  <= 1'b0;
      gain_slot_q  <= 1'b0;
      res1_slot_q  <= 1'b0;
      res0_slot_q  <= 1'b0;
    end else begin
      drain_slot_q <= slot_before(
          frame_i.slot, ADC_DRAIN1_SLOT
      ) | slot_before(
          frame_i.slot, ADC_DRAIN0_SLOT
      );
      dc_slot_q <= slot_before(frame_i.slot, DC1_SLOT) | slot_before(frame_i.slot, DC0_SLOT);
      part_slot_q <= slot_before(frame_i.slot, PART1_SLOT) | slot_before(frame_i.slot, PART0_SLOT);
      join_slot_q <= slot_before(frame_i.slot, JOIN1_SLOT) | slot_before(frame_i.slot, JOIN0_SLOT);
      gain_slot_q <= slot_before(frame_i.slot, GAIN1_SLOT) | slot_before(frame_i.slot, GAIN0_SLOT);
      res1_slot_q <= slot_before(frame_i.slot, RES1_SLOT);
      res0_slot_q <= slot_before(frame_i.slot, RES0_SLOT);
    end
  end

  // Take the drained sample, zero before the ADC FIFO starts
  sample_t rx_dc_sample_q;
  sample_t sample_d;
  logic    rx_dc_valid_q;
  logic    sample_en;

  assign sample_en = in_reset | drain_slot_q;
  assign sample_d  = (adc_i.valid && !in_reset) ? adc_i.sample : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_dc_sample_q <= '0;
      rx_dc_valid_q  <= 1'b0;
    end else if (sample_en) begin
      rx_dc_sample_q <= sample_d;
      rx_dc_valid_q  <= adc_i.valid & ~in_reset;
    end
  end

  // Remove the DC estimate, then move the estimate toward the sample.
  // The difference is taken in the drain slot from the sample being
  // registered, because the estimate only moves in the next slot and the
  // shift and sum leave no room for it there. It takes the FIFO's sample
  // ungated, which keeps the reset off the subtraction. The estimate moves
  // only after a valid drain outside reset, when the two samples agree.
  dc_t      dc_q;
  dc_t      dc_d;
  dc_sum_t  dc_sum;
  dc_mean_t dc_mean;
  dc_free_t dc_free;
  dc_sum_t  dc_diff;
  dc_sum_t  dc_diff_q;
  dc_sum_t  dc_step;
  logic     dc_en;
  logic     unused_dc;

  assign dc_sum  = dc_sum_t'(dc_q) + DC_HALF;
  assign dc_mean = dc_mean_t'(dc_sum >>> DC_ROUND_SHIFT);
  assign dc_free = dc_free_t'(rx_dc_sample_q) - dc_free_t'(dc_mean);
  assign dc_diff = dc_sum_t'(dc_t'({adc_i.sample, DC_ROUND_SHIFT'(0)})) - dc_sum_t'(dc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_diff_q <= '0;
    end else if (sample_en) begin
      dc_diff_q <= dc_diff;
    end
  end

  // Copy the DC shift next to its shifter. The shift changes only at a
  // frame boundary and is first used in the drain slots, so the copy a cycle
  // late is exact, and the register file's wiring leaves the update path.
  logic [DC_SHIFT_W-1:0] dc_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_shift_q <= '0;
    end else begin
      dc_shift_q <= cfg_i.dc_shift;
    end
  end

  assign dc_step = dc_diff_q >>> dc_shift_q;
  assign dc_d = in_reset ? '0 : dc_q + dc_t'(dc_step);
  assign dc_en = in_reset | (dc_slot_q & rx_dc_valid_q);
  assign unused_dc = dc_step[DC_SUM_W-1] ^ (^dc_sum[DC_ROUND_SHIFT-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
    end else if (dc_en) begin
      dc_q <= dc_d;
    end
  end

  // Saturate the DC-free sample w
  sample_t rx_mul_free_q;
  sample_t free_sat;

  always_comb begin
    if (dc_free > SAMPLE_MAX) begin
      free_sat = sample_t'(SAMPLE_MAX);
    end else if (dc_free < SAMPLE_MIN) begin
      free_sat = sample_t'(SAMPLE_MIN);
    end else begin
      free_sat = sample_t'(dc_free);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_mul_free_q <= '0;
    end else if (dc_slot_q) begin
      rx_mul_free_q <= free_sat;
    end
  end

  // Multiply w by the gain in two slots
  part_hi_t mul_part_hi_s1;
  part_lo_t mul_part_lo_s1;
  part_hi_t part_hi_d;
  part_lo_t part_lo_d;
  prod_t    mul_prod_s2;
  prod_t    prod_d;

  assign part_hi_d = part_hi_t'(rx_mul_free_q) *
                     part_hi_t'({1'b0, cfg_i.rx_gain[RX_GAIN_W-1:GAIN_LO_W]});
  assign part_lo_d = part_lo_t'(rx_mul_free_q) * part_lo_t'({1'b0, cfg_i.rx_gain[GAIN_LO_W-1:0]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_part_hi_s1 <= '0;
      mul_part_lo_s1 <= '0;
    end else if (part_slot_q) begin
      mul_part_hi_s1 <= part_hi_d;
      mul_part_lo_s1 <= part_lo_d;
    end
  end

  assign prod_d = (prod_t'(mul_part_hi_s1) <<< GAIN_LO_W) + prod_t'(mul_part_lo_s1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_prod_s2 <= '0;
    end else if (join_slot_q) begin
      mul_prod_s2 <= prod_d;
    end
  end

  // Round and saturate dg
  res_t dg;
  res_t rx_res_dg_q;

  assign dg = res_t'(round_sat(arith_t'(mul_prod_s2), PROD_W, DG_SHIFT, RES_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_res_dg_q <= '0;
    end else if (gain_slot_q) begin
      rx_res_dg_q <= dg;
    end
  end

  // Keep echo_1, which arrives a few slots before d_1 is ready
  res_t echo1_q;
  logic echo1_en;

  assign echo1_en = in_reset | (echo_i.valid & echo_i.phase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo1_q <= '0;
    end else if (echo1_en) begin
      echo1_q <= in_reset ? '0 : echo_i.echo;
    end
  end

  // Subtract the echo estimate. echo_0 is used in the slot it arrives.
  res_t      echo_sub;
  res_wide_t res_wide;
  res_t      residual;

  always_comb begin
    if (res1_slot_q) begin
      echo_sub = echo1_q;
    end else if (echo_i.valid && !echo_i.phase) begin
      echo_sub = echo_i.echo;
    end else begin
      echo_sub = '0;
    end
  end

  assign res_wide = res_wide_t'(rx_res_dg_q) - res_wide_t'(echo_sub);

  always_comb begin
    if (res_wide > RES_MAX) begin
      residual = res_t'(RES_MAX);
    end else if (res_wide < RES_MIN) begin
      residual = res_t'(RES_MIN);
    end else begin
      residual = res_t'(res_wide);
    end
  end

  // Show each residual for one cycle
  logic rx_nlms_valid_q;
  logic rx_nlms_phase_q;
  res_t rx_nlms_residual_q;
  res_t rx_nlms_dg_q;
  logic res_slot;

  assign res_slot = res1_slot_q | res0_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_nlms_valid_q <= 1'b0;
    end else begin
      rx_nlms_valid_q <= res_slot & ~in_reset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_nlms_phase_q    <= 1'b0;
      rx_nlms_residual_q <= '0;
      rx_nlms_dg_q       <= '0;
    end else if (res_slot) begin
      rx_nlms_phase_q    <= res1_slot_q;
      rx_nlms_residual_q <= residual;
      rx_nlms_dg_q       <= rx_res_dg_q;
    end
  end

  assign residual_o.valid    = rx_nlms_valid_q;
  assign residual_o.phase    = rx_nlms_phase_q;
  assign residual_o.residual = rx_nlms_residual_q;
  assign residual_o.dg       = rx_nlms_dg_q;

  // Tie off the fields that other units use
  logic unused_cfg;

  assign unused_cfg = ^{
    ctl_cfg_i.state,
    ctl_cfg_i.role,
    ctl_cfg_i.tx_bits,
    ctl_cfg_i.rx_bits,
    ctl_cfg_i.shp_swap_req,
    ctl_cfg_i.pre_load_req,
    ctl_cfg_i.export_load,
    ctl_cfg_i.export_ack,
    ctl_cfg_i.tx_data_next,
    ctl_cfg_i.in_reset_next,
    cfg_i.freeze,
    cfg_i.guard,
    cfg_i.snap_ec,
    cfg_i.leak_shift,
    cfg_i.eps,
    cfg_i.mu_track,
    cfg_i.mu_gear,
    cfg_i.gear_len,
    frame_i.last,
    adc_i.phase
  };

endmodule
