// Signals between the testbench classes and the core

interface mln_tb_core_if (
    input logic clk_i
);
  timeunit 1ns; timeprecision 10ps;

  logic                rst_ni;
  mln_pkg::paddr_t     boot_addr;
  mln_pkg::axi_req_t   axi_req;
  mln_pkg::axi_rsp_t   axi_rsp;
  logic                snoop_valid;
  logic                snoop_ready;
  mln_pkg::line_addr_t snoop_line;
  logic                snoop_ack;
  logic                irq_mtimer;
  logic                irq_msoft;
  logic                irq_mext;
  logic                irq_sext;
  logic                debug_req;
  mln_pkg::trace_t     trace;
endinterface
