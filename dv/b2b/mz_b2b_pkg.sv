// Back-to-back testbench classes
package mz_b2b_pkg;
  timeunit 1ps; timeprecision 1ps;

  import mz_pkg::*;
  import mz_tb_pkg::*;

  `include "mz_b2b_defs.svh"
  `include "mz_b2b_flip.svh"
  `include "mz_b2b_end.svh"
  `include "mz_b2b_env.svh"
  `include "mz_b2b_test.svh"
  `include "mz_b2b_start.svh"
  `include "mz_b2b_marker.svh"
  `include "mz_b2b_freq.svh"
  `include "mz_b2b_tests.svh"
endpackage
