// Store queue drain into the L1D

`include "mln_assert.svh"

// The committed store at the head of the queue is written with one
// read-modify-write: we read the tag row and the word with the arrays locked,
// and in the next cycle merge the store's bytes into the hit way's word and
// write it back. A miss allocates or joins an MSHR and the store is retried
// once the line is in. If the fill errs, the store is dropped and reported.
//
// While the head waits for its fill, we look up the committed entries behind
// it one at a time and start a prefetch fill for each line that misses and
// has none yet, as long as an MSHR is free. Stores are still written only
// from the head, so the order per address and the read-modify-write are
// those of one store at a time.
module mln_lsu_drain #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Store queue head
    input  logic               head_valid_i,
    input  mln_pkg::sq_entry_t head_i,
    input  logic               head_virtual_bit_i,
    output logic               pop_o,
    input  logic               urgent_i,

    // Committed entries behind the head
    input  mln_pkg::sq_index_t head_index_i,
    output mln_pkg::sq_index_t ahead_index_o,
    input  logic               ahead_valid_i,
    input  mln_pkg::sq_entry_t ahead_i,
    input  logic               ahead_virtual_bit_i,

    // L1D arrays
    output logic                      req_o,
    output logic                      lock_o,
    output logic                      urgent_o,
    output mln_lsu_pkg::word_access_t access_o,
    input  logic                      grant_i,
    input  mln_lsu_pkg::lookup_t      lookup_i,
    output mln_pkg::line_addr_t       lookup_line_o,

    // MSHRs
    output mln_lsu_pkg::mshr_alloc_t mshr_alloc_o,
    input  logic                     mshr_free_i,
    input  mln_pkg::mshr_index_t     mshr_alloc_index_i,
    input  logic                     mshr_match_i,
    input  mln_pkg::mshr_index_t     mshr_match_index_i,
    input  mln_lsu_pkg::mshr_done_t  mshr_done_i,

    // Results
    output mln_lsu_pkg::line_guard_t guard_o,
    output logic                     fill_store_error_o,
    output mln_pkg::trace_drain_t    drain_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned SetWidth = $clog2(Cfg.l1d_sets);
  localparam bit HasSynonyms = SetWidth > PhysicalSetWidth;
  localparam sq_index_t LastIndex = sq_index_t'(Cfg.sq_entries - 1);

  function automatic sq_index_t next_index(sq_index_t index);
    return (index == LastIndex) ? '0 : index + sq_index_t'(1);
  endfunction

  drain_state_e state_q;
  drain_state_e state_d;
  mshr_index_t  mshr_q;
  mshr_index_t  mshr_d;
  logic         guard_q;
  logic         guard_set;
  logic         guard_clear;

  set_t         head_set;
  line_addr_t   head_line;
  logic         lookup_mine;
  logic         done_mine;

  always_comb begin
    head_set = set_t'(head_i.paddr[PageOffsetWidth-1:LineOffsetWidth]);
    if (HasSynonyms) begin
      head_set[PhysicalSetWidth] = head_virtual_bit_i;
    end
  end

  assign head_line = head_i.paddr[PaWidth-1:LineOffsetWidth];

  // Only committed entries reach the head and ahead ports
  logic unused_head;

  assign unused_head = ^{head_i.state, head_i.epoch, head_i.addr_known, head_i.data_known,
                         head_i.io, ahead_i.state, ahead_i.epoch, ahead_i.addr_known,
                         ahead_i.data_known, ahead_i.byte_mask, ahead_i.data};
  assign lookup_mine = lookup_i.valid && (lookup_i.client == ClientDrain);
  assign done_mine = mshr_done_i.valid && (mshr_done_i.index == mshr_q);

  // Fills ahead of the head. The ahead pointer names an entry behind the
  // head and is pushed on when the head pops onto it, so the array address
  // comes from a pointer flop and the entry multiplexer, as for the head.
  sq_index_t  ahead_q;
  sq_index_t  ahead_d;
  sq_index_t  ahead_next;
  logic       ahead_lookup_q;
  logic       ahead_request;
  logic       ahead_advance;
  set_t       ahead_set;
  line_addr_t ahead_line;

  always_comb begin
    ahead_set = set_t'(ahead_i.paddr[PageOffsetWidth-1:LineOffsetWidth]);
    if (HasSynonyms) begin
      ahead_set[PhysicalSetWidth] = ahead_virtual_bit_i;
    end
  end

  assign ahead_line = ahead_i.paddr[PaWidth-1:LineOffsetWidth];
  assign ahead_index_o = ahead_q;
  assign ahead_request = (state_q == DrainWaitMshr) && !ahead_lookup_q && ahead_valid_i &&
      !ahead_i.io && mshr_free_i;
  assign ahead_next = next_index(ahead_q);
  assign ahead_advance = ahead_lookup_q && (ahead_next != head_index_i) &&
      (lookup_i.hit || mshr_match_i || mshr_free_i);
  assign lookup_line_o = ahead_lookup_q ? ahead_line : head_line;

  always_comb begin
    ahead_d = ahead_q;
    if (ahead_advance || (pop_o && (ahead_q == next_index(head_index_i)))) begin
      ahead_d = ahead_next;
    end
  end

  assign urgent_o = urgent_i || guard_q || (state_q == DrainLookup) || (state_q == DrainDrop);

  always_comb begin
    state_d = state_q;
    mshr_d = mshr_q;
    guard_set = 1'b0;
    guard_clear = 1'b0;
    req_o = 1'b0;
    lock_o = 1'b0;
    pop_o = 1'b0;
    fill_store_error_o = 1'b0;
    drain_o = '0;
    mshr_alloc_o = '0;
    mshr_alloc_o.line = head_line;
    mshr_alloc_o.set = head_set;
    access_o = '0;
    access_o.set = head_set;
    access_o.tag = head_i.paddr[PaWidth-1:PageOffsetWidth];
    access_o.word = head_i.paddr[LineOffsetWidth-1:WordOffsetWidth];
    if (state_q == DrainWaitMshr) begin
      access_o.set  = ahead_set;
      access_o.tag  = ahead_i.paddr[PaWidth-1:PageOffsetWidth];
      access_o.word = ahead_i.paddr[LineOffsetWidth-1:WordOffsetWidth];
    end
    access_o.way   = lookup_i.way;
    access_o.wdata = merge_bytes(lookup_i.word, head_i.data, head_i.byte_mask);

    unique case (state_q)
      DrainIdle: begin
        if (head_valid_i) begin
          req_o = 1'b1;
          lock_o = 1'b1;
          access_o.read = 1'b1;
          if (grant_i) begin
            state_d = DrainLookup;
          end
        end
      end

      // We keep asking for the locked arrays whether the lookup hits or not,
      // so the grant does not wait for the tag compare. A miss leaves the
      // arrays idle for this cycle.
      DrainLookup: begin
        guard_clear = 1'b1;
        state_d = DrainIdle;
        req_o = 1'b1;
        if (lookup_i.hit) begin
          access_o.write = 1'b1;
          pop_o = 1'b1;
          drain_o.valid = 1'b1;
          drain_o.paddr = {head_i.paddr[PaWidth-1:WordOffsetWidth], 3'b000};
          drain_o.byte_mask = head_i.byte_mask;
          drain_o.data = access_o.wdata;
        end else if (mshr_match_i) begin
          if (!(mshr_done_i.valid && (mshr_done_i.index == mshr_match_index_i))) begin
            mshr_d  = mshr_match_index_i;
            state_d = DrainWaitMshr;
          end
        end else if (mshr_free_i) begin
          mshr_alloc_o.valid = 1'b1;
          mshr_d = mshr_alloc_index_i;
          state_d = DrainWaitMshr;
        end else begin
          state_d = DrainWaitFree;
        end
      end

      DrainWaitMshr: begin
        req_o = ahead_request;
        access_o.read = ahead_request;
        if (done_mine) begin
          if (mshr_done_i.error) begin
            state_d = DrainDrop;
          end else begin
            guard_set = 1'b1;
            state_d   = DrainIdle;
          end
        end
      end

      // Entries leave the queue only in a cycle we own the arrays, so a load
      // that searched the queue with its read never forwards from a freed one.
      DrainDrop: begin
        req_o = 1'b1;
        if (grant_i) begin
          pop_o = 1'b1;
          fill_store_error_o = 1'b1;
          state_d = DrainIdle;
        end
      end

      DrainWaitFree: begin
        if (mshr_done_i.valid) begin
          state_d = DrainIdle;
        end
      end

      default: begin
        state_d = DrainIdle;
      end
    endcase

    // Result of a lookup ahead: a line that is neither present nor on its
    // way gets a prefetch fill
    if (ahead_lookup_q && !lookup_i.hit && !mshr_match_i && mshr_free_i) begin
      mshr_alloc_o.valid = 1'b1;
      mshr_alloc_o.line = ahead_line;
      mshr_alloc_o.set = ahead_set;
      mshr_alloc_o.prefetch = 1'b1;
    end
  end

  assign guard_o.valid = guard_q;
  assign guard_o.line  = head_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DrainIdle;
      mshr_q <= '0;
      guard_q <= 1'b0;
      ahead_q <= sq_index_t'(1);
      ahead_lookup_q <= 1'b0;
    end else begin
      state_q <= state_d;
      mshr_q <= mshr_d;
      ahead_q <= ahead_d;
      ahead_lookup_q <= ahead_request && grant_i;
      if (guard_set) begin
        guard_q <= 1'b1;
      end else if (guard_clear) begin
        guard_q <= 1'b0;
      end
    end
  end

  // Assertions
  `MLN_ASSERT(lookup_follows_read, (state_q == DrainLookup) |-> lookup_mine, clk_i, rst_ni)
  `MLN_ASSERT(write_granted, (req_o && access_o.write) |-> grant_i, clk_i, rst_ni)
  `MLN_ASSERT(head_stays_committed, (state_q != DrainIdle) |-> head_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(head_address_known,
              head_valid_i |-> (head_i.addr_known && head_i.data_known && !head_i.io), clk_i,
              rst_ni)
  `MLN_ASSERT(guard_only_with_head, guard_q |-> head_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(ahead_result_follows_read, ahead_lookup_q |-> lookup_mine, clk_i, rst_ni)
  `MLN_ASSERT(ahead_apart_from_head, ahead_lookup_q |-> (state_q != DrainLookup), clk_i, rst_ni)
  `MLN_ASSERT(ahead_entry_stays, ahead_lookup_q |-> ahead_valid_i && $stable(ahead_q), clk_i,
              rst_ni)
  `MLN_ASSERT(ahead_behind_head, (ahead_q != head_index_i) && (ahead_q <= LastIndex), clk_i, rst_ni)
  `MLN_COVER(cover_fill_ahead, ahead_lookup_q && mshr_alloc_o.valid, clk_i, rst_ni)

endmodule
