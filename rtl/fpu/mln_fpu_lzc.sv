// Leading-zero count

`include "mln_assert.svh"

// A binary tree over the bits, so the depth grows with the log of the width.
// The input is padded below with ones, which makes an all-zero input count as
// exactly Width.
module mln_fpu_lzc #(
    parameter int unsigned Width = 64,
    parameter int unsigned CountWidth = $clog2(Width + 1)
) (
    input  logic [     Width-1:0] value_i,
    output logic [CountWidth-1:0] count_o,
    output logic                  zero_o
);

  localparam int unsigned Levels = $clog2(Width + 1);
  localparam int unsigned Padded = 2 ** Levels;

  logic [Padded-1:0] padded;

  assign padded = {value_i, {(Padded - Width) {1'b1}}};

  // Node n of level l covers bits (n + 1) * 2^l - 1 down to n * 2^l
  logic [Levels:0][Padded-1:0] node_zero;
  logic [Levels:0][Padded-1:0][CountWidth-1:0] node_count;

  for (genvar bit_index = 0; bit_index < Padded; bit_index++) begin : g_leaf
    assign node_zero[0][bit_index]  = !padded[bit_index];
    assign node_count[0][bit_index] = '0;
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Nodes = Padded >> (level + 1);
    for (genvar node = 0; node < Padded; node++) begin : g_node
      if (node < Nodes) begin : g_used
        logic high_zero;
        assign high_zero = node_zero[level][2*node+1];
        assign node_zero[level+1][node] = high_zero && node_zero[level][2*node];
        always_comb begin
          node_count[level+1][node] = node_count[level][2*node+1];
          if (high_zero) begin
            node_count[level+1][node] = node_count[level][2*node];
            node_count[level+1][node][level] = 1'b1;
          end
        end
      end else begin : g_unused
        assign node_zero[level+1][node]  = 1'b0;
        assign node_count[level+1][node] = '0;
      end
    end
  end

  assign count_o = node_count[Levels][0];
  assign zero_o  = (value_i == '0);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_nodes;
  assign unused_nodes = ^{node_zero, node_count};
  // verilator lint_on UNUSEDSIGNAL

endmodule
