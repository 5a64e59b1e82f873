// Cover point of the issue select for review row S3

`include "mln_assert.svh"

module mln_tb_cover_select (
    input logic clk_i,
    input logic rst_ni,

    input logic fault_halt_q,
    input logic mispredict_i,
    input logic flush_i
);

  // An E1 mispredict kills the poisoned op that stopped the ahead thread
  `MLN_COVER(cover_kill_poisoned_e1, fault_halt_q && mispredict_i && !flush_i, clk_i, rst_ni)

endmodule

bind mln_issue_select mln_tb_cover_select u_tb_cover_select (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fault_halt_q(fault_halt_q),
    .mispredict_i(mispredict_i),
    .flush_i     (flush_i)
);
