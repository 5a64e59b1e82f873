// Data TLB, 32 entries, fully associative

`include "mln_assert.svh"

// The request is registered at the end of E1 and the entries are searched in
// E2. The answer of that cycle is held until the next request, so a fill or a
// flush cannot change an answer the LSU is still looking at. A miss hands one
// job at a time to the walker, and a walk fault answers only the next lookup,
// because faulting translations are never cached. The translation controls
// are registered on the way in, a cycle behind the CSRs, which is safe because
// every write to them is serializing. A pipeline flush kills every access
// that could still use the walk, so in its shadow cycle the lookup in E2
// starts no walk, the kept fault is dropped, the request in E1 is not
// registered and an unfinished job is marked cancelled. A cancelled job goes
// on as a prefetch that can only fill the TLBs.
module mln_mmu_dtlb (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      sv39_i,
    input  mln_pkg::asid_t            asid_i,
    input  mln_pkg::priv_e            data_priv_i,
    input  logic                      sum_i,
    input  logic                      mxr_i,
    input  logic                      shadow_i,
    input  logic                      flush_valid_i,
    input  mln_pkg::tlb_flush_t       flush_i,
    input  logic                      req_valid_i,
    input  mln_pkg::xlen_t            req_vaddr_i,
    input  mln_pkg::access_e          req_access_i,
    input  logic                      req_ad_allowed_i,
    output mln_pkg::dtlb_rsp_t        rsp_o,
    output logic                      retry_o,
    output logic                      walk_valid_o,
    input  logic                      walk_ready_i,
    output mln_mmu_pkg::walk_job_t    walk_job_o,
    output logic                      walk_cancel_o,
    input  logic                      walk_done_i,
    input  mln_mmu_pkg::walk_result_t walk_result_i,
    output logic                      miss_o
);

  import mln_pkg::*;
  import mln_mmu_pkg::*;

  typedef logic [DtlbIndexWidth-1:0] dtlb_index_t;

  // Translation controls
  logic  sv39_q;
  asid_t asid_q;
  priv_e data_priv_q;
  logic  sum_q;
  logic  mxr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sv39_q      <= 1'b0;
      asid_q      <= '0;
      data_priv_q <= PrivM;
      sum_q       <= 1'b0;
      mxr_q       <= 1'b0;
    end else begin
      sv39_q      <= sv39_i;
      asid_q      <= asid_i;
      data_priv_q <= data_priv_i;
      sum_q       <= sum_i;
      mxr_q       <= mxr_i;
    end
  end

  // Request register
  logic    lookup_q;
  xlen_t   vaddr_q;
  access_e access_q;
  logic    ad_allowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      vaddr_q <= '0;
      access_q <= AccessRead;
      ad_allowed_q <= 1'b0;
    end else begin
      lookup_q <= req_valid_i && !shadow_i;
      if (req_valid_i) begin
        vaddr_q <= req_vaddr_i;
        access_q <= req_access_i;
        ad_allowed_q <= req_ad_allowed_i;
      end
    end
  end

  // Entries
  logic        [DtlbEntries-1:0] valid_q;
  logic        [DtlbEntries-1:0] valid_d;
  tlb_entry_t  [DtlbEntries-1:0] entry_q;
  dtlb_index_t                   victim_q;
  dtlb_index_t                   victim_d;

  // Search
  vpn_t                          vpn;
  logic                          translation_off;
  logic                          canonical;
  logic        [DtlbEntries-1:0] hit_vector;
  tlb_entry_t                    hit_entry;
  logic                          permitted;
  logic                          needs_ad;

  assign vpn = vaddr_q[VaWidth-1:PageOffsetWidth];
  assign translation_off = !sv39_q || (data_priv_q == PrivM);
  assign canonical = (&vaddr_q[XLen-1:VaWidth-1]) || !(|vaddr_q[XLen-1:VaWidth-1]);

  always_comb begin
    hit_entry = '0;
    for (int i = 0; i < DtlbEntries; i++) begin
      hit_vector[i] = valid_q[i] && vpn_in_page(entry_q[i].vpn, vpn, entry_q[i].page_size) &&
          (entry_q[i].perm.global_page || (entry_q[i].asid == asid_q));
      if (hit_vector[i]) begin
        hit_entry = hit_entry | entry_q[i];
      end
    end
  end

  assign permitted = page_permitted(
      hit_entry.perm.user,
      hit_entry.perm.execute,
      hit_entry.perm.write,
      hit_entry.perm.read,
      access_q,
      data_priv_q,
      sum_q,
      mxr_q
  );
  assign needs_ad = ad_update_needed(hit_entry.perm.accessed, hit_entry.perm.dirty, access_q);

  // Fault kept from the last walk
  logic record_valid_q;
  vpn_t record_vpn_q;
  logic record_page_fault_q;
  logic record_access_fault_q;
  logic record_match;

  assign record_match = record_valid_q && (record_vpn_q == vpn);

  // Answer of the first cycle
  dtlb_rsp_t lookup_rsp;
  dtlb_rsp_t held_rsp_q;
  logic      start_walk;

  always_comb begin
    lookup_rsp = '0;
    start_walk = 1'b0;
    if (translation_off) begin
      lookup_rsp.hit = 1'b1;
      lookup_rsp.paddr = vaddr_q[PaWidth-1:0];
      lookup_rsp.access_fault = |vaddr_q[XLen-1:PaWidth];
    end else if (!canonical) begin
      lookup_rsp.hit = 1'b1;
      lookup_rsp.page_fault = 1'b1;
    end else if (record_match) begin
      lookup_rsp.hit = 1'b1;
      lookup_rsp.page_fault = record_page_fault_q;
      lookup_rsp.access_fault = record_access_fault_q;
    end else if (|hit_vector) begin
      lookup_rsp.paddr = page_paddr(hit_entry.ppn, hit_entry.page_size, vaddr_q[PaWidth-1:0]);
      if (!permitted) begin
        lookup_rsp.hit = 1'b1;
        lookup_rsp.page_fault = 1'b1;
      end else if (needs_ad && ad_allowed_q) begin
        // The walker sets A or D, then the entry is replaced
        start_walk = 1'b1;
      end else begin
        lookup_rsp.hit = 1'b1;
        lookup_rsp.ad_needed = needs_ad;
      end
    end else begin
      start_walk = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_rsp_q <= '0;
    end else if (lookup_q) begin
      held_rsp_q <= lookup_rsp;
    end
  end

  assign rsp_o = lookup_q ? lookup_rsp : held_rsp_q;

  // Walk job
  logic      walk_wait_q;
  logic      walk_accepted_q;
  logic      cancelled_q;
  walk_job_t job_q;
  logic      retry_q;
  logic      new_job;
  logic      job_cancelled;

  assign new_job = lookup_q && !shadow_i && start_walk && !walk_wait_q;
  assign job_cancelled = walk_wait_q && (shadow_i || cancelled_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= 1'b0;
      walk_accepted_q <= 1'b0;
      cancelled_q <= 1'b0;
      job_q <= '0;
      retry_q <= 1'b0;
    end else begin
      retry_q <= walk_done_i;
      cancelled_q <= job_cancelled && !walk_done_i;
      if (walk_done_i) begin
        walk_wait_q <= 1'b0;
        walk_accepted_q <= 1'b0;
      end else if (new_job) begin
        walk_wait_q <= 1'b1;
        job_q <= '{
            source: SourceData,
            vpn: vpn,
            access : access_q,
            ad_allowed: ad_allowed_q,
            priv: data_priv_q,
            sum: sum_q,
            mxr: mxr_q
        };
      end else if (walk_valid_o && walk_ready_i) begin
        walk_accepted_q <= 1'b1;
      end
    end
  end

  assign walk_valid_o = walk_wait_q && !walk_accepted_q;
  assign walk_job_o = job_q;
  assign walk_cancel_o = job_cancelled;
  assign retry_o = retry_q;
  assign miss_o = new_job;

  // Fill
  logic                          fill;
  tlb_entry_t                    fill_entry;
  logic        [DtlbEntries-1:0] overlap_vector;
  logic        [DtlbEntries-1:0] free_vector;
  dtlb_index_t                   fill_index;

  assign fill = walk_done_i && !walk_result_i.discarded && !walk_result_i.page_fault &&
      !walk_result_i.access_fault;
  assign fill_entry = walk_result_i.entry;

  always_comb begin
    for (int i = 0; i < DtlbEntries; i++) begin
      overlap_vector[i] = valid_q[i] &&
          pages_overlap(entry_q[i].vpn, entry_q[i].page_size, fill_entry.vpn, fill_entry.page_size);
    end
    free_vector = ~valid_q | overlap_vector;
    fill_index  = victim_q;
    for (int i = DtlbEntries - 1; i >= 0; i--) begin
      if (free_vector[i]) begin
        fill_index = dtlb_index_t'(i);
      end
    end
  end

  // Valid bits, with sfence.vma forms
  always_comb begin
    valid_d  = valid_q;
    victim_d = victim_q;
    if (flush_valid_i) begin
      for (int i = 0; i < DtlbEntries; i++) begin
        if ((flush_i.all_addresses || vpn_in_page(
                entry_q[i].vpn, flush_i.vpn, entry_q[i].page_size
            )) && (flush_i.all_asids ||
                   (!entry_q[i].perm.global_page && (entry_q[i].asid == flush_i.asid)))) begin
          valid_d[i] = 1'b0;
        end
      end
    end else if (fill) begin
      valid_d = valid_q & ~overlap_vector;
      valid_d[fill_index] = 1'b1;
      if (!(|free_vector)) begin
        victim_d = victim_q + dtlb_index_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q  <= valid_d;
      victim_q <= victim_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill && !flush_valid_i) begin
      entry_q[fill_index] <= fill_entry;
    end
  end

  // Fault record
  logic record_fault;

  assign record_fault = walk_done_i && !walk_result_i.discarded && !job_cancelled &&
      (walk_result_i.page_fault || walk_result_i.access_fault);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_vpn_q <= '0;
      record_page_fault_q <= 1'b0;
      record_access_fault_q <= 1'b0;
    end else if (record_fault) begin
      record_valid_q <= 1'b1;
      record_vpn_q <= walk_result_i.entry.vpn;
      record_page_fault_q <= walk_result_i.page_fault;
      record_access_fault_q <= walk_result_i.access_fault;
    end else if (flush_valid_i || shadow_i || lookup_q) begin
      record_valid_q <= 1'b0;
    end
  end

  `MLN_ASSERT_ONEHOT0(hit_unique, hit_vector, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(walk_job, walk_valid_o, walk_ready_i, walk_job_o, clk_i, rst_ni)
  `MLN_ASSERT(done_while_waiting, walk_done_i |-> walk_accepted_q, clk_i, rst_ni)
  `MLN_ASSERT(fill_not_on_flush, fill |-> !flush_valid_i, clk_i, rst_ni)
  `MLN_ASSERT(fault_result_single,
              walk_done_i |-> !(walk_result_i.page_fault && walk_result_i.access_fault), clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(rsp_known, {rsp_o, retry_o, walk_valid_o}, clk_i, rst_ni)

  // Shadow cycle
  `MLN_ASSERT(no_walk_from_shadow, shadow_i |-> !new_job && !miss_o, clk_i, rst_ni)
  `MLN_ASSERT(no_lookup_after_shadow, shadow_i |=> !lookup_q, clk_i, rst_ni)
  `MLN_ASSERT(shadow_drops_fault, shadow_i |=> !record_valid_q, clk_i, rst_ni)

  // Cancelled jobs
  `MLN_ASSERT(no_record_when_cancelled, walk_done_i && job_cancelled |=> !record_valid_q, clk_i,
              rst_ni)
  `MLN_ASSERT(cancel_with_job, walk_cancel_o |-> walk_wait_q, clk_i, rst_ni)
  `MLN_ASSERT(cancel_held, walk_cancel_o && !walk_done_i |=> walk_cancel_o, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_dtlb_miss, shadow_i && lookup_q && start_walk && !walk_wait_q, clk_i,
             rst_ni)

endmodule
