// Mullion-CPU core top level

`include "mln_assert.svh"

// The core instantiates its units and the reset synchronizer and nothing else.
// Performance-event increments of every unit are summed here for the counters
// in the privilege unit, and the retire trace is registered at the boundary.
module mln_core #(
    parameter mln_pkg::build_e Build = mln_pkg::BuildLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Static configuration
    input mln_pkg::xlen_t  hart_id_i,
    input mln_pkg::paddr_t boot_addr_i,
    input mln_pkg::xlen_t  dm_halt_addr_i,
    input mln_pkg::xlen_t  dm_exception_addr_i,

    // AXI4 master, 128-bit data
    output mln_pkg::axi_req_t axi_req_o,
    input  mln_pkg::axi_rsp_t axi_rsp_i,

    // Invalidation snoops from the L2
    input  logic                snoop_valid_i,
    output logic                snoop_ready_o,
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_ack_o,

    // Interrupts and debug
    input logic irq_mtimer_i,
    input logic irq_msoft_i,
    input logic irq_mext_i,
    input logic irq_sext_i,
    input logic debug_req_i,

    // Retire trace
    output mln_pkg::trace_t trace_o
);

  import mln_pkg::*;

  localparam cfg_t Cfg = build_cfg(Build);
  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;
  localparam int unsigned NumReadPorts = mln_pipe_pkg::NumReadPorts;
  localparam int unsigned NumWritePorts = mln_pipe_pkg::NumWritePorts;

  // Reset
  logic rst_n;

  mln_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  // Fetch and decode
  fetch_insn_t [1:0] fetch_insn;
  logic [1:0] fetch_pop;
  redirect_t redirect;
  bp_update_t bp_update;
  uop_t [NumSlots-1:0] issue_uop;
  logic [NumSlots-1:0] issue_take;
  logic decode_flush;

  // Fetch to I-cache
  logic ic_ready;
  logic ic_req;
  pc_t ic_req_pc;
  logic ic_squash;
  logic ic_flush;
  mln_fetch_pkg::ic_rsp_t ic_rsp;
  logic fetch_idle;

  // Register state
  logic rf_read_behind;
  reg_index_t [NumReadPorts-1:0] rf_read_addr;
  xlen_t [NumReadPorts-1:0] rf_read_data;
  logic [NumReadPorts-1:0] rf_read_na;
  logic [NumWritePorts-1:0] rf_write_valid;
  reg_index_t [NumWritePorts-1:0] rf_write_addr;
  xlen_t [NumWritePorts-1:0] rf_write_data;
  logic [NumWritePorts-1:0] rf_write_na;
  na_tag_t [NumWritePorts-1:0] rf_write_tag;
  logic [NumWritePorts-1:0] rf_merge_valid;
  reg_index_t [NumWritePorts-1:0] rf_merge_addr;
  xlen_t [NumWritePorts-1:0] rf_merge_data;
  na_tag_t [NumWritePorts-1:0] rf_merge_tag;
  logic [NumWritePorts-1:0] rf_take_include;
  logic [31:0] wrf_na;
  na_tag_t [31:0] wrf_tag;
  logic [31:0] cpf_na;
  na_tag_t [31:0] cpf_tag;

  // FP register state and FPU
  reg_index_t [2:0] fp_read_addr;
  xlen_t [2:0] fp_read_data;
  logic [2:0] fp_read_na;
  logic fp_read_behind;
  logic fp_write_valid;
  reg_index_t fp_write_addr;
  xlen_t fp_write_data;
  logic fp_write_na;
  na_tag_t fp_write_tag;
  logic fp_merge_valid;
  reg_index_t fp_merge_addr;
  xlen_t fp_merge_data;
  na_tag_t fp_merge_tag;
  logic fp_take_include;
  logic fpu_hold;
  logic fpu_kill_e1;
  logic fpu_kill_e2;
  logic fpu_div_flush;
  logic [31:0] fp_wrf_na;
  na_tag_t [31:0] fp_wrf_tag;
  logic [31:0] fp_cpf_na;
  na_tag_t [31:0] fp_cpf_tag;
  logic fpu_flush;
  logic fpu_pipe_valid_in;
  fpu_req_t fpu_pipe_req;
  logic fpu_pipe_valid_out;
  fpu_rsp_t fpu_pipe_rsp;
  logic fpu_div_valid;
  logic fpu_div_ready;
  fpu_req_t fpu_div_req;
  logic fpu_div_rsp_valid;
  logic fpu_div_rsp_ready;
  fpu_rsp_t fpu_div_rsp;
  logic [2:0] frm;
  logic fp_dirty;
  logic fp_flags_valid;
  fp_flags_t fp_flags;

  // Speculation control
  spec_ctl_t spec_ctl;
  logic spec_allowed;
  logic ahead_stop;
  logic cpf_free;
  logic [1:0] dq_room;
  logic dq_half;
  logic dq_three_quarter;
  epoch_t new_epoch;
  na_tag_t [1:0] append_tag;
  logic fail_external;
  logic spec_fail;
  redirect_t fail_redirect;
  seq_t restart_seq;
  logic replay_valid;
  dq_entry_t replay_entry;
  na_tag_t replay_tag;
  logic replay_take;
  logic take_arf;
  logic take_cpf;
  mln_spec_pkg::epoch_start_t epoch_start;
  logic [1:0] append_valid;
  logic [1:0] append_new;
  dq_entry_t [1:0] append_entry;
  logic scout;
  logic [1:0] ahead_retire;
  logic [1:0] behind_retire;
  logic [1:0] record_valid;
  seq_t [1:0] record_seq;
  logic inflight_na;
  mln_spec_pkg::branch_fail_t branch_fail;
  mln_spec_pkg::branch_resolve_t branch_resolve;
  logic replay_remiss;
  logic replay_fault;
  seq_t replay_fault_seq;
  logic squash;
  logic behind_div_pending;
  na_tag_t behind_div_tag;
  logic restore_arf;
  logic restore_cpf;
  logic commit_copy;
  mln_priv_pkg::instret_t commit_instret;
  trace_event_t spec_event;

  // Execution units
  logic exu_pipe_hold;
  logic exu_flush;
  mln_pipe_pkg::pipe_entry_t exu_issue_entry[NumSlots];
  xlen_t exu_w_result_next[NumSlots];
  logic exu_w_na[NumSlots];
  xlen_t exu_e1_operand_a[NumSlots];
  xlen_t exu_e1_operand_b[NumSlots];
  xlen_t exu_e1_result[NumSlots];
  logic exu_e1_mispredict[NumSlots];
  pc_t exu_e1_next_pc[NumSlots];
  redirect_t exu_e1_redirect;
  logic exu_e1_redirect_slot;
  xlen_t exu_late_result;
  logic exu_mul_valid;
  xlen_t exu_mul_result;
  logic exu_div_send;
  logic exu_div_flush;
  logic exu_div_ready;
  logic exu_div_rsp_valid;
  logic exu_div_rsp_ready;
  xlen_t exu_div_result;
  reg_index_t exu_div_tag;

  // Pipeline and load-store unit
  lsu_req_t lsu_req;
  logic exec_hold;
  logic kill_e1;
  logic kill_e2;
  logic spec_flush;
  logic priv_flush;
  logic mmu_flush;
  logic lsu_stall;
  lsu_rsp_t lsu_rsp;
  logic lsu_oldest;
  sq_retire_t sq_retire;
  logic lsu_flush;
  logic lsu_irrevocable;
  lsu_park_t lsu_park;
  logic park_release;
  logic [MaxMshrs-1:0] mshr_pending;
  spec_fail_req_t lsu_spec_fail;

  // Privilege
  csr_ctx_t csr_ctx;
  trigger_cfg_t trigger_cfg;
  logic csr_next_valid;
  logic [11:0] csr_next_addr;
  csr_req_t csr_req;
  xlen_t csr_rdata;
  logic csr_illegal;
  logic csr_tlb_flush;
  trap_req_t trap_req;
  pc_t trap_pc;
  logic mret;
  logic sret;
  logic dret;
  pc_t xret_pc;
  logic debug_entry;
  debug_cause_e debug_cause;
  logic debug_step;
  logic irq_pending;
  logic [4:0] irq_cause;
  logic wfi_wake;
  logic [1:0] retire_count;

  // Flushes
  logic ic_flush_all;
  logic pipeline_empty;
  logic tlb_flush_valid;
  tlb_flush_t tlb_flush;

  // Translation
  logic dtlb_req_valid;
  xlen_t dtlb_req_vaddr;
  access_e dtlb_req_access;
  logic dtlb_req_ad_allowed;
  dtlb_rsp_t dtlb_rsp;
  logic dtlb_retry;
  logic walk_req_valid;
  logic walk_req_ready;
  walk_req_t walk_req;
  logic walk_rsp_valid;
  walk_rsp_t walk_rsp;
  logic ptw_req_valid;
  logic ptw_req_ready;
  ptw_req_t ptw_req;
  logic ptw_rsp_valid;
  ptw_rsp_t ptw_rsp;

  // Bus interface
  logic ic_fill_req_valid;
  logic ic_fill_req_ready;
  fill_req_t ic_fill_req;
  logic ic_fill_beat_valid;
  fill_beat_t ic_fill_beat;
  logic ic_snoop_valid;
  logic ic_snoop_ready;
  line_addr_t ic_snoop_line;
  logic ic_snoop_done;
  logic dc_fill_req_valid;
  logic dc_fill_req_ready;
  fill_req_t dc_fill_req;
  logic dc_fill_beat_valid;
  fill_beat_t dc_fill_beat;
  logic dc_writeback_valid;
  logic dc_writeback_ready;
  writeback_req_t dc_writeback;
  logic dc_uncached_req_valid;
  logic dc_uncached_req_ready;
  uncached_req_t dc_uncached_req;
  logic dc_uncached_rsp_valid;
  uncached_rsp_t dc_uncached_rsp;
  logic dc_snoop_valid;
  logic dc_snoop_ready;
  line_addr_t dc_snoop_line;
  logic dc_snoop_done;
  logic fill_store_error;
  logic write_error;

  // Trace and events
  trace_retire_t [NumSlots-1:0] trace_retire;
  trace_late_t trace_late;
  trace_drain_t trace_drain;
  hpm_increments_t fetch_hpm;
  hpm_increments_t icache_hpm;
  hpm_increments_t issue_hpm;
  hpm_increments_t lsu_hpm;
  hpm_increments_t mmu_hpm;
  hpm_increments_t spec_hpm;
  hpm_increments_t hpm_sum;
  trace_t trace_d;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  mln_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .boot_pc_i   (XLen'(boot_addr_i)),
      .trigger_cfg_i(trigger_cfg),
      .fetch_insn_o(fetch_insn),
      .fetch_pop_i (fetch_pop),
      .redirect_i  (redirect),
      .e1_redirect_i(exu_e1_redirect),
      .bp_update_i (bp_update),
      .ic_ready_i  (ic_ready),
      .ic_req_o    (ic_req),
      .ic_req_pc_o (ic_req_pc),
      .ic_squash_o (ic_squash),
      .ic_flush_o  (ic_flush),
      .ic_rsp_i    (ic_rsp),
      .fetch_idle_o(fetch_idle),
      .hpm_o       (fetch_hpm)
  );

  mln_icache #(
      .Cfg(Cfg)
  ) u_icache (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .fetch_ready_o    (ic_ready),
      .fetch_req_i      (ic_req),
      .fetch_pc_i       (ic_req_pc),
      .fetch_squash_i   (ic_squash),
      .fetch_flush_i    (ic_flush),
      .fetch_rsp_o      (ic_rsp),
      .fetch_idle_i     (fetch_idle),
      .csr_ctx_i        (csr_ctx),
      .pipeline_empty_i (pipeline_empty),
      .flush_all_i      (ic_flush_all),
      .tlb_flush_valid_i(tlb_flush_valid),
      .tlb_flush_i      (tlb_flush),
      .walk_req_valid_o (walk_req_valid),
      .walk_req_ready_i (walk_req_ready),
      .walk_req_o       (walk_req),
      .walk_rsp_valid_i (walk_rsp_valid),
      .walk_rsp_i       (walk_rsp),
      .fill_req_valid_o (ic_fill_req_valid),
      .fill_req_ready_i (ic_fill_req_ready),
      .fill_req_o       (ic_fill_req),
      .fill_beat_valid_i(ic_fill_beat_valid),
      .fill_beat_i      (ic_fill_beat),
      .snoop_valid_i    (ic_snoop_valid),
      .snoop_ready_o    (ic_snoop_ready),
      .snoop_line_i     (ic_snoop_line),
      .snoop_done_o     (ic_snoop_done),
      .hpm_o            (icache_hpm)
  );

  mln_decode #(
      .FpuPresent(1'b1)
  ) u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .fetch_insn_i(fetch_insn),
      .fetch_pop_o (fetch_pop),
      .flush_i     (decode_flush),
      .issue_uop_o (issue_uop),
      .issue_take_i(issue_take)
  );

  // ---------------------------------------------------------------------------
  // Integer pipeline
  // ---------------------------------------------------------------------------

  mln_issue u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .boot_pc_i           (XLen'(boot_addr_i)),
      .issue_uop_i         (issue_uop),
      .issue_take_o        (issue_take),
      .decode_flush_o      (decode_flush),
      .redirect_o          (redirect),
      .priv_flush_o        (priv_flush),
      .mmu_flush_o         (mmu_flush),
      .rf_read_behind_o    (rf_read_behind),
      .rf_read_addr_o      (rf_read_addr),
      .rf_read_data_i      (rf_read_data),
      .rf_read_na_i        (rf_read_na),
      .rf_write_valid_o    (rf_write_valid),
      .rf_write_addr_o     (rf_write_addr),
      .rf_write_data_o     (rf_write_data),
      .rf_write_na_o       (rf_write_na),
      .rf_write_tag_o      (rf_write_tag),
      .rf_merge_valid_o    (rf_merge_valid),
      .rf_merge_addr_o     (rf_merge_addr),
      .rf_merge_data_o     (rf_merge_data),
      .rf_merge_tag_o      (rf_merge_tag),
      .rf_take_include_o   (rf_take_include),
      .spec_ctl_i          (spec_ctl),
      .spec_allowed_i      (spec_allowed),
      .ahead_stop_i        (ahead_stop),
      .cpf_free_i          (cpf_free),
      .dq_room_i           (dq_room),
      .dq_half_i           (dq_half),
      .dq_three_quarter_i  (dq_three_quarter),
      .new_epoch_i         (new_epoch),
      .append_tag_i        (append_tag),
      .fail_external_i     (fail_external),
      .fail_i              (spec_fail),
      .fail_redirect_i     (fail_redirect),
      .restart_seq_i       (restart_seq),
      .replay_valid_i      (replay_valid),
      .replay_entry_i      (replay_entry),
      .replay_tag_i        (replay_tag),
      .replay_take_o       (replay_take),
      .take_arf_o          (take_arf),
      .take_cpf_o          (take_cpf),
      .start_o             (epoch_start),
      .append_valid_o      (append_valid),
      .append_new_o        (append_new),
      .append_entry_o      (append_entry),
      .scout_o             (scout),
      .ahead_retire_o      (ahead_retire),
      .behind_retire_o     (behind_retire),
      .record_valid_o      (record_valid),
      .record_seq_o        (record_seq),
      .inflight_na_o       (inflight_na),
      .branch_fail_o       (branch_fail),
      .branch_resolve_o    (branch_resolve),
      .replay_remiss_o     (replay_remiss),
      .replay_fault_o      (replay_fault),
      .replay_fault_seq_o  (replay_fault_seq),
      .squash_o            (squash),
      .behind_div_pending_o(behind_div_pending),
      .behind_div_tag_o    (behind_div_tag),
      .spec_flush_o        (spec_flush),
      .exu_pipe_hold_o     (exu_pipe_hold),
      .exu_flush_o         (exu_flush),
      .exu_issue_entry_o   (exu_issue_entry),
      .exu_w_result_next_o (exu_w_result_next),
      .exu_w_na_o          (exu_w_na),
      .exu_e1_operand_a_i  (exu_e1_operand_a),
      .exu_e1_operand_b_i  (exu_e1_operand_b),
      .exu_e1_result_i     (exu_e1_result),
      .exu_e1_mispredict_i (exu_e1_mispredict),
      .exu_e1_next_pc_i    (exu_e1_next_pc),
      .exu_e1_redirect_valid_i(exu_e1_redirect.valid),
      .exu_e1_redirect_slot_i(exu_e1_redirect_slot),
      .exu_late_result_i   (exu_late_result),
      .exu_mul_valid_i     (exu_mul_valid),
      .exu_mul_result_i    (exu_mul_result),
      .exu_div_send_o      (exu_div_send),
      .exu_div_flush_o     (exu_div_flush),
      .exu_div_ready_i     (exu_div_ready),
      .exu_div_rsp_valid_i (exu_div_rsp_valid),
      .exu_div_rsp_ready_o (exu_div_rsp_ready),
      .exu_div_result_i    (exu_div_result),
      .exu_div_tag_i       (exu_div_tag),
      .lsu_req_o           (lsu_req),
      .exec_hold_o         (exec_hold),
      .kill_e1_o           (kill_e1),
      .kill_e2_o           (kill_e2),
      .lsu_stall_i         (lsu_stall),
      .lsu_rsp_i           (lsu_rsp),
      .lsu_oldest_o        (lsu_oldest),
      .sq_retire_o         (sq_retire),
      .lsu_flush_o         (lsu_flush),
      .lsu_irrevocable_i   (lsu_irrevocable),
      .ptw_swap_i          (ptw_req.compare_swap),
      .park_i              (lsu_park),
      .park_release_o      (park_release),
      .csr_ctx_i           (csr_ctx),
      .csr_next_valid_o    (csr_next_valid),
      .csr_next_addr_o     (csr_next_addr),
      .csr_req_o           (csr_req),
      .csr_rdata_i         (csr_rdata),
      .csr_illegal_i       (csr_illegal),
      .csr_tlb_flush_i     (csr_tlb_flush),
      .trap_req_o          (trap_req),
      .trap_pc_i           (trap_pc),
      .mret_o              (mret),
      .sret_o              (sret),
      .dret_o              (dret),
      .xret_pc_i           (xret_pc),
      .debug_entry_i       (debug_entry),
      .debug_cause_i       (debug_cause),
      .debug_step_i        (debug_step),
      .irq_pending_i       (irq_pending),
      .irq_cause_i         (irq_cause),
      .wfi_wake_i          (wfi_wake),
      .retire_count_o      (retire_count),
      .frm_i               (frm),
      .fp_dirty_o          (fp_dirty),
      .fp_flags_valid_o    (fp_flags_valid),
      .fp_flags_o          (fp_flags),
      .fp_read_behind_o    (fp_read_behind),
      .fp_read_addr_o      (fp_read_addr),
      .fp_read_data_i      (fp_read_data),
      .fp_read_na_i        (fp_read_na),
      .fp_write_valid_o    (fp_write_valid),
      .fp_write_addr_o     (fp_write_addr),
      .fp_write_data_o     (fp_write_data),
      .fp_write_na_o       (fp_write_na),
      .fp_write_tag_o      (fp_write_tag),
      .fp_merge_valid_o    (fp_merge_valid),
      .fp_merge_addr_o     (fp_merge_addr),
      .fp_merge_data_o     (fp_merge_data),
      .fp_merge_tag_o      (fp_merge_tag),
      .fp_take_include_o   (fp_take_include),
      .fpu_hold_o          (fpu_hold),
      .fpu_flush_o         (fpu_flush),
      .fpu_kill_e1_o       (fpu_kill_e1),
      .fpu_kill_e2_o       (fpu_kill_e2),
      .fpu_div_flush_o     (fpu_div_flush),
      .fpu_pipe_valid_o    (fpu_pipe_valid_in),
      .fpu_pipe_req_o      (fpu_pipe_req),
      .fpu_pipe_valid_i    (fpu_pipe_valid_out),
      .fpu_pipe_rsp_i      (fpu_pipe_rsp),
      .fpu_div_valid_o     (fpu_div_valid),
      .fpu_div_ready_i     (fpu_div_ready),
      .fpu_div_req_o       (fpu_div_req),
      .fpu_div_rsp_valid_i (fpu_div_rsp_valid),
      .fpu_div_rsp_ready_o (fpu_div_rsp_ready),
      .fpu_div_rsp_i       (fpu_div_rsp),
      .ic_flush_all_o      (ic_flush_all),
      .pipeline_empty_o    (pipeline_empty),
      .tlb_flush_valid_o   (tlb_flush_valid),
      .tlb_flush_o         (tlb_flush),
      .trace_retire_o      (trace_retire),
      .trace_late_o        (trace_late),
      .hpm_o               (issue_hpm)
  );

  mln_regstate_int #(
      .Cfg(Cfg)
  ) u_regstate_int (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .read_behind_i (rf_read_behind),
      .read_addr_i   (rf_read_addr),
      .read_data_o   (rf_read_data),
      .read_na_o     (rf_read_na),
      .write_valid_i (rf_write_valid),
      .write_addr_i  (rf_write_addr),
      .write_data_i  (rf_write_data),
      .write_na_i    (rf_write_na),
      .write_tag_i   (rf_write_tag),
      .merge_valid_i (rf_merge_valid),
      .merge_addr_i  (rf_merge_addr),
      .merge_data_i  (rf_merge_data),
      .merge_tag_i   (rf_merge_tag),
      .take_arf_i    (take_arf),
      .take_cpf_i    (take_cpf),
      .take_include_i(rf_take_include),
      .commit_i      (commit_copy),
      .restore_arf_i (restore_arf),
      .restore_cpf_i (restore_cpf),
      .wrf_na_o      (wrf_na),
      .wrf_tag_o     (wrf_tag),
      .cpf_na_o      (cpf_na),
      .cpf_tag_o     (cpf_tag)
  );

  mln_regstate_fp #(
      .Cfg          (Cfg),
      .NumReadPorts (3),
      .NumWritePorts(1)
  ) u_regstate_fp (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .read_behind_i (fp_read_behind),
      .read_addr_i   (fp_read_addr),
      .read_data_o   (fp_read_data),
      .read_na_o     (fp_read_na),
      .write_valid_i (fp_write_valid),
      .write_addr_i  (fp_write_addr),
      .write_data_i  (fp_write_data),
      .write_na_i    (fp_write_na),
      .write_tag_i   (fp_write_tag),
      .merge_valid_i (fp_merge_valid),
      .merge_addr_i  (fp_merge_addr),
      .merge_data_i  (fp_merge_data),
      .merge_tag_i   (fp_merge_tag),
      .take_arf_i    (take_arf),
      .take_cpf_i    (take_cpf),
      .take_include_i(fp_take_include),
      .commit_i      (commit_copy),
      .restore_arf_i (restore_arf),
      .restore_cpf_i (restore_cpf),
      .wrf_na_o      (fp_wrf_na),
      .wrf_tag_o     (fp_wrf_tag),
      .cpf_na_o      (fp_cpf_na),
      .cpf_tag_o     (fp_cpf_tag)
  );

  mln_fpu u_fpu (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .hold_i         (fpu_hold),
      .flush_i        (fpu_flush),
      .kill_e1_i      (fpu_kill_e1),
      .kill_e2_i      (fpu_kill_e2),
      .div_flush_i    (fpu_div_flush),
      .pipe_valid_i   (fpu_pipe_valid_in),
      .pipe_req_i     (fpu_pipe_req),
      .pipe_valid_o   (fpu_pipe_valid_out),
      .pipe_rsp_o     (fpu_pipe_rsp),
      .div_valid_i    (fpu_div_valid),
      .div_ready_o    (fpu_div_ready),
      .div_req_i      (fpu_div_req),
      .div_rsp_valid_o(fpu_div_rsp_valid),
      .div_rsp_ready_i(fpu_div_rsp_ready),
      .div_rsp_o      (fpu_div_rsp)
  );

  mln_spec #(
      .Cfg(Cfg)
  ) u_spec (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .policy_i          (csr_ctx.policy),
      .flush_i           (spec_flush),
      .spec_ctl_o        (spec_ctl),
      .spec_allowed_o    (spec_allowed),
      .ahead_stop_o      (ahead_stop),
      .cpf_free_o        (cpf_free),
      .dq_room_o         (dq_room),
      .dq_half_o         (dq_half),
      .dq_three_quarter_o(dq_three_quarter),
      .take_arf_i        (take_arf),
      .take_cpf_i        (take_cpf),
      .start_i           (epoch_start),
      .append_valid_i    (append_valid),
      .append_new_i      (append_new),
      .append_entry_i    (append_entry),
      .append_tag_o      (append_tag),
      .scout_i           (scout),
      .ahead_retire_i    (ahead_retire),
      .behind_retire_i   (behind_retire),
      .record_valid_i    (record_valid),
      .record_seq_i      (record_seq),
      .inflight_na_i     (inflight_na),
      .behind_div_pending_i(behind_div_pending),
      .behind_div_tag_i  (behind_div_tag),
      .replay_valid_o    (replay_valid),
      .replay_entry_o    (replay_entry),
      .replay_tag_o      (replay_tag),
      .replay_take_i     (replay_take),
      .mshr_pending_i    (mshr_pending),
      .branch_fail_i     (branch_fail),
      .branch_resolve_i  (branch_resolve),
      .replay_remiss_i   (replay_remiss),
      .replay_fault_i    (replay_fault),
      .replay_fault_seq_i(replay_fault_seq),
      .squash_i          (squash),
      .lsu_fail_i        (lsu_spec_fail),
      .irq_pending_i     (irq_pending),
      .wrf_na_i          (wrf_na),
      .wrf_tag_i         (wrf_tag),
      .cpf_na_i          (cpf_na),
      .cpf_tag_i         (cpf_tag),
      .restore_arf_o     (restore_arf),
      .restore_cpf_o     (restore_cpf),
      .commit_copy_o     (commit_copy),
      .fail_external_o   (fail_external),
      .fail_o            (spec_fail),
      .new_epoch_o       (new_epoch),
      .fail_redirect_o   (fail_redirect),
      .restart_seq_o     (restart_seq),
      .commit_instret_o  (commit_instret),
      .trace_event_o     (spec_event),
      .hpm_o             (spec_hpm)
  );

  mln_exu u_exu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .lsu_stall_i     (lsu_stall),
      .pipe_hold_i     (exu_pipe_hold),
      .flush_i         (exu_flush),
      .issue_entry_i   (exu_issue_entry),
      .w_result_next_i (exu_w_result_next),
      .w_na_i          (exu_w_na),
      .e1_operand_a_o  (exu_e1_operand_a),
      .e1_operand_b_o  (exu_e1_operand_b),
      .e1_result_o     (exu_e1_result),
      .e1_mispredict_o (exu_e1_mispredict),
      .e1_next_pc_o    (exu_e1_next_pc),
      .e1_redirect_o   (exu_e1_redirect),
      .e1_redirect_slot_o(exu_e1_redirect_slot),
      .bp_update_o     (bp_update),
      .late_result_o   (exu_late_result),
      .mul_valid_o     (exu_mul_valid),
      .mul_result_o    (exu_mul_result),
      .div_send_i      (exu_div_send),
      .div_flush_i     (exu_div_flush),
      .div_ready_o     (exu_div_ready),
      .div_rsp_valid_o (exu_div_rsp_valid),
      .div_rsp_ready_i (exu_div_rsp_ready),
      .div_result_o    (exu_div_result),
      .div_tag_o       (exu_div_tag)
  );

  // ---------------------------------------------------------------------------
  // Memory system
  // ---------------------------------------------------------------------------

  mln_lsu #(
      .Cfg(Cfg)
  ) u_lsu (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .lsu_req_i            (lsu_req),
      .exec_hold_i          (exec_hold),
      .kill_e1_i            (kill_e1),
      .kill_e2_i            (kill_e2),
      .lsu_stall_o          (lsu_stall),
      .lsu_rsp_o            (lsu_rsp),
      .lsu_oldest_i         (lsu_oldest),
      .spec_ctl_i           (spec_ctl),
      .spec_fail_o          (lsu_spec_fail),
      .sq_retire_i          (sq_retire),
      .mshr_pending_o       (mshr_pending),
      .park_o               (lsu_park),
      .park_release_i       (park_release),
      .flush_i              (lsu_flush),
      .lsu_irrevocable_o    (lsu_irrevocable),
      .csr_ctx_i            (csr_ctx),
      .trigger_cfg_i        (trigger_cfg),
      .dtlb_req_valid_o     (dtlb_req_valid),
      .dtlb_req_vaddr_o     (dtlb_req_vaddr),
      .dtlb_req_access_o    (dtlb_req_access),
      .dtlb_req_ad_allowed_o(dtlb_req_ad_allowed),
      .dtlb_rsp_i           (dtlb_rsp),
      .dtlb_retry_i         (dtlb_retry),
      .ptw_req_valid_i      (ptw_req_valid),
      .ptw_req_ready_o      (ptw_req_ready),
      .ptw_req_i            (ptw_req),
      .ptw_rsp_valid_o      (ptw_rsp_valid),
      .ptw_rsp_o            (ptw_rsp),
      .fill_req_valid_o     (dc_fill_req_valid),
      .fill_req_ready_i     (dc_fill_req_ready),
      .fill_req_o           (dc_fill_req),
      .fill_beat_valid_i    (dc_fill_beat_valid),
      .fill_beat_i          (dc_fill_beat),
      .writeback_valid_o    (dc_writeback_valid),
      .writeback_ready_i    (dc_writeback_ready),
      .writeback_o          (dc_writeback),
      .uncached_req_valid_o (dc_uncached_req_valid),
      .uncached_req_ready_i (dc_uncached_req_ready),
      .uncached_req_o       (dc_uncached_req),
      .uncached_rsp_valid_i (dc_uncached_rsp_valid),
      .uncached_rsp_i       (dc_uncached_rsp),
      .snoop_valid_i        (dc_snoop_valid),
      .snoop_ready_o        (dc_snoop_ready),
      .snoop_line_i         (dc_snoop_line),
      .snoop_done_o         (dc_snoop_done),
      .fill_store_error_o   (fill_store_error),
      .drain_o              (trace_drain),
      .hpm_o                (lsu_hpm)
  );

  mln_mmu u_mmu (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .flush_i              (mmu_flush),
      .csr_ctx_i            (csr_ctx),
      .tlb_flush_valid_i    (tlb_flush_valid),
      .tlb_flush_i          (tlb_flush),
      .dtlb_req_valid_i     (dtlb_req_valid),
      .dtlb_req_vaddr_i     (dtlb_req_vaddr),
      .dtlb_req_access_i    (dtlb_req_access),
      .dtlb_req_ad_allowed_i(dtlb_req_ad_allowed),
      .dtlb_rsp_o           (dtlb_rsp),
      .dtlb_retry_o         (dtlb_retry),
      .walk_req_valid_i     (walk_req_valid),
      .walk_req_ready_o     (walk_req_ready),
      .walk_req_i           (walk_req),
      .walk_rsp_valid_o     (walk_rsp_valid),
      .walk_rsp_o           (walk_rsp),
      .ptw_req_valid_o      (ptw_req_valid),
      .ptw_req_ready_i      (ptw_req_ready),
      .ptw_req_o            (ptw_req),
      .ptw_rsp_valid_i      (ptw_rsp_valid),
      .ptw_rsp_i            (ptw_rsp),
      .hpm_o                (mmu_hpm)
  );

  mln_biu u_biu (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .axi_req_o              (axi_req_o),
      .axi_rsp_i              (axi_rsp_i),
      .snoop_valid_i          (snoop_valid_i),
      .snoop_ready_o          (snoop_ready_o),
      .snoop_line_i           (snoop_line_i),
      .snoop_ack_o            (snoop_ack_o),
      .ic_fill_req_valid_i    (ic_fill_req_valid),
      .ic_fill_req_ready_o    (ic_fill_req_ready),
      .ic_fill_req_i          (ic_fill_req),
      .ic_fill_beat_valid_o   (ic_fill_beat_valid),
      .ic_fill_beat_o         (ic_fill_beat),
      .ic_snoop_valid_o       (ic_snoop_valid),
      .ic_snoop_ready_i       (ic_snoop_ready),
      .ic_snoop_line_o        (ic_snoop_line),
      .ic_snoop_done_i        (ic_snoop_done),
      .dc_fill_req_valid_i    (dc_fill_req_valid),
      .dc_fill_req_ready_o    (dc_fill_req_ready),
      .dc_fill_req_i          (dc_fill_req),
      .dc_fill_beat_valid_o   (dc_fill_beat_valid),
      .dc_fill_beat_o         (dc_fill_beat),
      .dc_writeback_valid_i   (dc_writeback_valid),
      .dc_writeback_ready_o   (dc_writeback_ready),
      .dc_writeback_i         (dc_writeback),
      .dc_uncached_req_valid_i(dc_uncached_req_valid),
      .dc_uncached_req_ready_o(dc_uncached_req_ready),
      .dc_uncached_req_i      (dc_uncached_req),
      .dc_uncached_rsp_valid_o(dc_uncached_rsp_valid),
      .dc_uncached_rsp_o      (dc_uncached_rsp),
      .dc_snoop_valid_o       (dc_snoop_valid),
      .dc_snoop_ready_i       (dc_snoop_ready),
      .dc_snoop_line_o        (dc_snoop_line),
      .dc_snoop_done_i        (dc_snoop_done),
      .write_error_o          (write_error)
  );

  // ---------------------------------------------------------------------------
  // Privilege
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int event_index = 0; event_index < NumHpmEvents; event_index++) begin
      hpm_sum[event_index] = fetch_hpm[event_index] + icache_hpm[event_index]
                           + issue_hpm[event_index] + lsu_hpm[event_index]
                           + mmu_hpm[event_index] + spec_hpm[event_index];
    end
  end

  mln_priv_pkg::instret_t instret;

  assign instret = mln_priv_pkg::instret_t'(retire_count) + commit_instret;

  mln_priv #(
      .Cfg       (Cfg),
      .FpuPresent(1'b1)
  ) u_priv (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .hart_id_i      (hart_id_i),
      .flush_i        (priv_flush),
      .irq_mtimer_i   (irq_mtimer_i),
      .irq_msoft_i    (irq_msoft_i),
      .irq_mext_i     (irq_mext_i),
      .irq_sext_i     (irq_sext_i),
      .debug_req_i    (debug_req_i),
      .dm_halt_addr_i (dm_halt_addr_i),
      .dm_exception_addr_i(dm_exception_addr_i),
      .csr_ctx_o      (csr_ctx),
      .csr_next_valid_i(csr_next_valid),
      .csr_next_addr_i (csr_next_addr),
      .csr_req_i      (csr_req),
      .csr_rdata_o    (csr_rdata),
      .csr_illegal_o  (csr_illegal),
      .csr_tlb_flush_o(csr_tlb_flush),
      .trap_req_i     (trap_req),
      .trap_pc_o      (trap_pc),
      .mret_i         (mret),
      .sret_i         (sret),
      .dret_i         (dret),
      .xret_pc_o      (xret_pc),
      .debug_entry_o  (debug_entry),
      .debug_cause_o  (debug_cause),
      .debug_step_o   (debug_step),
      .irq_pending_o  (irq_pending),
      .irq_cause_o    (irq_cause),
      .wfi_wake_o     (wfi_wake),
      .instret_i      (instret),
      .hpm_i          (hpm_sum),
      .bus_error_i    ({write_error, fill_store_error}),
      .fp_dirty_i     (fp_dirty),
      .fp_flags_valid_i(fp_flags_valid),
      .fp_flags_i     (fp_flags),
      .frm_o          (frm),
      .trigger_cfg_o  (trigger_cfg)
  );

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------

  always_comb begin
    trace_d = '0;
    trace_d.retire = trace_retire;
    trace_d.late = trace_late;
    trace_d.drain = trace_drain;
    trace_d.spec_event = spec_event;
  end

  // FP NA bits live only while an epoch is open, as on the integer side. A
  // fail clears them with its restore in the shadow cycle, after the mode has
  // already gone back to non-speculative.
  `MLN_ASSERT(fp_na_only_speculative, spec_ctl.mode == ModeNonSpeculative && !spec_ctl.fail |->
              fp_wrf_na == '0 && fp_cpf_na == '0, clk_i, rst_n)

  logic unused_fp_tags;
  assign unused_fp_tags = ^{fp_wrf_tag, fp_cpf_tag};

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      trace_o <= '0;
    end else begin
      trace_o <= trace_d;
    end
  end

endmodule
