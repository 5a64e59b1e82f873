// Store queue

`include "mln_assert.svh"

// Stores enter at the tail from E3 in program order, are marked at W from the
// retire pointer (committed at once, or tagged with their epoch) and leave
// from the head once the drain has written them into the L1D. A deferred
// store holds its entry with the address or data unknown until its replay
// fills them in. A fail hands back the failed epochs' entries and the unmarked
// ones from the young end; we keep a count of marked entries per epoch, so the
// new tail is plain pointer arithmetic. Loads search the entries older than
// their age mark for the youngest older store to the same 8-byte word.
module mln_lsu_sq #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Store leaving E3
    input  logic                   write_i,
    input  mln_pkg::sq_entry_t     write_entry_i,
    input  logic                   write_virtual_bit_i,
    output logic                   full_o,
    output logic                   empty_o,
    output logic                   urgent_o,
    output mln_pkg::sq_pointer_t   tail_o,
    input  logic                   update_i,
    input  mln_pkg::sq_index_t     update_index_i,
    input  mln_lsu_pkg::sq_update_t update_data_i,
    output logic                   update_addr_known_o,

    // Retire, commit, fail and flush
    input mln_pkg::sq_retire_t  retire_i,
    input logic                 commit_i,
    input mln_pkg::epoch_t      commit_epoch_i,
    input logic                 fail_i,
    input mln_pkg::epoch_mask_t fail_epochs_i,
    input logic                 flush_i,
    input mln_pkg::epoch_mask_t open_epochs_i,

    // Load search
    input  mln_lsu_pkg::word_addr_t  search_word_i,
    input  mln_lsu_pkg::byte_mask_t  search_mask_i,
    input  mln_pkg::sq_pointer_t     search_limit_i,
    input  logic                     bypass_valid_i,
    output mln_lsu_pkg::sq_forward_t search_o,

    output logic [mln_pkg::MaxSqEntries-1:0] entry_valid_o,

    // Store data, held in its own sub-unit
    output logic                                         data_write_o,
    output logic               [$clog2(Cfg.sq_entries)-1:0] data_write_index_o,
    output logic               [$clog2(Cfg.sq_entries)-1:0] data_update_index_o,
    output logic               [$clog2(Cfg.sq_entries)-1:0] data_head_index_o,
    input  mln_lsu_pkg::word_t                           head_data_i,

    // Drain
    output logic               head_valid_o,
    output mln_pkg::sq_entry_t head_o,
    output logic               head_virtual_bit_o,
    input  logic               pop_i,

    // Committed entry behind the head, for fills ahead of the drain
    output mln_pkg::sq_index_t head_index_o,
    input  mln_pkg::sq_index_t ahead_index_i,
    output logic               ahead_valid_o,
    output mln_pkg::sq_entry_t ahead_o,
    output logic               ahead_virtual_bit_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumEntries = Cfg.sq_entries;
  localparam int unsigned PointerWidth = $clog2(NumEntries);
  localparam int unsigned CountWidth = PointerWidth + 1;

  typedef logic [PointerWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  // A pointer carries a lap bit that flips at every wrap
  typedef struct packed {
    logic   lap;
    index_t index;
  } pointer_t;

  localparam index_t LastIndex = index_t'(NumEntries - 1);
  localparam index_t HalfEntries = index_t'(NumEntries / 2);

  function automatic pointer_t next_pointer(pointer_t pointer);
    pointer_t result;
    result = pointer;
    if (pointer.index == LastIndex) begin
      result.index = '0;
      result.lap = !pointer.lap;
    end else begin
      result.index = pointer.index + index_t'(1);
    end
    return result;
  endfunction

  // Pointer moved back by amount entries, amount at most NumEntries
  function automatic pointer_t back_pointer(pointer_t pointer, count_t amount);
    pointer_t result;
    result = pointer;
    if (count_t'(pointer.index) >= amount) begin
      result.index = index_t'(count_t'(pointer.index) - amount);
    end else begin
      result.index = index_t'(count_t'(pointer.index) + count_t'(NumEntries) - amount);
      result.lap = !pointer.lap;
    end
    return result;
  endfunction

  // Entries from first up to but not including last, in queue order
  function automatic logic in_window(pointer_t first, pointer_t last, index_t index);
    if (first.lap == last.lap) begin
      return (index >= first.index) && (index < last.index);
    end
    return (index >= first.index) || (index < last.index);
  endfunction

  function automatic count_t distance(pointer_t first, pointer_t last);
    if (first.lap == last.lap) begin
      return count_t'(last.index) - count_t'(first.index);
    end
    return count_t'(last.index) + count_t'(NumEntries) - count_t'(first.index);
  endfunction

  sq_entry_t [NumEntries-1:0] entry_q;
  logic      [NumEntries-1:0] virtual_bit_q;
  logic      [NumEntries-1:0] lap_q;
  logic      [NumEntries-1:0] marked_q;
  pointer_t                   head_q;
  pointer_t                   retire_q;
  pointer_t                   tail_q;
  count_t    [NumEpochs-1:0]  epoch_count_q;

  logic      [NumEntries-1:0] valid;
  logic      [NumEntries-1:0] committed;
  logic      [NumEntries-1:0] pending;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      valid[i] = entry_q[i].state != SqFree;
      committed[i] = entry_q[i].state == SqCommitted;
      pending[i] = marked_q[i] && (entry_q[i].state == SqSpeculative);
    end
  end

  assign full_o = valid[tail_q.index];
  assign empty_o = !valid[head_q.index];
  assign tail_o = sq_pointer_t'({tail_q.lap, SqIndexWidth'(tail_q.index)});

  // More than half full when the entry half way round from the head is taken
  index_t half_index;
  count_t half_sum;

  assign half_sum = count_t'(head_q.index) + count_t'(HalfEntries);
  assign half_index = (half_sum >= count_t'(NumEntries)) ?
      index_t'(half_sum - count_t'(NumEntries)) : index_t'(half_sum);
  assign urgent_o = valid[half_index];

  assign entry_valid_o = MaxSqEntries'(valid);
  // Whether the entry a replayed store fills in had its address already
  assign update_addr_known_o = entry_q[PointerWidth'(update_index_i)].addr_known;

  // ---------------------------------------------------------------------------
  // Search for the youngest older store
  // ---------------------------------------------------------------------------

  pointer_t                  limit;
  logic     [NumEntries-1:0] older;
  logic     [NumEntries-1:0] match;
  logic     [NumEntries-1:0] unknown;
  logic                      match_this_lap_found;
  index_t                    match_this_lap;
  index_t                    match_last_lap;
  index_t                    found_index;
  logic                      bypass_overlap;
  byte_mask_t                found_mask;

  assign limit.lap = search_limit_i[SqIndexWidth];
  assign limit.index = index_t'(search_limit_i[SqIndexWidth-1:0]);

  always_comb begin
    match_this_lap_found = 1'b0;
    match_this_lap = '0;
    match_last_lap = '0;
    for (int i = 0; i < NumEntries; i++) begin
      older[i] = valid[i] && ((lap_q[i] == limit.lap) ? (index_t'(i) < limit.index) :
          (index_t'(i) >= limit.index));
      unknown[i] = older[i] && !entry_q[i].addr_known;
      match[i] = older[i] && entry_q[i].addr_known &&
          (entry_q[i].paddr[PaWidth-1:WordOffsetWidth] == search_word_i) &&
          (|(entry_q[i].byte_mask & search_mask_i));
      if (match[i] && (lap_q[i] != limit.lap)) begin
        match_last_lap = index_t'(i);
      end
      if (match[i] && (lap_q[i] == limit.lap)) begin
        match_this_lap_found = 1'b1;
        match_this_lap = index_t'(i);
      end
    end
  end

  assign found_index = match_this_lap_found ? match_this_lap : match_last_lap;
  assign found_mask = entry_q[found_index].byte_mask;
  assign bypass_overlap = bypass_valid_i && write_entry_i.addr_known &&
      (write_entry_i.paddr[PaWidth-1:WordOffsetWidth] == search_word_i) &&
      (|(write_entry_i.byte_mask & search_mask_i));

  always_comb begin
    search_o = '0;
    search_o.unknown_older = (|unknown) || (bypass_valid_i && !write_entry_i.addr_known);
    if (bypass_overlap) begin
      search_o.overlap = 1'b1;
      search_o.covered = (write_entry_i.byte_mask & search_mask_i) == search_mask_i;
      search_o.data_known = write_entry_i.data_known;
      search_o.committed = 1'b0;
      search_o.index = sq_index_t'(tail_q.index);
    end else if (|match) begin
      search_o.overlap = 1'b1;
      search_o.covered = (found_mask & search_mask_i) == search_mask_i;
      search_o.data_known = entry_q[found_index].data_known;
      search_o.committed = committed[found_index];
      search_o.index = sq_index_t'(found_index);
    end
  end

  // Store data lives in mln_lsu_sq_data, which takes the same writes. The
  // data field of entry_q is never written, so synthesis drops its flops.
  assign data_write_o = write_i && !fail_i && !flush_i;
  assign data_write_index_o = tail_q.index;
  assign data_update_index_o = PointerWidth'(update_index_i);
  assign data_head_index_o = head_q.index;

  logic unused_update_data;

  assign unused_update_data = ^update_data_i.data;

  // Drain port
  assign head_valid_o = committed[head_q.index];
  always_comb begin
    head_o = entry_q[head_q.index];
    head_o.data = head_data_i;
  end
  assign head_virtual_bit_o = virtual_bit_q[head_q.index];

  assign head_index_o = sq_index_t'(head_q.index);
  assign ahead_valid_o = committed[PointerWidth'(ahead_index_i)];
  assign ahead_o = entry_q[PointerWidth'(ahead_index_i)];
  assign ahead_virtual_bit_o = virtual_bit_q[PointerWidth'(ahead_index_i)];

  // ---------------------------------------------------------------------------
  // Marking, commit and release
  // ---------------------------------------------------------------------------

  logic                     do_retire;
  logic                     retire_commits;
  pointer_t                 retire_next;
  count_t   [NumEpochs-1:0] count_retired;
  count_t                   released_marked;
  pointer_t                 release_tail;

  // A store of an epoch that commits in this very cycle is committed at once
  assign do_retire = retire_i.valid && (retire_q != tail_q);
  assign retire_commits = !retire_i.speculative || (commit_i && (retire_i.epoch == commit_epoch_i));
  assign retire_next = do_retire ? next_pointer(retire_q) : retire_q;

  always_comb begin
    count_retired = epoch_count_q;
    if (do_retire && !retire_commits) begin
      count_retired[retire_i.epoch] = epoch_count_q[retire_i.epoch] + count_t'(1);
    end
    released_marked = '0;
    for (int e = 0; e < NumEpochs; e++) begin
      if (fail_epochs_i[e]) begin
        released_marked = released_marked + count_retired[e];
      end
    end
  end

  assign release_tail = back_pointer(retire_next, released_marked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      retire_q <= '0;
      tail_q <= '0;
      virtual_bit_q <= '0;
      lap_q <= '0;
      marked_q <= '0;
      epoch_count_q <= '0;
      for (int i = 0; i < NumEntries; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      // Drain
      if (pop_i) begin
        entry_q[head_q.index].state <= SqFree;
        marked_q[head_q.index] <= 1'b0;
        head_q <= next_pointer(head_q);
      end

      // Replay fills in a deferred entry
      if (update_i) begin
        entry_q[PointerWidth'(update_index_i)].paddr <= update_data_i.paddr;
        entry_q[PointerWidth'(update_index_i)].byte_mask <= update_data_i.byte_mask;
        entry_q[PointerWidth'(update_index_i)].addr_known <= 1'b1;
        entry_q[PointerWidth'(update_index_i)].data_known <= 1'b1;
        virtual_bit_q[PointerWidth'(update_index_i)] <= update_data_i.virtual_bit;
      end

      // Mark at W
      epoch_count_q <= count_retired;
      if (do_retire) begin
        marked_q[retire_q.index] <= 1'b1;
        entry_q[retire_q.index].epoch <= retire_i.epoch;
        if (retire_commits) begin
          entry_q[retire_q.index].state <= SqCommitted;
        end
      end
      retire_q <= retire_next;

      // Commit of an epoch
      if (commit_i) begin
        for (int i = 0; i < NumEntries; i++) begin
          if (pending[i] && (entry_q[i].epoch == commit_epoch_i)) begin
            entry_q[i].state <= SqCommitted;
          end
        end
        epoch_count_q[commit_epoch_i] <= '0;
      end

      // Release from the young end
      if (fail_i) begin
        for (int i = 0; i < NumEntries; i++) begin
          if ((valid[i] && !marked_q[i] && !(do_retire && (index_t'(i) == retire_q.index) &&
              !fail_epochs_i[retire_i.epoch])) ||
              (pending[i] && fail_epochs_i[entry_q[i].epoch])) begin
            entry_q[i].state <= SqFree;
            marked_q[i] <= 1'b0;
          end
        end
        for (int e = 0; e < NumEpochs; e++) begin
          if (fail_epochs_i[e]) begin
            epoch_count_q[e] <= '0;
          end
        end
        tail_q <= release_tail;
        retire_q <= release_tail;
      end else if (flush_i) begin
        for (int i = 0; i < NumEntries; i++) begin
          if (valid[i] && !marked_q[i] && !(do_retire && (index_t'(i) == retire_q.index))) begin
            entry_q[i].state <= SqFree;
          end
        end
        tail_q <= retire_next;
      end else if (write_i) begin
        entry_q[tail_q.index] <= write_entry_i;
        entry_q[tail_q.index].data <= '0;
        virtual_bit_q[tail_q.index] <= write_virtual_bit_i;
        lap_q[tail_q.index] <= tail_q.lap;
        marked_q[tail_q.index] <= 1'b0;
        tail_q <= next_pointer(tail_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic   [NumEntries-1:0] live_window;
  logic   [NumEntries-1:0] marked_window;
  logic   [NumEntries-1:0] committed_gap;
  count_t                  pending_total;
  count_t                  counted_total;
  epoch_mask_t             marked_epochs;

  always_comb begin
    pending_total = '0;
    counted_total = '0;
    marked_epochs = '0;
    for (int i = 0; i < NumEntries; i++) begin
      live_window[i] = in_window(head_q, tail_q, index_t'(i));
      marked_window[i] = in_window(head_q, retire_q, index_t'(i));
      committed_gap[i] = committed[i] && (index_t'(i) != head_q.index) &&
          !committed[(i == 0) ? LastIndex : index_t'(i - 1)];
      pending_total = pending_total + count_t'(pending[i]);
      if (pending[i]) begin
        marked_epochs[entry_q[i].epoch] = 1'b1;
      end
    end
    for (int e = 0; e < NumEpochs; e++) begin
      counted_total = counted_total + epoch_count_q[e];
    end
  end

  `MLN_ASSERT(write_needs_room, write_i |-> !full_o, clk_i, rst_ni)
  `MLN_ASSERT(write_not_with_release, !(write_i && (flush_i || fail_i)), clk_i, rst_ni)
  `MLN_ASSERT(write_is_speculative, write_i |-> (write_entry_i.state == SqSpeculative), clk_i,
              rst_ni)
  `MLN_ASSERT(update_live_entry, update_i |-> (valid[PointerWidth'(update_index_i)] &&
              (entry_q[PointerWidth'(update_index_i)].state == SqSpeculative)), clk_i, rst_ni)
  `MLN_ASSERT(update_index_in_range, update_i |-> (32'(update_index_i) < NumEntries), clk_i,
              rst_ni)
  `MLN_ASSERT(ahead_index_in_range, 32'(ahead_index_i) < NumEntries, clk_i, rst_ni)
  `MLN_ASSERT(pop_needs_committed_head, pop_i |-> head_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(drained_entry_is_known,
              pop_i |-> (head_o.addr_known && head_o.data_known && marked_q[head_q.index]), clk_i,
              rst_ni)
  `MLN_ASSERT(entries_contiguous, valid == live_window, clk_i, rst_ni)
  `MLN_ASSERT(marked_entries_oldest, marked_q == marked_window, clk_i, rst_ni)
  `MLN_ASSERT(tail_behind_head, distance(head_q, tail_q) <= count_t'(NumEntries), clk_i, rst_ni)
  `MLN_ASSERT(retire_inside_queue, distance(head_q, retire_q) <= distance(head_q, tail_q), clk_i,
              rst_ni)
  `MLN_ASSERT(epoch_counts_match, pending_total == counted_total, clk_i, rst_ni)
  `MLN_ASSERT(marked_epochs_open, !(commit_i || fail_i) |-> (marked_epochs & ~open_epochs_i) == '0,
              clk_i, rst_ni)
  `MLN_ASSERT(committed_entries_oldest, committed_gap == '0, clk_i, rst_ni)
  `MLN_ASSERT(
      index_in_range,
      (32'(head_q.index) < NumEntries) && (32'(tail_q.index) < NumEntries) && (32'(retire_q.index) < NumEntries),
      clk_i, rst_ni)

endmodule
