// Store queue

`include "mln_assert.svh"

// Stores enter at the tail from E3 in program order, turn committed at W from
// the commit pointer and leave from the head once the drain has written them
// into the L1D. A flush hands the uncommitted entries back from the young end.
// Loads search every entry for the youngest older store to the same 8-byte
// word; the store now leaving E3 is not in the queue yet, so it is compared
// alongside and sits at the tail.
module mln_lsu_sq #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Store leaving E3
    input  logic               write_i,
    input  mln_pkg::sq_entry_t write_entry_i,
    input  logic               write_virtual_bit_i,
    output logic               full_o,
    output logic               empty_o,
    output logic               urgent_o,

    // Retire and flush
    input logic commit_i,
    input logic flush_i,

    // Load search
    input  mln_lsu_pkg::word_addr_t  search_word_i,
    input  mln_lsu_pkg::byte_mask_t  search_mask_i,
    input  logic                     bypass_valid_i,
    input  mln_lsu_pkg::word_addr_t  bypass_word_i,
    input  mln_lsu_pkg::byte_mask_t  bypass_mask_i,
    output mln_lsu_pkg::sq_forward_t search_o,

    // Forwarded data of the entry found last cycle
    input  mln_pkg::sq_index_t                             forward_index_i,
    output mln_lsu_pkg::word_t                             forward_data_o,
    output logic               [mln_pkg::MaxSqEntries-1:0] entry_valid_o,

    // Drain
    output logic               head_valid_o,
    output mln_pkg::sq_entry_t head_o,
    output logic               head_virtual_bit_o,
    input  logic               pop_i
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumEntries = Cfg.sq_entries;
  localparam int unsigned PointerWidth = $clog2(NumEntries);

  typedef logic [PointerWidth-1:0] pointer_t;

  localparam pointer_t LastIndex = pointer_t'(NumEntries - 1);
  localparam pointer_t HalfEntries = pointer_t'(NumEntries / 2);

  function automatic pointer_t next_index(pointer_t index);
    return (index == LastIndex) ? '0 : index + pointer_t'(1);
  endfunction

  sq_entry_t [NumEntries-1:0] entry_q;
  logic      [NumEntries-1:0] virtual_bit_q;
  pointer_t                   head_q;
  pointer_t                   commit_q;
  pointer_t                   tail_q;

  logic      [NumEntries-1:0] valid;
  logic      [NumEntries-1:0] speculative;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      valid[i] = entry_q[i].state != SqFree;
      speculative[i] = entry_q[i].state == SqSpeculative;
    end
  end

  assign full_o  = valid[tail_q];
  assign empty_o = !valid[head_q];

  // More than half full when the entry half way round from the head is taken
  pointer_t half_index;
  logic [PointerWidth:0] half_sum;

  assign half_sum = {1'b0, head_q} + {1'b0, HalfEntries};
  assign half_index = (half_sum >= (PointerWidth + 1)'(NumEntries)) ?
      pointer_t'(half_sum - (PointerWidth + 1)'(NumEntries)) : pointer_t'(half_sum);
  assign urgent_o = valid[half_index];

  assign entry_valid_o = MaxSqEntries'(valid);

  // Search for the youngest older store
  logic     [NumEntries-1:0] match;
  logic     [NumEntries-1:0] below_tail;
  logic                      match_young_found;
  pointer_t                  match_young;
  pointer_t                  match_any;
  pointer_t                  found_index;
  logic                      bypass_overlap;

  always_comb begin
    match_young_found = 1'b0;
    match_young = '0;
    match_any = '0;
    for (int i = 0; i < NumEntries; i++) begin
      match[i] = valid[i] && (entry_q[i].paddr[PaWidth-1:WordOffsetWidth] == search_word_i) &&
          (|(entry_q[i].byte_mask & search_mask_i));
      below_tail[i] = pointer_t'(i) < tail_q;
      if (match[i]) begin
        match_any = pointer_t'(i);
      end
      if (match[i] && below_tail[i]) begin
        match_young_found = 1'b1;
        match_young = pointer_t'(i);
      end
    end
  end

  assign bypass_overlap = bypass_valid_i && (bypass_word_i == search_word_i) &&
      (|(bypass_mask_i & search_mask_i));
  assign found_index = match_young_found ? match_young : match_any;

  always_comb begin
    search_o = '0;
    if (bypass_overlap) begin
      search_o.overlap = 1'b1;
      search_o.covered = (bypass_mask_i & search_mask_i) == search_mask_i;
      search_o.index   = sq_index_t'(tail_q);
    end else if (|match) begin
      search_o.overlap = 1'b1;
      search_o.covered = (entry_q[found_index].byte_mask & search_mask_i) == search_mask_i;
      search_o.index   = sq_index_t'(found_index);
    end
  end

  always_comb begin
    forward_data_o = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (forward_index_i == sq_index_t'(i)) begin
        forward_data_o = entry_q[i].data;
      end
    end
  end

  // Drain port
  assign head_valid_o = entry_q[head_q].state == SqCommitted;
  assign head_o = entry_q[head_q];
  assign head_virtual_bit_o = virtual_bit_q[head_q];

  // Pointers and entries
  logic do_commit;

  assign do_commit = commit_i && speculative[commit_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      commit_q <= '0;
      tail_q <= '0;
      virtual_bit_q <= '0;
      for (int i = 0; i < NumEntries; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      if (pop_i) begin
        entry_q[head_q].state <= SqFree;
        head_q <= next_index(head_q);
      end

      if (do_commit) begin
        entry_q[commit_q].state <= SqCommitted;
        commit_q <= next_index(commit_q);
      end

      if (flush_i) begin
        for (int i = 0; i < NumEntries; i++) begin
          if (speculative[i] && !(do_commit && (pointer_t'(i) == commit_q))) begin
            entry_q[i].state <= SqFree;
          end
        end
        tail_q <= do_commit ? next_index(commit_q) : commit_q;
      end else if (write_i) begin
        entry_q[tail_q] <= write_entry_i;
        virtual_bit_q[tail_q] <= write_virtual_bit_i;
        tail_q <= next_index(tail_q);
      end
    end
  end

  // Assertions
  `MLN_ASSERT(write_needs_room, write_i |-> !full_o, clk_i, rst_ni)
  `MLN_ASSERT(write_not_with_flush, !(write_i && flush_i), clk_i, rst_ni)
  `MLN_ASSERT(write_is_speculative, write_i |-> (write_entry_i.state == SqSpeculative), clk_i,
              rst_ni)
  `MLN_ASSERT(pop_needs_committed_head, pop_i |-> head_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(head_is_oldest, !valid[head_q] |-> (valid == '0), clk_i, rst_ni)
  `MLN_ASSERT(committed_never_after_speculative,
              (valid[commit_q] && !speculative[commit_q]) |-> (speculative == '0), clk_i, rst_ni)
  `MLN_ASSERT(
      index_in_range,
      (32'(head_q) < NumEntries) && (32'(tail_q) < NumEntries) && (32'(commit_q) < NumEntries),
      clk_i, rst_ni)

endmodule
