// Self-test of the AXI model and the bus checks, with a traffic generator in place of the core

`include "mln_assert.svh"

module mln_tb_axi_selftest;
  timeunit 1ns; timeprecision 10ps;

  logic clk;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  mln_tb_core_if core_if (.clk_i(clk));

  mln_tb_axi_assert u_axi_assert (
      .clk_i        (clk),
      .rst_ni       (core_if.rst_ni),
      .axi_req_i    (core_if.axi_req),
      .axi_rsp_i    (core_if.axi_rsp),
      .snoop_valid_i(core_if.snoop_valid),
      .snoop_ready_i(core_if.snoop_ready),
      .snoop_line_i (core_if.snoop_line),
      .snoop_ack_i  (core_if.snoop_ack)
  );

  `MLN_ASSERT(drain_mask_set, core_if.trace.drain.valid |-> core_if.trace.drain.byte_mask != '0, clk,
              core_if.rst_ni)

  initial begin
    mln_tb_pkg::mln_tb_selftest_harness harness;
    core_if.rst_ni = 1'b1;
    core_if.axi_req = '0;
    core_if.snoop_ready = 1'b0;
    core_if.snoop_ack = 1'b0;
    core_if.trace = '0;
    harness = new(core_if);
    harness.run();
  end
endmodule
