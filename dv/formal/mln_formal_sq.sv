// Store-queue release harness with four entries and two epochs

`include "mln_assert.svh"

module mln_formal_sq (
    input logic clk_i,
    input logic rst_ni,

    // Free choices, made legal below
    input logic       write_req_i,
    input logic       write_known_i,
    input logic       retire_req_i,
    input logic       take_req_i,
    input logic       commit_req_i,
    input logic       fail_req_i,
    input logic       fail_young_req_i,
    input logic       flush_req_i,
    input logic       update_req_i,
    input logic [1:0] update_pick_i,
    input logic       drain_ready_i
);

  import mln_pkg::*;

  localparam cfg_t Cfg = '{
      has_simultaneous: 1'b1,
      num_checkpoints: 2,
      dq_entries: 4,
      sq_entries: 4,
      num_mshrs: 2,
      l1d_sets: 128,
      l1i_sets: 128
  };

  localparam int unsigned Entries = 4;
  localparam int unsigned DrainStallLimit = 2;
  localparam int unsigned DrainBound = 4;

  typedef logic [7:0] store_id_t;
  typedef logic [1:0] slot_t;
  typedef logic [2:0] count_t;

  // Reference store queue, oldest first from head_q
  store_id_t [Entries-1:0] id_q;
  logic      [Entries-1:0] marked_q;
  logic      [Entries-1:0] committed_q;
  epoch_t    [Entries-1:0] epoch_q;
  logic      [Entries-1:0] known_q;
  sq_index_t [Entries-1:0] index_q;
  slot_t                   head_q;
  count_t                  count_q;
  store_id_t               next_id_q;

  // Reference epochs
  logic   [NumEpochs-1:0] open_q;
  epoch_t                 oldest_q;

  // Store queue under test
  logic                                  full;
  logic                                  empty;
  logic                                  urgent;
  sq_pointer_t                           tail;
  logic                                  update_addr_known;
  mln_lsu_pkg::sq_forward_t              search;
  logic               [MaxSqEntries-1:0] entry_valid;
  logic                                  head_valid;
  sq_entry_t                             head;
  logic                                  head_virtual_bit;

  // Store data sub-unit
  logic                                  data_write;
  logic               [$clog2(Entries)-1:0] data_write_index;
  logic               [$clog2(Entries)-1:0] data_update_index;
  logic               [$clog2(Entries)-1:0] data_head_index;
  mln_lsu_pkg::word_t                    head_data;
  mln_lsu_pkg::word_t                    forward_data;

  logic                                  write;
  sq_entry_t                             write_entry;
  logic                                  update;
  sq_index_t                             update_index;
  mln_lsu_pkg::sq_update_t               update_data;
  sq_retire_t                            retire;
  logic                                  commit;
  epoch_t                                commit_epoch;
  logic                                  fail;
  epoch_mask_t                           fail_epochs;
  logic                                  flush;
  logic                                  pop;

  mln_lsu_sq #(
      .Cfg(Cfg)
  ) u_sq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (write),
      .write_entry_i      (write_entry),
      .write_virtual_bit_i(1'b0),
      .full_o             (full),
      .empty_o            (empty),
      .urgent_o           (urgent),
      .tail_o             (tail),
      .update_i           (update),
      .update_index_i     (update_index),
      .update_data_i      (update_data),
      .update_addr_known_o(update_addr_known),
      .retire_i           (retire),
      .commit_i           (commit),
      .commit_epoch_i     (commit_epoch),
      .fail_i             (fail),
      .fail_epochs_i      (fail_epochs),
      .flush_i            (flush),
      .open_epochs_i      (open_q),
      .search_word_i      ('0),
      .search_mask_i      ('0),
      .search_limit_i     ('0),
      .bypass_valid_i     (1'b0),
      .search_o           (search),
      .entry_valid_o      (entry_valid),
      .data_write_o       (data_write),
      .data_write_index_o (data_write_index),
      .data_update_index_o(data_update_index),
      .data_head_index_o  (data_head_index),
      .head_data_i        (head_data),
      .head_valid_o       (head_valid),
      .head_o             (head),
      .head_virtual_bit_o (head_virtual_bit),
      .pop_i              (pop),
      .head_index_o       (),
      .ahead_index_i      ('0),
      .ahead_valid_o      (),
      .ahead_o            (),
      .ahead_virtual_bit_o()
  );

  mln_lsu_sq_data #(
      .Cfg(Cfg)
  ) u_sq_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (data_write),
      .write_index_i  (data_write_index),
      .write_data_i   (write_entry.data),
      .update_i       (update),
      .update_index_i (data_update_index),
      .update_data_i  (update_data.data),
      .forward_index_i('0),
      .forward_data_o (forward_data),
      .head_index_i   (data_head_index),
      .head_data_o    (head_data)
  );

  // Reference queue views
  function automatic slot_t slot_at(count_t position);
    return slot_t'(head_q + slot_t'(position));
  endfunction

  count_t marked_count;
  count_t survivor_count;
  logic   oldest_known;
  logic   unmarked_known;
  logic   speculating;
  logic   two_open;
  epoch_t current_epoch;

  always_comb begin
    marked_count = '0;
    oldest_known = 1'b1;
    unmarked_known = 1'b1;
    for (int position = 0; position < Entries; position++) begin
      if (count_t'(position) < count_q) begin
        if (marked_q[slot_at(count_t'(position))]) begin
          marked_count = count_t'(position + 1);
        end
        if (marked_q[slot_at(count_t'(position))] && !committed_q[slot_at(count_t'(position))] &&
            epoch_q[slot_at(count_t'(position))] == oldest_q &&
            !known_q[slot_at(count_t'(position))]) begin
          oldest_known = 1'b0;
        end
        if (!marked_q[slot_at(count_t'(position))] && !known_q[slot_at(count_t'(position))]) begin
          unmarked_known = 1'b0;
        end
      end
    end
  end

  assign speculating = |open_q;
  assign two_open = &open_q;
  assign current_epoch = two_open ? ~oldest_q : oldest_q;

  // Legal traffic
  logic [1:0] drain_stall_q;
  logic       take;
  logic       fail_young;
  logic       write_known;
  slot_t      update_slot;

  assign fail = fail_req_i && speculating;
  assign fail_young = fail_young_req_i && two_open;
  assign fail_epochs = fail_young ? epoch_mask_t'(1) << current_epoch : epoch_mask_t'(open_q);
  // An unknown store still in flight would defer, which holds the commit of the last epoch
  assign commit = commit_req_i && speculating && oldest_known && (two_open || (unmarked_known && (write_known || !write_req_i))) && !fail;
  assign commit_epoch = oldest_q;
  assign flush = flush_req_i && !speculating && !fail;
  assign take = take_req_i && !two_open && !fail && !commit;

  assign write_known = write_known_i || !speculating;
  assign write = write_req_i && count_q < count_t'(Entries) && !fail && !flush;
  always_comb begin
    write_entry = '0;
    write_entry.state = SqSpeculative;
    write_entry.addr_known = write_known;
    write_entry.data_known = write_known;
    write_entry.paddr = MainMemoryBase | paddr_t'({next_id_q, 3'b000});
    write_entry.byte_mask = 8'hFF;
    write_entry.data = xlen_t'(next_id_q);
  end

  assign retire.valid = retire_req_i && marked_count < count_q && !fail && !flush;
  assign retire.speculative = speculating;
  assign retire.epoch = current_epoch;

  assign update_slot = slot_at(count_t'(update_pick_i));
  assign update = update_req_i && count_t'(update_pick_i) < count_q && marked_q[update_slot] &&
      !committed_q[update_slot] && !known_q[update_slot] && !fail && !commit && !flush;
  assign update_index = index_q[update_slot];
  always_comb begin
    update_data = '0;
    update_data.paddr = MainMemoryBase | paddr_t'({id_q[update_slot], 3'b000});
    update_data.byte_mask = 8'hFF;
    update_data.data = mln_lsu_pkg::word_t'(id_q[update_slot]);
  end

  assign pop = head_valid && (drain_ready_i || drain_stall_q == 2'(DrainStallLimit));

  // Entries left by a fail or flush: a prefix of the queue
  always_comb begin
    survivor_count = '0;
    for (int position = 0; position < Entries; position++) begin
      if (count_t'(position) < count_q && count_t'(position) == survivor_count) begin
        if (committed_q[slot_at(count_t'(position))] ||
            (marked_q[slot_at(count_t'(position))] && !fail) ||
            (marked_q[slot_at(count_t'(position))] &&
             !fail_epochs[epoch_q[slot_at(count_t'(position))]])) begin
          survivor_count = count_t'(position + 1);
        end
      end
    end
  end

  // Reference update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_q <= '0;
      marked_q <= '0;
      committed_q <= '0;
      epoch_q <= '0;
      known_q <= '0;
      index_q <= '0;
      head_q <= '0;
      count_q <= '0;
      next_id_q <= '0;
      open_q <= '0;
      oldest_q <= '0;
      drain_stall_q <= '0;
    end else begin
      automatic slot_t  new_head = head_q;
      automatic count_t new_count = count_q;

      drain_stall_q <= (head_valid && !pop) ? drain_stall_q + 2'd1 : 2'd0;

      // Mark at W, then commit, so that a store marked in a commit cycle is committed
      if (retire.valid) begin
        marked_q[slot_at(marked_count)] <= 1'b1;
        epoch_q[slot_at(marked_count)] <= retire.epoch;
        committed_q[slot_at(marked_count)] <= !retire.speculative ||
            (commit && retire.epoch == commit_epoch);
      end
      if (commit) begin
        for (int slot = 0; slot < Entries; slot++) begin
          if (marked_q[slot] && epoch_q[slot] == commit_epoch) begin
            committed_q[slot] <= 1'b1;
          end
        end
      end
      if (update) begin
        known_q[update_slot] <= 1'b1;
      end

      if (fail || flush) begin
        new_count = survivor_count;
      end
      if (pop) begin
        new_head = head_q + slot_t'(1);
        new_count = new_count - count_t'(1);
      end
      if (write) begin
        id_q[slot_at(count_q)] <= next_id_q;
        marked_q[slot_at(count_q)] <= 1'b0;
        committed_q[slot_at(count_q)] <= 1'b0;
        known_q[slot_at(count_q)] <= write_known;
        index_q[slot_at(count_q)] <= sq_index_t'(tail[SqIndexWidth-1:0]);
        next_id_q <= next_id_q + store_id_t'(1);
        new_count = new_count + count_t'(1);
      end
      head_q <= new_head;
      count_q <= new_count;

      // Epochs
      if (commit) begin
        open_q[commit_epoch] <= 1'b0;
        if (two_open) begin
          oldest_q <= ~oldest_q;
        end
      end else if (fail) begin
        open_q <= open_q & ~fail_epochs;
      end
      if (take) begin
        open_q[speculating ? ~oldest_q : oldest_q] <= 1'b1;
      end
    end
  end

  // Properties over the reference
  slot_t  ref_head;
  logic   ref_head_committed;
  logic   ref_head_match;
  count_t rtl_count;
  logic   [3:0] drain_wait_q;

  assign ref_head = head_q;
  assign ref_head_committed = count_q != '0 && committed_q[ref_head] && known_q[ref_head];
  assign ref_head_match = head.data[7:0] == id_q[ref_head] &&
      head.paddr == (MainMemoryBase | paddr_t'({id_q[ref_head], 3'b000})) &&
      head.state == SqCommitted;

  always_comb begin
    rtl_count = '0;
    for (int index = 0; index < Entries; index++) begin
      rtl_count = rtl_count + count_t'(entry_valid[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
    end else begin
      drain_wait_q <= (ref_head_committed && !pop) ? drain_wait_q + 4'd1 : 4'd0;
    end
  end

  // A store marked in an epoch, followed to the drain
  logic      tracked_q;
  store_id_t tracked_id_q;
  logic      tracked_drain;

  assign tracked_drain = tracked_q && pop && head.data[7:0] == tracked_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_id_q <= '0;
    end else if (!tracked_q && retire.valid && retire.speculative && !commit) begin
      tracked_q <= 1'b1;
      tracked_id_q <= id_q[slot_at(marked_count)];
    end else if (tracked_drain || ((fail || flush) && count_q == '0)) begin
      tracked_q <= 1'b0;
    end
  end

  logic drain_only_committed;
  logic drain_in_order;
  logic occupancy_matches;
  logic full_matches;
  logic empty_matches;
  logic no_stray_entries;
  logic drain_progress;

  assign drain_only_committed = !head_valid || ref_head_committed;
  assign drain_in_order = !head_valid || ref_head_match;
  assign occupancy_matches = rtl_count == count_q;
  assign full_matches = full == (count_q == count_t'(Entries));
  assign empty_matches = empty == (count_q == '0);
  assign no_stray_entries = entry_valid[MaxSqEntries-1:Entries] == '0;
  assign drain_progress = drain_wait_q <= 4'(DrainBound);

  // ---------------------------------------------------------------------------
  // Invariants that tie the RTL state to the reference
  // ---------------------------------------------------------------------------

  // They reach into the store queue and its data, so that the properties
  // close by induction. The first group is about the reference alone.
  typedef logic [2:0] pointer_t;

  pointer_t                 rtl_head;
  pointer_t                 rtl_retire;
  pointer_t                 rtl_tail;
  count_t   [Entries-1:0]   position;
  slot_t    [Entries-1:0]   previous;
  logic     [Entries-1:0]   live;
  logic     [Entries-1:0]   pending;
  logic     [Entries-1:0]   reference_order;
  logic     [Entries-1:0]   entry_exact;
  count_t   [NumEpochs-1:0] pending_count;
  logic                     pointers_exact;
  logic                     reference_epochs;
  logic                     drain_counters;

  assign rtl_head = u_sq.head_q;
  assign rtl_retire = u_sq.retire_q;
  assign rtl_tail = u_sq.tail_q;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      position[slot] = count_t'(slot_t'(slot_t'(slot) - head_q));
      previous[slot] = slot_t'(slot - 1);
      live[slot] = position[slot] < count_q;
      pending[slot] = live[slot] && marked_q[slot] && !committed_q[slot];
    end
  end

  // Each slot reads the pending bit of the slot before it, so pending is
  // complete before this block starts
  always_comb begin
    pending_count = '0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (pending[slot]) begin
        pending_count[epoch_q[slot]] = pending_count[epoch_q[slot]] + count_t'(1);
      end

      // Marked and committed entries are prefixes, a younger epoch follows
      // the older, and a committed store is known
      reference_order[slot] = !live[slot] || (
          marked_q[slot] == (position[slot] < marked_count) &&
          (!committed_q[slot] || (marked_q[slot] && known_q[slot])) &&
          (!pending[slot] || open_q[epoch_q[slot]]) &&
          (speculating || known_q[slot]) &&
          (position[slot] == '0 || (
              (!committed_q[slot] || committed_q[previous[slot]]) &&
              (!pending[slot] || !pending[previous[slot]] || epoch_q[previous[slot]] == oldest_q ||
               epoch_q[slot] != oldest_q))) &&
          index_q[slot] == sq_index_t'(slot));

      entry_exact[slot] = (u_sq.entry_q[slot].state != SqFree) == live[slot] &&
          u_sq.marked_q[slot] == (live[slot] && marked_q[slot]) &&
          (u_sq.entry_q[slot].state == SqCommitted) == (live[slot] && committed_q[slot]) &&
          (!live[slot] || (
              u_sq.entry_q[slot].state == (committed_q[slot] ? SqCommitted : SqSpeculative) &&
              u_sq.entry_q[slot].addr_known == known_q[slot] &&
              u_sq.entry_q[slot].data_known == known_q[slot] &&
              u_sq.entry_q[slot].paddr == (MainMemoryBase | paddr_t'({id_q[slot], 3'b000})) &&
              u_sq.entry_q[slot].byte_mask == 8'hFF &&
              u_sq_data.data_q[slot] == mln_lsu_pkg::word_t'(id_q[slot]) &&
              (!pending[slot] || u_sq.entry_q[slot].epoch == epoch_q[slot])));
    end
  end

  assign pointers_exact = rtl_head[1:0] == head_q && pointer_t'(rtl_tail - rtl_head) == count_q &&
      pointer_t'(rtl_retire - rtl_head) == marked_count &&
      u_sq.epoch_count_q[0] == pending_count[0] && u_sq.epoch_count_q[1] == pending_count[1];
  assign reference_epochs = !speculating || open_q[oldest_q];
  assign drain_counters = drain_wait_q == 4'(drain_stall_q) && drain_stall_q <= 2'(DrainStallLimit);

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && started_q) begin
      p_drain_only_committed: assert (drain_only_committed);
      p_drain_in_order: assert (drain_in_order);
      p_occupancy: assert (occupancy_matches);
      p_full: assert (full_matches);
      p_empty: assert (empty_matches);
      p_no_stray: assert (no_stray_entries);
      p_drain_progress: assert (drain_progress);

      i_reference: assert ((&reference_order) && reference_epochs && drain_counters);
      i_entries: assert (&entry_exact);
      i_pointers: assert (pointers_exact);
    end
  end

  // Reachability of the release and drain cases
  always_comb begin
    if (rst_ni && started_q) begin
      c_fail_young: cover (fail && !(&fail_epochs) && count_q > survivor_count && survivor_count != '0);
      c_commit_and_mark: cover (commit && retire.valid && retire.epoch == commit_epoch);
      c_full_drain: cover (full && pop);
      c_update: cover (update && two_open);
      c_speculative_store_drains: cover (tracked_drain);
    end
  end
`else
  // Only committed stores leave, oldest first, and a committed head leaves in time
  `MLN_ASSERT(a_drain_only_committed, head_valid |-> ref_head_committed, clk_i, rst_ni)
  `MLN_ASSERT(a_drain_in_order, pop |-> ref_head_match, clk_i, rst_ni)
  `MLN_ASSERT(a_drain_progress, ref_head_committed && !pop |=> drain_wait_q <= 4'(DrainBound), clk_i, rst_ni)

  // A fail or flush hands back exactly the young end
  `MLN_ASSERT(a_release, fail || flush |=> rtl_count == count_q, clk_i, rst_ni)
  `MLN_ASSERT(a_occupancy, rtl_count == count_q, clk_i, rst_ni)
  `MLN_ASSERT(a_full, full == (count_q == count_t'(Entries)), clk_i, rst_ni)
  `MLN_ASSERT(a_empty, empty == (count_q == '0), clk_i, rst_ni)
  `MLN_ASSERT(a_no_stray, entry_valid[MaxSqEntries-1:Entries] == '0, clk_i, rst_ni)

  // Invariants of the proof
  `MLN_ASSERT(i_reference, (&reference_order) && reference_epochs && drain_counters, clk_i, rst_ni)
  `MLN_ASSERT(i_entries, &entry_exact, clk_i, rst_ni)
  `MLN_ASSERT(i_pointers, pointers_exact, clk_i, rst_ni)

  `MLN_COVER(c_fail_young, fail && !(&fail_epochs) && count_q > survivor_count && survivor_count != '0,
             clk_i, rst_ni)
  `MLN_COVER(c_commit_and_mark, commit && retire.valid && retire.epoch == commit_epoch, clk_i, rst_ni)
  `MLN_COVER(c_full_drain, full && pop, clk_i, rst_ni)
  `MLN_COVER(c_speculative_store_drains, tracked_drain, clk_i, rst_ni)
`endif

endmodule
