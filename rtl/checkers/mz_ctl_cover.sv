// Register block cover points, one per pair
module mz_ctl_cover
  import mz_pkg::*;
  import mz_ctl_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input frame_t                  frame_i,
    input pair_req_t               req_i,
    input reg_rsp_t                rsp_o,
    input pair_state_e             state_q,
    input bits_t                   tx_bits_q,
    input bits_t                   rx_bits_q,
    input logic                    in_reset_q,
    input logic        [CMD_W-1:0] cmd,
    input irq_t                    irq_event,
    input logic                    irq_o,
    input pair_req_t               coef_window_req,
    input tcs_status_t             tcs_status_i
);

  localparam bits_t BITS_3 = bits_t'(3);
  localparam bits_t BITS_4 = bits_t'(4);
  localparam bits_t BITS_5 = bits_t'(5);
  localparam bits_t BITS_6 = bits_t'(6);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic tx_data;
  logic rx_data;

  assign tx_data = !in_reset_q && state_q == ST_DATA;
  assign rx_data = !in_reset_q && tcs_status_i.rx_data;

  // Data-mode rates, transmit and receive
  c_tx_rate_3 :
  cover property (tx_data && tx_bits_q == BITS_3);
  c_tx_rate_4 :
  cover property (tx_data && tx_bits_q == BITS_4);
  c_tx_rate_5 :
  cover property (tx_data && tx_bits_q == BITS_5);
  c_tx_rate_6 :
  cover property (tx_data && tx_bits_q == BITS_6);
  c_rx_rate_3 :
  cover property (rx_data && rx_bits_q == BITS_3);
  c_rx_rate_4 :
  cover property (rx_data && rx_bits_q == BITS_4);
  c_rx_rate_5 :
  cover property (rx_data && rx_bits_q == BITS_5);
  c_rx_rate_6 :
  cover property (rx_data && rx_bits_q == BITS_6);

  // Interrupt sources
  c_irq_adc_over :
  cover property (irq_event[IRQ_ADC_OVER]);
  c_irq_adc_under :
  cover property (irq_event[IRQ_ADC_UNDER]);
  c_irq_dac_under :
  cover property (irq_event[IRQ_DAC_UNDER]);
  c_irq_tx_underrun :
  cover property (irq_event[IRQ_TX_UNDERRUN]);
  c_irq_rx_overrun :
  cover property (irq_event[IRQ_RX_OVERRUN]);
  c_irq_fail :
  cover property (irq_event[IRQ_FAIL]);
  c_irq_signal_lost :
  cover property (irq_event[IRQ_SIGNAL_LOST]);
  c_irq_state_change :
  cover property (irq_event[IRQ_STATE_CHANGE]);
  c_irq_saturation :
  cover property (irq_event[IRQ_SATURATION]);
  c_irq_out :
  cover property (irq_o);

  // Commands at the frame boundary
  c_reset_in_last_slot :
  cover property (frame_i.last && cmd[CMD_RESET]);
  c_commit_with_reset :
  cover property (req_i.valid && req_i.write && req_i.offset == OFS_PAIR_CMD && in_reset_q);
  c_commit_at_index :
  cover property (cmd[CMD_COMMIT_AT_INDEX] && state_q == ST_DATA);

  // Register errors and coefficient accesses in a pair reset
  c_register_error :
  cover property (req_i.valid && !coef_window_req.valid && rsp_o.err);
  c_access_in_reset :
  cover property (in_reset_q && coef_window_req.valid && rsp_o.ready && rsp_o.err);
  c_access_after_reset :
  cover property (in_reset_q ##1 !in_reset_q && coef_window_req.valid && rsp_o.ready && !rsp_o.err);
  c_access_waits :
  cover property (coef_window_req.valid && !rsp_o.ready);

endmodule
