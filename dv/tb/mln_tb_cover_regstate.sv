// Cover points of the integer register state for review rows O2 and L5

`include "mln_assert.svh"

module mln_tb_cover_regstate #(
    parameter int unsigned NumWritePorts = mln_pipe_pkg::NumWritePorts
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumWritePorts-1:0] write_valid_i,
    input logic [NumWritePorts-1:0] merge_valid_i,
    input logic                     take_arf_i,
    input logic                     take_cpf_i,
    input logic [NumWritePorts-1:0] take_include_i,
    input logic                     restore_cpf_i
);

  logic merge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= 1'b0;
    end else begin
      merge_q <= |merge_valid_i;
    end
  end

  // Review O2: the one-cycle ARF copy with an older write of the same pair,
  // and the CPF copy in the cycle of a replay merge
  `MLN_COVER(cover_take_arf_older_write, take_arf_i && |(write_valid_i & take_include_i), clk_i,
             rst_ni)
  `MLN_COVER(cover_take_cpf_merge, take_cpf_i && |merge_valid_i, clk_i, rst_ni)

  // Review L5: the restore from the CPF right after a replay merge (the fail
  // was decided in the merge cycle), or in the cycle of a late merge
  `MLN_COVER(cover_restore_cpf_after_merge, restore_cpf_i && merge_q, clk_i, rst_ni)
  `MLN_COVER(cover_restore_cpf_meets_merge, restore_cpf_i && |merge_valid_i, clk_i, rst_ni)

endmodule

bind mln_regstate_int mln_tb_cover_regstate #(
    .NumWritePorts(NumWritePorts)
) u_tb_cover_regstate (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_valid_i (write_valid_i),
    .merge_valid_i (merge_valid_i),
    .take_arf_i    (take_arf_i),
    .take_cpf_i    (take_cpf_i),
    .take_include_i(take_include_i),
    .restore_cpf_i (restore_cpf_i)
);
