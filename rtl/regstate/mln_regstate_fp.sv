// FP register state

`include "mln_assert.svh"

// The FP side of the register state: f0 to f31, all writable and all able to
// be NA. It wraps the same module as the integer side and is kept apart so that
// it places and routes alone.
module mln_regstate_fp #(
    parameter mln_pkg::cfg_t Cfg           = mln_pkg::CfgLarge,
    parameter int unsigned   NumReadPorts  = 4,
    parameter int unsigned   NumWritePorts = mln_pipe_pkg::NumWritePorts
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                    read_behind_i,
    input  mln_pkg::reg_index_t [ NumReadPorts-1:0] read_addr_i,
    output mln_pkg::xlen_t      [ NumReadPorts-1:0] read_data_o,
    output logic                [ NumReadPorts-1:0] read_na_o,

    input logic                [NumWritePorts-1:0] write_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0] write_addr_i,
    input mln_pkg::xlen_t      [NumWritePorts-1:0] write_data_i,
    input logic                [NumWritePorts-1:0] write_na_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0] write_tag_i,

    input logic                [NumWritePorts-1:0] merge_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0] merge_addr_i,
    input mln_pkg::xlen_t      [NumWritePorts-1:0] merge_data_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0] merge_tag_i,

    input logic                     take_arf_i,
    input logic                     take_cpf_i,
    input logic [NumWritePorts-1:0] take_include_i,
    input logic                     commit_i,
    input logic                     restore_arf_i,
    input logic                     restore_cpf_i,

    output logic             [31:0] wrf_na_o,
    output mln_pkg::na_tag_t [31:0] wrf_tag_o,
    output logic             [31:0] cpf_na_o,
    output mln_pkg::na_tag_t [31:0] cpf_tag_o
);

  mln_regstate #(
      .NumCheckpoints(Cfg.num_checkpoints),
      .HasZero       (1'b0),
      .NumReadPorts  (NumReadPorts),
      .NumWritePorts (NumWritePorts),
      .Width         (mln_pkg::XLen)
  ) u_regstate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_behind_i (read_behind_i),
      .read_addr_i   (read_addr_i),
      .read_data_o   (read_data_o),
      .read_na_o     (read_na_o),
      .write_valid_i (write_valid_i),
      .write_addr_i  (write_addr_i),
      .write_data_i  (write_data_i),
      .write_na_i    (write_na_i),
      .write_tag_i   (write_tag_i),
      .merge_valid_i (merge_valid_i),
      .merge_addr_i  (merge_addr_i),
      .merge_data_i  (merge_data_i),
      .merge_tag_i   (merge_tag_i),
      .take_arf_i    (take_arf_i),
      .take_cpf_i    (take_cpf_i),
      .take_include_i(take_include_i),
      .commit_i      (commit_i),
      .restore_arf_i (restore_arf_i),
      .restore_cpf_i (restore_cpf_i),
      .wrf_na_o      (wrf_na_o),
      .wrf_tag_o     (wrf_tag_o),
      .cpf_na_o      (cpf_na_o),
      .cpf_tag_o     (cpf_tag_o)
  );

  `MLN_ASSERT(single_checkpoint_cpf_clear, Cfg.num_checkpoints > 1 || cpf_na_o == '0, clk_i, rst_ni)

endmodule
