// Top-level testbench: the core, its bus and snoop environment, and the run harness

`include "mln_assert.svh"

module mln_tb_top #(
    parameter mln_pkg::build_e Build = mln_pkg::BuildLarge
);
  timeunit 1ns; timeprecision 10ps;

  logic clk;

  // 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  mln_tb_core_if core_if (.clk_i(clk));

  mln_core #(
      .Build(Build)
  ) u_core (
      .clk_i        (clk),
      .rst_ni       (core_if.rst_ni),
      .hart_id_i    ('0),
      .boot_addr_i  (core_if.boot_addr),
      .dm_halt_addr_i(mln_pkg::xlen_t'(64'h800)),
      .dm_exception_addr_i(mln_pkg::xlen_t'(64'h808)),
      .axi_req_o    (core_if.axi_req),
      .axi_rsp_i    (core_if.axi_rsp),
      .snoop_valid_i(core_if.snoop_valid),
      .snoop_ready_o(core_if.snoop_ready),
      .snoop_line_i (core_if.snoop_line),
      .snoop_ack_o  (core_if.snoop_ack),
      .irq_mtimer_i (core_if.irq_mtimer),
      .irq_msoft_i  (core_if.irq_msoft),
      .irq_mext_i   (core_if.irq_mext),
      .irq_sext_i   (core_if.irq_sext),
      .debug_req_i  (core_if.debug_req),
      .trace_o      (core_if.trace)
  );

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

  // Trace records are known, and slot 1 never retires alone
  `MLN_ASSERT_KNOWN(trace_valid_known, {core_if.trace.retire[0].valid, core_if.trace.retire[1].valid,
                                        core_if.trace.late.valid, core_if.trace.drain.valid}, clk,
                    core_if.rst_ni)
  `MLN_ASSERT(retire_in_order, core_if.trace.retire[1].valid |-> core_if.trace.retire[0].valid, clk,
              core_if.rst_ni)

  initial begin
    mln_tb_pkg::mln_tb_harness harness;
    core_if.rst_ni = 1'b1;
    core_if.boot_addr = 40'h00_8000_0000;
    core_if.debug_req = 1'b0;
    core_if.axi_rsp = '0;
    core_if.snoop_valid = 1'b0;
    core_if.snoop_line = '0;
    harness = new(core_if, (Build == mln_pkg::BuildSmall) ? "small" : "large");
    harness.run();
  end
endmodule
