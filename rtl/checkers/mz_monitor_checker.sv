// Monitor checker
module mz_monitor_checker
  import mz_pkg::*;
  import mz_ctl_pkg::*;
#(
    parameter int unsigned POWERS = 4,
    parameter int unsigned PWR_ED = 3
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          in_reset_i,
    input logic                          growth_valid_i,
    input logic                          rx_data_i,
    input logic        [MON_SHIFT_W-1:0] mon_shift_i,
    input logic        [MON_SHIFT_W-1:0] ed_shift_i,
    input logic                          growth_diff_en_q,
    input logic                          value_en_q,
    input logic                          step_en_q,
    input logic                          update_en_q,
    input power_t      [     POWERS-1:0] value,
    input power_t      [     POWERS-1:0] power_q,
    input logic        [PM_GROWTH_W-1:0] growth_q,
    input logic                          growth_seen_q,
    input logic                          data_prev_q,
    input growth_avg_t                   growth_avg_q
);

  localparam int unsigned GROWTH_SCALE = 8;

  typedef logic signed [POWER_W:0] power_diff_t;
  typedef logic signed [GROWTH_AVG_W:0] growth_diff_t;

  power_t      [POWERS-1:0] value_q;
  power_t      [POWERS-1:0] power_expected;
  growth_avg_t              growth_base;
  growth_avg_t              growth_expected;

  // Keep the values of the symbol
  always_ff @(posedge clk_i) begin
    if (value_en_q) begin
      value_q <= value;
    end
  end

  // Form the updates as the startup specification writes them
  always_comb begin
    for (int i = 0; i < POWERS; i++) begin
      power_diff_t diff;
      diff = power_diff_t'({1'b0, value_q[i]}) - power_diff_t'({1'b0, power_q[i]});
      power_expected[i] = power_q[i] +
          power_t'(diff >>> ((i == PWR_ED) ? ed_shift_i : mon_shift_i));
    end
  end

  assign growth_base = data_prev_q ? growth_avg_q : '0;

  always_comb begin
    growth_diff_t diff;
    diff = growth_diff_t'({growth_q, GROWTH_SCALE'(0)}) - growth_diff_t'({1'b0, growth_base});
    growth_expected = growth_base + growth_avg_t'(diff >>> mon_shift_i);
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Powers
  a_power_update :
  assert property (update_en_q && !in_reset_i |=> power_q == $past(power_expected))
  else $error("monitor power update differs from PWR + ((V - PWR) >>> K)");

  a_power_hold :
  assert property (!update_en_q && !in_reset_i |=> $stable(power_q))
  else $error("monitor power changed outside the update slot");

  a_power_reset :
  assert property (in_reset_i |=> power_q == '0)
  else $error("monitor power not cleared in reset");

  // Growth average, formed ahead of the update from the kept growth
  a_growth_in_window :
  assert property (growth_valid_i |-> !(growth_diff_en_q || value_en_q || step_en_q || update_en_q))
  else $error("growth given between the growth difference slot and the update");

  a_growth_update :
  assert property (update_en_q && !in_reset_i && rx_data_i && growth_seen_q |=>
      growth_avg_q == $past(
      growth_expected
  ))
  else $error("growth average update differs from A + ((growth x 2^8 - A) >>> K)");

endmodule
