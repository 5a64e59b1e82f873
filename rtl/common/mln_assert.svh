// Assertion macros shared by every module

`ifndef MLN_ASSERT_SVH
`define MLN_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion, disabled while reset is asserted
`define MLN_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m.%s failed", `"name`");

// Signal has no X or Z bits outside reset
`define MLN_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `MLN_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid stays up and payload stays stable until ready
`define MLN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  `MLN_ASSERT(name``_held, (valid) && !(ready) |=> (valid), clk, rst_n) \
  `MLN_ASSERT(name``_stable, (valid) && !(ready) |=> $stable(payload), clk, rst_n)

// At most one bit set
`define MLN_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `MLN_ASSERT(name, $onehot0(sig), clk, rst_n)

`define MLN_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define MLN_ASSERT(name, prop, clk, rst_n)
`define MLN_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MLN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define MLN_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define MLN_COVER(name, prop, clk, rst_n)

`endif

`endif
