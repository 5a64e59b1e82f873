// Fetch queue and instruction aligner

`include "mln_assert.svh"

// F2 writes whole 16-byte blocks, each with its first and last valid halfword,
// into a shifting queue whose head always sits in entry 0. The aligner cuts
// the two oldest instructions out of the first two blocks, so a 32-bit
// instruction may straddle into the next block. A second instruction that
// would need a third block is held back to the next cycle.
module mln_fetch_queue #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    // Block from F2
    input logic                        write_i,
    input mln_fetch_pkg::fetch_block_t write_block_i,

    output logic [CountWidth-1:0] count_o,

    // Decode side
    output mln_pkg::fetch_insn_t [1:0] fetch_insn_o,
    input  logic                 [1:0] fetch_pop_i
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [HalfwordIndexWidth:0] position_t;

  fetch_block_t    [Depth-1:0] entry_q;
  count_t                      count_q;
  halfword_index_t             head_position_q;
  logic                        head_fresh_q;

  fetch_block_t                block0;
  fetch_block_t                block1;
  logic                        block0_valid;
  logic                        block1_valid;

  assign block0 = entry_q[0];
  assign block1 = entry_q[1];
  assign block0_valid = count_q != '0;
  assign block1_valid = count_q > count_t'(1);

  function automatic logic [15:0] halfword(block_data_t data, halfword_index_t position);
    return data[16*position+:16];
  endfunction

  function automatic bp_pred_t pred_at(block_pred_t block, halfword_index_t position);
    bp_pred_t       pred;
    granule_index_t granule;
    granule = position[HalfwordIndexWidth-1:HalfwordIndexWidth-GranuleIndexWidth];
    pred.taken = block.taken && (block.taken_position == position);
    pred.target = pred.taken ? block.target : '0;
    pred.btb_hit = block.btb_hit[position];
    pred.kind = block.kind[position];
    pred.choice_taken = block.choice_taken[granule];
    pred.direction_taken = block.direction_taken[granule];
    pred.low_confidence = !block.btb_hit[position] ||
        ((block.kind[position] == BtbBranch) && block.weak_counter[granule]);
    pred.history = block.history;
    pred.ras_pointer = block.ras_pointer;
    return pred;
  endfunction

  // Slot 0: always at the head of block 0
  halfword_index_t        position0;
  logic            [15:0] low0;
  logic            [15:0] high0;
  logic                   low_fault0;
  logic                   high_fault0;
  logic                   wide0;
  logic                   straddle0;
  position_t              after0;

  // Slot 1: after slot 0, in block 0 or block 1
  logic                   in_block1;
  fetch_block_t           slot1_block;
  logic                   slot1_present;
  halfword_index_t        position1;
  logic            [15:0] low1;
  logic            [15:0] high1;
  logic                   low_fault1;
  logic                   high_fault1;
  logic                   wide1;
  logic                   straddle1;
  position_t              after1;

  always_comb begin
    position0 = head_fresh_q ? block0.first : head_position_q;
    low0 = halfword(block0.data, position0);
    low_fault0 = block0.fault[position0];
    wide0 = (low0[1:0] == 2'b11) && !low_fault0;
    straddle0 = wide0 && (position0 == block0.last);
    high0 = straddle0 ? halfword(block1.data, '0) : halfword(block0.data, position0 + 1'b1);
    high_fault0 = straddle0 ? block1.fault[0] : block0.fault[position0+1'b1];
    after0 = position_t'(position0) + (wide0 ? position_t'(2) : position_t'(1));

    // A straddle from block 0 has used halfword 0 of block 1
    slot1_present = 1'b1;
    if (straddle0) begin
      in_block1 = 1'b1;
      position1 = halfword_index_t'(1);
      slot1_present = block1.last != '0;
    end else if (after0 <= position_t'(block0.last)) begin
      in_block1 = 1'b0;
      position1 = after0[HalfwordIndexWidth-1:0];
    end else begin
      in_block1 = 1'b1;
      position1 = block1.first;
    end
    slot1_block = in_block1 ? block1 : block0;
    slot1_present = slot1_present && (in_block1 ? block1_valid : block0_valid);

    low1 = halfword(slot1_block.data, position1);
    low_fault1 = slot1_block.fault[position1];
    wide1 = (low1[1:0] == 2'b11) && !low_fault1;
    straddle1 = wide1 && (position1 == slot1_block.last);
    high1 = straddle1 ? halfword(block1.data, '0) : halfword(slot1_block.data, position1 + 1'b1);
    high_fault1 = straddle1 ? block1.fault[0] : slot1_block.fault[position1+1'b1];
    after1 = position_t'(position1) + (wide1 ? position_t'(2) : position_t'(1));
  end

  // Instruction records
  always_comb begin
    fetch_insn_o = '0;

    fetch_insn_o[0].valid = block0_valid && (!straddle0 || block1_valid);
    fetch_insn_o[0].pc = {block0.pc, position0, 1'b0};
    fetch_insn_o[0].compressed = !wide0;
    fetch_insn_o[0].insn = wide0 ? {high0, low0} : {16'h0000, low0};
    fetch_insn_o[0].pred = pred_at(block0.pred, position0);
    if (low_fault0) begin
      fetch_insn_o[0].insn = '0;
      fetch_insn_o[0].exception.valid = 1'b1;
      fetch_insn_o[0].exception.cause = block0.cause;
      fetch_insn_o[0].exception.tval = fetch_insn_o[0].pc;
    end else if (wide0 && high_fault0) begin
      fetch_insn_o[0].insn = '0;
      fetch_insn_o[0].exception.valid = 1'b1;
      fetch_insn_o[0].exception.cause = straddle0 ? block1.cause : block0.cause;
      fetch_insn_o[0].exception.tval = straddle0 ? {block1.pc, BlockOffsetWidth'(0)} :
          {block0.pc, position0 + 1'b1, 1'b0};
    end
    if (block0.trigger[position0]) begin
      fetch_insn_o[0].exception.valid = 1'b1;
      fetch_insn_o[0].exception.cause = block0.trigger_debug[position0] ? ExcTriggerDebug :
          ExcBreakpoint;
      fetch_insn_o[0].exception.tval = fetch_insn_o[0].pc;
    end

    fetch_insn_o[1].valid = fetch_insn_o[0].valid && !fetch_insn_o[0].exception.valid &&
        slot1_present && (!straddle1 || (!in_block1 && block1_valid));
    fetch_insn_o[1].pc = {slot1_block.pc, position1, 1'b0};
    fetch_insn_o[1].compressed = !wide1;
    fetch_insn_o[1].insn = wide1 ? {high1, low1} : {16'h0000, low1};
    fetch_insn_o[1].pred = pred_at(slot1_block.pred, position1);
    if (low_fault1) begin
      fetch_insn_o[1].insn = '0;
      fetch_insn_o[1].exception.valid = 1'b1;
      fetch_insn_o[1].exception.cause = slot1_block.cause;
      fetch_insn_o[1].exception.tval = fetch_insn_o[1].pc;
    end else if (wide1 && high_fault1) begin
      fetch_insn_o[1].insn = '0;
      fetch_insn_o[1].exception.valid = 1'b1;
      fetch_insn_o[1].exception.cause = straddle1 ? block1.cause : slot1_block.cause;
      fetch_insn_o[1].exception.tval = straddle1 ? {block1.pc, BlockOffsetWidth'(0)} :
          {slot1_block.pc, position1 + 1'b1, 1'b0};
    end
    if (slot1_block.trigger[position1]) begin
      fetch_insn_o[1].exception.valid = 1'b1;
      fetch_insn_o[1].exception.cause = slot1_block.trigger_debug[position1] ? ExcTriggerDebug :
          ExcBreakpoint;
      fetch_insn_o[1].exception.tval = fetch_insn_o[1].pc;
    end
  end

  // Head after the pops: blocks to drop and the new position in the new
  // block 0, or its first halfword when the head moves to a fresh block
  logic            [1:0] blocks_popped;
  halfword_index_t       next_position;
  logic                  next_fresh;

  always_comb begin
    blocks_popped = 2'd0;
    next_position = position0;
    next_fresh = head_fresh_q;

    if (fetch_pop_i[1]) begin
      next_fresh = 1'b0;
      if (straddle1) begin
        // Slot 1 ran from block 0 into block 1
        blocks_popped = 2'd1;
        next_position = halfword_index_t'(1);
        if (block1.last == '0) begin
          blocks_popped = 2'd2;
          next_fresh = 1'b1;
        end
      end else if (after1 <= position_t'(slot1_block.last)) begin
        blocks_popped = in_block1 ? 2'd1 : 2'd0;
        next_position = after1[HalfwordIndexWidth-1:0];
      end else begin
        blocks_popped = in_block1 ? 2'd2 : 2'd1;
        next_fresh = 1'b1;
      end
    end else if (fetch_pop_i[0]) begin
      next_fresh = 1'b0;
      if (straddle0) begin
        blocks_popped = 2'd1;
        next_position = halfword_index_t'(1);
        if (block1.last == '0) begin
          blocks_popped = 2'd2;
          next_fresh = 1'b1;
        end
      end else if (after0 <= position_t'(block0.last)) begin
        next_position = after0[HalfwordIndexWidth-1:0];
      end else begin
        blocks_popped = 2'd1;
        next_fresh = 1'b1;
      end
    end
  end

  // Nothing follows a fetch fault, so taking it empties the queue. An
  // execute trigger is no fetch fault: fetch goes on behind it.
  logic   fault0;
  logic   fault1;
  logic   fault_taken;
  count_t remaining;

  assign fault0 = low_fault0 || (wide0 && high_fault0);
  assign fault1 = low_fault1 || (wide1 && high_fault1);
  assign fault_taken = (fetch_pop_i[0] && fault0) || (fetch_pop_i[1] && fault1);
  assign remaining = fault_taken ? '0 : count_q - count_t'(blocks_popped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      head_position_q <= '0;
      head_fresh_q    <= 1'b1;
    end else if (flush_i) begin
      count_q         <= '0;
      head_position_q <= '0;
      head_fresh_q    <= 1'b1;
    end else begin
      count_q         <= remaining + count_t'(write_i);
      head_position_q <= next_position;
      head_fresh_q    <= next_fresh;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Depth; index++) begin
      if (!fault_taken && (32'(index) + 32'(blocks_popped) < 32'(count_q))) begin
        entry_q[index] <= entry_q[index+32'(blocks_popped)];
      end else if (write_i && (32'(index) == 32'(remaining))) begin
        entry_q[index] <= write_block_i;
      end
    end
  end

  assign count_o = count_q;

  // Slot 1 only starts a block at its first halfword through block 1
  logic unused_slot1_first;

  assign unused_slot1_first = ^slot1_block.first;

  // Invariants
  `MLN_ASSERT(pop_valid_insn, fetch_pop_i[0] |-> fetch_insn_o[0].valid, clk_i, rst_ni)
  `MLN_ASSERT(pop_in_order, fetch_pop_i[1] |-> fetch_pop_i[0] && fetch_insn_o[1].valid, clk_i,
              rst_ni)
  `MLN_ASSERT(slot1_needs_slot0, fetch_insn_o[1].valid |-> fetch_insn_o[0].valid, clk_i, rst_ni)
  `MLN_ASSERT(no_overflow, write_i |-> (remaining < count_t'(Depth)), clk_i, rst_ni)
  `MLN_ASSERT(no_write_on_flush, flush_i |-> !write_i, clk_i, rst_ni)
  `MLN_ASSERT(pop_within_queue, count_t'(blocks_popped) <= count_q, clk_i, rst_ni)
  `MLN_ASSERT(fault_is_last, fault_taken |-> !write_i, clk_i, rst_ni)
  `MLN_ASSERT(
      head_in_block,
      block0_valid && !head_fresh_q |-> (head_position_q >= block0.first) && (head_position_q <= block0.last),
      clk_i, rst_ni)
  `MLN_ASSERT(
      straddle_continues,
      block0_valid && block1_valid && (block0.last == 3'd7) && straddle0 |-> (block1.first == '0),
      clk_i, rst_ni)

endmodule
