// Testbench classes for the core and for the AXI model self-test

package mln_tb_pkg;
  timeunit 1ns; timeprecision 10ps;

  import mln_pkg::*;

  typedef bit [LineAddrWidth-1:0] line_key_t;
  typedef bit [LineWidth-1:0] line_data_t;

  // Everything the testbench sees at one rising edge
  typedef struct {
    logic       rst_n;
    axi_req_t   req;
    axi_rsp_t   rsp;
    logic       snoop_valid;
    logic       snoop_ready;
    line_addr_t snoop_line;
    logic       snoop_ack;
    trace_t     trace;
  } mln_tb_sample_t;

  `include "mln_tb_util.svh"
  `include "mln_tb_flush_aim.svh"
  `include "mln_tb_memory.svh"
  `include "mln_tb_irq_driver.svh"
  `include "mln_tb_debug.svh"
  `include "mln_tb_axi_memory.svh"
  `include "mln_tb_snoop_driver.svh"
  `include "mln_tb_bus_checker.svh"
  `include "mln_tb_commit_log.svh"
  `include "mln_tb_scoreboard.svh"
  `include "mln_tb_store_shadow.svh"
  `include "mln_tb_harness.svh"
  `include "mln_tb_axi_traffic.svh"
  `include "mln_tb_selftest_harness.svh"

endpackage
