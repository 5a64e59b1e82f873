// Parked load at W

`include "mln_assert.svh"

// A load that left E3 without its data waits here while the issue side holds
// it at W. We keep getting it an MSHR, wait for the fill or for an older store
// to drain, then look the line up again (with its own store queue search) and
// hand the data over. The line is guarded from the fill's completion to that
// lookup, so a fill is never evicted or snooped away before its load has read
// it. The issue side releases the load when it leaves W.
module mln_lsu_park (
    input logic clk_i,
    input logic rst_ni,

    // Entry from E3 and release from W
    input  mln_lsu_pkg::park_entry_t enter_i,
    input  logic                     release_i,
    input  logic                     flush_i,
    input  mln_pkg::spec_ctl_t       spec_ctl_i,
    output mln_pkg::lsu_park_t       park_o,
    output logic                     stalled_o,

    // L1D arrays
    output logic                      req_o,
    output mln_lsu_pkg::word_access_t access_o,
    input  logic                      grant_i,
    input  mln_lsu_pkg::lookup_t      lookup_i,
    output mln_pkg::line_addr_t       lookup_line_o,

    // Store queue
    output mln_lsu_pkg::word_addr_t                              search_word_o,
    output mln_lsu_pkg::byte_mask_t                              search_mask_o,
    output mln_pkg::sq_pointer_t                                 search_limit_o,
    input  mln_lsu_pkg::sq_forward_t                             search_i,
    output mln_pkg::sq_index_t                                   forward_index_o,
    input  mln_lsu_pkg::word_t                                   forward_data_i,
    input  logic                     [mln_pkg::MaxSqEntries-1:0] sq_entry_valid_i,
    output logic                                                 sq_wanted_o,

    // MSHRs
    output mln_lsu_pkg::mshr_alloc_t mshr_alloc_o,
    output mln_lsu_pkg::mshr_join_t  mshr_join_o,
    input  logic                     mshr_free_i,
    input  mln_pkg::mshr_index_t     mshr_alloc_index_i,
    input  logic                     mshr_match_i,
    input  mln_pkg::mshr_index_t     mshr_match_index_i,
    input  mln_lsu_pkg::mshr_done_t  mshr_done_i,

    // Guard, marks, fails and the alias probe of a resolving store
    output mln_lsu_pkg::line_guard_t guard_o,
    output mln_lsu_pkg::mark_req_t   mark_o,
    output mln_lsu_pkg::mark_req_t   mark_candidate_o,
    output mln_pkg::spec_fail_req_t  fail_o,
    output logic                     probe_valid_o,
    output mln_pkg::line_addr_t      probe_line_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  park_state_e state_q;
  park_state_e state_d;
  park_entry_t entry_q;
  park_entry_t entry_d;
  sq_forward_t forward_q;
  logic        guard_q;
  xlen_t       data_q;
  exception_t  exception_q;
  xlen_t       data_d;
  exception_t  exception_d;

  line_addr_t   line;
  word_offset_t offset;
  byte_mask_t   mask;
  logic         lookup_mine;
  logic         done_mine;
  logic         match_done_now;
  logic         forward_ready;
  logic         killed;

  logic unused_spec_ctl;

  assign unused_spec_ctl = ^{spec_ctl_i.commit, spec_ctl_i.commit_epoch, spec_ctl_i.fail,
                             spec_ctl_i.fail_epochs};
  assign line = entry_q.paddr[PaWidth-1:LineOffsetWidth];
  assign offset = entry_q.vaddr[WordOffsetWidth-1:0];
  assign mask = size_mask(entry_q.size) << offset;
  assign lookup_mine = lookup_i.valid && (lookup_i.client == ClientPark);
  assign done_mine = mshr_done_i.valid && (mshr_done_i.index == entry_q.mshr);
  assign match_done_now = mshr_done_i.valid && (mshr_done_i.index == mshr_match_index_i);
  // The issue side drops an ahead load at W once the thread scouts. A fail
  // comes with the flush.
  assign killed = (spec_ctl_i.mode == ModeScout) && !entry_q.behind && (state_q != ParkIdle);
  assign forward_ready = forward_q.overlap && forward_q.covered && forward_q.data_known &&
      !(forward_q.unknown_older && entry_q.speculative && (entry_q.behind || !lookup_i.hit));

  // Array read and store queue search
  always_comb begin
    access_o = '0;
    access_o.read = 1'b1;
    access_o.set = entry_q.set;
    access_o.tag = entry_q.paddr[PaWidth-1:PageOffsetWidth];
    access_o.word = entry_q.paddr[LineOffsetWidth-1:WordOffsetWidth];
  end

  assign req_o = state_q == ParkLookup;
  assign lookup_line_o = line;
  assign search_word_o = entry_q.paddr[PaWidth-1:WordOffsetWidth];
  assign search_mask_o = mask;
  assign search_limit_o = entry_q.sq_age;
  assign forward_index_o = forward_q.index;
  assign sq_wanted_o = state_q == ParkWaitStore;

  // An entry that finds its MSHR completing as it arrives looks up at once
  park_entry_t arriving;

  always_comb begin
    arriving = enter_i;
    if (mshr_done_i.valid && (((enter_i.state == ParkWaitMshr) &&
        (mshr_done_i.index == enter_i.mshr)) || (enter_i.state == ParkWaitFree))) begin
      arriving.state = ParkLookup;
    end
  end

  always_comb begin
    state_d = state_q;
    entry_d = entry_q;
    data_d = data_q;
    exception_d = exception_q;
    mshr_alloc_o = '0;
    mshr_alloc_o.line = line;
    mshr_alloc_o.set = entry_q.set;
    mshr_alloc_o.speculative = entry_q.speculative;
    mshr_alloc_o.epoch = entry_q.epoch;
    mshr_join_o = '0;
    mshr_join_o.index = mshr_match_index_i;
    mshr_join_o.speculative = entry_q.speculative;
    mark_o = '0;
    mark_o.set = entry_q.set;
    mark_o.way = lookup_i.way;
    mark_o.epochs = '0;
    mark_o.epochs[entry_q.epoch] = 1'b1;
    mark_o.aliased = forward_q.unknown_older && !entry_q.behind;
    fail_o = '0;
    fail_o.cause = FailPartialOverlap;
    fail_o.epoch = spec_ctl_i.oldest_epoch;

    unique case (state_q)
      ParkLookup: begin
        if (grant_i) begin
          state_d = ParkResult;
        end
      end

      ParkResult: begin
        if (forward_ready) begin
          state_d = ParkDone;
          data_d = load_extract(forward_data_i, offset, entry_q.size, entry_q.mem_unsigned);
          mark_o.valid = lookup_i.hit && forward_q.unknown_older;
        end else if (entry_q.behind && (forward_q.unknown_older ||
                     (forward_q.overlap && !forward_q.data_known))) begin
          state_d = ParkLookup;
        end else if (forward_q.overlap && forward_q.covered && !forward_q.data_known) begin
          state_d = ParkHeld;
        end else if (forward_q.overlap && !forward_q.covered) begin
          if (entry_q.speculative && !forward_q.committed) begin
            fail_o.valid = 1'b1;
            state_d = ParkHeld;
          end else begin
            entry_d.store = forward_q.index;
            state_d = ParkWaitStore;
          end
        end else if (lookup_i.hit) begin
          state_d = ParkDone;
          data_d = load_extract(lookup_i.word, offset, entry_q.size, entry_q.mem_unsigned);
          mark_o.valid = 1'b1;
        end else if (mshr_match_i) begin
          if (match_done_now) begin
            state_d = ParkLookup;
          end else begin
            mshr_join_o.valid = 1'b1;
            entry_d.mshr = mshr_match_index_i;
            state_d = ParkWaitMshr;
          end
        end else if (mshr_free_i) begin
          mshr_alloc_o.valid = 1'b1;
          entry_d.mshr = mshr_alloc_index_i;
          state_d = ParkWaitMshr;
        end else begin
          state_d = ParkWaitFree;
        end
      end

      ParkWaitMshr: begin
        if (done_mine) begin
          if (mshr_done_i.error) begin
            state_d = ParkDone;
            exception_d.valid = 1'b1;
            exception_d.cause = ExcLoadAccessFault;
            exception_d.tval = entry_q.vaddr;
          end else begin
            state_d = ParkLookup;
          end
        end
      end

      ParkWaitFree: begin
        if (mshr_done_i.valid) begin
          state_d = ParkLookup;
        end
      end

      ParkWaitStore: begin
        if (!sq_entry_valid_i[entry_q.store]) begin
          state_d = ParkLookup;
        end
      end

      default: begin
      end
    endcase

    // The load is a W slot, so in the shadow of a flush its lookup result
    // changes nothing
    if (flush_i) begin
      mshr_alloc_o.valid = 1'b0;
      mshr_join_o.valid = 1'b0;
      mark_o.valid = 1'b0;
      fail_o.valid = 1'b0;
    end

    mark_candidate_o = mark_o;
    mark_candidate_o.valid = mark_o.valid && !entry_q.behind;
    mark_o.valid = mark_o.valid && entry_q.speculative &&
        (spec_ctl_i.mode != ModeNonSpeculative);
    if (!entry_q.behind) begin
      mark_o.epochs[spec_ctl_i.current_epoch] = 1'b1;
      mark_candidate_o.epochs[spec_ctl_i.current_epoch] = 1'b1;
    end
  end

  // Outputs
  assign guard_o.valid = guard_q;
  assign guard_o.line = line;
  assign stalled_o = (state_q != ParkIdle) && (state_q != ParkDone) && (state_q != ParkHeld);
  assign probe_valid_o = ((state_q == ParkLookup) || (state_q == ParkResult)) &&
      entry_q.speculative && !entry_q.behind;
  assign probe_line_o = line;

  always_comb begin
    park_o = '0;
    park_o.mshr_held = (state_q == ParkWaitMshr) || (state_q == ParkHeld);
    park_o.mshr_index = entry_q.mshr;
    park_o.done = state_q == ParkDone;
    park_o.data = data_q;
    park_o.exception = exception_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ParkIdle;
      entry_q <= '0;
      forward_q <= '0;
      guard_q <= 1'b0;
      data_q <= '0;
      exception_q <= '0;
    end else begin
      if (enter_i.valid) begin
        state_q <= arriving.state;
        entry_q <= arriving;
        guard_q <= 1'b0;
        data_q <= '0;
        exception_q <= '0;
      end else if (release_i || flush_i || killed) begin
        state_q <= ParkIdle;
        guard_q <= 1'b0;
      end else begin
        state_q <= state_d;
        entry_q <= entry_d;
        data_q <= data_d;
        exception_q <= exception_d;
        if (grant_i && req_o) begin
          forward_q <= search_i;
        end
        if ((state_q == ParkWaitMshr) && done_mine && !mshr_done_i.error) begin
          guard_q <= 1'b1;
        end else if (state_q == ParkResult) begin
          guard_q <= 1'b0;
        end
      end
    end
  end

  // Assertions
  `MLN_ASSERT(one_parked_load, enter_i.valid |-> ((state_q == ParkIdle) || release_i || flush_i ||
              killed), clk_i, rst_ni)
  `MLN_ASSERT(enter_needs_state, enter_i.valid |-> (enter_i.state != ParkIdle) &&
              (enter_i.state != ParkDone), clk_i, rst_ni)
  `MLN_ASSERT(result_follows_grant, (state_q == ParkResult) |-> lookup_mine, clk_i, rst_ni)
  `MLN_ASSERT(guard_only_before_lookup, guard_q |-> ((state_q == ParkLookup) ||
              (state_q == ParkResult)), clk_i, rst_ni)
  `MLN_ASSERT(
      replay_load_waits_for_store,
      ((state_q == ParkResult) && entry_q.behind && (state_d == ParkDone) && !flush_i) |-> !forward_q.unknown_older,
      clk_i, rst_ni)
  `MLN_ASSERT(held_only_speculative, (state_q == ParkHeld) |-> entry_q.speculative, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(park_known, {park_o.mshr_held, park_o.done}, clk_i, rst_ni)

endmodule
