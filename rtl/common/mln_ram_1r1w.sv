// One-read one-write RAM wrapper

`include "mln_assert.svh"

// A read returns data in the next cycle. A read and a write of the same
// address in one cycle return the old data.
module mln_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] wdata_i
);

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      memory_q[write_addr_i] <= wdata_i;
    end
    if (read_i) begin
      rdata_q <= memory_q[read_addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `MLN_ASSERT(read_addr_in_range, read_i |-> (32'(read_addr_i) < Depth), clk_i, 1'b1)
  `MLN_ASSERT(write_addr_in_range, write_i |-> (32'(write_addr_i) < Depth), clk_i, 1'b1)

endmodule
