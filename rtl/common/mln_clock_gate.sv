// Clock gate wrapper

`include "mln_assert.svh"

// The enable is latched while the clock is low so that the gated clock cannot
// glitch. The flow maps this to the library's integrated clock gate.
module mln_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  logic enable_latched;

  always_latch begin
    if (!clk_i) begin
      enable_latched = enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latched;

  `MLN_ASSERT_KNOWN(enable_known, {enable_i, test_enable_i}, clk_i, 1'b1)

endmodule
