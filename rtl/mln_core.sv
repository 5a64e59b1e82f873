// Mullion-CPU core top level

`include "mln_assert.svh"

// The core instantiates its units and the reset synchronizer and nothing else.
// Performance-event increments of every unit are summed here for the counters
// in the privilege unit.
module mln_core #(
    parameter mln_pkg::build_e Build = mln_pkg::BuildLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Static configuration
    input mln_pkg::xlen_t  hart_id_i,
    input mln_pkg::paddr_t boot_addr_i,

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

  // Debug mode is not built yet
  logic unused_debug_req;
  assign unused_debug_req = debug_req_i;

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

  // Register file
  reg_index_t [NumReadPorts-1:0] rf_read_addr;
  xlen_t [NumReadPorts-1:0] rf_read_data;
  logic [NumWritePorts-1:0] rf_write_valid;
  reg_index_t [NumWritePorts-1:0] rf_write_addr;
  xlen_t [NumWritePorts-1:0] rf_write_data;

  // Execution units
  logic exu_hold;
  mln_pipe_pkg::pipe_entry_t exu_e1_entry[NumSlots];
  xlen_t exu_e1_operand_a[NumSlots];
  xlen_t exu_e1_operand_b[NumSlots];
  logic exu_e1_advance;
  xlen_t exu_e1_result[NumSlots];
  logic exu_e1_mispredict[NumSlots];
  pc_t exu_e1_next_pc[NumSlots];
  alu_op_e exu_late_op;
  logic exu_late_word;
  xlen_t exu_late_operand_a;
  xlen_t exu_late_operand_b;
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
  logic lsu_stall;
  lsu_rsp_t lsu_rsp;
  logic lsu_oldest;
  logic store_commit;
  logic lsu_flush;
  logic lsu_irrevocable;

  // Privilege
  csr_ctx_t csr_ctx;
  csr_req_t csr_req;
  xlen_t csr_rdata;
  logic csr_illegal;
  logic csr_tlb_flush;
  trap_req_t trap_req;
  pc_t trap_pc;
  logic mret;
  logic sret;
  pc_t xret_pc;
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
  hpm_increments_t hpm_sum;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  mln_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .boot_pc_i   (XLen'(boot_addr_i)),
      .fetch_insn_o(fetch_insn),
      .fetch_pop_i (fetch_pop),
      .redirect_i  (redirect),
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

  mln_decode u_decode (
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
      .rf_read_addr_o      (rf_read_addr),
      .rf_read_data_i      (rf_read_data),
      .rf_write_valid_o    (rf_write_valid),
      .rf_write_addr_o     (rf_write_addr),
      .rf_write_data_o     (rf_write_data),
      .exu_hold_o          (exu_hold),
      .exu_e1_entry_o      (exu_e1_entry),
      .exu_e1_operand_a_o  (exu_e1_operand_a),
      .exu_e1_operand_b_o  (exu_e1_operand_b),
      .exu_e1_advance_o    (exu_e1_advance),
      .exu_e1_result_i     (exu_e1_result),
      .exu_e1_mispredict_i (exu_e1_mispredict),
      .exu_e1_next_pc_i    (exu_e1_next_pc),
      .exu_late_op_o       (exu_late_op),
      .exu_late_word_o     (exu_late_word),
      .exu_late_operand_a_o(exu_late_operand_a),
      .exu_late_operand_b_o(exu_late_operand_b),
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
      .lsu_stall_i         (lsu_stall),
      .lsu_rsp_i           (lsu_rsp),
      .lsu_oldest_o        (lsu_oldest),
      .store_commit_o      (store_commit),
      .lsu_flush_o         (lsu_flush),
      .lsu_irrevocable_i   (lsu_irrevocable),
      .csr_ctx_i           (csr_ctx),
      .csr_req_o           (csr_req),
      .csr_rdata_i         (csr_rdata),
      .csr_illegal_i       (csr_illegal),
      .csr_tlb_flush_i     (csr_tlb_flush),
      .trap_req_o          (trap_req),
      .trap_pc_i           (trap_pc),
      .mret_o              (mret),
      .sret_o              (sret),
      .xret_pc_i           (xret_pc),
      .irq_pending_i       (irq_pending),
      .irq_cause_i         (irq_cause),
      .wfi_wake_i          (wfi_wake),
      .retire_count_o      (retire_count),
      .ic_flush_all_o      (ic_flush_all),
      .pipeline_empty_o    (pipeline_empty),
      .tlb_flush_valid_o   (tlb_flush_valid),
      .tlb_flush_o         (tlb_flush),
      .trace_retire_o      (trace_retire),
      .trace_late_o        (trace_late),
      .hpm_o               (issue_hpm)
  );

  mln_regstate_int u_regstate_int (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .read_addr_i  (rf_read_addr),
      .read_data_o  (rf_read_data),
      .write_valid_i(rf_write_valid),
      .write_addr_i (rf_write_addr),
      .write_data_i (rf_write_data)
  );

  mln_exu u_exu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .hold_i          (exu_hold),
      .e1_entry_i      (exu_e1_entry),
      .e1_operand_a_i  (exu_e1_operand_a),
      .e1_operand_b_i  (exu_e1_operand_b),
      .e1_advance_i    (exu_e1_advance),
      .e1_result_o     (exu_e1_result),
      .e1_mispredict_o (exu_e1_mispredict),
      .e1_next_pc_o    (exu_e1_next_pc),
      .bp_update_o     (bp_update),
      .late_op_i       (exu_late_op),
      .late_word_i     (exu_late_word),
      .late_operand_a_i(exu_late_operand_a),
      .late_operand_b_i(exu_late_operand_b),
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
      .lsu_stall_o          (lsu_stall),
      .lsu_rsp_o            (lsu_rsp),
      .lsu_oldest_i         (lsu_oldest),
      .store_commit_i       (store_commit),
      .flush_i              (lsu_flush),
      .lsu_irrevocable_o    (lsu_irrevocable),
      .csr_ctx_i            (csr_ctx),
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
                           + mmu_hpm[event_index];
    end
    // Speculation is not built, so every cycle is non-speculative
    hpm_sum[HpmCyclesNonSpec] = HpmIncrementWidth'(1);
  end

  mln_priv #(
      .Cfg(Cfg)
  ) u_priv (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .hart_id_i      (hart_id_i),
      .irq_mtimer_i   (irq_mtimer_i),
      .irq_msoft_i    (irq_msoft_i),
      .irq_mext_i     (irq_mext_i),
      .irq_sext_i     (irq_sext_i),
      .csr_ctx_o      (csr_ctx),
      .csr_req_i      (csr_req),
      .csr_rdata_o    (csr_rdata),
      .csr_illegal_o  (csr_illegal),
      .csr_tlb_flush_o(csr_tlb_flush),
      .trap_req_i     (trap_req),
      .trap_pc_o      (trap_pc),
      .mret_i         (mret),
      .sret_i         (sret),
      .xret_pc_o      (xret_pc),
      .irq_pending_o  (irq_pending),
      .irq_cause_o    (irq_cause),
      .wfi_wake_o     (wfi_wake),
      .retire_count_i (retire_count),
      .hpm_i          (hpm_sum),
      .bus_error_i    ({write_error, fill_store_error})
  );

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------

  always_comb begin
    trace_o = '0;
    trace_o.retire = trace_retire;
    trace_o.late = trace_late;
    trace_o.drain = trace_drain;
  end

endmodule
