// L1 instruction cache

`include "mln_assert.svh"

// Virtually indexed and physically tagged, four ways of 64-byte lines. F1 reads
// the tag row, the four data ways and the ITLB, and checks PMP on the block at
// its predicted physical page; F2 (mln_icache_lookup) compares the tags and
// either delivers the block or tells fetch to replay it once ready rises
// again, after a walk, a fill or a PMP scan. This module keeps the arrays, the
// fills and the prefetch. With 8 KiB ways bit 12 of the index is virtual, so a
// line may sit in two sets and every invalidation looks at both.
module mln_icache #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Fetch
    output logic                   fetch_ready_o,
    input  logic                   fetch_req_i,
    input  mln_pkg::pc_t           fetch_pc_i,
    input  logic                   fetch_squash_i,
    input  logic                   fetch_flush_i,
    output mln_fetch_pkg::ic_rsp_t fetch_rsp_o,
    input  logic                   fetch_idle_i,

    input mln_pkg::csr_ctx_t   csr_ctx_i,
    input logic                pipeline_empty_i,
    input logic                flush_all_i,
    input logic                tlb_flush_valid_i,
    input mln_pkg::tlb_flush_t tlb_flush_i,

    // MMU
    output logic               walk_req_valid_o,
    input  logic               walk_req_ready_i,
    output mln_pkg::walk_req_t walk_req_o,
    input  logic               walk_rsp_valid_i,
    input  mln_pkg::walk_rsp_t walk_rsp_i,

    // Bus interface
    output logic                fill_req_valid_o,
    input  logic                fill_req_ready_i,
    output mln_pkg::fill_req_t  fill_req_o,
    input  logic                fill_beat_valid_i,
    input  mln_pkg::fill_beat_t fill_beat_i,
    input  logic                snoop_valid_i,
    output logic                snoop_ready_o,
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_done_o,

    output mln_pkg::hpm_increments_t hpm_o
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  localparam int unsigned Sets = Cfg.l1i_sets;
  localparam int unsigned SetIndexWidth = $clog2(Sets);
  localparam int unsigned DataAddrWidth = SetIndexWidth + BeatIndexWidth;

  typedef logic [SetIndexWidth-1:0] set_index_t;
  typedef logic [IcacheMshrs-1:0] mshr_mask_t;
  typedef logic [$clog2(IcacheMshrs+1)-1:0] mshr_count_t;

  localparam int unsigned SetHigh = LineOffsetWidth + SetIndexWidth - 1;

  // Out of reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------

  logic            mshr_tag_read_request;
  set_index_t      mshr_tag_read_set;
  logic            mshr_tag_write;
  set_index_t      mshr_tag_write_set;
  icache_tag_row_t mshr_tag_write_row;
  logic            snoop_wants_read;
  set_index_t      snoop_read_set;
  logic            probe_wants_read;
  set_index_t      probe_set_q;

  logic            fill_tag_read;
  logic            snoop_read;
  logic            probe_read;
  logic            tag_port_busy;
  logic            waiting;
  logic            lookup;

  assign fill_tag_read = !mshr_tag_write && mshr_tag_read_request;
  assign snoop_read = !mshr_tag_write && !fill_tag_read && snoop_wants_read;
  assign probe_read = !mshr_tag_write && !fill_tag_read && !snoop_read && probe_wants_read;
  assign tag_port_busy = mshr_tag_write || fill_tag_read || snoop_read || probe_read;

  // A fill beat takes the data RAMs for its cycle
  assign fetch_ready_o = running_q && !waiting && !tag_port_busy && !fill_beat_valid_i;
  assign lookup = fetch_req_i;

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------

  logic            tag_req;
  set_index_t      tag_addr;
  icache_tag_row_t tag_rdata;

  always_comb begin
    tag_req  = tag_port_busy || lookup;
    tag_addr = fetch_pc_i[SetHigh:LineOffsetWidth];
    if (mshr_tag_write) begin
      tag_addr = mshr_tag_write_set;
    end else if (fill_tag_read) begin
      tag_addr = mshr_tag_read_set;
    end else if (snoop_read) begin
      tag_addr = snoop_read_set;
    end else if (probe_read) begin
      tag_addr = probe_set_q;
    end
  end

  mln_ram_1p #(
      .Depth(Sets),
      .Width($bits(icache_tag_row_t))
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (tag_req),
      .write_i(mshr_tag_write),
      .addr_i (tag_addr),
      .wdata_i(mshr_tag_write_row),
      .rdata_o(tag_rdata)
  );

  logic                            data_write;
  icache_way_t                     data_write_way;
  logic        [DataAddrWidth-1:0] data_write_addr;
  block_data_t [   IcacheWays-1:0] data_rdata;

  for (genvar way = 0; way < IcacheWays; way++) begin : gen_data
    logic                     way_write;
    logic [DataAddrWidth-1:0] way_addr;

    assign way_write = data_write && (data_write_way == icache_way_t'(way));
    assign way_addr  = way_write ? data_write_addr : fetch_pc_i[SetHigh:BlockOffsetWidth];

    mln_ram_1p #(
        .Depth(Sets * BlocksPerLine),
        .Width(FetchWidth)
    ) u_data (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (lookup || way_write),
        .write_i(way_write),
        .addr_i (way_addr),
        .wdata_i(fill_beat_i.data),
        .rdata_o(data_rdata[way])
    );
  end

  // Valid bits
  logic [Sets-1:0][IcacheWays-1:0] valid_q;

  // ---------------------------------------------------------------------------
  // F1: translation and PMP
  // ---------------------------------------------------------------------------

  logic itlb_miss;
  logic itlb_walk_needed;
  logic itlb_page_fault;
  logic itlb_access_fault;
  ppn_t itlb_ppn;
  ppn_t lookup_ppn;
  logic walk_start;
  logic walk_idle;
  logic walk_issued;

  mln_itlb u_itlb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_ctx_i        (csr_ctx_i),
      .lookup_i         (lookup),
      .lookup_vaddr_i   (fetch_pc_i),
      .miss_o           (itlb_miss),
      .walk_needed_o    (itlb_walk_needed),
      .page_fault_o     (itlb_page_fault),
      .access_fault_o   (itlb_access_fault),
      .ppn_o            (itlb_ppn),
      .lookup_ppn_o     (lookup_ppn),
      .walk_start_i     (walk_start),
      .walk_idle_o      (walk_idle),
      .cancel_i         (fetch_flush_i),
      .ad_allowed_i     (pipeline_empty_i && fetch_idle_i),
      .tlb_flush_valid_i(tlb_flush_valid_i),
      .tlb_flush_i      (tlb_flush_i),
      .walk_req_valid_o (walk_req_valid_o),
      .walk_req_ready_i (walk_req_ready_i),
      .walk_req_o       (walk_req_o),
      .walk_rsp_valid_i (walk_rsp_valid_i),
      .walk_rsp_i       (walk_rsp_i),
      .walk_issued_o    (walk_issued)
  );

  // The checker takes the PMP state and privilege of the cycle before, so the
  // range decode of every entry starts from flops rather than from the CSR
  // inputs. A lookup made in the cycle the state changes is checked against
  // the old state, and F2 sends it back to be fetched again. F2 takes debug
  // mode from the same register, which keeps the CSR input off the path to
  // the response.
  pmp_state_t pmp_state_q;
  priv_e      pmp_priv_q;
  logic       pmp_debug_mode_q;
  logic       pmp_changed;

  assign pmp_changed = (csr_ctx_i.pmp != pmp_state_q) || (csr_ctx_i.priv != pmp_priv_q) ||
      (csr_ctx_i.debug_mode != pmp_debug_mode_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_state_q      <= '0;
      pmp_priv_q       <= PrivM;
      pmp_debug_mode_q <= 1'b0;
    end else begin
      pmp_state_q      <= csr_ctx_i.pmp;
      pmp_priv_q       <= csr_ctx_i.priv;
      pmp_debug_mode_q <= csr_ctx_i.debug_mode;
    end
  end

  // The checker works on a predicted physical page so that the ITLB match is
  // not in front of it. Without translation the page is the fetch address
  // itself. With translation it is the page of the last block that F2
  // translated, and F1 compares it with the ITLB's page. A lookup whose page
  // was mispredicted replays like one made while the PMP state changed, and
  // its F2 has meanwhile loaded the right page.
  logic   pmp_translate_q;
  ppn_t   pmp_page_q;
  ppn_t   pmp_page;
  logic   pmp_stale;
  logic   f2_valid;
  logic   scan_active;
  paddr_t scan_addr;
  paddr_t pmp_addr;
  logic   pmp_match_allow;
  logic   pmp_allow;

  assign pmp_page  = pmp_translate_q ? pmp_page_q : fetch_pc_i[PaWidth-1:PageOffsetWidth];
  assign pmp_stale = pmp_changed || (lookup_ppn != pmp_page);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_translate_q <= 1'b0;
      pmp_page_q      <= '0;
    end else begin
      pmp_translate_q <= (csr_ctx_i.satp.mode == SatpSv39) && (csr_ctx_i.priv != PrivM);
      if (f2_valid && !itlb_miss) begin
        pmp_page_q <= itlb_ppn;
      end
    end
  end

  // A denied block is scanned word by word through the same checker, which
  // is free because fetch waits meanwhile
  assign pmp_addr = scan_active ? scan_addr :
      {pmp_page, fetch_pc_i[PageOffsetWidth-1:BlockOffsetWidth], BlockOffsetWidth'(0)};

  mln_pmp u_pmp (
      .pmp_i       (pmp_state_q),
      .addr_i      (pmp_addr),
      .size_bytes_i(scan_active ? 5'd4 : 5'(FetchBytes)),
      .access_i    (AccessExecute),
      .priv_i      (pmp_priv_q),
      .allow_o     (pmp_match_allow)
  );

  // PMP does not apply in debug mode
  assign pmp_allow = pmp_match_allow || pmp_debug_mode_q;

  // ---------------------------------------------------------------------------
  // F2: hit and outcome
  // ---------------------------------------------------------------------------

  // Miss registers
  mshr_mask_t                           mshr_busy;
  mshr_mask_t                           mshr_has_data;
  line_addr_t         [IcacheMshrs-1:0] mshr_line;
  set_index_t         [IcacheMshrs-1:0] mshr_set;
  icache_way_t        [IcacheMshrs-1:0] mshr_way;
  icache_mshr_index_t                   mshr_free_index;
  mshr_mask_t                           mshr_done;
  mshr_mask_t                           mshr_failed;
  mshr_count_t                          mshr_free_count;

  always_comb begin
    mshr_free_count = '0;
    for (int index = 0; index < IcacheMshrs; index++) begin
      mshr_free_count = mshr_free_count + mshr_count_t'(!mshr_busy[index]);
    end
  end

  set_index_t f2_set;
  line_addr_t f2_line;
  logic       f2_last_line_of_page;
  logic       demand_alloc;
  logic       demand_miss;

  mln_icache_lookup #(
      .Sets(Sets)
  ) u_lookup (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .lookup_i              (lookup),
      .lookup_vaddr_i        (fetch_pc_i[SetHigh:BlockOffsetWidth]),
      .pmp_allow_i           (pmp_allow),
      .pmp_stale_i           (pmp_stale),
      .fetch_squash_i        (fetch_squash_i),
      .fetch_flush_i         (fetch_flush_i),
      .flush_all_i           (flush_all_i),
      .tlb_flush_valid_i     (tlb_flush_valid_i),
      .debug_mode_i          (pmp_debug_mode_q),
      .waiting_o             (waiting),
      .f2_valid_o            (f2_valid),
      .f2_set_o              (f2_set),
      .f2_line_o             (f2_line),
      .f2_last_line_of_page_o(f2_last_line_of_page),
      .f2_valid_ways_i       (valid_q[f2_set]),
      .tag_rdata_i           (tag_rdata),
      .data_rdata_i          (data_rdata),
      .itlb_miss_i           (itlb_miss),
      .itlb_walk_needed_i    (itlb_walk_needed),
      .itlb_page_fault_i     (itlb_page_fault),
      .itlb_access_fault_i   (itlb_access_fault),
      .itlb_ppn_i            (itlb_ppn),
      .walk_idle_i           (walk_idle),
      .walk_start_o          (walk_start),
      .mshr_busy_i           (mshr_busy),
      .mshr_line_i           (mshr_line),
      .mshr_set_i            (mshr_set),
      .mshr_any_free_i       (mshr_free_count != '0),
      .mshr_free_index_i     (mshr_free_index),
      .mshr_done_i           (mshr_done),
      .mshr_failed_i         (mshr_failed),
      .fill_beat_valid_i     (fill_beat_valid_i),
      .fill_beat_i           (fill_beat_i),
      .demand_alloc_o        (demand_alloc),
      .demand_miss_o         (demand_miss),
      .scan_active_o         (scan_active),
      .scan_addr_o           (scan_addr),
      .fetch_rsp_o           (fetch_rsp_o)
  );

  // Victim: a free way, else the rotating pointer, never a way that another
  // fill already holds
  icache_way_t rotate_q;

  function automatic icache_way_t pick_victim(logic [IcacheWays-1:0] valid,
                                              logic [IcacheWays-1:0] reserved, icache_way_t rotate);
    icache_way_t victim;
    logic        found;
    victim = rotate;
    found  = 1'b0;
    for (int step = 0; step < IcacheWays; step++) begin
      icache_way_t way;
      way = rotate + icache_way_t'(step);
      if (!found && !reserved[way]) begin
        victim = way;
        found  = 1'b1;
      end
    end
    for (int way = IcacheWays - 1; way >= 0; way--) begin
      if (!valid[way] && !reserved[way]) begin
        victim = icache_way_t'(way);
      end
    end
    return victim;
  endfunction

  function automatic logic [IcacheWays-1:0] reserved_ways(set_index_t set, mshr_mask_t busy,
                                                          set_index_t [IcacheMshrs-1:0] mshr_sets,
                                                          icache_way_t [IcacheMshrs-1:0] mshr_ways);
    logic [IcacheWays-1:0] reserved;
    reserved = '0;
    for (int index = 0; index < IcacheMshrs; index++) begin
      if (busy[index] && (mshr_sets[index] == set)) begin
        reserved[mshr_ways[index]] = 1'b1;
      end
    end
    return reserved;
  endfunction

  icache_way_t demand_way;

  assign demand_way = pick_victim(
      valid_q[f2_set], reserved_ways(f2_set, mshr_busy, mshr_set, mshr_way), rotate_q
  );

  // ---------------------------------------------------------------------------
  // Next-line prefetch
  // ---------------------------------------------------------------------------

  logic        probe_pending_q;
  logic        probe_compare_q;
  line_addr_t  probe_line_q;
  icache_tag_t probe_tag_q;
  logic        probe_present;
  mshr_mask_t  probe_in_flight;
  logic        prefetch_alloc;
  icache_way_t prefetch_way;

  always_comb begin
    probe_present = 1'b0;
    for (int way = 0; way < IcacheWays; way++) begin
      probe_present = probe_present ||
          (valid_q[probe_set_q][way] && (tag_rdata[way] == probe_tag_q));
    end
    for (int index = 0; index < IcacheMshrs; index++) begin
      probe_in_flight[index] = mshr_busy[index] && (mshr_line[index] == probe_line_q) &&
          (mshr_set[index] == probe_set_q);
    end
    prefetch_way = pick_victim(valid_q[probe_set_q],
                               reserved_ways(probe_set_q, mshr_busy, mshr_set, mshr_way), rotate_q);

    // A prefetch leaves a miss register free for the next demand miss
    prefetch_alloc = probe_compare_q && !probe_present && !(|probe_in_flight) &&
        (mshr_free_count >= mshr_count_t'(2)) && !demand_alloc && !flush_all_i;
  end

  assign probe_wants_read = probe_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_pending_q <= 1'b0;
      probe_compare_q <= 1'b0;
      probe_line_q    <= '0;
      probe_set_q     <= '0;
      probe_tag_q     <= '0;
    end else begin
      probe_compare_q <= probe_read;
      if (probe_read) begin
        probe_pending_q <= 1'b0;
      end

      // The next line of the same page only
      if (demand_alloc && !f2_last_line_of_page) begin
        probe_pending_q <= 1'b1;
        probe_line_q    <= f2_line + 1'b1;
        probe_set_q     <= f2_set + 1'b1;
        probe_tag_q     <= itlb_ppn;
      end

      if (flush_all_i) begin
        probe_pending_q <= 1'b0;
        probe_compare_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else if (demand_alloc || prefetch_alloc) begin
      rotate_q <= rotate_q + 1'b1;
    end
  end

  logic mshr_valid_clear;
  set_index_t mshr_valid_clear_set;
  icache_way_t mshr_valid_clear_way;
  logic mshr_valid_set;
  icache_way_t mshr_valid_set_way;

  mln_icache_mshr #(
      .Sets(Sets)
  ) u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_all_i       (flush_all_i),
      .alloc_i           (demand_alloc || prefetch_alloc),
      .alloc_line_i      (demand_alloc ? f2_line : probe_line_q),
      .alloc_set_i       (demand_alloc ? f2_set : probe_set_q),
      .alloc_way_i       (demand_alloc ? demand_way : prefetch_way),
      .alloc_prefetch_i  (!demand_alloc),
      .free_index_o      (mshr_free_index),
      .busy_o            (mshr_busy),
      .has_data_o        (mshr_has_data),
      .line_o            (mshr_line),
      .set_o             (mshr_set),
      .way_o             (mshr_way),
      .fill_req_valid_o  (fill_req_valid_o),
      .fill_req_ready_i  (fill_req_ready_i),
      .fill_req_o        (fill_req_o),
      .fill_beat_valid_i (fill_beat_valid_i),
      .fill_beat_i       (fill_beat_i),
      .data_write_o      (data_write),
      .data_write_way_o  (data_write_way),
      .data_write_addr_o (data_write_addr),
      .valid_clear_o     (mshr_valid_clear),
      .valid_clear_set_o (mshr_valid_clear_set),
      .valid_clear_way_o (mshr_valid_clear_way),
      .tag_read_request_o(mshr_tag_read_request),
      .tag_read_set_o    (mshr_tag_read_set),
      .tag_read_grant_i  (fill_tag_read),
      .tag_write_o       (mshr_tag_write),
      .tag_write_set_o   (mshr_tag_write_set),
      .tag_write_row_o   (mshr_tag_write_row),
      .tag_rdata_i       (tag_rdata),
      .valid_set_o       (mshr_valid_set),
      .valid_set_way_o   (mshr_valid_set_way),
      .done_o            (mshr_done),
      .failed_o          (mshr_failed)
  );

  // ---------------------------------------------------------------------------
  // Snoop
  // ---------------------------------------------------------------------------

  logic                        snoop_clear;
  set_index_t                  snoop_clear_set;
  logic       [IcacheWays-1:0] snoop_clear_ways;

  mln_icache_snoop #(
      .Sets(Sets)
  ) u_snoop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .running_i      (running_q),
      .snoop_valid_i  (snoop_valid_i),
      .snoop_ready_o  (snoop_ready_o),
      .snoop_line_i   (snoop_line_i),
      .snoop_done_o   (snoop_done_o),
      .mshr_busy_i    (mshr_busy),
      .mshr_has_data_i(mshr_has_data),
      .mshr_line_i    (mshr_line),
      .read_request_o (snoop_wants_read),
      .read_set_o     (snoop_read_set),
      .read_grant_i   (snoop_read),
      .tag_rdata_i    (tag_rdata),
      .clear_o        (snoop_clear),
      .clear_set_o    (snoop_clear_set),
      .clear_ways_o   (snoop_clear_ways)
  );

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_all_i) begin
      valid_q <= '0;
    end else begin
      if (mshr_valid_clear) begin
        valid_q[mshr_valid_clear_set][mshr_valid_clear_way] <= 1'b0;
      end
      if (mshr_valid_set) begin
        valid_q[mshr_tag_write_set][mshr_valid_set_way] <= 1'b1;
      end
      if (snoop_clear) begin
        for (int way = 0; way < IcacheWays; way++) begin
          if (snoop_clear_ways[way]) begin
            valid_q[snoop_clear_set][way] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_comb begin
    hpm_o = '0;
    hpm_o[HpmL1iMiss] = HpmIncrementWidth'(demand_miss);
    hpm_o[HpmItlbMiss] = HpmIncrementWidth'(walk_issued);
  end

  // Invariants
  `MLN_ASSERT(lookup_when_ready, lookup |-> fetch_ready_o, clk_i, rst_ni)
  `MLN_ASSERT(one_alloc, !(demand_alloc && prefetch_alloc), clk_i, rst_ni)
  `MLN_ASSERT(prefetch_keeps_one_free, prefetch_alloc |-> ($countones(~mshr_busy) >= 2), clk_i, rst_ni)
  `MLN_ASSERT(no_lookup_in_reset, !running_q |-> !fetch_ready_o, clk_i, 1'b1)

endmodule
