// LSU pipeline: E1 address, E2 translation and array read, E3 completion

`include "mln_assert.svh"

// E1 adds base and offset and sends the DTLB lookup. E2 reads the L1D for
// loads and searches the store queue. E3 finishes a hit, a forward or a store
// in its first cycle; anything else (translation misses, misses, serializing
// and I/O work) stays in E3 and stalls the pipeline while E3 retries on its
// own: it repeats the lookup, waits for an MSHR or the store queue, or runs
// the uncached access.
module mln_lsu_pipe #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline
    input  mln_pkg::lsu_req_t   lsu_req_i,
    input  logic                exec_hold_i,
    input  logic                kill_e1_i,
    output logic                lsu_stall_o,
    output mln_pkg::lsu_rsp_t   lsu_rsp_o,
    input  logic                lsu_oldest_i,
    input  logic                flush_i,
    output logic                irrevocable_o,
    input  mln_pkg::pmp_state_t pmp_i,
    input  mln_pkg::priv_e      data_priv_i,

    // DTLB
    output logic               dtlb_req_valid_o,
    output mln_pkg::xlen_t     dtlb_req_vaddr_o,
    output mln_pkg::access_e   dtlb_req_access_o,
    output logic               dtlb_req_ad_allowed_o,
    input  mln_pkg::dtlb_rsp_t dtlb_rsp_i,
    input  logic               dtlb_retry_i,

    // Uncached port
    output logic                   uncached_req_valid_o,
    input  logic                   uncached_req_ready_i,
    output mln_pkg::uncached_req_t uncached_req_o,
    input  logic                   uncached_rsp_valid_i,
    input  mln_pkg::uncached_rsp_t uncached_rsp_i,

    // L1D arrays
    output logic                      e2_req_o,
    output mln_lsu_pkg::word_access_t e2_access_o,
    input  logic                      e2_grant_i,
    output logic                      e3_req_o,
    output logic                      e3_lock_o,
    output mln_lsu_pkg::word_access_t e3_access_o,
    input  logic                      e3_grant_i,
    input  mln_lsu_pkg::lookup_t      lookup_i,
    output mln_pkg::line_addr_t       lookup_line_o,

    // Store queue
    output logic                                                 sq_write_o,
    output mln_pkg::sq_entry_t                                   sq_write_entry_o,
    output logic                                                 sq_write_virtual_bit_o,
    input  logic                                                 sq_full_i,
    input  logic                                                 sq_empty_i,
    output mln_lsu_pkg::word_addr_t                              sq_search_word_o,
    output mln_lsu_pkg::byte_mask_t                              sq_search_mask_o,
    output logic                                                 sq_bypass_valid_o,
    output mln_lsu_pkg::word_addr_t                              sq_bypass_word_o,
    output mln_lsu_pkg::byte_mask_t                              sq_bypass_mask_o,
    input  mln_lsu_pkg::sq_forward_t                             sq_search_i,
    output mln_pkg::sq_index_t                                   sq_forward_index_o,
    input  mln_lsu_pkg::word_t                                   sq_forward_data_i,
    input  logic                     [mln_pkg::MaxSqEntries-1:0] sq_entry_valid_i,
    output logic                                                 sq_wanted_o,

    // MSHRs
    output mln_lsu_pkg::mshr_alloc_t mshr_alloc_o,
    input  logic                     mshr_free_i,
    input  mln_pkg::mshr_index_t     mshr_alloc_index_i,
    input  logic                     mshr_match_i,
    input  mln_pkg::mshr_index_t     mshr_match_index_i,
    input  mln_lsu_pkg::mshr_done_t  mshr_done_i,

    // Guarded and reserved lines
    output mln_lsu_pkg::line_guard_t guard_o,
    output logic                     reservation_hold_o,
    output mln_pkg::line_addr_t      reservation_line_o,
    input  logic                     line_removed_i,
    input  mln_pkg::line_addr_t      line_removed_line_i,

    // Stores written by AMO and SC, and I/O stores sent
    input  logic                  drain_busy_i,
    output mln_pkg::trace_drain_t drain_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned SetWidth = $clog2(Cfg.l1d_sets);
  localparam int unsigned SetTopBit = LineOffsetWidth + SetWidth - 1;

  function automatic logic has_address(lsu_op_e op);
    return (op == LsuLoad) || (op == LsuStore) || (op == LsuLr) || (op == LsuSc) || (op == LsuAmo);
  endfunction

  function automatic access_e access_of(lsu_op_e op);
    return ((op == LsuLoad) || (op == LsuLr)) ? AccessRead : AccessWrite;
  endfunction

  // The set index takes bit 12 from the virtual address in the large build
  function automatic set_t set_of(logic [SetTopBit:LineOffsetWidth] index);
    return set_t'(index);
  endfunction

  logic     hold;
  logic     advance;
  logic     stall;

  // ---------------------------------------------------------------------------
  // E1: address generation
  // ---------------------------------------------------------------------------

  logic     e1_valid_q;
  lsu_req_t e1_q;
  xlen_t    e1_vaddr;
  logic     e1_has_address;
  logic     e1_misaligned;
  logic     e1_translate;

  assign e1_vaddr = e1_q.base + {{(XLen - 32) {e1_q.offset[31]}}, e1_q.offset};
  assign e1_has_address = has_address(e1_q.op);
  assign e1_misaligned = e1_has_address && is_misaligned(e1_q.size, e1_vaddr[2:0]);
  assign e1_translate = e1_has_address && !e1_misaligned;

  // Every AMO, LR and SC is performed alone and in order, which covers aq and rl
  lsu_op_t e1_op;
  logic    unused_request;

  assign e1_op = '{
          op: e1_q.op,
          amo_op: e1_q.amo_op,
          size: e1_q.size,
          mem_unsigned: e1_q.mem_unsigned,
          store_data: e1_q.store_data,
          epoch: e1_q.epoch
      };
  assign unused_request = ^{e1_q.valid, e1_q.aq, e1_q.rl, e1_q.rs1_zero, e1_q.rs2_zero, e1_q.seq};

  // ---------------------------------------------------------------------------
  // E2: translation, load read and store queue search
  // ---------------------------------------------------------------------------

  logic      e2_valid_q;
  lsu_op_t   e2_q;
  xlen_t     e2_vaddr_q;
  logic      e2_misaligned_q;
  logic      e2_tlb_live_q;
  dtlb_rsp_t e2_tlb_saved_q;
  dtlb_rsp_t e2_tlb;

  // The DTLB answer belongs to E2 until E3 repeats a lookup
  assign e2_tlb = e2_tlb_live_q ? dtlb_rsp_i : e2_tlb_saved_q;

  // Stores read too, so that a miss starts its write-allocate fill from E3.
  // A stalled E2 does not ask, which would starve the drain below it.
  assign e2_req_o = e2_valid_q && ((e2_q.op == LsuLoad) || (e2_q.op == LsuStore)) &&
      !e2_misaligned_q && !stall;

  always_comb begin
    e2_access_o = '0;
    e2_access_o.read = 1'b1;
    e2_access_o.set = set_of(e2_vaddr_q[SetTopBit:LineOffsetWidth]);
    e2_access_o.tag = e2_tlb.paddr[PaWidth-1:PageOffsetWidth];
    e2_access_o.word = e2_vaddr_q[LineOffsetWidth-1:WordOffsetWidth];
  end

  // ---------------------------------------------------------------------------
  // E3 registers
  // ---------------------------------------------------------------------------

  logic               e3_valid_q;
  lsu_op_t            e3_q;
  xlen_t              e3_vaddr_q;
  logic               e3_misaligned_q;
  dtlb_rsp_t          e3_tlb_q;
  e3_state_e          e3_state_q;
  sq_forward_t        e3_forward_q;
  mshr_index_t        e3_mshr_q;
  sq_index_t          e3_store_wait_q;
  logic               e3_guard_q;
  logic               e3_started_q;
  logic               e3_store_pending_q;
  way_t               e3_way_q;
  word_t              e3_old_word_q;
  lsu_rsp_t           e3_result_q;
  logic               retry_seen_q;
  logic               e3_tlb_own_q;

  // Reservation
  logic               reservation_valid_q;
  line_addr_t         reservation_line_q;
  reservation_count_t reservation_count_q;

  // ---------------------------------------------------------------------------
  // E3 decode
  // ---------------------------------------------------------------------------

  paddr_t             e3_paddr;
  line_addr_t         e3_line;
  word_offset_t       e3_offset;
  byte_mask_t         e3_mask;
  word_t              e3_store_lanes;
  logic               e3_is_read;
  logic               e3_is_fence;
  logic               e3_io;
  logic               e3_pmp_allow;
  logic               e3_needs_order;
  exc_cause_e         cause_misaligned;
  exc_cause_e         cause_page;
  exc_cause_e         cause_access;
  e3_route_e          route;
  exc_cause_e         route_cause;
  logic               reservation_match;

  assign e3_paddr = e3_tlb_q.paddr;
  assign e3_line = e3_paddr[PaWidth-1:LineOffsetWidth];
  assign e3_offset = e3_vaddr_q[WordOffsetWidth-1:0];
  assign e3_mask = size_mask(e3_q.size) << e3_offset;
  assign e3_store_lanes = e3_q.store_data << {e3_offset, 3'b000};
  assign e3_is_read = (e3_q.op == LsuLoad) || (e3_q.op == LsuLr);
  assign e3_is_fence = (e3_q.op == LsuFence) || (e3_q.op == LsuFenceI) || (e3_q.op == LsuSfenceVma);
  assign e3_io = pma_is_io(e3_paddr);
  assign cause_misaligned = e3_is_read ? ExcLoadMisaligned : ExcStoreMisaligned;
  assign cause_page = e3_is_read ? ExcLoadPageFault : ExcStorePageFault;
  assign cause_access = e3_is_read ? ExcLoadAccessFault : ExcStoreAccessFault;
  assign reservation_match = reservation_valid_q && (reservation_line_q == e3_line);

  // Serializing ops wait until they are oldest and every older store is in the L1D
  assign e3_needs_order = (e3_q.op == LsuLr) || (e3_q.op == LsuSc) || (e3_q.op == LsuAmo) ||
      e3_is_fence;

  mln_pmp u_pmp (
      .pmp_i       (pmp_i),
      .addr_i      (e3_paddr),
      .size_bytes_i(5'd1 << e3_q.size),
      .access_i    (access_of(e3_q.op)),
      .priv_i      (data_priv_i),
      .allow_o     (e3_pmp_allow)
  );

  always_comb begin
    route_cause = cause_access;
    if (e3_misaligned_q) begin
      route = RouteFault;
      route_cause = cause_misaligned;
    end else if (e3_is_fence) begin
      route = RouteFence;
    end else if (e3_tlb_q.page_fault) begin
      route = RouteFault;
      route_cause = cause_page;
    end else if (e3_tlb_q.access_fault) begin
      route = RouteFault;
    end else if (!e3_tlb_q.hit) begin
      route = RouteTlbMiss;
    end else if (e3_tlb_q.ad_needed) begin
      route = RouteUpdate;
    end else if (!e3_pmp_allow) begin
      route = RouteFault;
    end else if (e3_io && (e3_q.op != LsuLoad) && (e3_q.op != LsuStore)) begin
      route = RouteFault;
    end else if (e3_io) begin
      route = RouteIo;
    end else begin
      route = RouteCache;
    end
  end

  // ---------------------------------------------------------------------------
  // E3 control
  // ---------------------------------------------------------------------------

  e3_state_e     e3_state_d;
  logic          finish_now;
  logic          to_done;
  lsu_rsp_t      result;
  logic          store_accept;
  logic          tlb_request;
  logic          uncached_start;
  logic          guard_set;
  logic          guard_clear;
  logic          reservation_set;
  logic          reservation_clear;
  logic          capture_old;
  logic          started;
  logic          amo_write;
  sq_index_t     store_wait_d;
  mshr_index_t   mshr_d;
  xlen_t         amo_old;
  xlen_t         amo_operand;
  xlen_t         amo_new;
  word_t         write_word;
  logic          lookup_mine;
  logic          mshr_done_mine;
  logic          order_ready;
  logic          uncached_done;
  logic          uncached_idle;
  uncached_req_t uncached_start_req;

  assign lookup_mine = lookup_i.valid &&
      ((lookup_i.client == ClientE3) || (lookup_i.client == ClientE2));
  assign mshr_done_mine = mshr_done_i.valid && (mshr_done_i.index == e3_mshr_q);
  assign order_ready = lsu_oldest_i && sq_empty_i;

  // AMO arithmetic on the word read in the previous step
  assign amo_old = load_extract(e3_old_word_q, e3_offset, e3_q.size, 1'b0);
  assign amo_operand = (e3_q.size == Size4) ? XLen'(signed'(e3_q.store_data[31:0])) :
      e3_q.store_data;
  always_comb begin
    if (e3_q.op == LsuAmo) begin
      amo_new = amo_compute(e3_q.amo_op, amo_old, amo_operand);
    end else begin
      amo_new = e3_q.store_data;
    end
  end

  assign write_word = merge_bytes(e3_old_word_q, amo_new << {e3_offset, 3'b000}, e3_mask);

  always_comb begin
    e3_state_d = e3_state_q;
    finish_now = 1'b0;
    to_done = 1'b0;
    result = '0;
    result.vaddr = e3_vaddr_q;
    store_accept = 1'b0;
    tlb_request = 1'b0;
    uncached_start = 1'b0;
    guard_set = 1'b0;
    guard_clear = 1'b0;
    reservation_set = 1'b0;
    reservation_clear = 1'b0;
    capture_old = 1'b0;
    started = 1'b0;
    amo_write = 1'b0;
    store_wait_d = e3_store_wait_q;
    mshr_d = e3_mshr_q;
    e3_req_o = 1'b0;
    e3_lock_o = 1'b0;
    e3_access_o = '0;
    e3_access_o.set = set_of(e3_vaddr_q[SetTopBit:LineOffsetWidth]);
    e3_access_o.tag = e3_paddr[PaWidth-1:PageOffsetWidth];
    e3_access_o.word = e3_vaddr_q[LineOffsetWidth-1:WordOffsetWidth];
    e3_access_o.way = e3_way_q;
    e3_access_o.wdata = write_word;
    mshr_alloc_o = '0;
    mshr_alloc_o.line = e3_line;
    mshr_alloc_o.set = set_of(e3_vaddr_q[SetTopBit:LineOffsetWidth]);

    if (e3_valid_q) begin
      unique case (e3_state_q)
        E3Check, E3Lookup: begin
          e3_state_d = E3Check;
          if (route == RouteFault) begin
            finish_now = 1'b1;
            result.exception.valid = 1'b1;
            result.exception.cause = route_cause;
            result.exception.tval = e3_vaddr_q;
          end else if (route == RouteFence) begin
            if (order_ready) begin
              to_done = 1'b1;
            end
          end else if (route == RouteTlbMiss) begin
            // A miss answered in E2 may be stale, because walks of older ops
            // can end (and their retry be used up) before this op reaches E3,
            // so the first E3 lookup does not wait for a retry.
            if (retry_seen_q || !e3_tlb_own_q) begin
              tlb_request = 1'b1;
              e3_state_d  = E3TlbWait;
            end
          end else if (route == RouteUpdate) begin
            if (lsu_oldest_i) begin
              tlb_request = 1'b1;
              e3_state_d  = E3TlbWait;
            end
          end else if (route == RouteIo) begin
            if (lsu_oldest_i && !flush_i && !drain_busy_i && uncached_idle &&
                ((e3_q.op == LsuLoad) || sq_empty_i)) begin
              uncached_start = 1'b1;
              started = 1'b1;
              e3_state_d = E3Uncached;
            end
          end else if (e3_q.op == LsuStore) begin
            if (!sq_full_i) begin
              finish_now = 1'b1;
              store_accept = 1'b1;
              result.mem_write = 1'b1;
              result.mem_wdata = size_truncate(e3_q.store_data, e3_q.size);
            end
            // The drain takes one store at a time, so a store that misses
            // fetches its line now rather than when it reaches the head.
            if ((e3_state_q == E3Lookup) && lookup_mine && !lookup_i.hit && !mshr_match_i &&
                mshr_free_i) begin
              mshr_alloc_o.valid = 1'b1;
            end
          end else if ((e3_state_q == E3Lookup) && lookup_mine) begin
            // Lookup result of a cacheable access
            guard_clear = 1'b1;
            if ((e3_q.op == LsuLoad) && e3_forward_q.overlap) begin
              if (e3_forward_q.covered) begin
                finish_now = 1'b1;
                result.data =
                    load_extract(sq_forward_data_i, e3_offset, e3_q.size, e3_q.mem_unsigned);
              end else begin
                store_wait_d = e3_forward_q.index;
                e3_state_d   = E3WaitStore;
              end
            end else if (lookup_i.hit) begin
              unique case (e3_q.op)
                LsuLoad, LsuLr: begin
                  finish_now = 1'b1;
                  result.data = load_extract(lookup_i.word, e3_offset, e3_q.size, e3_q.mem_unsigned);
                  reservation_set = e3_q.op == LsuLr;
                end
                default: begin
                  capture_old = 1'b1;
                  e3_req_o = 1'b1;
                  e3_lock_o = 1'b1;
                  e3_state_d = E3Write;
                end
              endcase
            end else if (e3_q.op == LsuSc) begin
              to_done = 1'b1;
              result.data = XLen'(1);
              reservation_clear = 1'b1;
            end else if (mshr_match_i) begin
              if (mshr_done_i.valid && (mshr_done_i.index == mshr_match_index_i)) begin
                e3_state_d = E3Check;
              end else begin
                mshr_d = mshr_match_index_i;
                e3_state_d = E3WaitMshr;
              end
            end else if (mshr_free_i) begin
              mshr_alloc_o.valid = 1'b1;
              mshr_d = mshr_alloc_index_i;
              e3_state_d = E3WaitMshr;
            end else begin
              e3_state_d = E3WaitFree;
            end
          end else if ((e3_q.op == LsuLoad) || order_ready) begin
            // Cacheable access that still needs its lookup
            if ((e3_q.op == LsuSc) && !reservation_match) begin
              to_done = 1'b1;
              result.data = XLen'(1);
              reservation_clear = 1'b1;
            end else begin
              e3_req_o = 1'b1;
              e3_access_o.read = 1'b1;
              e3_lock_o = (e3_q.op == LsuAmo) || (e3_q.op == LsuSc);
              if (e3_grant_i) begin
                started = e3_q.op != LsuLoad;
                e3_state_d = E3Lookup;
              end else begin
                e3_state_d = E3Check;
              end
            end
          end else begin
            e3_state_d = E3Check;
          end
        end

        E3Write: begin
          e3_req_o = 1'b1;
          e3_access_o.write = 1'b1;
          amo_write = 1'b1;
          finish_now = 1'b1;
          result.mem_write = 1'b1;
          result.mem_wdata = size_truncate(amo_new, e3_q.size);
          if (e3_q.op == LsuAmo) begin
            result.data = amo_old;
          end else begin
            reservation_clear = 1'b1;
          end
        end

        E3TlbWait: begin
          e3_state_d = E3Check;
        end

        E3WaitMshr: begin
          if (mshr_done_mine) begin
            if (mshr_done_i.error) begin
              to_done = 1'b1;
              result.exception.valid = 1'b1;
              result.exception.cause = cause_access;
              result.exception.tval = e3_vaddr_q;
            end else begin
              guard_set  = 1'b1;
              e3_state_d = E3Check;
            end
          end
        end

        E3WaitFree: begin
          if (mshr_done_i.valid) begin
            e3_state_d = E3Check;
          end
        end

        E3WaitStore: begin
          if (!sq_entry_valid_i[e3_store_wait_q]) begin
            e3_state_d = E3Check;
          end
        end

        E3Uncached: begin
          if (uncached_done) begin
            to_done = 1'b1;
            if (uncached_rsp_i.error) begin
              result.exception.valid = 1'b1;
              result.exception.cause = cause_access;
              result.exception.tval  = e3_vaddr_q;
            end else if (e3_q.op == LsuStore) begin
              result.mem_write = 1'b1;
              result.mem_wdata = size_truncate(e3_q.store_data, e3_q.size);
            end else begin
              result.data = load_extract(uncached_rsp_i.rdata, '0, e3_q.size, e3_q.mem_unsigned);
            end
          end
        end

        default: begin
        end
      endcase
    end

    if (finish_now || to_done) begin
      e3_state_d = E3Done;
    end
  end

  assign stall = e3_valid_q && (e3_state_q != E3Done) && !finish_now;
  assign lsu_stall_o = stall;
  assign hold = exec_hold_i || stall;
  assign advance = !hold;

  always_comb begin
    lsu_rsp_o = (e3_state_q == E3Done) ? e3_result_q : result;
    lsu_rsp_o.valid = e3_valid_q && ((e3_state_q == E3Done) || finish_now);
  end

  // The E3 op leaves at the end of this cycle
  logic e3_leave;
  logic e3_store_leave;

  assign e3_leave = e3_valid_q && !stall && !exec_hold_i && !flush_i;
  assign e3_store_leave = (e3_state_q == E3Done) ? e3_store_pending_q : store_accept;

  // ---------------------------------------------------------------------------
  // Store queue
  // ---------------------------------------------------------------------------

  assign sq_write_o = e3_leave && e3_store_leave;

  always_comb begin
    sq_write_entry_o = '0;
    sq_write_entry_o.state = SqSpeculative;
    sq_write_entry_o.epoch = e3_q.epoch;
    sq_write_entry_o.addr_known = 1'b1;
    sq_write_entry_o.data_known = 1'b1;
    sq_write_entry_o.io = 1'b0;
    sq_write_entry_o.paddr = e3_paddr;
    sq_write_entry_o.byte_mask = e3_mask;
    sq_write_entry_o.data = e3_store_lanes;
  end

  assign sq_write_virtual_bit_o = e3_vaddr_q[PageOffsetWidth];

  // E3 searches for its own lookups, E2 otherwise
  logic e3_search;

  assign e3_search = e3_req_o && e3_access_o.read;

  always_comb begin
    if (e3_search) begin
      sq_search_word_o = e3_paddr[PaWidth-1:WordOffsetWidth];
      sq_search_mask_o = e3_mask;
    end else begin
      sq_search_word_o = e2_tlb.paddr[PaWidth-1:WordOffsetWidth];
      sq_search_mask_o = size_mask(e2_q.size) << e2_vaddr_q[WordOffsetWidth-1:0];
    end
  end

  assign sq_bypass_valid_o = !e3_search && e3_valid_q && e3_store_leave && !stall;
  assign sq_bypass_word_o = e3_paddr[PaWidth-1:WordOffsetWidth];
  assign sq_bypass_mask_o = e3_mask;
  assign sq_forward_index_o = e3_forward_q.index;

  assign sq_wanted_o = e3_valid_q && (((e3_state_q == E3Check) && !sq_empty_i &&
      (e3_needs_order || ((route == RouteIo) && (e3_q.op == LsuStore)) ||
      ((route == RouteCache) && (e3_q.op == LsuStore)))) || (e3_state_q == E3WaitStore));

  assign lookup_line_o = e3_line;

  // ---------------------------------------------------------------------------
  // DTLB port
  // ---------------------------------------------------------------------------

  logic e1_request;

  assign e1_request = e1_valid_q && e1_translate && advance && !kill_e1_i && !flush_i;
  assign dtlb_req_valid_o = e1_request || tlb_request;
  assign dtlb_req_vaddr_o = tlb_request ? e3_vaddr_q : e1_vaddr;
  assign dtlb_req_access_o = tlb_request ? access_of(e3_q.op) : access_of(e1_q.op);
  assign dtlb_req_ad_allowed_o = tlb_request && lsu_oldest_i;

  // ---------------------------------------------------------------------------
  // Uncached port
  // ---------------------------------------------------------------------------

  always_comb begin
    uncached_start_req = '0;
    uncached_start_req.write = e3_q.op == LsuStore;
    uncached_start_req.addr = e3_paddr;
    uncached_start_req.size = e3_q.size;
    uncached_start_req.wdata = size_truncate(e3_q.store_data, e3_q.size);
  end

  mln_lsu_uncached u_uncached (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (uncached_start),
      .start_req_i(uncached_start_req),
      .flush_i    (flush_i),
      .idle_o     (uncached_idle),
      .done_o     (uncached_done),
      .req_valid_o(uncached_req_valid_o),
      .req_ready_i(uncached_req_ready_i),
      .req_o      (uncached_req_o),
      .rsp_valid_i(uncached_rsp_valid_i)
  );

  // ---------------------------------------------------------------------------
  // Guard, reservation and status
  // ---------------------------------------------------------------------------

  assign guard_o.valid = e3_valid_q && e3_guard_q;
  assign guard_o.line = e3_line;
  assign reservation_hold_o = reservation_valid_q && (reservation_count_q != '0);
  assign reservation_line_o = reservation_line_q;

  // Raised the cycle after the access starts; a flush in the starting cycle
  // finds nothing performed yet and no uncached request sent.
  // The pipeline keeps its own mark on an op that performed before leaving E3,
  // so this covers only the op in E3 and the uncached access on the bus.
  assign irrevocable_o = (e3_valid_q && e3_started_q) || !uncached_idle;

  always_comb begin
    drain_o = '0;
    if (amo_write) begin
      drain_o.valid = 1'b1;
      drain_o.paddr = {e3_paddr[PaWidth-1:WordOffsetWidth], 3'b000};
      drain_o.byte_mask = e3_mask;
      drain_o.data = write_word;
    end else if (e3_valid_q && (e3_state_q == E3Uncached) && uncached_done &&
                 !uncached_rsp_i.error && (e3_q.op == LsuStore)) begin
      drain_o.valid = 1'b1;
      drain_o.paddr = {e3_paddr[PaWidth-1:WordOffsetWidth], 3'b000};
      drain_o.byte_mask = e3_mask;
      drain_o.data = e3_store_lanes;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_q <= '0;
      e2_valid_q <= 1'b0;
      e2_q <= '0;
      e2_vaddr_q <= '0;
      e2_misaligned_q <= 1'b0;
      e2_tlb_live_q <= 1'b0;
      e2_tlb_saved_q <= '0;
      e3_valid_q <= 1'b0;
      e3_q <= '0;
      e3_vaddr_q <= '0;
      e3_misaligned_q <= 1'b0;
      e3_tlb_q <= '0;
      e3_state_q <= E3Check;
      e3_forward_q <= '0;
      e3_mshr_q <= '0;
      e3_store_wait_q <= '0;
      e3_guard_q <= 1'b0;
      e3_started_q <= 1'b0;
      e3_store_pending_q <= 1'b0;
      e3_way_q <= '0;
      e3_old_word_q <= '0;
      e3_result_q <= '0;
      retry_seen_q <= 1'b0;
      e3_tlb_own_q <= 1'b0;
      reservation_valid_q <= 1'b0;
      reservation_line_q <= '0;
      reservation_count_q <= '0;
    end else begin
      // E1
      if (flush_i) begin
        e1_valid_q <= 1'b0;
      end else if (advance) begin
        e1_valid_q <= lsu_req_i.valid;
        e1_q <= lsu_req_i;
      end else if (kill_e1_i) begin
        e1_valid_q <= 1'b0;
      end

      // E2
      e2_tlb_saved_q <= e2_tlb;
      if (tlb_request) begin
        e2_tlb_live_q <= 1'b0;
      end
      if (flush_i) begin
        e2_valid_q <= 1'b0;
      end else if (advance) begin
        e2_valid_q <= e1_valid_q && !kill_e1_i;
        e2_q <= e1_op;
        e2_vaddr_q <= e1_vaddr;
        e2_misaligned_q <= e1_misaligned;
        e2_tlb_live_q <= e1_request;
      end

      // E3 entry, state and results
      if (flush_i) begin
        e3_valid_q <= 1'b0;
        e3_state_q <= E3Check;
        e3_guard_q <= 1'b0;
        e3_started_q <= 1'b0;
        e3_store_pending_q <= 1'b0;
      end else if (advance) begin
        e3_valid_q <= e2_valid_q;
        e3_q <= e2_q;
        e3_vaddr_q <= e2_vaddr_q;
        e3_misaligned_q <= e2_misaligned_q;
        e3_tlb_q <= e2_tlb;
        e3_tlb_own_q <= 1'b0;
        e3_state_q <= (e2_req_o && e2_grant_i) ? E3Lookup : E3Check;
        e3_forward_q <= sq_search_i;
        e3_guard_q <= 1'b0;
        e3_started_q <= 1'b0;
        e3_store_pending_q <= 1'b0;
      end else begin
        e3_state_q <= e3_state_d;
        if (e3_req_o && e3_grant_i && e3_access_o.read) begin
          e3_forward_q <= sq_search_i;
        end
        if (e3_state_q == E3TlbWait) begin
          e3_tlb_q <= dtlb_rsp_i;
          e3_tlb_own_q <= 1'b1;
        end
        if (guard_set) begin
          e3_guard_q <= 1'b1;
        end else if (guard_clear) begin
          e3_guard_q <= 1'b0;
        end
        if (started) begin
          e3_started_q <= 1'b1;
        end
        if (finish_now || to_done) begin
          e3_result_q <= result;
          e3_store_pending_q <= store_accept;
          e3_guard_q <= 1'b0;
        end
      end
      e3_mshr_q <= mshr_d;
      e3_store_wait_q <= store_wait_d;
      if (capture_old) begin
        e3_old_word_q <= lookup_i.word;
        e3_way_q <= lookup_i.way;
      end

      // A walk can end while the missed op is still in E2, and lookups of
      // younger ops must not consume that retry, so only E3 clears it.
      if (tlb_request) begin
        retry_seen_q <= 1'b0;
      end
      if (dtlb_retry_i) begin
        retry_seen_q <= 1'b1;
      end

      // Reservation
      if (reservation_count_q != '0) begin
        reservation_count_q <= reservation_count_q - 1'b1;
      end
      if (reservation_set) begin
        reservation_valid_q <= 1'b1;
        reservation_line_q  <= e3_line;
        reservation_count_q <= ReservationCountWidth'(ReservationHoldCycles);
      end
      if (reservation_clear || flush_i ||
          (line_removed_i && (line_removed_line_i == reservation_line_q))) begin
        reservation_valid_q <= 1'b0;
        reservation_count_q <= '0;
      end

    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MLN_ASSERT(request_only_when_moving, lsu_req_i.valid |-> advance, clk_i, rst_ni)
  `MLN_ASSERT(no_flush_when_irrevocable,
              flush_i |-> !(e3_valid_q && (e3_started_q || (e3_state_q == E3Write))), clk_i, rst_ni)
  `MLN_ASSERT(rmw_write_granted, (e3_valid_q && (e3_state_q == E3Write)) |-> e3_grant_i, clk_i,
              rst_ni)
  `MLN_ASSERT(lookup_result_present, (e3_valid_q && (e3_state_q == E3Lookup)) |-> lookup_mine,
              clk_i, rst_ni)
  `MLN_ASSERT(
      forward_from_live_entry,
      (e3_valid_q && (e3_state_q == E3Lookup) && (e3_q.op == LsuLoad) && (route == RouteCache) && e3_forward_q.covered) |-> sq_entry_valid_i[e3_forward_q.index],
      clk_i, rst_ni)
  `MLN_ASSERT(serializing_only_when_oldest, (e3_valid_q && started) |-> lsu_oldest_i, clk_i, rst_ni)
  `MLN_ASSERT(uncached_result_for_e3, uncached_done |-> (e3_valid_q && (e3_state_q == E3Uncached)),
              clk_i, rst_ni)
  `MLN_ASSERT(response_when_finished, lsu_rsp_o.valid |-> !lsu_stall_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(stall_known, lsu_stall_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(dtlb_request_known, dtlb_req_valid_o, clk_i, rst_ni)

endmodule
