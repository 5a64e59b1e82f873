// Address comparators of the four triggers

`include "mln_assert.svh"

// Compares one or more addresses that share their upper bits against every
// trigger. The upper part is compared once per trigger and each lane adds only
// a LowWidth-bit compare, so fetch can test all eight halfwords of a block for
// the cost of one full-width comparator per trigger. A lane hits when a
// trigger armed for the access kind passes its address test, and an
// enter-debug trigger wins over a breakpoint one.
module mln_trigger_match #(
    parameter int unsigned Lanes = 1,
    parameter int unsigned LowWidth = 1,
    localparam int unsigned HighWidth = mln_pkg::XLen - LowWidth
) (
    input mln_pkg::trigger_cfg_t                cfg_i,
    input logic                                 execute_i,
    input logic                                 load_i,
    input logic                                 store_i,
    input logic                 [HighWidth-1:0] high_i,
    input logic [Lanes-1:0]     [ LowWidth-1:0] low_i,

    output logic [Lanes-1:0][mln_pkg::NumTriggers-1:0] address_match_o,
    output logic [Lanes-1:0]                           hit_o,
    output logic [Lanes-1:0]                           enter_debug_o
);

  import mln_pkg::*;

  // Upper part, once per trigger
  logic [NumTriggers-1:0] high_equal;
  logic [NumTriggers-1:0] high_above;
  logic [NumTriggers-1:0] high_in_range;
  logic [NumTriggers-1:0] armed;
  logic [NumTriggers-1:0] debug;

  for (genvar index = 0; index < NumTriggers; index++) begin : gen_high
    logic [HighWidth-1:0] address_high;
    logic [HighWidth-1:0] care_high;

    assign address_high = cfg_i.trigger[index].address[XLen-1:LowWidth];
    assign care_high = cfg_i.trigger[index].care_mask[XLen-1:LowWidth];

    assign high_equal[index] = high_i == address_high;
    assign high_above[index] = high_i > address_high;
    assign high_in_range[index] = ((high_i ^ address_high) & care_high) == '0;
    assign armed[index] = (execute_i && cfg_i.trigger[index].execute) ||
        (load_i && cfg_i.trigger[index].load) || (store_i && cfg_i.trigger[index].store);
    assign debug[index] = cfg_i.trigger[index].enter_debug;
  end

  // Each lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    logic [NumTriggers-1:0] match;

    for (genvar index = 0; index < NumTriggers; index++) begin : gen_trigger
      logic [LowWidth-1:0] address_low;
      logic [LowWidth-1:0] care_low;
      logic                low_at_least;
      logic                at_least;

      assign address_low = cfg_i.trigger[index].address[LowWidth-1:0];
      assign care_low = cfg_i.trigger[index].care_mask[LowWidth-1:0];
      assign low_at_least = low_i[lane] >= address_low;
      assign at_least = high_above[index] || (high_equal[index] && low_at_least);

      always_comb begin
        unique case (cfg_i.trigger[index].match)
          TriggerMatchEqual:   match[index] = high_equal[index] && (low_i[lane] == address_low);
          TriggerMatchNapot:
          match[index] = high_in_range[index] && (((low_i[lane] ^ address_low) & care_low) == '0);
          TriggerMatchAtLeast: match[index] = at_least;
          default:             match[index] = !at_least;
        endcase
      end
    end

    assign address_match_o[lane] = match;
    assign hit_o[lane] = |(match & armed);
    assign enter_debug_o[lane] = |(match & armed & debug);
  end

`ifndef SYNTHESIS
  // No clock here, so the check is a deferred immediate assertion
  always_comb begin
    debug_needs_hit :
    assert final ((enter_debug_o & ~hit_o) == '0)
    else $error("mln_trigger_match: debug action without a hit");
  end
`endif

endmodule
