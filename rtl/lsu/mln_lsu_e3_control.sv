// E3 control: the state of the op in E3 and its response

`include "mln_assert.svh"

// A load or store that hits, forwards or parks finishes in its first lookup
// cycle. Translation misses, serializing ops, read-modify-writes and I/O
// accesses step through the E3 states. The state machine gives one-bit
// decisions only, and the response is put together beside it. An op that
// finishes answers at once from what it found this cycle; one that is done
// after waiting answers from the result register a cycle later, so an MSHR
// completion or the mode never reaches the response.
module mln_lsu_e3_control (
    input logic clk_i,
    input logic rst_ni,

    // E3 registers
    input logic                     e3_valid_i,
    input mln_lsu_pkg::lsu_op_t     e3_i,
    input mln_pkg::xlen_t           e3_vaddr_i,
    input mln_lsu_pkg::e3_state_e   e3_state_i,
    input mln_lsu_pkg::sq_forward_t e3_forward_i,
    input mln_pkg::mshr_index_t     e3_mshr_i,
    input mln_lsu_pkg::word_t       e3_old_word_i,
    input mln_lsu_pkg::way_t        e3_way_i,
    input logic                     retry_seen_i,
    input logic                     e3_tlb_own_i,
    input logic                     e3_kill_i,

    // Decode of the E3 op
    input mln_pkg::paddr_t           paddr_i,
    input mln_pkg::line_addr_t       line_i,
    input mln_lsu_pkg::set_t         set_i,
    input mln_lsu_pkg::word_offset_t offset_i,
    input mln_lsu_pkg::byte_mask_t   mask_i,
    input logic                      speculative_i,
    input logic                      new_entry_i,
    input logic                      store_blocked_i,
    input mln_lsu_pkg::e3_route_e    route_i,
    input logic                      poison_i,
    input mln_pkg::exc_cause_e       route_cause_i,
    input mln_pkg::exc_cause_e       cause_access_i,

    // Pipeline
    input logic lsu_oldest_i,
    input logic ordered_i,
    input logic flush_i,
    input logic drain_busy_i,

    // L1D arrays
    output logic                      e3_req_o,
    output logic                      e3_lock_o,
    output mln_lsu_pkg::word_access_t e3_access_o,
    input  logic                      e3_grant_i,
    input  mln_lsu_pkg::lookup_t      lookup_i,

    // Store queue
    input logic                 sq_empty_i,
    input mln_pkg::sq_pointer_t sq_tail_i,
    input mln_lsu_pkg::word_t   sq_forward_data_i,

    // MSHRs
    output mln_lsu_pkg::mshr_alloc_t mshr_alloc_o,
    output mln_lsu_pkg::mshr_join_t  mshr_join_o,
    input  logic                     mshr_free_i,
    input  mln_pkg::mshr_index_t     mshr_alloc_index_i,
    input  logic                     mshr_match_i,
    input  mln_pkg::mshr_index_t     mshr_match_index_i,
    input  mln_lsu_pkg::mshr_done_t  mshr_done_i,

    // Uncached engine, with its response registered
    input logic                   uncached_idle_i,
    input logic                   uncached_done_i,
    input mln_pkg::uncached_rsp_t uncached_rsp_i,

    // Reservation
    input logic                reservation_valid_i,
    input mln_pkg::line_addr_t reservation_line_i,

    // Decisions
    output mln_lsu_pkg::e3_state_e   state_o,
    output logic                     finish_o,
    output logic                     done_o,
    output mln_pkg::lsu_rsp_t        response_o,
    output mln_pkg::lsu_rsp_t        result_o,
    output mln_lsu_pkg::park_entry_t park_o,
    output logic                     store_accept_o,
    output logic                     store_update_o,
    output logic                     tlb_port_o,
    output logic                     tlb_request_o,
    output logic                     uncached_start_o,
    output logic                     guard_set_o,
    output logic                     guard_clear_o,
    output logic                     reservation_set_o,
    output logic                     reservation_clear_o,
    output logic                     capture_old_o,
    output logic                     started_o,
    output logic                     amo_write_o,
    output logic                     load_mark_o,
    output logic                     partial_fail_o,
    output mln_pkg::mshr_index_t     mshr_o,
    output mln_lsu_pkg::word_t       write_word_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  // Inputs of this cycle
  logic lookup_mine;
  logic looked_up;
  logic mshr_done_mine;
  logic order_ready;
  logic match_done_now;
  logic reservation_match;
  logic forward_candidate;
  logic forward_ready;
  logic locked_op;

  assign lookup_mine = lookup_i.valid &&
      ((lookup_i.client == ClientE3) || (lookup_i.client == ClientE2));
  assign looked_up = (e3_state_i == E3Lookup) && lookup_mine;
  assign mshr_done_mine = mshr_done_i.valid && (mshr_done_i.index == e3_mshr_i);
  assign order_ready = lsu_oldest_i && sq_empty_i;
  assign match_done_now = mshr_done_i.valid && (mshr_done_i.index == mshr_match_index_i);
  assign reservation_match = reservation_valid_i && (reservation_line_i == line_i);
  assign locked_op = (e3_i.op == LsuAmo) || (e3_i.op == LsuSc);

  // A forward past a store whose address is unknown needs the line, where the
  // alias bit goes; without it the load is treated as a miss. Such a store
  // exists only while speculating, so only a scout load, which sets no bit,
  // is let past it. A replayed load sets no alias bit and nothing fails it,
  // so it never forwards past such a store and looks up again instead.
  assign forward_candidate = e3_forward_i.overlap && e3_forward_i.covered &&
      e3_forward_i.data_known;
  assign forward_ready = forward_candidate &&
      !(e3_forward_i.unknown_older && !e3_i.scout && (e3_i.behind || !lookup_i.hit));

  // E3 repeats its DTLB lookup. A miss answered in E2 may be stale, because
  // walks of older ops can end (and their retry be used up) before this op
  // reaches E3, so the first E3 lookup does not wait for a retry. This sits
  // outside the state machine because the DTLB address select hangs on it.
  logic tlb_wanted;

  assign tlb_wanted = e3_valid_i && ((e3_state_i == E3Check) || (e3_state_i == E3Lookup)) &&
      (((route_i == RouteTlbMiss) && (retry_seen_i || !e3_tlb_own_i)) ||
       ((route_i == RouteUpdate) && lsu_oldest_i));

  // Array requests, also outside the state machine: a read request takes the
  // store-queue search, so it must not wait for the tag compare, the mode or
  // lsu_oldest_i. An LR, SC or AMO asks one cycle after it became the oldest
  // with the store queue empty (ordered_i), and an SC or AMO keeps the arrays
  // locked in its lookup cycle whether it hit or not.
  logic cache_op;
  logic array_read;
  logic lock_hold;

  assign cache_op = e3_valid_i && ((e3_state_i == E3Check) || (e3_state_i == E3Lookup)) &&
      (route_i == RouteCache) && (e3_i.op != LsuStore);
  assign array_read = cache_op && !looked_up && ((e3_i.op == LsuLoad) || ordered_i) &&
      !((e3_i.op == LsuSc) && !reservation_match);
  assign lock_hold = cache_op && looked_up && locked_op;
  assign e3_req_o = array_read || lock_hold || (e3_valid_i && (e3_state_i == E3Write));
  assign e3_lock_o = (array_read && locked_op) || lock_hold;

  // State machine
  logic        deliver;
  logic        sc_fail;
  logic        exception;
  logic        exception_of_route;
  logic        poisoned;
  logic        deferred;
  logic        queue_full;
  logic        mem_write;
  logic        mshr_wait;
  logic        load_miss;
  logic        park_valid;
  park_state_e park_state;
  mshr_index_t park_mshr;
  logic        uncached_wanted;
  logic        guard_set;
  logic        guard_clear;
  logic        reservation_set;
  logic        reservation_clear;
  logic        started;
  logic        load_mark;
  logic        partial_fail;
  logic        alloc_mshr;
  logic        join_mshr;

  always_comb begin
    state_o = e3_state_i;
    finish_o = 1'b0;
    done_o = 1'b0;
    deliver = 1'b0;
    sc_fail = 1'b0;
    exception = 1'b0;
    exception_of_route = 1'b0;
    poisoned = 1'b0;
    deferred = 1'b0;
    queue_full = 1'b0;
    mem_write = 1'b0;
    mshr_wait = 1'b0;
    load_miss = 1'b0;
    park_valid = 1'b0;
    park_state = ParkLookup;
    park_mshr = mshr_match_index_i;
    store_accept_o = 1'b0;
    store_update_o = 1'b0;
    uncached_wanted = 1'b0;
    guard_set = 1'b0;
    guard_clear = 1'b0;
    reservation_set = 1'b0;
    reservation_clear = 1'b0;
    capture_old_o = 1'b0;
    started = 1'b0;
    amo_write_o = 1'b0;
    load_mark = 1'b0;
    partial_fail = 1'b0;
    mshr_o = e3_mshr_i;
    alloc_mshr = 1'b0;
    join_mshr = 1'b0;

    if (e3_valid_i) begin
      unique case (e3_state_i)
        E3Check, E3Lookup: begin
          state_o = E3Check;
          if (route_i == RouteFault) begin
            finish_o = 1'b1;
            exception = 1'b1;
            exception_of_route = 1'b1;
          end else if (poison_i) begin
            done_o   = 1'b1;
            poisoned = 1'b1;
          end else if (route_i == RouteUnknown) begin
            // Base not known yet: a load only records its age, a store books
            // its place in the queue
            if (e3_i.op == LsuStore) begin
              if (!store_blocked_i) begin
                finish_o = 1'b1;
                store_accept_o = new_entry_i;
              end else if (speculative_i) begin
                done_o = 1'b1;
                queue_full = 1'b1;
              end
            end else begin
              finish_o = 1'b1;
              deferred = 1'b1;
            end
          end else if (route_i == RouteFence) begin
            if (order_ready) begin
              done_o = 1'b1;
            end
          end else if ((route_i == RouteTlbMiss) || (route_i == RouteUpdate)) begin
            if (tlb_wanted) begin
              state_o = E3TlbWait;
            end
          end else if (route_i == RouteIo) begin
            if (lsu_oldest_i && !flush_i && !drain_busy_i && uncached_idle_i &&
                ((e3_i.op == LsuLoad) || sq_empty_i)) begin
              uncached_wanted = 1'b1;
              started = 1'b1;
              state_o = E3Uncached;
            end
          end else if (e3_i.op == LsuStore) begin
            // A replayed store owns its entry and is never blocked, so its
            // update does not wait for the queue's room
            store_update_o = e3_i.behind;
            if (!store_blocked_i) begin
              finish_o = 1'b1;
              store_accept_o = new_entry_i;
              mem_write = !e3_i.scout;
            end else if (speculative_i) begin
              done_o = 1'b1;
              queue_full = 1'b1;
            end
            // The drain takes one store at a time, so a store that misses
            // fetches its line now rather than when it reaches the head
            if (looked_up && !lookup_i.hit && !mshr_match_i && mshr_free_i) begin
              alloc_mshr = 1'b1;
            end
          end else if (looked_up && (e3_i.op == LsuLoad)) begin
            // Load lookup: a hit or forward finishes, anything else parks
            finish_o = 1'b1;
            if (forward_ready) begin
              deliver   = 1'b1;
              load_mark = lookup_i.hit && e3_forward_i.unknown_older;
            end else if (e3_i.behind && (e3_forward_i.unknown_older ||
                         (e3_forward_i.overlap && !e3_forward_i.data_known))) begin
              // A replayed store just ahead has not filled in its entry yet
              deferred   = 1'b1;
              park_state = ParkLookup;
            end else if (e3_forward_i.overlap && e3_forward_i.covered &&
                         !e3_forward_i.data_known) begin
              deferred   = 1'b1;
              park_state = ParkHeld;
            end else if (e3_forward_i.overlap && !e3_forward_i.covered) begin
              deferred = 1'b1;
              if (speculative_i && !e3_i.scout && !e3_forward_i.committed) begin
                partial_fail = 1'b1;
                park_state   = ParkHeld;
              end else begin
                park_state = ParkWaitStore;
              end
            end else if (lookup_i.hit) begin
              deliver   = 1'b1;
              load_mark = 1'b1;
            end else begin
              deferred  = 1'b1;
              load_miss = 1'b1;
              if (mshr_match_i) begin
                if (match_done_now) begin
                  park_state = ParkLookup;
                end else begin
                  join_mshr  = !e3_i.scout;
                  mshr_wait  = 1'b1;
                  park_state = ParkWaitMshr;
                  park_mshr  = mshr_match_index_i;
                end
              end else if (mshr_free_i) begin
                alloc_mshr = 1'b1;
                mshr_wait  = 1'b1;
                park_state = ParkWaitMshr;
                park_mshr  = mshr_alloc_index_i;
              end else begin
                park_state = ParkWaitFree;
              end
            end
            park_valid = deferred && !e3_i.scout;
          end else if (looked_up) begin
            // Lookup result of an LR, SC or AMO, all non-speculative
            guard_clear = 1'b1;
            if (lookup_i.hit) begin
              if (e3_i.op == LsuLr) begin
                done_o = 1'b1;
                deliver = 1'b1;
                reservation_set = 1'b1;
              end else begin
                capture_old_o = 1'b1;
                state_o = E3Write;
              end
            end else if (e3_i.op == LsuSc) begin
              done_o = 1'b1;
              sc_fail = 1'b1;
              reservation_clear = 1'b1;
            end else if (mshr_match_i) begin
              if (!match_done_now) begin
                join_mshr = 1'b1;
                mshr_o = mshr_match_index_i;
                state_o = E3WaitMshr;
              end
            end else if (mshr_free_i) begin
              alloc_mshr = 1'b1;
              mshr_o = mshr_alloc_index_i;
              state_o = E3WaitMshr;
            end else begin
              state_o = E3WaitFree;
            end
          end else if ((e3_i.op == LsuLoad) || ordered_i) begin
            // Cacheable access that still needs its lookup
            if ((e3_i.op == LsuSc) && !reservation_match) begin
              done_o = 1'b1;
              sc_fail = 1'b1;
              reservation_clear = 1'b1;
            end else if (e3_grant_i) begin
              started = e3_i.op != LsuLoad;
              state_o = E3Lookup;
            end
          end
        end

        E3Write: begin
          amo_write_o = 1'b1;
          finish_o = 1'b1;
          mem_write = 1'b1;
          if (e3_i.op == LsuAmo) begin
            deliver = 1'b1;
          end else begin
            reservation_clear = 1'b1;
          end
        end

        E3TlbWait: begin
          state_o = E3Check;
        end

        E3WaitMshr: begin
          if (mshr_done_mine) begin
            if (mshr_done_i.error) begin
              done_o = 1'b1;
              exception = 1'b1;
            end else begin
              guard_set = 1'b1;
              state_o   = E3Check;
            end
          end
        end

        E3WaitFree: begin
          if (mshr_done_i.valid) begin
            state_o = E3Check;
          end
        end

        E3Uncached: begin
          if (uncached_done_i) begin
            done_o = 1'b1;
            if (uncached_rsp_i.error) begin
              exception = 1'b1;
            end else if (e3_i.op == LsuStore) begin
              mem_write = 1'b1;
            end else begin
              deliver = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end

    if (finish_o || done_o) begin
      state_o = E3Done;
    end
  end

  // The flush leaves the decisions alone and stops only what they would
  // change, so it never runs through the state machine.
  assign tlb_port_o = tlb_wanted;
  assign tlb_request_o = tlb_wanted && !e3_kill_i;
  assign uncached_start_o = uncached_wanted && !e3_kill_i;
  assign started_o = started && !e3_kill_i;
  assign guard_set_o = guard_set && !e3_kill_i;
  assign guard_clear_o = guard_clear && !e3_kill_i;
  assign reservation_set_o = reservation_set && !e3_kill_i;
  assign reservation_clear_o = reservation_clear && !e3_kill_i;
  assign load_mark_o = load_mark && !e3_kill_i;
  assign partial_fail_o = partial_fail && !e3_kill_i;

  // AMO arithmetic on the word read in the previous step
  xlen_t amo_old;
  xlen_t amo_operand;
  xlen_t amo_new;

  assign amo_old = load_extract(e3_old_word_i, offset_i, e3_i.size, 1'b0);
  assign amo_operand = (e3_i.size == Size4) ? XLen'(signed'(e3_i.store_data[31:0])) :
      e3_i.store_data;
  assign amo_new = (e3_i.op == LsuAmo) ? amo_compute(
      e3_i.amo_op, amo_old, amo_operand
  ) : e3_i.store_data;

  assign write_word_o = merge_bytes(e3_old_word_i, amo_new << {offset_i, 3'b000}, mask_i);

  // Array request
  always_comb begin
    e3_access_o = '0;
    e3_access_o.read = array_read;
    e3_access_o.write = e3_valid_i && (e3_state_i == E3Write);
    e3_access_o.set = set_i;
    e3_access_o.tag = paddr_i[PaWidth-1:PageOffsetWidth];
    e3_access_o.word = e3_vaddr_i[LineOffsetWidth-1:WordOffsetWidth];
    e3_access_o.way = e3_way_i;
    e3_access_o.wdata = write_word_o;
  end

  // MSHR requests. Only a store or a scout load asks for a prefetch.
  always_comb begin
    mshr_alloc_o = '0;
    mshr_alloc_o.valid = alloc_mshr && !e3_kill_i;
    mshr_alloc_o.line = line_i;
    mshr_alloc_o.set = set_i;
    mshr_alloc_o.prefetch = (e3_i.op == LsuStore) || (e3_i.scout && (e3_i.op == LsuLoad));
    mshr_alloc_o.speculative = speculative_i;
    mshr_alloc_o.epoch = e3_i.epoch;
  end

  always_comb begin
    mshr_join_o = '0;
    mshr_join_o.valid = join_mshr && !e3_kill_i;
    mshr_join_o.index = mshr_match_index_i;
    mshr_join_o.speculative = speculative_i;
  end

  // Response data: one word is picked and aligned once
  typedef enum logic [1:0] {
    SourceLookup,
    SourceForward,
    SourceOld,
    SourceUncached
  } source_e;

  source_e      source;
  word_t        source_word;
  word_offset_t source_offset;
  logic         source_unsigned;
  xlen_t        loaded;

  always_comb begin
    if (e3_state_i == E3Write) begin
      source = SourceOld;
    end else if (e3_state_i == E3Uncached) begin
      source = SourceUncached;
    end else if ((e3_i.op == LsuLoad) && forward_candidate) begin
      source = SourceForward;
    end else begin
      source = SourceLookup;
    end
  end

  always_comb begin
    unique case (source)
      SourceForward: source_word = sq_forward_data_i;
      SourceOld: source_word = e3_old_word_i;
      SourceUncached: source_word = uncached_rsp_i.rdata;
      default: source_word = lookup_i.word;
    endcase
  end

  assign source_offset = (source == SourceUncached) ? '0 : offset_i;
  assign source_unsigned = e3_i.mem_unsigned && (e3_i.op == LsuLoad);
  assign loaded = load_extract(source_word, source_offset, e3_i.size, source_unsigned);

  // Result of an op that is done, registered before it goes out
  always_comb begin
    result_o = '0;
    result_o.data = deliver ? loaded : XLen'(sc_fail);
    result_o.vaddr = e3_vaddr_i;
    result_o.paddr = exception ? '0 : paddr_i;
    result_o.mem_write = mem_write;
    result_o.mem_wdata = mem_write ? size_truncate(amo_new, e3_i.size) : '0;
    if (exception) begin
      result_o.exception.valid = 1'b1;
      result_o.exception.cause = exception_of_route ? route_cause_i : cause_access_i;
      result_o.exception.tval  = e3_vaddr_i;
    end
    result_o.deferred = deferred;
    result_o.mshr_wait = mshr_wait;
    result_o.mshr_index = mshr_wait ? park_mshr : '0;
    result_o.poisoned = poisoned;
    result_o.sq_full = queue_full;
  end

  // Response of an op that finishes now. Only the route faults, the data of a
  // load that did not deliver is left as it is, and a load that misses where
  // an MSHR completes this cycle still reports that MSHR; the issue side then
  // finds it no longer pending.
  always_comb begin
    response_o = '0;
    response_o.data = (e3_i.op == LsuSc) ? '0 : loaded;
    response_o.vaddr = e3_vaddr_i;
    response_o.paddr = exception_of_route ? '0 : paddr_i;
    response_o.mem_write = mem_write;
    response_o.mem_wdata = size_truncate(amo_new, e3_i.size);
    response_o.exception.valid = exception_of_route;
    response_o.exception.cause = route_cause_i;
    response_o.exception.tval = e3_vaddr_i;
    response_o.deferred = deferred;
    response_o.mshr_wait = load_miss && (mshr_match_i || mshr_free_i);
    response_o.mshr_index = mshr_match_i ? mshr_match_index_i : mshr_alloc_index_i;
    response_o.sq_full = queue_full;
  end

  // The load that parks, with what it waits for
  always_comb begin
    park_o = '0;
    park_o.valid = park_valid;
    park_o.state = park_state;
    park_o.mshr = park_mshr;
    park_o.store = e3_forward_i.index;
    park_o.vaddr = e3_vaddr_i;
    park_o.paddr = paddr_i;
    park_o.set = set_i;
    park_o.size = e3_i.size;
    park_o.mem_unsigned = e3_i.mem_unsigned;
    park_o.speculative = speculative_i;
    park_o.behind = e3_i.behind;
    park_o.epoch = e3_i.epoch;
    park_o.sq_age = e3_i.behind ? e3_i.sq_age : sq_tail_i;
  end

  // The op comes whole; the control reads a few fields
  logic unused_fields;

  assign unused_fields = ^{e3_i, e3_forward_i, lookup_i, paddr_i};

  // Assertions
  `MLN_ASSERT(lookup_result_present, (e3_valid_i && (e3_state_i == E3Lookup)) |-> lookup_mine,
              clk_i, rst_ni)
  `MLN_ASSERT(oldest_never_poisoned, (e3_valid_i && lsu_oldest_i) |-> !poison_i, clk_i, rst_ni)
  // In the shadow cycle of a trap the arrays can still grant an ordered AMO,
  // LR or SC. The kill stops it, so only started_o must come from the oldest.
  `MLN_ASSERT(serializing_only_when_oldest, (e3_valid_i && started_o) |-> lsu_oldest_i, clk_i,
              rst_ni)
  `MLN_COVER(cover_serializing_shadow_kill,
             e3_valid_i && e3_kill_i && started && (e3_i.op inside {LsuLr, LsuSc, LsuAmo}), clk_i,
             rst_ni)
  `MLN_ASSERT(side_effects_never_killed,
              e3_kill_i |-> !((e3_state_i == E3Write) || uncached_wanted || started_o || amo_write_o),
              clk_i, rst_ni)
  `MLN_ASSERT(
      ordered_over_hold,
      (e3_valid_i && ordered_i && (e3_i.op inside {LsuLr, LsuSc, LsuAmo}) && !flush_i && !e3_kill_i) |-> order_ready,
      clk_i, rst_ni)
  `MLN_ASSERT(killed_response_flushed,
              (e3_valid_i && ((e3_state_i == E3Done) || finish_o) && e3_kill_i) |-> flush_i, clk_i,
              rst_ni)
  `MLN_ASSERT(
      replay_load_waits_for_store,
      (e3_valid_i && e3_i.behind && (e3_i.op == LsuLoad) && deliver) |-> !e3_forward_i.unknown_older,
      clk_i, rst_ni)
  `MLN_ASSERT(uncached_result_for_e3,
              uncached_done_i |-> (e3_valid_i && (e3_state_i == E3Uncached)), clk_i, rst_ni)

endmodule
