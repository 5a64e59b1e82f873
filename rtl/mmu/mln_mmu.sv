// Memory management unit: DTLB, shared L2 TLB, walk cache and Sv39 walker

`include "mln_assert.svh"

module mln_mmu (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  mln_pkg::csr_ctx_t        csr_ctx_i,
    input  logic                     tlb_flush_valid_i,
    input  mln_pkg::tlb_flush_t      tlb_flush_i,
    input  logic                     dtlb_req_valid_i,
    input  mln_pkg::xlen_t           dtlb_req_vaddr_i,
    input  mln_pkg::access_e         dtlb_req_access_i,
    input  logic                     dtlb_req_ad_allowed_i,
    output mln_pkg::dtlb_rsp_t       dtlb_rsp_o,
    output logic                     dtlb_retry_o,
    input  logic                     walk_req_valid_i,
    output logic                     walk_req_ready_o,
    input  mln_pkg::walk_req_t       walk_req_i,
    output logic                     walk_rsp_valid_o,
    output mln_pkg::walk_rsp_t       walk_rsp_o,
    output logic                     ptw_req_valid_o,
    input  logic                     ptw_req_ready_i,
    output mln_pkg::ptw_req_t        ptw_req_o,
    input  logic                     ptw_rsp_valid_i,
    input  mln_pkg::ptw_rsp_t        ptw_rsp_i,
    output mln_pkg::hpm_increments_t hpm_o
);

  import mln_pkg::*;
  import mln_mmu_pkg::*;

  // DTLB
  logic         data_walk_valid;
  logic         data_walk_ready;
  walk_job_t    data_walk_job;
  logic         data_walk_cancel;
  logic         data_walk_done;
  walk_result_t data_walk_result;
  logic         dtlb_miss;

  mln_mmu_dtlb u_dtlb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sv39_i          (csr_ctx_i.satp.mode == SatpSv39),
      .asid_i          (csr_ctx_i.satp.asid),
      .data_priv_i     (csr_ctx_i.data_priv),
      .sum_i           (csr_ctx_i.sum),
      .mxr_i           (csr_ctx_i.mxr),
      .shadow_i        (flush_i),
      .flush_valid_i   (tlb_flush_valid_i),
      .flush_i         (tlb_flush_i),
      .req_valid_i     (dtlb_req_valid_i),
      .req_vaddr_i     (dtlb_req_vaddr_i),
      .req_access_i    (dtlb_req_access_i),
      .req_ad_allowed_i(dtlb_req_ad_allowed_i),
      .rsp_o           (dtlb_rsp_o),
      .retry_o         (dtlb_retry_o),
      .walk_valid_o    (data_walk_valid),
      .walk_ready_i    (data_walk_ready),
      .walk_job_o      (data_walk_job),
      .walk_cancel_o   (data_walk_cancel),
      .walk_done_i     (data_walk_done),
      .walk_result_i   (data_walk_result),
      .miss_o          (dtlb_miss)
  );

  // L2 TLB
  logic       l2_probe_valid;
  vpn_t       l2_probe_vpn;
  page_size_e l2_probe_size;
  asid_t      l2_probe_asid;
  logic       l2_hit;
  l2_set_t    l2_hit_set;
  l2_way_t    l2_hit_way;
  tlb_entry_t l2_hit_entry;
  logic       l2_fill_valid;
  tlb_entry_t l2_fill_entry;
  logic       l2_replace_valid;
  l2_set_t    l2_replace_set;
  l2_way_t    l2_replace_way;

  mln_mmu_l2tlb u_l2tlb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .probe_valid_i        (l2_probe_valid),
      .probe_vpn_i          (l2_probe_vpn),
      .probe_size_i         (l2_probe_size),
      .probe_asid_i         (l2_probe_asid),
      .hit_o                (l2_hit),
      .hit_set_o            (l2_hit_set),
      .hit_way_o            (l2_hit_way),
      .hit_entry_o          (l2_hit_entry),
      .fill_valid_i         (l2_fill_valid),
      .fill_entry_i         (l2_fill_entry),
      .replace_valid_i      (l2_replace_valid),
      .replace_set_i        (l2_replace_set),
      .replace_way_i        (l2_replace_way),
      .flush_valid_i        (tlb_flush_valid_i),
      .flush_all_addresses_i(tlb_flush_i.all_addresses),
      .flush_all_asids_i    (tlb_flush_i.all_asids),
      .flush_vpn_i          (tlb_flush_i.vpn)
  );

  // Walk cache
  vpn_prefix_t       walk_cache_prefix;
  asid_t             walk_cache_asid;
  logic              walk_cache_hit;
  pt_level_e         walk_cache_level;
  ppn_t              walk_cache_ppn;
  logic              walk_cache_global;
  logic              walk_cache_insert;
  walk_cache_entry_t walk_cache_insert_entry;

  mln_mmu_walk_cache u_walk_cache (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lookup_prefix_i      (walk_cache_prefix),
      .lookup_asid_i        (walk_cache_asid),
      .hit_o                (walk_cache_hit),
      .hit_level_o          (walk_cache_level),
      .hit_ppn_o            (walk_cache_ppn),
      .hit_global_o         (walk_cache_global),
      .insert_valid_i       (walk_cache_insert),
      .insert_entry_i       (walk_cache_insert_entry),
      .flush_valid_i        (tlb_flush_valid_i),
      .flush_all_addresses_i(tlb_flush_i.all_addresses),
      .flush_all_asids_i    (tlb_flush_i.all_asids),
      .flush_prefix_i       (tlb_flush_i.vpn[VpnWidth-1:VpnPartWidth]),
      .flush_asid_i         (tlb_flush_i.asid)
  );

  // Walker
  logic walk_started;

  mln_mmu_walker u_walker (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .satp_i                   (csr_ctx_i.satp),
      .priv_i                   (csr_ctx_i.priv),
      .sum_i                    (csr_ctx_i.sum),
      .mxr_i                    (csr_ctx_i.mxr),
      .pmp_i                    (csr_ctx_i.pmp),
      .flush_valid_i            (tlb_flush_valid_i),
      .data_valid_i             (data_walk_valid),
      .data_ready_o             (data_walk_ready),
      .data_job_i               (data_walk_job),
      .data_cancel_i            (data_walk_cancel),
      .data_done_o              (data_walk_done),
      .data_result_o            (data_walk_result),
      .instr_valid_i            (walk_req_valid_i),
      .instr_ready_o            (walk_req_ready_o),
      .instr_req_i              (walk_req_i),
      .instr_rsp_valid_o        (walk_rsp_valid_o),
      .instr_rsp_o              (walk_rsp_o),
      .l2_probe_valid_o         (l2_probe_valid),
      .l2_probe_vpn_o           (l2_probe_vpn),
      .l2_probe_size_o          (l2_probe_size),
      .l2_probe_asid_o          (l2_probe_asid),
      .l2_hit_i                 (l2_hit),
      .l2_hit_set_i             (l2_hit_set),
      .l2_hit_way_i             (l2_hit_way),
      .l2_hit_entry_i           (l2_hit_entry),
      .l2_fill_valid_o          (l2_fill_valid),
      .l2_fill_entry_o          (l2_fill_entry),
      .l2_replace_valid_o       (l2_replace_valid),
      .l2_replace_set_o         (l2_replace_set),
      .l2_replace_way_o         (l2_replace_way),
      .walk_cache_prefix_o      (walk_cache_prefix),
      .walk_cache_asid_o        (walk_cache_asid),
      .walk_cache_hit_i         (walk_cache_hit),
      .walk_cache_level_i       (walk_cache_level),
      .walk_cache_ppn_i         (walk_cache_ppn),
      .walk_cache_global_i      (walk_cache_global),
      .walk_cache_insert_o      (walk_cache_insert),
      .walk_cache_insert_entry_o(walk_cache_insert_entry),
      .ptw_req_valid_o          (ptw_req_valid_o),
      .ptw_req_ready_i          (ptw_req_ready_i),
      .ptw_req_o                (ptw_req_o),
      .ptw_rsp_valid_i          (ptw_rsp_valid_i),
      .ptw_rsp_i                (ptw_rsp_i),
      .walk_started_o           (walk_started)
  );

  // Trap, FPU, speculation and debug controls play no part in translation
  logic unused_csr_ctx;

  assign unused_csr_ctx = ^{
    csr_ctx_i.tvm,
    csr_ctx_i.tw,
    csr_ctx_i.tsr,
    csr_ctx_i.fs,
    csr_ctx_i.policy,
    csr_ctx_i.debug_mode,
    csr_ctx_i.single_issue
  };

  // Events
  always_comb begin
    hpm_o = '0;
    hpm_o[HpmDtlbMiss] = HpmIncrementWidth'(dtlb_miss);
    hpm_o[HpmWalk] = HpmIncrementWidth'(walk_started);
  end

  `MLN_ASSERT_HANDSHAKE(walk_req, walk_req_valid_i, walk_req_ready_o, walk_req_i, clk_i, rst_ni)

  // Debug mode runs without translation, so its entry cancelled any walk that ends in it
  `MLN_ASSERT(debug_walk_cancelled, csr_ctx_i.debug_mode && data_walk_done |-> data_walk_cancel,
              clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(ptw_req, ptw_req_valid_o, ptw_req_ready_i, ptw_req_o, clk_i, rst_ni)

  // W counts a held swap as irrevocable before its offer, which is safe
  // because one is withdrawn only in a shadow cycle
  `MLN_ASSERT(swap_withdrawn_in_shadow, ptw_req_o.compare_swap && !ptw_req_valid_o |-> flush_i,
              clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(outputs_known, {dtlb_retry_o, walk_req_ready_o, walk_rsp_valid_o,
                                    ptw_req_valid_o}, clk_i, rst_ni)

endmodule
