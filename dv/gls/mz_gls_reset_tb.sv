// Gate-level reset check
module mz_gls_reset_tb;
  timeunit 1ps; timeprecision 1ps;

  import mz_pkg::*;
  import mz_ctl_pkg::*;

  localparam int unsigned NUM_PAIRS = `MZ_GLS_PAIRS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 256;
  localparam int unsigned CLK_HALF_PS = 5208;

  logic                                       clk_i = 1'b0;
  logic                                       rst_ni;
  logic        [    DATA_W-1:0]               apb_prdata_o;
  logic                                       apb_pready_o;
  logic                                       apb_pslverr_o;
  logic                                       irq_o;
  logic        [ NUM_PAIRS-1:0][SAMPLE_W-1:0] dac_data_o;
  logic        [ NUM_PAIRS-1:0][ PHASE_W-1:0] pll_phase_o;
  logic        [REF_PAIR_W-1:0]               pll_ref_pair_o;
  logic                                       pll_ref_hold_o;
  logic        [ NUM_PAIRS-1:0]               tx_payload_ready_o;
  logic        [ NUM_PAIRS-1:0][  BITS_W-1:0] tx_payload_bits_o;
  logic        [ NUM_PAIRS-1:0]               rx_payload_valid_o;
  logic        [ NUM_PAIRS-1:0][  BEAT_W-1:0] rx_payload_data_o;
  logic        [ NUM_PAIRS-1:0][  BITS_W-1:0] rx_payload_bits_o;
  int unsigned                                errors = 0;

  always #(CLK_HALF_PS) clk_i = ~clk_i;

  // Hold every input but the reset idle, so only the design's own state can be unknown
  mz_top dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_psel_i        (1'b0),
      .apb_penable_i     (1'b0),
      .apb_pwrite_i      (1'b0),
      .apb_paddr_i       ('0),
      .apb_pwdata_i      ('0),
      .apb_pstrb_i       ('0),
      .apb_pprot_i       ('0),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .irq_o             (irq_o),
      .dac_strobe_i      ('0),
      .dac_data_o        (dac_data_o),
      .adc_strobe_i      ('0),
      .adc_data_i        ('0),
      .pll_phase_o       (pll_phase_o),
      .pll_ref_pair_o    (pll_ref_pair_o),
      .pll_ref_hold_o    (pll_ref_hold_o),
      .tx_payload_valid_i('0),
      .tx_payload_data_i ('0),
      .tx_payload_ready_o(tx_payload_ready_o),
      .tx_payload_bits_o (tx_payload_bits_o),
      .rx_payload_valid_o(rx_payload_valid_o),
      .rx_payload_data_o (rx_payload_data_o),
      .rx_payload_bits_o (rx_payload_bits_o),
      .rx_payload_ready_i('0)
  );

  // Check one output for unknown bits. The cast pads the value with zeros.
  task automatic check_known(string name, logic [255:0] value, int unsigned cycle);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20)
        $display("ERROR: %s is unknown (%0h) %0d cycles after reset", name, value, cycle);
    end
  endtask

  // Check the control outputs, and note unknown data outputs
  task automatic check_outputs(int unsigned cycle);
    check_known("apb_pready_o", 256'(apb_pready_o), cycle);
    check_known("apb_pslverr_o", 256'(apb_pslverr_o), cycle);
    check_known("irq_o", 256'(irq_o), cycle);
    check_known("pll_phase_o", 256'(pll_phase_o), cycle);
    check_known("pll_ref_pair_o", 256'(pll_ref_pair_o), cycle);
    check_known("pll_ref_hold_o", 256'(pll_ref_hold_o), cycle);
    check_known("tx_payload_ready_o", 256'(tx_payload_ready_o), cycle);
    check_known("tx_payload_bits_o", 256'(tx_payload_bits_o), cycle);
    check_known("rx_payload_valid_o", 256'(rx_payload_valid_o), cycle);
    check_known("rx_payload_bits_o", 256'(rx_payload_bits_o), cycle);
    if (cycle == CHECK_CYCLES - 1) begin
      $display(
          "gls: data outputs unknown at the end: apb_prdata_o %0d, dac_data_o %0d, rx_payload_data_o %0d",
          $isunknown(apb_prdata_o), $isunknown(dac_data_o), $isunknown(rx_payload_data_o));
    end
  endtask

  initial begin
    // Start from unknown state and assert the reset before the first edge
    rst_ni = 1'bx;
    #(CLK_HALF_PS / 2);
    rst_ni = 1'b0;
    $display("gls: reset asserted for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk_i);

    // Release the reset away from the clock edge
    @(negedge clk_i);
    rst_ni = 1'b1;
    $display("gls: reset released, checking the control outputs for %0d cycles", CHECK_CYCLES);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk_i);
      check_outputs(cycle);
    end

    if (errors == 0) begin
      $display("TEST PASSED: gls_reset");
    end else begin
      $display("TEST FAILED: gls_reset (%0d unknown output samples)", errors);
      $error("control outputs unknown after reset");
    end
    $finish;
  end
endmodule
