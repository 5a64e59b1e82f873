// Instruction TLB

`include "mln_assert.svh"

// Thirty-two fully associative entries in flops, looked up in F1 with the
// result and its permission check registered for F2. A miss walks through
// the MMU, one walk at a time. A faulting walk is not cached: its result is
// kept for the next lookup of the same page, which is the replay of the
// fetch that missed. A walk that needs the A bit set waits until the fetch is
// the oldest work and then asks again with the update allowed.
module mln_itlb (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::csr_ctx_t csr_ctx_i,

    // Lookup in F1, result registered for F2
    input  logic          lookup_i,
    input  mln_pkg::pc_t  lookup_vaddr_i,
    output logic          miss_o,
    output logic          walk_needed_o,
    output logic          page_fault_o,
    output logic          access_fault_o,
    output mln_pkg::ppn_t ppn_o,
    output mln_pkg::ppn_t lookup_ppn_o,

    // Walk control from F2
    input  logic walk_start_i,
    output logic walk_idle_o,
    input  logic cancel_i,
    input  logic ad_allowed_i,

    input logic                tlb_flush_valid_i,
    input mln_pkg::tlb_flush_t tlb_flush_i,

    // MMU
    output logic               walk_req_valid_o,
    input  logic               walk_req_ready_i,
    output mln_pkg::walk_req_t walk_req_o,
    input  logic               walk_rsp_valid_i,
    input  mln_pkg::walk_rsp_t walk_rsp_i,

    output logic walk_issued_o
);

  import mln_pkg::*;

  localparam int unsigned Entries = 32;
  localparam int unsigned EntryIndexWidth = $clog2(Entries);
  localparam int unsigned LevelBits = 9;

  typedef logic [EntryIndexWidth-1:0] entry_index_t;

  function automatic logic vpn_matches(vpn_t entry_vpn, page_size_e page_size, vpn_t vpn);
    unique case (page_size)
      Page1G:  return entry_vpn[VpnWidth-1:2*LevelBits] == vpn[VpnWidth-1:2*LevelBits];
      Page2M:  return entry_vpn[VpnWidth-1:LevelBits] == vpn[VpnWidth-1:LevelBits];
      default: return entry_vpn == vpn;
    endcase
  endfunction

  function automatic ppn_t leaf_ppn(ppn_t entry_ppn, page_size_e page_size,
                                    logic [2*LevelBits-1:0] vpn_low);
    unique case (page_size)
      Page1G:  return {entry_ppn[PpnWidth-1:2*LevelBits], vpn_low};
      Page2M:  return {entry_ppn[PpnWidth-1:LevelBits], vpn_low[LevelBits-1:0]};
      default: return entry_ppn;
    endcase
  endfunction

  logic       [Entries-1:0] valid_q;
  tlb_entry_t [Entries-1:0] entry_q;

  // Lookup
  logic                     translate;
  vpn_t                     lookup_vpn;
  logic                     canonical;
  logic       [Entries-1:0] match;
  tlb_entry_t               hit_entry;
  logic                     permitted;

  // Faulting walk kept for the replay
  logic                     fault_valid_q;
  vpn_t                     fault_vpn_q;
  logic                     fault_page_q;
  logic                     fault_hit;

  always_comb begin
    translate = (csr_ctx_i.satp.mode == SatpSv39) && (csr_ctx_i.priv != PrivM);
    lookup_vpn = lookup_vaddr_i[VaWidth-1:PageOffsetWidth];
    canonical = (lookup_vaddr_i[XLen-1:VaWidth-1] == '0) ||
        (lookup_vaddr_i[XLen-1:VaWidth-1] == '1);

    hit_entry = '0;
    for (int index = 0; index < Entries; index++) begin
      match[index] = valid_q[index] &&
          vpn_matches(entry_q[index].vpn, entry_q[index].page_size, lookup_vpn) &&
          (entry_q[index].perm.global_page || (entry_q[index].asid == csr_ctx_i.satp.asid));
      if (match[index]) begin
        hit_entry = hit_entry | entry_q[index];
      end
    end

    permitted = hit_entry.perm.execute && hit_entry.perm.accessed &&
        ((csr_ctx_i.priv == PrivU) == hit_entry.perm.user);
    fault_hit = fault_valid_q && (fault_vpn_q == lookup_vpn);
  end

  // Physical page of the lookup in F1, for the PMP check
  assign lookup_ppn_o = (translate && (|match)) ? leaf_ppn(
      hit_entry.ppn, hit_entry.page_size, lookup_vpn[2*LevelBits-1:0]
  ) : lookup_vaddr_i[PaWidth-1:PageOffsetWidth];

  // A lookup in the cycle that installs its own page misses but must not walk
  // again, or the page would sit in two entries
  logic install;
  logic install_race;

  assign install_race = install && vpn_matches(
      walk_rsp_i.entry.vpn, walk_rsp_i.entry.page_size, lookup_vpn
  );

  logic miss_q;
  logic race_q;
  logic page_fault_q;
  logic access_fault_q;
  ppn_t ppn_q;
  vpn_t f2_vpn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q         <= 1'b0;
      race_q         <= 1'b0;
      page_fault_q   <= 1'b0;
      access_fault_q <= 1'b0;
      ppn_q          <= '0;
      f2_vpn_q       <= '0;
    end else if (lookup_i) begin
      miss_q         <= 1'b0;
      race_q         <= install_race;
      page_fault_q   <= 1'b0;
      access_fault_q <= 1'b0;
      ppn_q          <= lookup_vaddr_i[PaWidth-1:PageOffsetWidth];
      f2_vpn_q       <= lookup_vpn;
      if (!translate) begin
        access_fault_q <= lookup_vaddr_i[XLen-1:PaWidth] != '0;
      end else if (!canonical) begin
        page_fault_q <= 1'b1;
      end else if (|match) begin
        page_fault_q <= !permitted;
        ppn_q        <= lookup_ppn_o;
      end else if (fault_hit) begin
        page_fault_q   <= fault_page_q;
        access_fault_q <= !fault_page_q;
      end else begin
        miss_q <= 1'b1;
      end
    end
  end

  assign miss_o = miss_q;
  assign walk_needed_o = miss_q && !race_q;
  assign page_fault_o = page_fault_q;
  assign access_fault_o = access_fault_q;
  assign ppn_o = ppn_q;

  // Walk
  logic request_q;
  logic ad_allowed_q;
  vpn_t walk_vpn_q;
  logic busy_q;
  logic ad_wait_q;
  logic stale_q;
  logic cancelled_q;
  logic accepted;
  logic retry_ad;

  assign accepted = request_q && walk_req_ready_i;
  assign retry_ad = ad_wait_q && ad_allowed_i;
  assign walk_idle_o = !request_q && !busy_q && !ad_wait_q;
  assign install = walk_rsp_valid_i && !stale_q && !tlb_flush_valid_i && !walk_rsp_i.page_fault &&
      !walk_rsp_i.access_fault && !walk_rsp_i.ad_needed && walk_rsp_i.entry.perm.accessed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= 1'b0;
      ad_allowed_q  <= 1'b0;
      walk_vpn_q    <= '0;
      busy_q        <= 1'b0;
      ad_wait_q     <= 1'b0;
      stale_q       <= 1'b0;
      cancelled_q   <= 1'b0;
      fault_valid_q <= 1'b0;
      fault_vpn_q   <= '0;
      fault_page_q  <= 1'b0;
    end else begin
      if (walk_start_i) begin
        request_q    <= 1'b1;
        ad_allowed_q <= ad_allowed_i;
        walk_vpn_q   <= f2_vpn_q;
        stale_q      <= 1'b0;
        cancelled_q  <= 1'b0;
      end else if (retry_ad && !cancel_i) begin
        request_q    <= 1'b1;
        ad_allowed_q <= 1'b1;
        ad_wait_q    <= 1'b0;
      end else if (accepted) begin
        request_q <= 1'b0;
        busy_q    <= 1'b1;
      end

      if (walk_rsp_valid_i) begin
        busy_q <= 1'b0;
        if (!stale_q && !tlb_flush_valid_i && !cancelled_q && !cancel_i) begin
          ad_wait_q <= walk_rsp_i.ad_needed && !walk_rsp_i.page_fault && !walk_rsp_i.access_fault;
          fault_valid_q <= walk_rsp_i.page_fault || walk_rsp_i.access_fault;
          fault_vpn_q <= walk_vpn_q;
          fault_page_q <= walk_rsp_i.page_fault;
        end
      end

      if (tlb_flush_valid_i && (request_q || busy_q)) begin
        stale_q <= 1'b1;
      end

      // The fetch that waited has gone; an issued walk still completes
      if (cancel_i) begin
        cancelled_q   <= 1'b1;
        ad_wait_q     <= 1'b0;
        fault_valid_q <= 1'b0;
      end

      // The replay used the kept fault, or the tables changed under it
      if ((lookup_i && fault_hit) || tlb_flush_valid_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  assign walk_req_valid_o = request_q;
  assign walk_req_o.vpn = walk_vpn_q;
  assign walk_req_o.access = AccessExecute;
  assign walk_req_o.ad_allowed = ad_allowed_q;
  assign walk_issued_o = accepted;

  // Entries
  entry_index_t               victim_q;
  entry_index_t               fill_index;
  logic         [Entries-1:0] flush_hit;

  always_comb begin
    fill_index = victim_q;
    for (int index = Entries - 1; index >= 0; index--) begin
      if (!valid_q[index]) begin
        fill_index = entry_index_t'(index);
      end
    end

    for (int index = 0; index < Entries; index++) begin
      flush_hit[index] = (tlb_flush_i.all_addresses || vpn_matches(
                          entry_q[index].vpn, entry_q[index].page_size, tlb_flush_i.vpn)) &&
          (tlb_flush_i.all_asids ||
           (!entry_q[index].perm.global_page && (entry_q[index].asid == tlb_flush_i.asid)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      if (install) begin
        valid_q[fill_index] <= 1'b1;
        victim_q <= victim_q + 1'b1;
      end
      if (tlb_flush_valid_i) begin
        valid_q <= valid_q & ~flush_hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_q[fill_index] <= walk_rsp_i.entry;
    end
  end

  // Fetch needs the privilege, satp and nothing else of the CSR state
  logic unused_inputs;

  assign unused_inputs = ^{
    csr_ctx_i.data_priv,
    csr_ctx_i.satp.ppn,
    csr_ctx_i.sum,
    csr_ctx_i.mxr,
    csr_ctx_i.tvm,
    csr_ctx_i.tw,
    csr_ctx_i.tsr,
    csr_ctx_i.fs,
    csr_ctx_i.policy,
    csr_ctx_i.debug_mode,
    csr_ctx_i.single_issue,
    csr_ctx_i.pmp,
    lookup_vaddr_i[PageOffsetWidth-1:0],
    hit_entry.perm.dirty,
    hit_entry.perm.read,
    hit_entry.perm.write,
    hit_entry.perm.global_page,
    hit_entry.vpn,
    hit_entry.asid
  };

  // Invariants
  `MLN_ASSERT_HANDSHAKE(walk_req, walk_req_valid_o, walk_req_ready_i, walk_req_o, clk_i, rst_ni)
  `MLN_ASSERT(one_walk, walk_start_i |-> walk_idle_o, clk_i, rst_ni)
  `MLN_ASSERT(response_expected, walk_rsp_valid_i |-> busy_q, clk_i, rst_ni)
  `MLN_ASSERT(debug_walk_cancelled,
              walk_rsp_valid_i && csr_ctx_i.debug_mode |-> cancelled_q || cancel_i || stale_q,
              clk_i, rst_ni)
  `MLN_ASSERT(single_hit, lookup_i |-> $onehot0(match), clk_i, rst_ni)

endmodule
