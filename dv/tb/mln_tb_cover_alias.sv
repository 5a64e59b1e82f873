// Cover point of the resolving-store alias check for review row O3

`include "mln_assert.svh"

module mln_tb_cover_alias (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::spec_fail_req_t fail_o,
    input logic                    alias_probe_i
);

  // The alias is found only against a load between E2 and W, before its bit is set
  `MLN_COVER(cover_alias_inflight_load,
             fail_o.valid && fail_o.cause == mln_pkg::FailAlias && !alias_probe_i, clk_i, rst_ni)

endmodule

bind mln_lsu_pipe mln_tb_cover_alias u_tb_cover_alias (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fail_o       (fail_o),
    .alias_probe_i(alias_probe_i)
);
