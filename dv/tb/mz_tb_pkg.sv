// Testbench classes
package mz_tb_pkg;
  timeunit 1ps; timeprecision 1ps;

  import mz_pkg::*;

  `include "mz_tb_defs.svh"
  `include "mz_tb_apb.svh"
  `include "mz_tb_channel.svh"
  `include "mz_tb_strobes.svh"
  `include "mz_tb_payload.svh"
  `include "mz_tb_fifos.svh"
  `include "mz_tb_tx_ref.svh"
  `include "mz_tb_rx_ref.svh"
  `include "mz_tb_rxd_ref.svh"
  `include "mz_tb_pair_ref.svh"
  `include "mz_tb_regs.svh"
  `include "mz_tb_timing_ref.svh"
  `include "mz_tb_env.svh"
  `include "mz_tb_test.svh"
  `include "mz_tb_tests_tx.svh"
  `include "mz_tb_tests_reset.svh"
  `include "mz_tb_tests_regs.svh"
  `include "mz_tb_tests_conv.svh"
  `include "mz_tb_tests_ec.svh"
  `include "mz_tb_tests_rxd.svh"
  `include "mz_tb_tests_rxd_edges.svh"
  `include "mz_tb_tests_dfe_mu.svh"
  `include "mz_tb_tests_rx_fifo.svh"
  `include "mz_tb_tests_ref.svh"
  `include "mz_tb_tests_seq.svh"
  `include "mz_tb_tests_fail.svh"
  `include "mz_tb_tests_export.svh"
  `include "mz_tb_tests_manual.svh"
  `include "mz_tb_tests_ctl.svh"
  `include "mz_tb_tests_growth.svh"
  `include "mz_tb_tests.svh"
endpackage
