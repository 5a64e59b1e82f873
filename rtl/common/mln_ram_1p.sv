// One-port RAM wrapper

`include "mln_assert.svh"

// A read returns data in the next cycle, and the output holds until the next
// request. Write data is taken whole, because the macros have no write mask.
module mln_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (write_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  `MLN_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)
  `MLN_ASSERT_KNOWN(req_known, req_i, clk_i, 1'b1)

endmodule
