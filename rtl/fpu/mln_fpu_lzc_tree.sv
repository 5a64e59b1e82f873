// Leading-zero count of a power-of-two wide vector, one tree level per instance

module mln_fpu_lzc_tree #(
    parameter int unsigned Levels = 6
) (
    input  logic [2**Levels-1:0] value_i,
    output logic [   Levels-1:0] count_o,
    output logic                 zero_o
);

  localparam int unsigned HalfWidth = 2 ** (Levels - 1);

  if (Levels == 1) begin : g_leaf
    assign zero_o  = (value_i == '0);
    assign count_o = !value_i[1];
  end else begin : g_node
    logic [Levels-2:0] high_count;
    logic [Levels-2:0] low_count;
    logic              high_zero;
    logic              low_zero;

    mln_fpu_lzc_tree #(
        .Levels(Levels - 1)
    ) u_high (
        .value_i(value_i[2*HalfWidth-1:HalfWidth]),
        .count_o(high_count),
        .zero_o (high_zero)
    );

    mln_fpu_lzc_tree #(
        .Levels(Levels - 1)
    ) u_low (
        .value_i(value_i[HalfWidth-1:0]),
        .count_o(low_count),
        .zero_o (low_zero)
    );

    assign zero_o  = high_zero && low_zero;
    assign count_o = high_zero ? {1'b1, low_count} : {1'b0, high_count};
  end

endmodule
