// D stage: decode into a four-entry buffer in front of issue

`include "mln_assert.svh"

// Two decoders work on the two oldest fetched instructions every cycle and
// append them to a four-entry buffer whose first two entries are the issue
// slots. We pop from the fetch queue only as many instructions as the
// registered count leaves room for, so the pop never waits on the issue
// decision, while the take still compacts the buffer in the same cycle.
// With two entries left at the start of a cycle a full pair can issue and
// two more arrive, which keeps dual issue going at steady state.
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
  localparam int unsigned BufferDepth = 4;
  localparam int unsigned CountWidth = $clog2(BufferDepth + 1);

  typedef logic [CountWidth-1:0] count_t;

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

  // Buffer state
  uop_t   [BufferDepth-1:0] entry_q;
  uop_t   [BufferDepth-1:0] entry_d;
  count_t                   count_q;
  count_t                   count_d;
  count_t                   room;
  count_t                   popped;
  count_t                   taken;

  // Pop from the registered room only. A flush also empties the fetch queue
  // in the same cycle, so a pop then does no harm and is not gated by it.
  assign room = count_t'(BufferDepth) - count_q;
  assign fetch_pop_o[0] = fetch_insn_i[0].valid && (room >= count_t'(1));
  assign fetch_pop_o[1] = fetch_insn_i[1].valid && fetch_pop_o[0] && (room >= count_t'(2));

  assign popped = count_t'(fetch_pop_o[0]) + count_t'(fetch_pop_o[1]);
  assign taken = count_t'(issue_take_i[0]) + count_t'(issue_take_i[1]);

  // Held entries, then this cycle's pops
  uop_t [BufferDepth+1:0] appended;

  always_comb begin
    appended = '0;
    for (int unsigned index = 0; index < BufferDepth; index++) begin
      if (count_t'(index) < count_q) begin
        appended[index] = entry_q[index];
      end else if (count_t'(index) == count_q) begin
        appended[index] = decoded[0];
      end else begin
        appended[index] = decoded[1];
      end
    end
  end

  // Compact by the take, which arrives last
  always_comb begin
    for (int unsigned index = 0; index < BufferDepth; index++) begin
      if (issue_take_i[1]) begin
        entry_d[index] = appended[index+2];
      end else if (issue_take_i[0]) begin
        entry_d[index] = appended[index+1];
      end else begin
        entry_d[index] = appended[index];
      end
    end
  end

  assign count_d = flush_i ? '0 : count_q + popped - taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // Issue slots
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      issue_uop_o[slot] = entry_q[slot];
      issue_uop_o[slot].valid = count_q > count_t'(slot);
    end
  end

  `MLN_ASSERT_KNOWN(take_known, issue_take_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(flush_known, flush_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(pop_known, fetch_pop_o, clk_i, rst_ni)
  `MLN_ASSERT(take_in_order, issue_take_i[1] |-> issue_take_i[0], clk_i, rst_ni)
  `MLN_ASSERT(
      take_only_valid,
      (!issue_take_i[0] || issue_uop_o[0].valid) && (!issue_take_i[1] || issue_uop_o[1].valid),
      clk_i, rst_ni)
  `MLN_ASSERT(count_in_range, count_q <= count_t'(BufferDepth), clk_i, rst_ni)
  `MLN_ASSERT(fetch_in_order, fetch_insn_i[1].valid |-> fetch_insn_i[0].valid, clk_i, rst_ni)
  `MLN_ASSERT(pop_only_valid,
              (!fetch_pop_o[0] || fetch_insn_i[0].valid) && (!fetch_pop_o[1] || fetch_pop_o[0]),
              clk_i, rst_ni)
  `MLN_ASSERT(pop_within_room, popped <= room, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Fetch keeps offering an instruction until it is popped or flushed. An E1
  // redirect drops the offer a cycle before our flush arrives.
  logic oldest_waits;
  pc_t  oldest_pc;

  assign oldest_waits = fetch_insn_i[0].valid && !fetch_pop_o[0] && !flush_i;
  assign oldest_pc = fetch_insn_i[0].pc;

  `MLN_ASSERT(fetch_held, oldest_waits |=> flush_i || (fetch_insn_i[0].valid && $stable(oldest_pc)),
              clk_i, rst_ni)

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
