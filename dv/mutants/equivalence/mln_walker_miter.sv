// Original and mutated page-table walker side by side on the same inputs

module mln_walker_miter (
    input logic                           clk_i,
    input logic                           rst_ni,
    input mln_pkg::satp_t                 satp_i,
    input mln_pkg::priv_e                 priv_i,
    input logic                           sum_i,
    input logic                           mxr_i,
    input mln_pkg::pmp_state_t            pmp_i,
    input logic                           flush_valid_i,
    input logic                           data_valid_i,
    input logic                           data_cancel_i,
    input mln_mmu_pkg::walk_job_t         data_job_i,
    input logic                           instr_valid_i,
    input mln_pkg::walk_req_t             instr_req_i,
    input logic                           l2_hit_i,
    input mln_mmu_pkg::l2_set_t           l2_hit_set_i,
    input mln_mmu_pkg::l2_way_t           l2_hit_way_i,
    input mln_pkg::tlb_entry_t            l2_hit_entry_i,
    input logic                           walk_cache_hit_i,
    input mln_mmu_pkg::pt_level_e         walk_cache_level_i,
    input mln_pkg::ppn_t                  walk_cache_ppn_i,
    input logic                           walk_cache_global_i,
    input logic                           ptw_req_ready_i,
    input logic                           ptw_rsp_valid_i,
    input mln_pkg::ptw_rsp_t              ptw_rsp_i
);

  // Outputs of one walker, packed in port order
  typedef struct packed {
    logic                           data_ready;
    logic                           data_done;
    mln_mmu_pkg::walk_result_t      data_result;
    logic                           instr_ready;
    logic                           instr_rsp_valid;
    mln_pkg::walk_rsp_t             instr_rsp;
    logic                           l2_probe_valid;
    mln_pkg::vpn_t                  l2_probe_vpn;
    mln_pkg::page_size_e            l2_probe_size;
    mln_pkg::asid_t                 l2_probe_asid;
    logic                           l2_fill_valid;
    mln_pkg::tlb_entry_t            l2_fill_entry;
    mln_mmu_pkg::vpn_prefix_t       walk_cache_prefix;
    mln_pkg::asid_t                 walk_cache_asid;
    logic                           walk_cache_insert;
    mln_mmu_pkg::walk_cache_entry_t walk_cache_insert_entry;
    logic                           ptw_req_valid;
    mln_pkg::ptw_req_t              ptw_req;
    logic                           walk_started;
  } outputs_t;

  // The replacement the walker names, read by the L2 TLB only with a fill
  typedef struct packed {
    logic                 valid;
    mln_mmu_pkg::l2_set_t set;
    mln_mmu_pkg::l2_way_t way;
  } replace_t;

  outputs_t original;
  outputs_t mutant;
  replace_t original_replace;
  replace_t mutant_replace;

  mln_mmu_walker u_original (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .satp_i                   (satp_i),
      .priv_i                   (priv_i),
      .sum_i                    (sum_i),
      .mxr_i                    (mxr_i),
      .pmp_i                    (pmp_i),
      .flush_valid_i            (flush_valid_i),
      .data_valid_i             (data_valid_i),
      .data_cancel_i            (data_cancel_i),
      .data_ready_o             (original.data_ready),
      .data_job_i               (data_job_i),
      .data_done_o              (original.data_done),
      .data_result_o            (original.data_result),
      .instr_valid_i            (instr_valid_i),
      .instr_ready_o            (original.instr_ready),
      .instr_req_i              (instr_req_i),
      .instr_rsp_valid_o        (original.instr_rsp_valid),
      .instr_rsp_o              (original.instr_rsp),
      .l2_probe_valid_o         (original.l2_probe_valid),
      .l2_probe_vpn_o           (original.l2_probe_vpn),
      .l2_probe_size_o          (original.l2_probe_size),
      .l2_probe_asid_o          (original.l2_probe_asid),
      .l2_hit_i                 (l2_hit_i),
      .l2_hit_set_i             (l2_hit_set_i),
      .l2_hit_way_i             (l2_hit_way_i),
      .l2_hit_entry_i           (l2_hit_entry_i),
      .l2_fill_valid_o          (original.l2_fill_valid),
      .l2_fill_entry_o          (original.l2_fill_entry),
      .l2_replace_valid_o       (original_replace.valid),
      .l2_replace_set_o         (original_replace.set),
      .l2_replace_way_o         (original_replace.way),
      .walk_cache_prefix_o      (original.walk_cache_prefix),
      .walk_cache_asid_o        (original.walk_cache_asid),
      .walk_cache_hit_i         (walk_cache_hit_i),
      .walk_cache_level_i       (walk_cache_level_i),
      .walk_cache_ppn_i         (walk_cache_ppn_i),
      .walk_cache_global_i      (walk_cache_global_i),
      .walk_cache_insert_o      (original.walk_cache_insert),
      .walk_cache_insert_entry_o(original.walk_cache_insert_entry),
      .ptw_req_valid_o          (original.ptw_req_valid),
      .ptw_req_ready_i          (ptw_req_ready_i),
      .ptw_req_o                (original.ptw_req),
      .ptw_rsp_valid_i          (ptw_rsp_valid_i),
      .ptw_rsp_i                (ptw_rsp_i),
      .walk_started_o           (original.walk_started)
  );

  mln_mmu_walker_mutant u_mutant (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .satp_i                   (satp_i),
      .priv_i                   (priv_i),
      .sum_i                    (sum_i),
      .mxr_i                    (mxr_i),
      .pmp_i                    (pmp_i),
      .flush_valid_i            (flush_valid_i),
      .data_valid_i             (data_valid_i),
      .data_cancel_i            (data_cancel_i),
      .data_ready_o             (mutant.data_ready),
      .data_job_i               (data_job_i),
      .data_done_o              (mutant.data_done),
      .data_result_o            (mutant.data_result),
      .instr_valid_i            (instr_valid_i),
      .instr_ready_o            (mutant.instr_ready),
      .instr_req_i              (instr_req_i),
      .instr_rsp_valid_o        (mutant.instr_rsp_valid),
      .instr_rsp_o              (mutant.instr_rsp),
      .l2_probe_valid_o         (mutant.l2_probe_valid),
      .l2_probe_vpn_o           (mutant.l2_probe_vpn),
      .l2_probe_size_o          (mutant.l2_probe_size),
      .l2_probe_asid_o          (mutant.l2_probe_asid),
      .l2_hit_i                 (l2_hit_i),
      .l2_hit_set_i             (l2_hit_set_i),
      .l2_hit_way_i             (l2_hit_way_i),
      .l2_hit_entry_i           (l2_hit_entry_i),
      .l2_fill_valid_o          (mutant.l2_fill_valid),
      .l2_fill_entry_o          (mutant.l2_fill_entry),
      .l2_replace_valid_o       (mutant_replace.valid),
      .l2_replace_set_o         (mutant_replace.set),
      .l2_replace_way_o         (mutant_replace.way),
      .walk_cache_prefix_o      (mutant.walk_cache_prefix),
      .walk_cache_asid_o        (mutant.walk_cache_asid),
      .walk_cache_hit_i         (walk_cache_hit_i),
      .walk_cache_level_i       (walk_cache_level_i),
      .walk_cache_ppn_i         (walk_cache_ppn_i),
      .walk_cache_global_i      (walk_cache_global_i),
      .walk_cache_insert_o      (mutant.walk_cache_insert),
      .walk_cache_insert_entry_o(mutant.walk_cache_insert_entry),
      .ptw_req_valid_o          (mutant.ptw_req_valid),
      .ptw_req_ready_i          (ptw_req_ready_i),
      .ptw_req_o                (mutant.ptw_req),
      .ptw_rsp_valid_i          (ptw_rsp_valid_i),
      .ptw_rsp_i                (ptw_rsp_i),
      .walk_started_o           (mutant.walk_started)
  );

  // Both start from reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && started_q) begin
      p_outputs_equal: assert (original == mutant);
      p_replace_equal_on_fill: assert (!original.l2_fill_valid || original_replace == mutant_replace);
    end
  end

  // Every register but the mutated one holds the same value in both, and the
  // mutated one can differ only while both wait for their first job. Together
  // these make the proof inductive.
  logic same_state;
  assign same_state =
      u_original.state_q == u_mutant.state_q &&
      u_original.job_q == u_mutant.job_q &&
      u_original.instr_first_q == u_mutant.instr_first_q &&
      u_original.discard_q == u_mutant.discard_q &&
      u_original.probe_step_q == u_mutant.probe_step_q &&
      u_original.level_q == u_mutant.level_q &&
      u_original.table_ppn_q == u_mutant.table_ppn_q &&
      u_original.global_path_q == u_mutant.global_path_q &&
      u_original.leaf_pte_q == u_mutant.leaf_pte_q &&
      u_original.result_entry_q == u_mutant.result_entry_q &&
      u_original.result_page_fault_q == u_mutant.result_page_fault_q &&
      u_original.result_access_fault_q == u_mutant.result_access_fault_q &&
      u_original.result_permitted_q == u_mutant.result_permitted_q &&
      u_original.result_ad_needed_q == u_mutant.result_ad_needed_q &&
      u_original.fill_needed_q == u_mutant.fill_needed_q &&
      u_original.replace_set_q == u_mutant.replace_set_q &&
      u_original.replace_way_q == u_mutant.replace_way_q &&
      u_original.active_q == u_mutant.active_q;

  always_comb begin
    if (rst_ni && started_q) begin
      p_same_state: assert (same_state);
      p_replace_valid_only_idle: assert (u_original.replace_valid_q == u_mutant.replace_valid_q ||
                                         u_original.state_q == mln_mmu_pkg::WalkIdle);
    end
  end

endmodule
