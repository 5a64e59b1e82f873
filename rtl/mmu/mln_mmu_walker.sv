// Sv39 page-table walker

`include "mln_assert.svh"

// We take one job at a time, in turn from the DTLB and the ITLB, probe the L2
// TLB once per page size and on a miss walk from the deepest walk-cache hit,
// reading each PTE through the L1D after a PMP check. A and D are set by a
// compare-and-swap of the leaf, and a failed compare walks again. A flush
// during a job drops its result, and an instruction job then starts over. A
// data job whose access the pipeline has cancelled runs on as a prefetch and
// starts no A/D update.
module mln_mmu_walker (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  mln_pkg::satp_t                 satp_i,
    input  mln_pkg::priv_e                 priv_i,
    input  logic                           sum_i,
    input  logic                           mxr_i,
    input  mln_pkg::pmp_state_t            pmp_i,
    input  logic                           flush_valid_i,
    input  logic                           data_valid_i,
    output logic                           data_ready_o,
    input  mln_mmu_pkg::walk_job_t         data_job_i,
    input  logic                           data_cancel_i,
    output logic                           data_done_o,
    output mln_mmu_pkg::walk_result_t      data_result_o,
    input  logic                           instr_valid_i,
    output logic                           instr_ready_o,
    input  mln_pkg::walk_req_t             instr_req_i,
    output logic                           instr_rsp_valid_o,
    output mln_pkg::walk_rsp_t             instr_rsp_o,
    output logic                           l2_probe_valid_o,
    output mln_pkg::vpn_t                  l2_probe_vpn_o,
    output mln_pkg::page_size_e            l2_probe_size_o,
    output mln_pkg::asid_t                 l2_probe_asid_o,
    input  logic                           l2_hit_i,
    input  mln_mmu_pkg::l2_set_t           l2_hit_set_i,
    input  mln_mmu_pkg::l2_way_t           l2_hit_way_i,
    input  mln_pkg::tlb_entry_t            l2_hit_entry_i,
    output logic                           l2_fill_valid_o,
    output mln_pkg::tlb_entry_t            l2_fill_entry_o,
    output logic                           l2_replace_valid_o,
    output mln_mmu_pkg::l2_set_t           l2_replace_set_o,
    output mln_mmu_pkg::l2_way_t           l2_replace_way_o,
    output mln_mmu_pkg::vpn_prefix_t       walk_cache_prefix_o,
    output mln_pkg::asid_t                 walk_cache_asid_o,
    input  logic                           walk_cache_hit_i,
    input  mln_mmu_pkg::pt_level_e         walk_cache_level_i,
    input  mln_pkg::ppn_t                  walk_cache_ppn_i,
    input  logic                           walk_cache_global_i,
    output logic                           walk_cache_insert_o,
    output mln_mmu_pkg::walk_cache_entry_t walk_cache_insert_entry_o,
    output logic                           ptw_req_valid_o,
    input  logic                           ptw_req_ready_i,
    output mln_pkg::ptw_req_t              ptw_req_o,
    input  logic                           ptw_rsp_valid_i,
    input  mln_pkg::ptw_rsp_t              ptw_rsp_i,
    output logic                           walk_started_o
);

  import mln_pkg::*;
  import mln_mmu_pkg::*;

  // Three probes, one per page size, each answered two cycles later
  localparam int unsigned ProbeSizes = 3;
  localparam int unsigned ProbeLatency = 2;
  localparam int unsigned ProbeLast = ProbeSizes + ProbeLatency - 1;

  typedef logic [2:0] probe_step_t;

  // State
  walk_state_e state_q;
  walk_state_e state_d;
  walk_job_t   job_q;
  walk_job_t   job_d;
  logic        instr_first_q;
  logic        instr_first_d;
  logic        discard_q;
  logic        discard_d;
  probe_step_t probe_step_q;
  probe_step_t probe_step_d;
  pt_level_e   level_q;
  pt_level_e   level_d;
  pte_ppn_t    table_ppn_q;
  pte_ppn_t    table_ppn_d;
  logic        global_path_q;
  logic        global_path_d;
  pte_t        leaf_pte_q;
  pte_t        leaf_pte_d;

  // Result
  tlb_entry_t  result_entry_q;
  tlb_entry_t  result_entry_d;
  logic        result_page_fault_q;
  logic        result_page_fault_d;
  logic        result_access_fault_q;
  logic        result_access_fault_d;
  logic        result_permitted_q;
  logic        result_permitted_d;
  logic        result_ad_needed_q;
  logic        result_ad_needed_d;
  logic        fill_needed_q;
  logic        fill_needed_d;

  // L2 entry to overwrite at the fill
  logic        replace_valid_q;
  logic        replace_valid_d;
  l2_set_t     replace_set_q;
  l2_set_t     replace_set_d;
  l2_way_t     replace_way_q;
  l2_way_t     replace_way_d;

  // Arbitration, closed for the first cycle after reset
  logic        active_q;
  logic        idle;
  logic        grant_data;
  logic        grant_instr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign idle = active_q && (state_q == WalkIdle);
  assign data_ready_o = idle && !(instr_valid_i && instr_first_q);
  assign instr_ready_o = idle && !(data_valid_i && !instr_first_q);
  assign grant_data = data_valid_i && data_ready_o;
  assign grant_instr = instr_valid_i && instr_ready_o;

  // PTE address and its checks
  paddr_t pte_addr;
  logic   table_too_wide;
  logic   pmp_allow;

  assign pte_addr = {table_ppn_q[PpnWidth-1:0], vpn_part(job_q.vpn, level_q), {PteBytesLog2{1'b0}}};
  assign table_too_wide = |table_ppn_q[PtePpnWidth-1:PpnWidth];

  mln_pmp u_pmp (
      .pmp_i       (pmp_i),
      .addr_i      (pte_addr),
      .size_bytes_i(5'd8),
      .access_i    (AccessRead),
      .priv_i      (PrivS),
      .allow_o     (pmp_allow)
  );

  // PTE decode
  pte_t       pte;
  logic       pte_invalid;
  logic       pte_leaf;
  logic       pte_bad_pointer;
  logic       pte_misaligned;
  logic       pte_too_wide;
  tlb_entry_t pte_entry;
  logic       pte_permitted;
  logic       pte_needs_ad;

  assign pte = pte_t'(ptw_rsp_i.data);
  assign pte_invalid = !pte.valid || (!pte.read && pte.write) || (|pte.reserved);
  assign pte_leaf = pte.read || pte.execute;
  assign pte_bad_pointer = (level_q == Level0) || pte.dirty || pte.accessed || pte.user;
  assign pte_too_wide = |pte.ppn[PtePpnWidth-1:PpnWidth];

  always_comb begin
    unique case (level_q)
      Level2:  pte_misaligned = |pte.ppn[2*VpnPartWidth-1:0];
      Level1:  pte_misaligned = |pte.ppn[VpnPartWidth-1:0];
      default: pte_misaligned = 1'b0;
    endcase
  end

  assign pte_entry = '{
          vpn: job_q.vpn,
          asid: satp_i.asid,
          ppn: pte.ppn[PpnWidth-1:0],
          page_size: page_size_e'(level_q),
          perm: '{
              dirty: pte.dirty,
              accessed: pte.accessed,
              global_page: pte.global_page || global_path_q,
              user: pte.user,
              execute: pte.execute,
              write: pte.write,
              read: pte.read
          }
      };
  assign pte_permitted = page_permitted(
      pte.user, pte.execute, pte.write, pte.read, job_q.access, job_q.priv, job_q.sum, job_q.mxr
  );
  assign pte_needs_ad = ad_update_needed(pte.accessed, pte.dirty, job_q.access);

  // A/D update allowed for this job
  logic data_cancelled;
  logic update_allowed;

  assign data_cancelled = (job_q.source == SourceData) && data_cancel_i;
  assign update_allowed = job_q.ad_allowed && !data_cancelled;

  // The cancel of a trap that W takes in the cycle in which we decide a swap
  // comes in the next cycle, before the swap is offered, so we withdraw it
  // there and end the job as a prefetch. An offer once made is held. W reads
  // compare_swap straight into its interrupt decision, so the request state
  // has a flop of its own for it.
  logic swap_request_q;
  logic swap_offered_q;
  logic swap_withdrawn;

  assign swap_withdrawn = swap_request_q && !update_allowed && !swap_offered_q;

  // L2 TLB hit
  logic hit_permitted;
  logic hit_needs_ad;

  assign hit_permitted = page_permitted(
      l2_hit_entry_i.perm.user,
      l2_hit_entry_i.perm.execute,
      l2_hit_entry_i.perm.write,
      l2_hit_entry_i.perm.read,
      job_q.access,
      job_q.priv,
      job_q.sum,
      job_q.mxr
  );
  assign hit_needs_ad = ad_update_needed(
      l2_hit_entry_i.perm.accessed, l2_hit_entry_i.perm.dirty, job_q.access
  );

  // Walk cache
  assign walk_cache_prefix_o = job_q.vpn[VpnWidth-1:VpnPartWidth];
  assign walk_cache_asid_o = satp_i.asid;

  // Compare-and-swap values
  pte_t swap_pte;

  always_comb begin
    swap_pte = leaf_pte_q;
    swap_pte.accessed = 1'b1;
    if (job_q.access == AccessWrite) begin
      swap_pte.dirty = 1'b1;
    end
  end

  // Next state
  logic abandon;
  logic translation_off;

  assign abandon = discard_q || flush_valid_i;
  assign translation_off = satp_i.mode != SatpSv39;

  always_comb begin
    state_d = state_q;
    job_d = job_q;
    instr_first_d = instr_first_q;
    discard_d = discard_q || (flush_valid_i && (state_q != WalkIdle));
    probe_step_d = probe_step_q;
    level_d = level_q;
    table_ppn_d = table_ppn_q;
    global_path_d = global_path_q;
    leaf_pte_d = leaf_pte_q;
    result_entry_d = result_entry_q;
    result_page_fault_d = result_page_fault_q;
    result_access_fault_d = result_access_fault_q;
    result_permitted_d = result_permitted_q;
    result_ad_needed_d = result_ad_needed_q;
    fill_needed_d = fill_needed_q;
    replace_valid_d = replace_valid_q;
    replace_set_d = replace_set_q;
    replace_way_d = replace_way_q;
    walk_cache_insert_o = 1'b0;
    walk_cache_insert_entry_o = '{
        next_level: Level0,
        vpn_prefix: job_q.vpn[VpnWidth-1:VpnPartWidth],
        asid: satp_i.asid,
        global_page: pte.global_page || global_path_q,
        ppn: pte.ppn[PpnWidth-1:0]
    };
    walk_started_o = 1'b0;

    unique case (state_q)
      WalkIdle: begin
        if (grant_data || grant_instr) begin
          state_d = WalkProbe;
          discard_d = 1'b0;
          probe_step_d = '0;
          replace_valid_d = 1'b0;
          instr_first_d = grant_data;
          if (grant_data) begin
            job_d = data_job_i;
          end else begin
            job_d = '{
                source: SourceInstr,
                vpn: instr_req_i.vpn,
                access : instr_req_i.access,
                ad_allowed: instr_req_i.ad_allowed,
                priv: priv_i,
                sum: sum_i,
                mxr: mxr_i
            };
          end
        end
      end

      // Probes of 4K, 2M and 1G sets are issued back to back, each compared
      // two cycles later
      WalkProbe: begin
        result_entry_d = '0;
        result_entry_d.vpn = job_q.vpn;
        result_page_fault_d = 1'b0;
        result_access_fault_d = 1'b0;
        result_permitted_d = 1'b1;
        result_ad_needed_d = 1'b0;
        fill_needed_d = 1'b0;
        probe_step_d = probe_step_q + probe_step_t'(1);
        if (abandon) begin
          state_d   = WalkFinish;
          discard_d = 1'b1;
        end else if (translation_off) begin
          state_d = WalkFinish;
          result_access_fault_d = 1'b1;
          discard_d = (job_q.source == SourceData);
        end else if ((probe_step_q >= probe_step_t'(ProbeLatency)) && l2_hit_i) begin
          if (hit_permitted && hit_needs_ad && update_allowed) begin
            state_d = WalkStart;
            walk_started_o = 1'b1;
            replace_valid_d = 1'b1;
            replace_set_d = l2_hit_set_i;
            replace_way_d = l2_hit_way_i;
          end else begin
            state_d = WalkFinish;
            result_entry_d = l2_hit_entry_i;
            result_permitted_d = hit_permitted;
            result_ad_needed_d = hit_permitted && hit_needs_ad;
          end
        end else if (probe_step_q == probe_step_t'(ProbeLast)) begin
          state_d = WalkStart;
          walk_started_o = 1'b1;
        end
      end

      WalkStart: begin
        if (abandon) begin
          state_d   = WalkFinish;
          discard_d = 1'b1;
        end else begin
          state_d = WalkPteCheck;
          if (walk_cache_hit_i) begin
            level_d = walk_cache_level_i;
            table_ppn_d = pte_ppn_t'(walk_cache_ppn_i);
            global_path_d = walk_cache_global_i;
          end else begin
            level_d = Level2;
            table_ppn_d = satp_i.ppn;
            global_path_d = 1'b0;
          end
        end
      end

      WalkPteCheck: begin
        if (abandon) begin
          state_d   = WalkFinish;
          discard_d = 1'b1;
        end else if (table_too_wide || !pmp_allow) begin
          state_d = WalkFinish;
          result_access_fault_d = 1'b1;
        end else begin
          state_d = WalkPteRequest;
        end
      end

      WalkPteRequest: begin
        if (ptw_req_ready_i) begin
          state_d = WalkPteWait;
        end
      end

      WalkPteWait: begin
        if (ptw_rsp_valid_i) begin
          state_d = WalkFinish;
          if (abandon) begin
            discard_d = 1'b1;
          end else if (ptw_rsp_i.access_fault) begin
            result_access_fault_d = 1'b1;
          end else if (pte_invalid) begin
            result_page_fault_d = 1'b1;
          end else if (!pte_leaf) begin
            if (pte_bad_pointer) begin
              result_page_fault_d = 1'b1;
            end else begin
              // A pointer beyond the physical range fails the next PTE check
              state_d = WalkPteCheck;
              level_d = pt_level_e'(level_q - 2'd1);
              table_ppn_d = pte.ppn;
              global_path_d = global_path_q || pte.global_page;
              walk_cache_insert_o = !pte_too_wide;
              walk_cache_insert_entry_o.next_level = pt_level_e'(level_q - 2'd1);
            end
          end else if (pte_misaligned) begin
            result_page_fault_d = 1'b1;
          end else if (pte_too_wide) begin
            result_page_fault_d   = !pte_permitted;
            result_access_fault_d = pte_permitted;
          end else if (pte_permitted && pte_needs_ad && update_allowed) begin
            state_d = WalkCasRequest;
            leaf_pte_d = pte;
            result_entry_d = pte_entry;
          end else begin
            result_entry_d = pte_entry;
            result_permitted_d = pte_permitted;
            result_ad_needed_d = pte_permitted && pte_needs_ad;
            fill_needed_d = 1'b1;
          end
        end
      end

      WalkCasRequest: begin
        if (swap_withdrawn) begin
          state_d = WalkFinish;
          result_ad_needed_d = 1'b1;
          fill_needed_d = 1'b1;
        end else if (ptw_req_ready_i) begin
          state_d = WalkCasWait;
        end
      end

      WalkCasWait: begin
        if (ptw_rsp_valid_i) begin
          state_d = WalkFinish;
          if (abandon) begin
            discard_d = 1'b1;
          end else if (ptw_rsp_i.access_fault) begin
            result_access_fault_d = 1'b1;
          end else if (ptw_rsp_i.data != xlen_t'(leaf_pte_q)) begin
            // The PTE changed since we read it
            state_d = WalkStart;
          end else begin
            result_entry_d.perm.accessed = 1'b1;
            result_entry_d.perm.dirty = swap_pte.dirty;
            fill_needed_d = 1'b1;
          end
        end
      end

      WalkFinish: begin
        if ((job_q.source == SourceInstr) && abandon) begin
          state_d = WalkProbe;
          discard_d = 1'b0;
          probe_step_d = '0;
          replace_valid_d = 1'b0;
        end else begin
          state_d = WalkIdle;
        end
      end

      default: begin
        state_d = WalkIdle;
      end
    endcase

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      swap_offered_q <= 1'b0;
      swap_request_q <= 1'b0;
      job_q <= '0;
      instr_first_q <= 1'b0;
      discard_q <= 1'b0;
      probe_step_q <= '0;
      level_q <= Level2;
      table_ppn_q <= '0;
      global_path_q <= 1'b0;
      leaf_pte_q <= '0;
      result_entry_q <= '0;
      result_page_fault_q <= 1'b0;
      result_access_fault_q <= 1'b0;
      result_permitted_q <= 1'b1;
      result_ad_needed_q <= 1'b0;
      fill_needed_q <= 1'b0;
      replace_valid_q <= 1'b0;
      replace_set_q <= '0;
      replace_way_q <= '0;
    end else begin
      state_q <= state_d;
      swap_offered_q <= ptw_req_valid_o && ptw_req_o.compare_swap && !ptw_req_ready_i;
      swap_request_q <= state_d == WalkCasRequest;
      job_q <= job_d;
      instr_first_q <= instr_first_d;
      discard_q <= discard_d;
      probe_step_q <= probe_step_d;
      level_q <= level_d;
      table_ppn_q <= table_ppn_d;
      global_path_q <= global_path_d;
      leaf_pte_q <= leaf_pte_d;
      result_entry_q <= result_entry_d;
      result_page_fault_q <= result_page_fault_d;
      result_access_fault_q <= result_access_fault_d;
      result_permitted_q <= result_permitted_d;
      result_ad_needed_q <= result_ad_needed_d;
      fill_needed_q <= fill_needed_d;
      replace_valid_q <= replace_valid_d;
      replace_set_q <= replace_set_d;
      replace_way_q <= replace_way_d;
    end
  end

  // L2 TLB
  logic finishing;

  assign finishing = (state_q == WalkFinish) && !abandon;
  assign l2_probe_valid_o = (state_q == WalkProbe) && (probe_step_q < probe_step_t'(ProbeSizes));
  assign l2_probe_vpn_o = job_q.vpn;
  assign l2_probe_size_o = page_size_e'(probe_step_q[1:0]);
  assign l2_probe_asid_o = satp_i.asid;
  assign l2_fill_valid_o = finishing && fill_needed_q;
  assign l2_fill_entry_o = result_entry_q;
  assign l2_replace_valid_o = replace_valid_q;
  assign l2_replace_set_o = replace_set_q;
  assign l2_replace_way_o = replace_way_q;

  // Answers
  assign data_done_o = (state_q == WalkFinish) && (job_q.source == SourceData);
  assign data_result_o = '{
          discarded: abandon,
          page_fault: result_page_fault_q,
          access_fault: result_access_fault_q,
          entry: result_entry_q
      };

  assign instr_rsp_valid_o = finishing && (job_q.source == SourceInstr);
  assign instr_rsp_o = '{
          entry: result_entry_q,
          page_fault: result_page_fault_q || !result_permitted_q,
          access_fault: result_access_fault_q,
          ad_needed: result_ad_needed_q
      };

  // Page-table port
  assign ptw_req_valid_o = (state_q == WalkPteRequest) || (swap_request_q && !swap_withdrawn);
  assign ptw_req_o = '{
          addr: pte_addr,
          compare_swap: swap_request_q,
          expected: xlen_t'(leaf_pte_q),
          swap_data: xlen_t'(swap_pte)
      };

  `MLN_ASSERT_HANDSHAKE(ptw_req, ptw_req_valid_o, ptw_req_ready_i, ptw_req_o, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(instr_req, instr_valid_i, instr_ready_o, instr_req_i, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(data_job, data_valid_i, data_ready_o, data_job_i, clk_i, rst_ni)
  `MLN_ASSERT(rsp_when_waiting,
              ptw_rsp_valid_i |-> ((state_q == WalkPteWait) || (state_q == WalkCasWait)), clk_i,
              rst_ni)
  `MLN_ASSERT(one_grant, !(grant_data && grant_instr), clk_i, rst_ni)
  `MLN_ASSERT(fill_is_leaf, l2_fill_valid_o |-> !(result_page_fault_q || result_access_fault_q),
              clk_i, rst_ni)
  `MLN_ASSERT(result_single_fault,
              (state_q == WalkFinish) |-> !(result_page_fault_q && result_access_fault_q), clk_i,
              rst_ni)
  `MLN_ASSERT(level_legal, level_q != pt_level_e'(2'd3), clk_i, rst_ni)
  `MLN_ASSERT(swap_request_in_state, swap_request_q == (state_q == WalkCasRequest), clk_i, rst_ni)

  // Cancelled data jobs
  `MLN_ASSERT(no_update_when_cancelled,
              data_cancelled && (state_q != WalkCasRequest) |-> (state_d != WalkCasRequest), clk_i,
              rst_ni)
  `MLN_ASSERT(no_new_swap_when_cancelled,
              data_cancelled && !swap_offered_q |-> !(ptw_req_valid_o && ptw_req_o.compare_swap),
              clk_i, rst_ni)
  `MLN_COVER(cover_walk_swap_withdrawn, swap_withdrawn, clk_i, rst_ni)
  `MLN_COVER(cover_walk_cancelled, data_cancel_i && !$past(data_cancel_i)
             && (job_q.source == SourceData) && (state_q == WalkPteWait), clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(outputs_known, {ptw_req_valid_o, data_done_o, instr_rsp_valid_o, l2_fill_valid_o
                    }, clk_i, rst_ni)

endmodule
