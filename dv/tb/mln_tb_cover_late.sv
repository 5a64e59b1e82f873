// Occupancy of the late-mark queue in the whole core

`include "mln_assert.svh"

// Every memory op leaves E3 once and in order, and an entry goes at the second
// such leave after it came. Between two leaves the queue holds at most the
// older op's own entry (from its E3 or its parked lookup) and the entry of the
// next op, held in E3 after its lookup, so in the core a third load never
// pushes one into the spill. The unit test drives the spill directly.
module mln_tb_cover_late (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] entry_valid_i,
    input logic       push_out_i
);

  `MLN_COVER(cover_late_full, &entry_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(late_core_never_spills, !push_out_i, clk_i, rst_ni)

endmodule

bind mln_lsu_late mln_tb_cover_late u_tb_cover_late (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .entry_valid_i({entry_q[1].valid, entry_q[0].valid}),
    .push_out_i   (push_out)
);
