// LSU pipeline: E1 address, E2 translation and array read, E3 completion

`include "mln_assert.svh"

// E1 adds base and offset and sends the DTLB lookup. E2 reads the L1D for
// loads and stores, searches the store queue and checks PMP on the DTLB
// answer. E3 finishes a hit, a forward or a store in its first cycle; a load
// that cannot finish (miss, line filling, no free MSHR, partial overlap)
// leaves anyway as the parked load. Everything else that stays in E3
// (translation misses, serializing and I/O work, a full store queue) stalls
// the pipeline, and that stall is worked out from E3 registers only, never
// from this cycle's tag compare, DTLB answer or PMP result.
module mln_lsu_pipe #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline
    input  mln_pkg::lsu_req_t     lsu_req_i,
    input  logic                  exec_hold_i,
    input  logic                  kill_e1_i,
    input  logic                  kill_e2_i,
    output logic                  lsu_stall_o,
    output mln_pkg::lsu_rsp_t     lsu_rsp_o,
    input  logic                  lsu_oldest_i,
    input  logic                  flush_i,
    output logic                  irrevocable_o,
    input  mln_pkg::spec_ctl_t    spec_ctl_i,
    input  mln_pkg::trigger_cfg_t trigger_cfg_i,

    // PMP check of the DTLB answer
    output mln_pkg::paddr_t        pmp_addr_o,
    output logic             [4:0] pmp_size_bytes_o,
    output mln_pkg::access_e       pmp_access_o,
    input  logic                   pmp_allow_i,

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
    output logic                     sq_write_o,
    output mln_pkg::sq_entry_t       sq_write_entry_o,
    output logic                     sq_write_virtual_bit_o,
    input  logic                     sq_full_i,
    input  logic                     sq_empty_i,
    input  mln_pkg::sq_pointer_t     sq_tail_i,
    output logic                     sq_update_o,
    output mln_pkg::sq_index_t       sq_update_index_o,
    output mln_lsu_pkg::sq_update_t  sq_update_data_o,
    input  logic                     sq_update_addr_known_i,
    output mln_lsu_pkg::word_addr_t  sq_search_word_o,
    output mln_lsu_pkg::byte_mask_t  sq_search_mask_o,
    output mln_pkg::sq_pointer_t     sq_search_limit_o,
    output logic                     sq_bypass_valid_o,
    input  mln_lsu_pkg::sq_forward_t sq_search_i,
    output mln_pkg::sq_index_t       sq_forward_index_o,
    input  mln_lsu_pkg::word_t       sq_forward_data_i,
    output logic                     sq_wanted_o,

    // MSHRs
    output mln_lsu_pkg::mshr_alloc_t mshr_alloc_o,
    output mln_lsu_pkg::mshr_join_t  mshr_join_o,
    input  logic                     mshr_free_i,
    input  mln_pkg::mshr_index_t     mshr_alloc_index_i,
    input  logic                     mshr_match_i,
    input  mln_pkg::mshr_index_t     mshr_match_index_i,
    input  mln_lsu_pkg::mshr_done_t  mshr_done_i,

    // Parked load and speculative marks
    output mln_lsu_pkg::park_entry_t park_enter_o,
    input  logic                     park_stalled_i,
    input  logic                     park_probe_valid_i,
    input  mln_pkg::line_addr_t      park_probe_line_i,
    output mln_lsu_pkg::mark_req_t   mark_o,
    output mln_lsu_pkg::mark_req_t   mark_candidate_o,
    output logic                     e3_leave_o,
    output mln_lsu_pkg::set_t        alias_probe_set_o,
    output mln_pkg::epoch_mask_t     alias_probe_epochs_o,
    input  logic                     alias_probe_i,
    output mln_pkg::spec_fail_req_t  fail_o,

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

  logic hold;
  logic advance;
  logic stall;
  logic spec_live;
  logic unused_spec_ctl;

  assign spec_live = spec_ctl_i.mode != ModeNonSpeculative;

  assign unused_spec_ctl = ^{spec_ctl_i.current_epoch, spec_ctl_i.commit, spec_ctl_i.commit_epoch,
                             spec_ctl_i.fail, spec_ctl_i.fail_epochs};

  // ---------------------------------------------------------------------------
  // E1 and E2
  // ---------------------------------------------------------------------------

  // These are the front's stage registers, hence the _q names
  logic      e1_valid_q;
  logic      e1_request;
  xlen_t     e1_vaddr;
  access_e   e1_access;
  logic      e2_valid_q;
  lsu_op_t   e2_q;
  xlen_t     e2_vaddr_q;
  logic      e2_misaligned_q;
  dtlb_rsp_t e2_tlb;
  logic      e2_kill;
  logic      tlb_request;

  mln_lsu_front #(
      .Cfg(Cfg)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .advance_i       (advance),
      .stall_i         (stall),
      .kill_e1_i       (kill_e1_i),
      .kill_e2_i       (kill_e2_i),
      .flush_i         (flush_i),
      .lsu_req_i       (lsu_req_i),
      .tlb_request_e3_i(tlb_request),
      .e1_tlb_request_o(e1_request),
      .e1_vaddr_o      (e1_vaddr),
      .e1_access_o     (e1_access),
      .dtlb_rsp_i      (dtlb_rsp_i),
      .e1_valid_o      (e1_valid_q),
      .e2_valid_o      (e2_valid_q),
      .e2_o            (e2_q),
      .e2_vaddr_o      (e2_vaddr_q),
      .e2_misaligned_o (e2_misaligned_q),
      .e2_tlb_o        (e2_tlb),
      .e2_kill_o       (e2_kill),
      .e2_req_o        (e2_req_o),
      .e2_access_o     (e2_access_o)
  );

  // Load and store triggers on the virtual address, registered into E3
  logic                   e2_trigger_hit;
  logic                   e2_trigger_debug;
  logic [NumTriggers-1:0] unused_trigger_match;

  mln_trigger_match u_trigger_match (
      .cfg_i          (trigger_cfg_i),
      .execute_i      (1'b0),
      .load_i         ((e2_q.op == LsuLoad) || (e2_q.op == LsuLr) || (e2_q.op == LsuAmo)),
      .store_i        ((e2_q.op == LsuStore) || (e2_q.op == LsuSc) || (e2_q.op == LsuAmo)),
      .high_i         (e2_vaddr_q[XLen-1:1]),
      .low_i          (e2_vaddr_q[0]),
      .address_match_o(unused_trigger_match),
      .hit_o          (e2_trigger_hit),
      .enter_debug_o  (e2_trigger_debug)
  );

  // ---------------------------------------------------------------------------
  // E3 registers
  // ---------------------------------------------------------------------------

  logic        e3_valid_q;
  lsu_op_t     e3_q;
  xlen_t       e3_vaddr_q;
  logic        e3_misaligned_q;
  logic        e3_trigger_q;
  logic        e3_trigger_debug_q;
  dtlb_rsp_t   e3_tlb_q;
  logic        e3_pmp_allow_q;
  e3_state_e   e3_state_q;
  sq_forward_t e3_forward_q;
  mshr_index_t e3_mshr_q;
  logic        e3_guard_q;
  logic        e3_started_q;
  logic        e3_start_new_q;
  logic        e3_store_pending_q;
  logic        e3_update_pending_q;
  way_t        e3_way_q;
  word_t       e3_old_word_q;
  lsu_rsp_t    e3_result_q;
  park_entry_t e3_park_q;
  logic        retry_seen_q;
  logic        e3_tlb_own_q;

  // Reservation
  logic        reservation_valid;

  // ---------------------------------------------------------------------------
  // PMP on the DTLB answer, registered into E3
  // ---------------------------------------------------------------------------

  // E3 repeats a lookup only while E2 stands still, so one checker serves both
  mem_size_e   pmp_size;

  always_comb begin
    if (e3_valid_q && (e3_state_q == E3TlbWait)) begin
      pmp_addr_o   = dtlb_rsp_i.paddr;
      pmp_size     = e3_q.size;
      pmp_access_o = access_of(e3_q.op);
    end else begin
      pmp_addr_o   = e2_tlb.paddr;
      pmp_size     = e2_q.size;
      pmp_access_o = access_of(e2_q.op);
    end
  end

  assign pmp_size_bytes_o = 5'd1 << pmp_size;

  // ---------------------------------------------------------------------------
  // E3 decode and control
  // ---------------------------------------------------------------------------

  paddr_t       e3_paddr;
  line_addr_t   e3_line;
  set_t         e3_set;
  word_offset_t e3_offset;
  byte_mask_t   e3_mask;
  word_t        e3_store_lanes;
  logic         e3_speculative;
  logic         e3_uncommitted;
  logic         e3_new_entry;
  logic         e3_store_blocked;
  logic         e3_needs_order;
  e3_route_e    route;
  logic         poison;
  exc_cause_e   route_cause;
  exc_cause_e   cause_access;
  logic         e3_free;
  logic         e3_kill;

  mln_lsu_e3_route #(
      .Cfg(Cfg)
  ) u_e3_route (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .e3_valid_i        (e3_valid_q),
      .e3_i              (e3_q),
      .e3_vaddr_i        (e3_vaddr_q),
      .e3_misaligned_i   (e3_misaligned_q),
      .e3_trigger_i      (e3_trigger_q),
      .e3_trigger_debug_i(e3_trigger_debug_q),
      .e3_tlb_i          (e3_tlb_q),
      .e3_pmp_allow_i    (e3_pmp_allow_q),
      .e3_state_i        (e3_state_q),
      .spec_live_i       (spec_live),
      .sq_full_i         (sq_full_i),
      .paddr_o           (e3_paddr),
      .line_o            (e3_line),
      .set_o             (e3_set),
      .offset_o          (e3_offset),
      .mask_o            (e3_mask),
      .store_lanes_o     (e3_store_lanes),
      .speculative_o     (e3_speculative),
      .uncommitted_o     (e3_uncommitted),
      .new_entry_o       (e3_new_entry),
      .store_blocked_o   (e3_store_blocked),
      .needs_order_o     (e3_needs_order),
      .route_o           (route),
      .poison_o          (poison),
      .route_cause_o     (route_cause),
      .cause_access_o    (cause_access),
      .free_o            (e3_free)
  );

  // The registered flush drops the E3 op, which then makes no change anywhere.
  // A fail always comes with the flush.
  assign e3_kill = e3_valid_q && flush_i;

  // The flush does not lift the stall in its own cycle
  assign stall   = e3_valid_q && !e3_free;

  e3_state_e     e3_state_d;
  logic          finish_now;
  logic          to_done;
  lsu_rsp_t      response;
  lsu_rsp_t      result;
  park_entry_t   park_result;
  logic          store_accept;
  logic          store_update;
  logic          tlb_port;
  logic          uncached_start;
  logic          guard_set;
  logic          guard_clear;
  logic          reservation_set;
  logic          reservation_clear;
  logic          capture_old;
  logic          started;
  logic          amo_write;
  logic          load_mark;
  logic          partial_fail;
  mshr_index_t   mshr_d;
  word_t         write_word;
  logic          uncached_done;
  logic          uncached_idle;
  uncached_rsp_t uncached_rsp;

  // The E3 op is oldest with an empty store queue and stays in E3. Both hold
  // in the next cycle: nothing older can appear, and no store enters the
  // queue while E3 holds an op.
  logic          ordered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_q <= 1'b0;
    end else begin
      ordered_q <= e3_valid_q && lsu_oldest_i && sq_empty_i && hold && !flush_i;
    end
  end

  mln_lsu_e3_control u_e3_control (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .e3_valid_i         (e3_valid_q),
      .e3_i               (e3_q),
      .e3_vaddr_i         (e3_vaddr_q),
      .e3_state_i         (e3_state_q),
      .e3_forward_i       (e3_forward_q),
      .e3_mshr_i          (e3_mshr_q),
      .e3_old_word_i      (e3_old_word_q),
      .e3_way_i           (e3_way_q),
      .retry_seen_i       (retry_seen_q),
      .e3_tlb_own_i       (e3_tlb_own_q),
      .e3_kill_i          (e3_kill),
      .paddr_i            (e3_paddr),
      .line_i             (e3_line),
      .set_i              (e3_set),
      .offset_i           (e3_offset),
      .mask_i             (e3_mask),
      .speculative_i      (e3_speculative),
      .new_entry_i        (e3_new_entry),
      .store_blocked_i    (e3_store_blocked),
      .route_i            (route),
      .poison_i           (poison),
      .route_cause_i      (route_cause),
      .cause_access_i     (cause_access),
      .lsu_oldest_i       (lsu_oldest_i),
      .ordered_i          (ordered_q),
      .flush_i            (flush_i),
      .drain_busy_i       (drain_busy_i),
      .e3_req_o           (e3_req_o),
      .e3_lock_o          (e3_lock_o),
      .e3_access_o        (e3_access_o),
      .e3_grant_i         (e3_grant_i),
      .lookup_i           (lookup_i),
      .sq_empty_i         (sq_empty_i),
      .sq_tail_i          (sq_tail_i),
      .sq_forward_data_i  (sq_forward_data_i),
      .mshr_alloc_o       (mshr_alloc_o),
      .mshr_join_o        (mshr_join_o),
      .mshr_free_i        (mshr_free_i),
      .mshr_alloc_index_i (mshr_alloc_index_i),
      .mshr_match_i       (mshr_match_i),
      .mshr_match_index_i (mshr_match_index_i),
      .mshr_done_i        (mshr_done_i),
      .uncached_idle_i    (uncached_idle),
      .uncached_done_i    (uncached_done),
      .uncached_rsp_i     (uncached_rsp),
      .reservation_valid_i(reservation_valid),
      .reservation_line_i (reservation_line_o),
      .state_o            (e3_state_d),
      .finish_o           (finish_now),
      .done_o             (to_done),
      .response_o         (response),
      .result_o           (result),
      .park_o             (park_result),
      .store_accept_o     (store_accept),
      .store_update_o     (store_update),
      .tlb_port_o         (tlb_port),
      .tlb_request_o      (tlb_request),
      .uncached_start_o   (uncached_start),
      .guard_set_o        (guard_set),
      .guard_clear_o      (guard_clear),
      .reservation_set_o  (reservation_set),
      .reservation_clear_o(reservation_clear),
      .capture_old_o      (capture_old),
      .started_o          (started),
      .amo_write_o        (amo_write),
      .load_mark_o        (load_mark),
      .partial_fail_o     (partial_fail),
      .mshr_o             (mshr_d),
      .write_word_o       (write_word)
  );

  assign lsu_stall_o = stall;
  assign hold = exec_hold_i || stall;
  assign advance = !hold;

  // Queue positions are read at the output, because only E3 moves the tail
  always_comb begin
    lsu_rsp_o = (e3_state_q == E3Done) ? e3_result_q : response;
    lsu_rsp_o.valid = e3_valid_q && !flush_i && ((e3_state_q == E3Done) || finish_now);
    lsu_rsp_o.sq_age = e3_q.behind ? e3_q.sq_age : sq_tail_i;
    lsu_rsp_o.sq_index = e3_q.behind ? e3_q.sq_index : sq_tail_i[SqIndexWidth-1:0];
  end

  // The E3 op leaves at the end of this cycle
  logic        e3_move;
  logic        e3_leave;
  logic        e3_store_leave;
  logic        e3_update_leave;
  park_entry_t e3_park;

  assign e3_move = e3_valid_q && !stall && !exec_hold_i;
  assign e3_leave = e3_move && !flush_i;
  assign e3_store_leave = (e3_state_q == E3Done) ? e3_store_pending_q : store_accept;
  assign e3_update_leave = (e3_state_q == E3Done) ? e3_update_pending_q : store_update;
  assign e3_park = (e3_state_q == E3Done) ? e3_park_q : park_result;

  always_comb begin
    park_enter_o = e3_park;
    park_enter_o.valid = e3_leave && e3_park.valid;
  end

  // ---------------------------------------------------------------------------
  // Store queue, marks and fails
  // ---------------------------------------------------------------------------

  logic e3_search;

  assign e3_search = e3_req_o && e3_access_o.read;

  mln_lsu_e3_queue u_e3_queue (
      .e3_live_i             (e3_valid_q && !flush_i),
      .e3_move_i             (e3_move),
      .e3_leave_i            (e3_leave),
      .e3_store_leave_i      (e3_store_leave),
      .e3_update_leave_i     (e3_update_leave),
      .e3_i                  (e3_q),
      .e3_paddr_i            (e3_paddr),
      .e3_mask_i             (e3_mask),
      .e3_store_lanes_i      (e3_store_lanes),
      .e3_virtual_bit_i      (e3_vaddr_q[PageOffsetWidth]),
      .e3_set_i              (e3_set),
      .e3_line_i             (e3_line),
      .e3_search_i           (e3_search),
      .e3_forward_i          (e3_forward_q),
      .e3_speculative_i      (e3_speculative),
      .load_mark_i           (load_mark),
      .lookup_way_i          (lookup_i.way),
      .partial_fail_i        (partial_fail),
      .spec_ctl_i            (spec_ctl_i),
      .e2_valid_i            (e2_valid_q && !e2_kill),
      .e2_i                  (e2_q),
      .e2_vaddr_i            (e2_vaddr_q),
      .e2_tlb_i              (e2_tlb),
      .sq_write_o            (sq_write_o),
      .sq_write_entry_o      (sq_write_entry_o),
      .sq_write_virtual_bit_o(sq_write_virtual_bit_o),
      .sq_tail_i             (sq_tail_i),
      .sq_update_o           (sq_update_o),
      .sq_update_index_o     (sq_update_index_o),
      .sq_update_data_o      (sq_update_data_o),
      .sq_update_addr_known_i(sq_update_addr_known_i),
      .sq_search_word_o      (sq_search_word_o),
      .sq_search_mask_o      (sq_search_mask_o),
      .sq_search_limit_o     (sq_search_limit_o),
      .sq_bypass_valid_o     (sq_bypass_valid_o),
      .sq_forward_index_o    (sq_forward_index_o),
      .mark_o                (mark_o),
      .mark_candidate_o      (mark_candidate_o),
      .alias_probe_set_o     (alias_probe_set_o),
      .alias_probe_epochs_o  (alias_probe_epochs_o),
      .alias_probe_i         (alias_probe_i),
      .park_probe_valid_i    (park_probe_valid_i),
      .park_probe_line_i     (park_probe_line_i),
      .fail_o                (fail_o)
  );

  assign sq_wanted_o = e3_valid_q && (e3_state_q == E3Check) && !sq_empty_i &&
      (e3_needs_order || ((route == RouteIo) && (e3_q.op == LsuStore)) ||
      ((route == RouteCache) && (e3_q.op == LsuStore)));

  assign lookup_line_o = e3_line;
  assign e3_leave_o = e3_leave;

  // ---------------------------------------------------------------------------
  // DTLB port
  // ---------------------------------------------------------------------------

  // E3 asks only while it stalls the pipeline, when E1 cannot ask, so the
  // address select need not wait for the kill
  assign dtlb_req_valid_o = e1_request || tlb_request;
  assign dtlb_req_vaddr_o = tlb_port ? e3_vaddr_q : e1_vaddr;
  assign dtlb_req_access_o = tlb_port ? access_of(e3_q.op) : e1_access;
  assign dtlb_req_ad_allowed_o = tlb_request && lsu_oldest_i && !e3_uncommitted;

  // ---------------------------------------------------------------------------
  // Uncached port
  // ---------------------------------------------------------------------------

  uncached_req_t uncached_start_req;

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
      .rsp_valid_i(uncached_rsp_valid_i),
      .rsp_i      (uncached_rsp_i),
      .rsp_o      (uncached_rsp)
  );

  // ---------------------------------------------------------------------------
  // Guard, reservation and status
  // ---------------------------------------------------------------------------

  assign guard_o.valid = e3_valid_q && e3_guard_q;
  assign guard_o.line  = e3_line;

  // Raised the cycle after the access starts. A flush decided in the starting
  // cycle arrives in that next cycle, when the access can still be dropped:
  // an LR, SC or AMO is in its lookup, which changes nothing yet, and the
  // uncached engine holds its request back. The pipeline keeps its own mark on
  // an op that performed before leaving E3, so this covers only the op in E3
  // and the uncached access on the bus.
  assign irrevocable_o = (e3_valid_q && e3_started_q) || !uncached_idle;

  // Stores that E3 performs itself: the write of an AMO or SC, and an I/O
  // store once its response is in
  logic uncached_store_done;

  assign uncached_store_done = e3_valid_q && (e3_state_q == E3Uncached) && uncached_done &&
      !uncached_rsp.error && (e3_q.op == LsuStore);

  always_comb begin
    drain_o = '0;
    drain_o.valid = amo_write || uncached_store_done;
    drain_o.paddr = {e3_paddr[PaWidth-1:WordOffsetWidth], 3'b000};
    drain_o.byte_mask = e3_mask;
    drain_o.data = (e3_state_q == E3Write) ? write_word : e3_store_lanes;
  end

  mln_lsu_reservation u_reservation (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .set_i              (reservation_set),
      .clear_i            (reservation_clear),
      .line_i             (e3_line),
      .e3_leave_i         (e3_leave),
      .e3_other_access_i  ((e3_q.op != LsuSc) && (e3_q.op != LsuLr)),
      .flush_i            (flush_i),
      .valid_o            (reservation_valid),
      .stalled_i          (stall || park_stalled_i),
      .idle_i             (!e1_valid_q && !e2_valid_q && !e3_valid_q),
      .line_removed_i     (line_removed_i),
      .line_removed_line_i(line_removed_line_i),
      .hold_o             (reservation_hold_o),
      .line_o             (reservation_line_o)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // A captured park that waits on an MSHR must not miss its completion while
  // the pipeline holds the load in E3
  park_entry_t park_captured;

  always_comb begin
    park_captured = e3_park_q;
    if (mshr_done_i.valid && (((e3_park_q.state == ParkWaitMshr) &&
        (mshr_done_i.index == e3_park_q.mshr)) || (e3_park_q.state == ParkWaitFree))) begin
      park_captured.state = ParkLookup;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
      e3_q <= '0;
      e3_vaddr_q <= '0;
      e3_misaligned_q <= 1'b0;
      e3_trigger_q <= 1'b0;
      e3_trigger_debug_q <= 1'b0;
      e3_tlb_q <= '0;
      e3_pmp_allow_q <= 1'b0;
      e3_state_q <= E3Check;
      e3_forward_q <= '0;
      e3_mshr_q <= '0;
      e3_guard_q <= 1'b0;
      e3_started_q <= 1'b0;
      e3_start_new_q <= 1'b0;
      e3_store_pending_q <= 1'b0;
      e3_update_pending_q <= 1'b0;
      e3_way_q <= '0;
      e3_old_word_q <= '0;
      e3_result_q <= '0;
      e3_park_q <= '0;
      retry_seen_q <= 1'b0;
      e3_tlb_own_q <= 1'b0;
    end else begin
      // E3 entry, state and results
      if (flush_i) begin
        e3_valid_q <= 1'b0;
        e3_state_q <= E3Check;
        e3_guard_q <= 1'b0;
        e3_started_q <= 1'b0;
        e3_store_pending_q <= 1'b0;
        e3_update_pending_q <= 1'b0;
        e3_park_q <= '0;
      end else if (advance) begin
        e3_valid_q <= e2_valid_q && !e2_kill;
        e3_q <= e2_q;
        e3_vaddr_q <= e2_vaddr_q;
        e3_misaligned_q <= e2_misaligned_q;
        e3_trigger_q <= e2_trigger_hit;
        e3_trigger_debug_q <= e2_trigger_debug;
        e3_tlb_q <= e2_tlb;
        e3_pmp_allow_q <= pmp_allow_i;
        e3_tlb_own_q <= 1'b0;
        e3_state_q <= (e2_req_o && e2_grant_i) ? E3Lookup : E3Check;
        e3_forward_q <= sq_search_i;
        e3_guard_q <= 1'b0;
        e3_started_q <= 1'b0;
        e3_store_pending_q <= 1'b0;
        e3_update_pending_q <= 1'b0;
        e3_park_q <= '0;
      end else begin
        e3_state_q <= e3_state_d;
        e3_park_q  <= park_captured;
        if (e3_req_o && e3_grant_i && e3_access_o.read) begin
          e3_forward_q <= sq_search_i;
        end
        if (e3_state_q == E3TlbWait) begin
          e3_tlb_q <= dtlb_rsp_i;
          e3_pmp_allow_q <= pmp_allow_i;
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
          e3_result_q <= finish_now ? response : result;
          e3_park_q <= park_result;
          e3_store_pending_q <= store_accept;
          e3_update_pending_q <= store_update;
          e3_guard_q <= 1'b0;
        end
      end
      e3_mshr_q <= mshr_d;
      e3_start_new_q <= started;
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
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MLN_ASSERT(killed_e2_stays_out, (kill_e2_i && advance) |=> !e3_valid_q, clk_i, rst_ni)
  `MLN_ASSERT(
      no_flush_when_irrevocable,
      flush_i |-> !(e3_valid_q && ((e3_started_q && !e3_start_new_q) || (e3_state_q == E3Write))),
      clk_i, rst_ni)
  `MLN_ASSERT(rmw_write_granted, (e3_valid_q && (e3_state_q == E3Write)) |-> e3_grant_i, clk_i,
              rst_ni)
  `MLN_ASSERT(response_when_finished, lsu_rsp_o.valid |-> !lsu_stall_o, clk_i, rst_ni)
  `MLN_ASSERT(stall_matches_finish,
              (e3_valid_q && (e3_state_q != E3Done)) |-> (finish_now == e3_free), clk_i, rst_ni)
  `MLN_ASSERT(park_only_for_loads, park_enter_o.valid |-> (e3_q.op == LsuLoad), clk_i, rst_ni)
  `MLN_ASSERT(replayed_store_has_no_new_entry, sq_write_o |-> !e3_q.behind, clk_i, rst_ni)
  `MLN_ASSERT(scout_never_writes_queue, sq_write_o |-> !e3_q.scout, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_reservation_change,
              flush_i |-> !(reservation_set || guard_set || uncached_start || tlb_request), clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(stall_known, lsu_stall_o, clk_i, rst_ni)

  // Shadow-cycle cover points. Whether an E2 load would hit shows only in
  // E3, so the load cover asks for the line that E3 has just found. Every
  // load but a scout one sets a read bit there or enters the late-mark queue.
  logic shadow_store_e3;
  logic shadow_load_mark_e2;

  assign shadow_store_e3 = flush_i && e3_valid_q && (e3_q.op == LsuStore);
  assign shadow_load_mark_e2 = flush_i && e2_valid_q && (e2_q.op == LsuLoad) && !e2_q.scout &&
      !e2_q.base_na && e2_tlb.hit && lookup_i.valid &&
      lookup_i.hit && ((lookup_i.client == ClientE2) || (lookup_i.client == ClientE3)) &&
      (e2_tlb.paddr[PaWidth-1:LineOffsetWidth] == e3_line);

  `MLN_COVER(cover_shadow_store_e3, shadow_store_e3, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_load_mark_e2, shadow_load_mark_e2, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(dtlb_request_known, dtlb_req_valid_o, clk_i, rst_ni)

endmodule
