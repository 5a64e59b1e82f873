// Multi-core testbench classes: the shared L2 directory and the run harness

package mln_mc_pkg;
  timeunit 1ns; timeprecision 10ps;

  import mln_pkg::*;
  import mln_tb_pkg::*;

  localparam int unsigned MaxCores = 3;

  typedef bit [MaxCores-1:0] core_mask_t;

  `include "mln_mc_l2.svh"
  `include "mln_mc_harness.svh"

endpackage
