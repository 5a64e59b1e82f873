// Checkpointed register state of one register class

`include "mln_assert.svh"

// Holds the working (WRF), behind-thread (BRF), architectural (ARF) and, with
// two checkpoints, checkpoint (CPF) files. The control part keeps the NA bits
// and producer tags and turns the ports into one-hot load selects per register,
// which every slice applies to its own range of bit positions, so a copy, a
// write and a merge all stay inside a slice. The slices and the control are
// laid out apart, and the read data is the slices' outputs side by side.
module mln_regstate #(
    parameter  int unsigned NumCheckpoints = 2,
    parameter  bit          HasZero        = 1'b1,
    parameter  int unsigned NumReadPorts   = 4,
    parameter  int unsigned NumWritePorts  = 2,
    parameter  int unsigned Width          = mln_pkg::XLen,
    parameter  int unsigned SliceWidth     = 16,
    localparam int unsigned NumRegisters   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue reads the WRF for the ahead thread and the BRF for replays
    input  logic                                              read_behind_i,
    input  mln_pkg::reg_index_t [NumReadPorts-1:0]            read_addr_i,
    output logic                [NumReadPorts-1:0][Width-1:0] read_data_o,
    output logic                [NumReadPorts-1:0]            read_na_o,

    // Ahead-thread writes at W: a value, or NA with the producer tag
    input logic                [NumWritePorts-1:0]            write_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0]            write_addr_i,
    input logic                [NumWritePorts-1:0][Width-1:0] write_data_i,
    input logic                [NumWritePorts-1:0]            write_na_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0]            write_tag_i,

    // Replay results
    input logic                [NumWritePorts-1:0]            merge_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0]            merge_addr_i,
    input logic                [NumWritePorts-1:0][Width-1:0] merge_data_i,
    input mln_pkg::na_tag_t    [NumWritePorts-1:0]            merge_tag_i,

    // Copies. Ahead writes on ports not in take_include_i belong to the new
    // epoch and stay out of the checkpoint.
    input logic                     take_arf_i,
    input logic                     take_cpf_i,
    input logic [NumWritePorts-1:0] take_include_i,
    input logic                     commit_i,
    input logic                     restore_arf_i,
    input logic                     restore_cpf_i,

    // NA state for the invariant checks
    output logic             [NumRegisters-1:0] wrf_na_o,
    output mln_pkg::na_tag_t [NumRegisters-1:0] wrf_tag_o,
    output logic             [NumRegisters-1:0] cpf_na_o,
    output mln_pkg::na_tag_t [NumRegisters-1:0] cpf_tag_o
);

  // The last slice takes what is left when Width is not a multiple
  localparam int unsigned NumSlices = (Width + SliceWidth - 1) / SliceWidth;

  typedef logic [NumRegisters-1:0][NumWritePorts-1:0] port_select_t;
  typedef logic [NumRegisters-1:0] copy_select_t;

  port_select_t wrf_write_select;
  port_select_t wrf_merge_select;
  copy_select_t wrf_from_arf;
  copy_select_t wrf_from_cpf;
  port_select_t brf_merge_select;
  port_select_t arf_write_select;
  port_select_t arf_merge_select;
  copy_select_t arf_from_wrf;
  copy_select_t arf_from_cpf;
  port_select_t cpf_write_select;
  port_select_t cpf_merge_select;
  copy_select_t cpf_from_wrf;

  mln_regstate_control #(
      .NumCheckpoints(NumCheckpoints),
      .HasZero       (HasZero),
      .NumReadPorts  (NumReadPorts),
      .NumWritePorts (NumWritePorts)
  ) u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_behind_i     (read_behind_i),
      .read_addr_i       (read_addr_i),
      .read_na_o         (read_na_o),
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
      .wrf_write_select_o(wrf_write_select),
      .wrf_merge_select_o(wrf_merge_select),
      .wrf_from_arf_o    (wrf_from_arf),
      .wrf_from_cpf_o    (wrf_from_cpf),
      .brf_merge_select_o(brf_merge_select),
      .arf_write_select_o(arf_write_select),
      .arf_merge_select_o(arf_merge_select),
      .arf_from_wrf_o    (arf_from_wrf),
      .arf_from_cpf_o    (arf_from_cpf),
      .cpf_write_select_o(cpf_write_select),
      .cpf_merge_select_o(cpf_merge_select),
      .cpf_from_wrf_o    (cpf_from_wrf),
      .wrf_na_o          (wrf_na_o),
      .wrf_tag_o         (wrf_tag_o),
      .cpf_na_o          (cpf_na_o),
      .cpf_tag_o         (cpf_tag_o)
  );

  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice
    localparam int unsigned Low = slice * SliceWidth;
    localparam int unsigned Bits = (Width - Low < SliceWidth) ? Width - Low : SliceWidth;

    logic [NumWritePorts-1:0][Bits-1:0] write_data;
    logic [NumWritePorts-1:0][Bits-1:0] merge_data;
    logic [ NumReadPorts-1:0][Bits-1:0] read_data;

    for (genvar port = 0; port < NumWritePorts; port++) begin : gen_write
      assign write_data[port] = write_data_i[port][Low+:Bits];
      assign merge_data[port] = merge_data_i[port][Low+:Bits];
    end

    mln_regstate_slice #(
        .NumCheckpoints(NumCheckpoints),
        .HasZero       (HasZero),
        .NumReadPorts  (NumReadPorts),
        .NumWritePorts (NumWritePorts),
        .SliceWidth    (Bits)
    ) u_slice (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .read_behind_i     (read_behind_i),
        .read_addr_i       (read_addr_i),
        .read_data_o       (read_data),
        .write_data_i      (write_data),
        .merge_data_i      (merge_data),
        .wrf_write_select_i(wrf_write_select),
        .wrf_merge_select_i(wrf_merge_select),
        .wrf_from_arf_i    (wrf_from_arf),
        .wrf_from_cpf_i    (wrf_from_cpf),
        .brf_merge_select_i(brf_merge_select),
        .arf_write_select_i(arf_write_select),
        .arf_merge_select_i(arf_merge_select),
        .arf_from_wrf_i    (arf_from_wrf),
        .arf_from_cpf_i    (arf_from_cpf),
        .cpf_write_select_i(cpf_write_select),
        .cpf_merge_select_i(cpf_merge_select),
        .cpf_from_wrf_i    (cpf_from_wrf)
    );

    for (genvar port = 0; port < NumReadPorts; port++) begin : gen_read
      assign read_data_o[port][Low+:Bits] = read_data[port];
    end
  end

  `MLN_ASSERT_KNOWN(take_known, {take_arf_i, take_cpf_i}, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(copy_known, {commit_i, restore_arf_i, restore_cpf_i}, clk_i, rst_ni)

endmodule
