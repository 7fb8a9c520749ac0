// Testbench clock
module mz_tb_clock (
    output logic clk_o
);
  timeunit 1ps; timeprecision 1ps;

  import mz_tb_pkg::*;

  initial clk_o = 1'b0;
  always #(TB_CLK_HALF_PS) clk_o = ~clk_o;
endmodule
