// Register state values for one range of bit positions

`include "mln_assert.svh"

// Holds SliceWidth bits of every register of the WRF, BRF, ARF and CPF. Each
// register of each file loads from the one source its one-hot select names,
// either a write or merge port or another file, and holds when no select is
// set. Every select comes from mln_regstate_control, so the slices of one
// register class always load the same registers from the same sources.
module mln_regstate_slice #(
    parameter  int unsigned NumCheckpoints = 2,
    parameter  bit          HasZero        = 1'b1,
    parameter  int unsigned NumReadPorts   = 4,
    parameter  int unsigned NumWritePorts  = 2,
    parameter  int unsigned SliceWidth     = 16,
    localparam int unsigned NumRegisters   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                                   read_behind_i,
    input  mln_pkg::reg_index_t [NumReadPorts-1:0]                 read_addr_i,
    output logic                [NumReadPorts-1:0][SliceWidth-1:0] read_data_o,

    input logic [NumWritePorts-1:0][SliceWidth-1:0] write_data_i,
    input logic [NumWritePorts-1:0][SliceWidth-1:0] merge_data_i,

    input logic [NumRegisters-1:0][NumWritePorts-1:0] wrf_write_select_i,
    input logic [NumRegisters-1:0][NumWritePorts-1:0] wrf_merge_select_i,
    input logic [NumRegisters-1:0]                    wrf_from_arf_i,
    input logic [NumRegisters-1:0]                    wrf_from_cpf_i,

    input logic [NumRegisters-1:0][NumWritePorts-1:0] brf_merge_select_i,

    input logic [NumRegisters-1:0][NumWritePorts-1:0] arf_write_select_i,
    input logic [NumRegisters-1:0][NumWritePorts-1:0] arf_merge_select_i,
    input logic [NumRegisters-1:0]                    arf_from_wrf_i,
    input logic [NumRegisters-1:0]                    arf_from_cpf_i,

    input logic [NumRegisters-1:0][NumWritePorts-1:0] cpf_write_select_i,
    input logic [NumRegisters-1:0][NumWritePorts-1:0] cpf_merge_select_i,
    input logic [NumRegisters-1:0]                    cpf_from_wrf_i
);

  localparam int unsigned FirstRegister = HasZero ? 1 : 0;
  // Write and merge ports plus two other files, or plus one for the CPF
  localparam int unsigned SelectWidth = 2 * NumWritePorts + 2;
  localparam int unsigned CpfSelectWidth = 2 * NumWritePorts + 1;

  typedef logic [SliceWidth-1:0] value_t;

  value_t wrf_q[NumRegisters];
  value_t brf_q[NumRegisters];
  value_t arf_q[NumRegisters];
  value_t cpf_q[NumRegisters];

  // Port data picked by a one-hot select
  function automatic value_t port_value(input logic [NumWritePorts-1:0] write_select,
                                        input logic [NumWritePorts-1:0] merge_select,
                                        input logic [NumWritePorts-1:0][SliceWidth-1:0] write_data,
                                        input logic [NumWritePorts-1:0][SliceWidth-1:0] merge_data);
    value_t value;
    value = '0;
    for (int unsigned port = 0; port < NumWritePorts; port++) begin
      value = value | ({SliceWidth{write_select[port]}} & write_data[port]);
      value = value | ({SliceWidth{merge_select[port]}} & merge_data[port]);
    end
    return value;
  endfunction

  for (genvar index = FirstRegister; index < NumRegisters; index++) begin : gen_register
    logic   [SelectWidth-1:0] wrf_select;
    logic   [SelectWidth-1:0] arf_select;
    logic                     wrf_load;
    logic                     brf_load;
    logic                     arf_load;
    value_t                   wrf_value;
    value_t                   brf_value;
    value_t                   arf_value;

    // WRF
    assign wrf_select = {
      wrf_write_select_i[index],
      wrf_merge_select_i[index],
      wrf_from_arf_i[index],
      wrf_from_cpf_i[index]
    };
    assign wrf_load = |wrf_select;
    assign wrf_value = port_value(
        wrf_write_select_i[index], wrf_merge_select_i[index], write_data_i, merge_data_i
    ) | ({SliceWidth{wrf_from_arf_i[index]}} & arf_q[index]) |
        ({SliceWidth{wrf_from_cpf_i[index]}} & cpf_q[index]);

    always_ff @(posedge clk_i) begin
      if (wrf_load) begin
        wrf_q[index] <= wrf_value;
      end
    end

    // BRF
    assign brf_load  = |brf_merge_select_i[index];
    assign brf_value = port_value('0, brf_merge_select_i[index], write_data_i, merge_data_i);

    always_ff @(posedge clk_i) begin
      if (brf_load) begin
        brf_q[index] <= brf_value;
      end
    end

    // ARF
    assign arf_select = {
      arf_write_select_i[index],
      arf_merge_select_i[index],
      arf_from_wrf_i[index],
      arf_from_cpf_i[index]
    };
    assign arf_load = |arf_select;
    assign arf_value = port_value(
        arf_write_select_i[index], arf_merge_select_i[index], write_data_i, merge_data_i
    ) | ({SliceWidth{arf_from_wrf_i[index]}} & wrf_q[index]) |
        ({SliceWidth{arf_from_cpf_i[index]}} & cpf_q[index]);

    always_ff @(posedge clk_i) begin
      if (arf_load) begin
        arf_q[index] <= arf_value;
      end
    end

    `MLN_ASSERT_ONEHOT0(wrf_select_onehot, wrf_select, clk_i, rst_ni)
    `MLN_ASSERT_ONEHOT0(brf_select_onehot, brf_merge_select_i[index], clk_i, rst_ni)
    `MLN_ASSERT_ONEHOT0(arf_select_onehot, arf_select, clk_i, rst_ni)
  end

  if (HasZero) begin : gen_zero
    assign wrf_q[0] = '0;
    assign brf_q[0] = '0;
    assign arf_q[0] = '0;
  end

  // CPF
  if (NumCheckpoints > 1) begin : gen_cpf
    for (genvar index = FirstRegister; index < NumRegisters; index++) begin : gen_register
      logic   [CpfSelectWidth-1:0] cpf_select;
      logic                        cpf_load;
      value_t                      cpf_value;

      assign cpf_select = {
        cpf_write_select_i[index], cpf_merge_select_i[index], cpf_from_wrf_i[index]
      };
      assign cpf_load = |cpf_select;
      assign cpf_value = port_value(
          cpf_write_select_i[index], cpf_merge_select_i[index], write_data_i, merge_data_i
      ) | ({SliceWidth{cpf_from_wrf_i[index]}} & wrf_q[index]);

      always_ff @(posedge clk_i) begin
        if (cpf_load) begin
          cpf_q[index] <= cpf_value;
        end
      end

      `MLN_ASSERT_ONEHOT0(cpf_select_onehot, cpf_select, clk_i, rst_ni)
    end

    if (HasZero) begin : gen_zero
      assign cpf_q[0] = '0;
    end
  end else begin : gen_no_cpf
    for (genvar index = 0; index < NumRegisters; index++) begin : gen_register
      assign cpf_q[index] = '0;
    end

    logic unused_cpf_select;
    assign unused_cpf_select = ^{cpf_write_select_i, cpf_merge_select_i, cpf_from_wrf_i};
  end

  // Register 0 has no flops, so its selects are never used
  if (HasZero) begin : gen_zero_select
    logic unused_zero_select;
    assign unused_zero_select = ^{wrf_write_select_i[0], wrf_merge_select_i[0], wrf_from_arf_i[0],
                                  wrf_from_cpf_i[0], brf_merge_select_i[0], arf_write_select_i[0],
                                  arf_merge_select_i[0], arf_from_wrf_i[0], arf_from_cpf_i[0],
                                  cpf_write_select_i[0], cpf_merge_select_i[0], cpf_from_wrf_i[0]};
  end

  // Read ports
  for (genvar port = 0; port < NumReadPorts; port++) begin : gen_read
    assign read_data_o[port] = read_behind_i ? brf_q[read_addr_i[port]] : wrf_q[read_addr_i[port]];
  end

endmodule
