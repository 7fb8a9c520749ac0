// Pair sticky flags, counters and interrupt
module mz_pair_events
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_reset_i,
    input  logic                       in_reset_d_i,
    input  logic                       count_clear_i,
    input  pair_event_t                event_i,
    input  logic                       fail_i,
    input  logic                       lost_i,
    input  logic                       state_change_i,
    input  logic                       irq_clear_wr_i,
    input  irq_t                       irq_clear_i,
    input  irq_t                       irq_enable_i,
    output irq_t                       irq_event_o,
    output irq_t                       irq_status_o,
    output count_t      [COUNTERS-1:0] count_o,
    output logic                       irq_o
);

  irq_t                  irq_status_q;
  count_t [COUNTERS-1:0] count_q;
  count_t [COUNTERS-1:0] count_next_q;
  irq_t                  irq_event;
  logic   [COUNTERS-1:0] count_event;

  // Collect events, none while in reset
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_ADC_OVER] = event_i.adc_over & ~in_reset_i;
    irq_event[IRQ_ADC_UNDER] = event_i.adc_under & ~in_reset_i;
    irq_event[IRQ_DAC_UNDER] = event_i.dac_under & ~in_reset_i;
    irq_event[IRQ_TX_UNDERRUN] = event_i.tx_underrun & ~in_reset_i;
    irq_event[IRQ_RX_OVERRUN] = event_i.rx_overrun & ~in_reset_i;
    irq_event[IRQ_FAIL] = fail_i;
    irq_event[IRQ_SIGNAL_LOST] = lost_i;
    irq_event[IRQ_STATE_CHANGE] = state_change_i;
    irq_event[IRQ_SATURATION] = event_i.saturation & ~in_reset_i;

    count_event = '0;
    count_event[COUNT_TX_UNDERRUN] = irq_event[IRQ_TX_UNDERRUN];
    count_event[COUNT_RX_OVERRUN] = irq_event[IRQ_RX_OVERRUN];
    count_event[COUNT_DAC_UNDER] = irq_event[IRQ_DAC_UNDER];
    count_event[COUNT_ADC_OVER] = irq_event[IRQ_ADC_OVER];
    count_event[COUNT_ADC_UNDER] = irq_event[IRQ_ADC_UNDER];
  end

  // Update sticky flags, an event wins over its clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (in_reset_d_i) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~(irq_clear_wr_i ? irq_clear_i : '0)) | irq_event;
    end
  end

  // Count events, a clear wins over an event. Each counter keeps its next
  // value beside it, so that a late event only picks between registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      count_next_q <= {COUNTERS{count_t'(1)}};
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (count_clear_i) begin
          count_q[c]      <= '0;
          count_next_q[c] <= count_t'(1);
        end else if (count_event[c]) begin
          count_q[c]      <= count_next_q[c];
          count_next_q[c] <= count_next_q[c] + 1'b1;
        end
      end
    end
  end

  // Tie off the acknowledge pulse, which the sequencer takes
  logic unused_event;

  assign unused_event = event_i.ack_sent;

  assign irq_event_o  = irq_event;
  assign irq_status_o = irq_status_q;
  assign count_o      = count_q;
  assign irq_o        = |(irq_status_q & irq_enable_i);

endmodule
