// Integer register state

`include "mln_assert.svh"

// The integer working register file, built from flops so that the checkpoint
// copies can later be taken in one cycle. x0 reads zero. When two write ports
// hit one register in the same cycle, the higher-numbered port wins, because
// W slot 1 is the younger instruction.
module mln_regstate_int #(
    parameter int unsigned NumReadPorts  = mln_pipe_pkg::NumReadPorts,
    parameter int unsigned NumWritePorts = mln_pipe_pkg::NumWritePorts
) (
    input logic clk_i,
    input logic rst_ni,

    input  mln_pkg::reg_index_t [NumReadPorts-1:0] read_addr_i,
    output mln_pkg::xlen_t      [NumReadPorts-1:0] read_data_o,

    input logic                [NumWritePorts-1:0] write_valid_i,
    input mln_pkg::reg_index_t [NumWritePorts-1:0] write_addr_i,
    input mln_pkg::xlen_t      [NumWritePorts-1:0] write_data_i
);

  localparam int unsigned NumRegisters = 32;

  mln_pkg::xlen_t registers_q[1:NumRegisters-1];
  mln_pkg::xlen_t [NumRegisters-1:0] read_table;

  // Write ports
  for (genvar index = 1; index < NumRegisters; index++) begin : gen_register
    always_ff @(posedge clk_i) begin
      for (int unsigned port = 0; port < NumWritePorts; port++) begin
        if (write_valid_i[port] && write_addr_i[port] == mln_pkg::reg_index_t'(index)) begin
          registers_q[index] <= write_data_i[port];
        end
      end
    end
  end

  // Read ports
  always_comb begin
    read_table[0] = '0;
    for (int unsigned index = 1; index < NumRegisters; index++) begin
      read_table[index] = registers_q[index];
    end
  end

  for (genvar port = 0; port < NumReadPorts; port++) begin : gen_read
    assign read_data_o[port] = read_table[read_addr_i[port]];
  end

  `MLN_ASSERT_KNOWN(write_valid_known, write_valid_i, clk_i, rst_ni)
  for (genvar port = 0; port < NumWritePorts; port++) begin : gen_write_check
    `MLN_ASSERT(write_addr_known, write_valid_i[port] |-> !$isunknown(write_addr_i[port]), clk_i,
                rst_ni)
  end

endmodule
