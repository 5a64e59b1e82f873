// D stage: decode into the two issue slots

`include "mln_assert.svh"

// Two decoders work on the two oldest fetched instructions every cycle. The
// issue slots are registers that stay compacted, so slot 1 is valid only when
// slot 0 is. Whatever issue leaves behind moves down to slot 0 and the free
// slots are refilled from the decoders in program order, so fetch_pop_o
// follows issue_take_i within the cycle.
module mln_decode #(
    parameter bit FpuPresent = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  mln_pkg::fetch_insn_t [1:0] fetch_insn_i,
    output logic                 [1:0] fetch_pop_o,
    input  logic                       flush_i,
    output mln_pkg::uop_t        [1:0] issue_uop_o,
    input  logic                 [1:0] issue_take_i
);

  import mln_pkg::*;

  localparam int unsigned NumSlots = 2;

  // Decoders
  uop_t [NumSlots-1:0] decoded;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_decoder
    mln_insn_decoder #(
        .FpuPresent(FpuPresent)
    ) decoder (
        .fetch_i(fetch_insn_i[slot]),
        .uop_o  (decoded[slot])
    );
  end

  // Slots left after issue
  uop_t [NumSlots-1:0] slot_d;
  uop_t [NumSlots-1:0] slot_q;
  uop_t                remaining;
  logic                remaining_valid;
  logic                both_remain;
  logic                stay_full;

  assign both_remain = !issue_take_i[0];
  assign stay_full = both_remain && slot_q[1].valid;
  assign remaining = both_remain ? slot_q[0] : slot_q[1];
  assign remaining_valid = both_remain ? slot_q[0].valid : (slot_q[1].valid && !issue_take_i[1]);

  // Refill in program order
  always_comb begin
    slot_d = slot_q;
    fetch_pop_o = '0;

    if (flush_i) begin
      slot_d[0].valid = 1'b0;
      slot_d[1].valid = 1'b0;
    end else if (!stay_full) begin
      if (remaining_valid) begin
        slot_d[0]   = remaining;
        slot_d[1]   = decoded[0];
        fetch_pop_o = {1'b0, fetch_insn_i[0].valid};
      end else begin
        slot_d = decoded;
        fetch_pop_o = {fetch_insn_i[1].valid, fetch_insn_i[0].valid};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  assign issue_uop_o = slot_q;

  `MLN_ASSERT_KNOWN(take_known, issue_take_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(flush_known, flush_i, clk_i, rst_ni)
  `MLN_ASSERT(take_in_order, issue_take_i[1] |-> issue_take_i[0], clk_i, rst_ni)
  `MLN_ASSERT(take_only_valid,
              (!issue_take_i[0] || slot_q[0].valid) && (!issue_take_i[1] || slot_q[1].valid),
              clk_i, rst_ni)
  `MLN_ASSERT(slots_compacted, slot_q[1].valid |-> slot_q[0].valid, clk_i, rst_ni)
  `MLN_ASSERT(fetch_in_order, fetch_insn_i[1].valid |-> fetch_insn_i[0].valid, clk_i, rst_ni)
  `MLN_ASSERT(pop_only_valid,
              (!fetch_pop_o[0] || fetch_insn_i[0].valid) && (!fetch_pop_o[1] || fetch_pop_o[0]),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // Fetch keeps offering an instruction until it is popped or flushed
  logic oldest_waits;
  pc_t  oldest_pc;

  assign oldest_waits = fetch_insn_i[0].valid && !fetch_pop_o[0] && !flush_i;
  assign oldest_pc = fetch_insn_i[0].pc;

  `MLN_ASSERT(fetch_held, oldest_waits |=> fetch_insn_i[0].valid && $stable(oldest_pc), clk_i,
              rst_ni)

  // The size flag agrees with the low bits of every instruction without a fault
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_fetch_checks
    logic checked;
    logic looks_compressed;

    assign checked = fetch_insn_i[slot].valid && !fetch_insn_i[slot].exception.valid;
    assign looks_compressed = (fetch_insn_i[slot].insn[1:0] != 2'b11);

    `MLN_ASSERT(compressed_matches_bits,
                checked |-> fetch_insn_i[slot].compressed == looks_compressed, clk_i, rst_ni)
  end
`endif

endmodule
