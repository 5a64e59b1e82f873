// Multi-core testbench top: NumCores cores on one L2 model, each with its own hart ID

`include "mln_assert.svh"

module mln_mc_top #(
    parameter mln_pkg::build_e Build    = mln_pkg::BuildLarge,
    parameter int unsigned     NumCores = 3
);
  timeunit 1ns; timeprecision 10ps;

  localparam mln_pkg::paddr_t BootAddress = 40'h00_8000_0000;

  logic clk;

  mln_mc_pkg::mln_mc_harness harness;

  // 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  for (genvar core = 0; core < NumCores; core++) begin : g_core
    mln_tb_core_if core_if (.clk_i(clk));

    mln_core #(
        .Build(Build)
    ) u_core (
        .clk_i        (clk),
        .rst_ni       (core_if.rst_ni),
        .hart_id_i    (mln_pkg::xlen_t'(core)),
        .boot_addr_i  (BootAddress),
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

    `MLN_ASSERT_KNOWN(trace_valid_known, {core_if.trace.retire[0].valid, core_if.trace.retire[1].valid,
                                          core_if.trace.late.valid, core_if.trace.drain.valid}, clk,
                      core_if.rst_ni)
    `MLN_ASSERT(retire_in_order, core_if.trace.retire[1].valid |-> core_if.trace.retire[0].valid, clk,
                core_if.rst_ni)

    // Reset starts high so that the harness gives every flop an asynchronous reset edge before the first clock
    initial begin
      core_if.rst_ni = 1'b1;
      core_if.debug_req = 1'b0;
      core_if.axi_rsp = '0;
      core_if.snoop_valid = 1'b0;
      core_if.snoop_line = '0;
      #0.01;
      harness.attach(core, core_if);
    end
  end

  initial begin
    harness = new((Build == mln_pkg::BuildSmall) ? "small" : "large", NumCores);
    #0.05;
    harness.run();
  end
endmodule
