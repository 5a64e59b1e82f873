// Original and mutated register state control side by side on the same inputs

module mln_regstate_control_miter #(
    parameter int unsigned NumCheckpoints = 1,
    parameter bit          HasZero        = 1'b1,
    parameter int unsigned NumReadPorts   = 4,
    parameter int unsigned NumWritePorts  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                   read_behind_i,
    input mln_pkg::reg_index_t [ NumReadPorts-1:0] read_addr_i,

    input logic                [NumWritePorts-1:0] write_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0] write_addr_i,
    input logic                [NumWritePorts-1:0] write_na_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0] write_tag_i,

    input logic                [NumWritePorts-1:0] merge_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0] merge_addr_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0] merge_tag_i,

    input logic                     take_arf_i,
    input logic                     take_cpf_i,
    input logic [NumWritePorts-1:0] take_include_i,
    input logic                     commit_i,
    input logic                     restore_arf_i,
    input logic                     restore_cpf_i
);

  localparam int unsigned NumRegisters = 32;

  typedef logic [NumRegisters-1:0][NumWritePorts-1:0] port_select_t;
  typedef logic [NumRegisters-1:0] copy_select_t;

  // Outputs of one control block, packed in port order
  typedef struct packed {
    logic [NumReadPorts-1:0]                read_na;
    port_select_t                           wrf_write_select;
    port_select_t                           wrf_merge_select;
    copy_select_t                           wrf_from_arf;
    copy_select_t                           wrf_from_cpf;
    port_select_t                           brf_merge_select;
    port_select_t                           arf_write_select;
    port_select_t                           arf_merge_select;
    copy_select_t                           arf_from_wrf;
    copy_select_t                           arf_from_cpf;
    port_select_t                           cpf_write_select;
    port_select_t                           cpf_merge_select;
    copy_select_t                           cpf_from_wrf;
    copy_select_t                           wrf_na;
    mln_pkg::na_tag_t [NumRegisters-1:0]    wrf_tag;
    copy_select_t                           cpf_na;
    mln_pkg::na_tag_t [NumRegisters-1:0]    cpf_tag;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  mln_regstate_control #(
      .NumCheckpoints(NumCheckpoints),
      .HasZero       (HasZero),
      .NumReadPorts  (NumReadPorts),
      .NumWritePorts (NumWritePorts)
  ) u_original (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_behind_i     (read_behind_i),
      .read_addr_i       (read_addr_i),
      .read_na_o         (original.read_na),
      .write_valid_i     (write_valid_i),
      .write_addr_i      (write_addr_i),
      .write_na_i        (write_na_i),
      .write_tag_i       (write_tag_i),
      .merge_valid_i     (merge_valid_i),
      .merge_addr_i      (merge_addr_i),
      .merge_tag_i       (merge_tag_i),
      .take_arf_i        (take_arf_i),
      .take_cpf_i        (take_cpf_i),
      .take_include_i    (take_include_i),
      .commit_i          (commit_i),
      .restore_arf_i     (restore_arf_i),
      .restore_cpf_i     (restore_cpf_i),
      .wrf_write_select_o(original.wrf_write_select),
      .wrf_merge_select_o(original.wrf_merge_select),
      .wrf_from_arf_o    (original.wrf_from_arf),
      .wrf_from_cpf_o    (original.wrf_from_cpf),
      .brf_merge_select_o(original.brf_merge_select),
      .arf_write_select_o(original.arf_write_select),
      .arf_merge_select_o(original.arf_merge_select),
      .arf_from_wrf_o    (original.arf_from_wrf),
      .arf_from_cpf_o    (original.arf_from_cpf),
      .cpf_write_select_o(original.cpf_write_select),
      .cpf_merge_select_o(original.cpf_merge_select),
      .cpf_from_wrf_o    (original.cpf_from_wrf),
      .wrf_na_o          (original.wrf_na),
      .wrf_tag_o         (original.wrf_tag),
      .cpf_na_o          (original.cpf_na),
      .cpf_tag_o         (original.cpf_tag)
  );

  mln_regstate_control_mutant #(
      .NumCheckpoints(NumCheckpoints),
      .HasZero       (HasZero),
      .NumReadPorts  (NumReadPorts),
      .NumWritePorts (NumWritePorts)
  ) u_mutant (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_behind_i     (read_behind_i),
      .read_addr_i       (read_addr_i),
      .read_na_o         (mutant.read_na),
      .write_valid_i     (write_valid_i),
      .write_addr_i      (write_addr_i),
      .write_na_i        (write_na_i),
      .write_tag_i       (write_tag_i),
      .merge_valid_i     (merge_valid_i),
      .merge_addr_i      (merge_addr_i),
      .merge_tag_i       (merge_tag_i),
      .take_arf_i        (take_arf_i),
      .take_cpf_i        (take_cpf_i),
      .take_include_i    (take_include_i),
      .commit_i          (commit_i),
      .restore_arf_i     (restore_arf_i),
      .restore_cpf_i     (restore_cpf_i),
      .wrf_write_select_o(mutant.wrf_write_select),
      .wrf_merge_select_o(mutant.wrf_merge_select),
      .wrf_from_arf_o    (mutant.wrf_from_arf),
      .wrf_from_cpf_o    (mutant.wrf_from_cpf),
      .brf_merge_select_o(mutant.brf_merge_select),
      .arf_write_select_o(mutant.arf_write_select),
      .arf_merge_select_o(mutant.arf_merge_select),
      .arf_from_wrf_o    (mutant.arf_from_wrf),
      .arf_from_cpf_o    (mutant.arf_from_cpf),
      .cpf_write_select_o(mutant.cpf_write_select),
      .cpf_merge_select_o(mutant.cpf_merge_select),
      .cpf_from_wrf_o    (mutant.cpf_from_wrf),
      .wrf_na_o          (mutant.wrf_na),
      .wrf_tag_o         (mutant.wrf_tag),
      .cpf_na_o          (mutant.cpf_na),
      .cpf_tag_o         (mutant.cpf_tag)
  );

  // Both start from reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The NA bits and tags of every file are outputs, so equal outputs also
  // mean equal state and the proof is inductive at depth 1
  always_comb begin
    if (rst_ni && started_q) begin
      p_outputs_equal: assert (original == mutant);
    end
  end

endmodule
