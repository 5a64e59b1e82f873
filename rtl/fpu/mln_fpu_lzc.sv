// Leading-zero count

`include "mln_assert.svh"

// The input is padded below with ones up to a power of two, which makes an
// all-zero input count as exactly Width.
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

  logic [Levels-1:0] count;
  logic              unused_padded_zero;

  mln_fpu_lzc_tree #(
      .Levels(Levels)
  ) u_tree (
      .value_i({value_i, {(Padded - Width) {1'b1}}}),
      .count_o(count),
      .zero_o (unused_padded_zero)
  );

  assign count_o = CountWidth'(count);
  assign zero_o  = (value_i == '0);

`ifndef SYNTHESIS
  always_comb begin
    count_in_range :
    assert final (count_o <= CountWidth'(Width))
    else $error("mln_fpu_lzc: count beyond the width");
  end
`endif

endmodule
