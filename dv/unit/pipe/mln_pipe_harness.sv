// Integer pipeline as mln_core wires it: issue, execution units, register
// state. Speculation control is held non-speculative and the LSU never parks a
// load, so the harness runs the pipeline with speculation off.

`include "mln_assert.svh"

module mln_pipe_harness (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::pc_t boot_pc_i,

    input  mln_pkg::uop_t [1:0] issue_uop_i,
    output logic          [1:0] issue_take_o,
    output logic                decode_flush_o,

    output mln_pkg::redirect_t  redirect_o,
    output logic                priv_flush_o,
    output mln_pkg::bp_update_t bp_update_o,

    output mln_pkg::lsu_req_t lsu_req_o,
    output logic              exec_hold_o,
    output logic              kill_e1_o,
    output logic              kill_e2_o,
    input  logic              lsu_stall_i,
    input  mln_pkg::lsu_rsp_t lsu_rsp_i,
    output logic              lsu_oldest_o,
    output logic              store_commit_o,
    output logic              lsu_flush_o,
    input  logic              lsu_irrevocable_i,

    input  mln_pkg::csr_ctx_t        csr_ctx_i,
    output logic                     csr_next_valid_o,
    output logic               [11:0] csr_next_addr_o,
    output mln_pkg::csr_req_t        csr_req_o,
    input  mln_pkg::xlen_t           csr_rdata_i,
    input  logic                     csr_illegal_i,
    input  logic                     csr_tlb_flush_i,
    output mln_pkg::trap_req_t       trap_req_o,
    input  mln_pkg::pc_t             trap_pc_i,
    output logic                     mret_o,
    output logic                     sret_o,
    input  mln_pkg::pc_t             xret_pc_i,
    input  logic                     irq_pending_i,
    input  logic               [4:0] irq_cause_i,
    input  logic                     wfi_wake_i,
    output logic               [1:0] retire_count_o,

    output logic                ic_flush_all_o,
    output logic                pipeline_empty_o,
    output logic                tlb_flush_valid_o,
    output mln_pkg::tlb_flush_t tlb_flush_o,

    output mln_pkg::trace_retire_t   [1:0] trace_retire_o,
    output mln_pkg::trace_late_t           trace_late_o,
    output mln_pkg::hpm_increments_t       hpm_o
);

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  logic rf_read_behind;
  mln_pkg::reg_index_t [mln_pipe_pkg::NumReadPorts-1:0] rf_read_addr;
  mln_pkg::xlen_t [mln_pipe_pkg::NumReadPorts-1:0] rf_read_data;
  logic [mln_pipe_pkg::NumReadPorts-1:0] rf_read_na;
  logic [mln_pipe_pkg::NumWritePorts-1:0] rf_write_valid;
  mln_pkg::reg_index_t [mln_pipe_pkg::NumWritePorts-1:0] rf_write_addr;
  mln_pkg::xlen_t [mln_pipe_pkg::NumWritePorts-1:0] rf_write_data;
  logic [mln_pipe_pkg::NumWritePorts-1:0] rf_write_na;
  mln_pkg::na_tag_t [mln_pipe_pkg::NumWritePorts-1:0] rf_write_tag;
  logic [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_valid;
  mln_pkg::reg_index_t [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_addr;
  mln_pkg::xlen_t [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_data;
  mln_pkg::na_tag_t [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_tag;
  logic [mln_pipe_pkg::NumWritePorts-1:0] rf_take_include;
  logic take_arf;
  logic take_cpf;
  mln_pkg::sq_retire_t sq_retire;

  assign store_commit_o = sq_retire.valid && !sq_retire.speculative;

  logic exu_pipe_hold;
  logic exu_flush;
  mln_pipe_pkg::pipe_entry_t exu_issue_entry[NumSlots];
  mln_pkg::xlen_t exu_w_result_next[NumSlots];
  logic exu_w_na[NumSlots];
  mln_pkg::xlen_t exu_e1_operand_a[NumSlots];
  mln_pkg::xlen_t exu_e1_operand_b[NumSlots];
  mln_pkg::redirect_t exu_e1_redirect;
  mln_pkg::redirect_t flush_redirect;

  // Fetch's next-PC select: the registered flush first, then the E1 redirect
  assign redirect_o = flush_redirect.valid ? flush_redirect : exu_e1_redirect;
  logic exu_e1_redirect_slot;
  mln_pkg::xlen_t exu_e1_result[NumSlots];
  logic exu_e1_mispredict[NumSlots];
  mln_pkg::pc_t exu_e1_next_pc[NumSlots];
  mln_pkg::xlen_t exu_late_result;
  logic exu_mul_valid;
  mln_pkg::xlen_t exu_mul_result;
  logic exu_div_send;
  logic exu_div_flush;
  logic exu_div_ready;
  logic exu_div_rsp_valid;
  logic exu_div_rsp_ready;
  mln_pkg::xlen_t exu_div_result;
  mln_pkg::reg_index_t exu_div_tag;

  mln_issue u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .boot_pc_i           (boot_pc_i),
      .issue_uop_i         (issue_uop_i),
      .issue_take_o        (issue_take_o),
      .decode_flush_o      (decode_flush_o),
      .redirect_o          (flush_redirect),
      .mmu_flush_o         (),
      .priv_flush_o        (priv_flush_o),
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
      .spec_ctl_i          ('0),
      .spec_allowed_i      (1'b0),
      .ahead_stop_i        (1'b0),
      .cpf_free_i          (1'b0),
      .dq_room_i           (2'b00),
      .dq_half_i           (1'b0),
      .dq_three_quarter_i  (1'b0),
      .new_epoch_i         ('0),
      .append_tag_i        ('0),
      .fail_external_i     (1'b0),
      .fail_i              (1'b0),
      .fail_redirect_i     ('0),
      .restart_seq_i       ('0),
      .replay_valid_i      (1'b0),
      .replay_entry_i      ('0),
      .replay_tag_i        ('0),
      .replay_take_o       (),
      .take_arf_o          (take_arf),
      .take_cpf_o          (take_cpf),
      .start_o             (),
      .append_valid_o      (),
      .append_new_o        (),
      .append_entry_o      (),
      .scout_o             (),
      .ahead_retire_o      (),
      .behind_retire_o     (),
      .record_valid_o      (),
      .record_seq_o        (),
      .inflight_na_o       (),
      .branch_fail_o       (),
      .spec_flush_o        (),
      .branch_resolve_o    (),
      .replay_remiss_o     (),
      .replay_fault_o      (),
      .replay_fault_seq_o  (),
      .squash_o            (),
      .behind_div_pending_o(),
      .behind_div_tag_o    (),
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
      .lsu_req_o           (lsu_req_o),
      .exec_hold_o         (exec_hold_o),
      .kill_e1_o           (kill_e1_o),
      .kill_e2_o           (kill_e2_o),
      .lsu_stall_i         (lsu_stall_i),
      .lsu_rsp_i           (lsu_rsp_i),
      .lsu_oldest_o        (lsu_oldest_o),
      .sq_retire_o         (sq_retire),
      .lsu_flush_o         (lsu_flush_o),
      .lsu_irrevocable_i   (lsu_irrevocable_i),
      .ptw_swap_i          (1'b0),
      .park_i              ('0),
      .park_release_o      (),
      .csr_ctx_i           (csr_ctx_i),
      .csr_next_valid_o    (csr_next_valid_o),
      .csr_next_addr_o     (csr_next_addr_o),
      .csr_req_o           (csr_req_o),
      .csr_rdata_i         (csr_rdata_i),
      .csr_illegal_i       (csr_illegal_i),
      .csr_tlb_flush_i     (csr_tlb_flush_i),
      .trap_req_o          (trap_req_o),
      .trap_pc_i           (trap_pc_i),
      .mret_o              (mret_o),
      .sret_o              (sret_o),
      .dret_o              (),
      .xret_pc_i           (xret_pc_i),
      .debug_entry_i       (1'b0),
      .debug_cause_i       (mln_pkg::DebugCauseNone),
      .debug_step_i        (1'b0),
      .irq_pending_i       (irq_pending_i),
      .irq_cause_i         (irq_cause_i),
      .wfi_wake_i          (wfi_wake_i),
      .retire_count_o      (retire_count_o),
      .frm_i               ('0),
      .fp_dirty_o          (),
      .fp_flags_valid_o    (),
      .fp_flags_o          (),
      .fp_read_behind_o    (),
      .fp_read_addr_o      (),
      .fp_read_data_i      ('0),
      .fp_read_na_i        ('0),
      .fp_write_valid_o    (),
      .fp_write_addr_o     (),
      .fp_write_data_o     (),
      .fp_write_na_o       (),
      .fp_write_tag_o      (),
      .fp_merge_valid_o    (),
      .fp_merge_addr_o     (),
      .fp_merge_data_o     (),
      .fp_merge_tag_o      (),
      .fp_take_include_o   (),
      .fpu_hold_o          (),
      .fpu_flush_o         (),
      .fpu_kill_e1_o       (),
      .fpu_kill_e2_o       (),
      .fpu_div_flush_o     (),
      .fpu_pipe_valid_o    (),
      .fpu_pipe_req_o      (),
      .fpu_pipe_valid_i    (1'b0),
      .fpu_pipe_rsp_i      ('0),
      .fpu_div_valid_o     (),
      .fpu_div_ready_i     (1'b1),
      .fpu_div_req_o       (),
      .fpu_div_rsp_valid_i (1'b0),
      .fpu_div_rsp_ready_o (),
      .fpu_div_rsp_i       ('0),
      .ic_flush_all_o      (ic_flush_all_o),
      .pipeline_empty_o    (pipeline_empty_o),
      .tlb_flush_valid_o   (tlb_flush_valid_o),
      .tlb_flush_o         (tlb_flush_o),
      .trace_retire_o      (trace_retire_o),
      .trace_late_o        (trace_late_o),
      .hpm_o               (hpm_o)
  );

  mln_exu u_exu (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lsu_stall_i     (lsu_stall_i),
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
      .bp_update_o     (bp_update_o),
      .e1_redirect_o   (exu_e1_redirect),
      .e1_redirect_slot_o(exu_e1_redirect_slot),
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

  mln_regstate_int u_regstate_int (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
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
      .commit_i      (1'b0),
      .restore_arf_i (1'b0),
      .restore_cpf_i (1'b0),
      .wrf_na_o      (),
      .wrf_tag_o     (),
      .cpf_na_o      (),
      .cpf_tag_o     ()
  );

  // The late ALU's operand register in mln_exu must hold what the E2 pickup
  // of mln_issue selects for the late slot, and the W copies the W results
  logic late_slot;
  logic late_in_e2;

  assign late_slot  = u_issue.e2_q[1].valid && u_issue.e2_q[1].late;
  assign late_in_e2 = u_issue.e2_q[late_slot].valid && u_issue.e2_q[late_slot].late;

  `MLN_ASSERT(late_operand_a_mirrored, late_in_e2 |->
              u_exu.late_operand_q[0] == u_issue.u_stages.e2_operand_a[late_slot], clk_i, rst_ni)
  `MLN_ASSERT(late_operand_b_mirrored, late_in_e2 |->
              u_exu.late_operand_q[1] == u_issue.u_stages.e2_operand_b[late_slot], clk_i, rst_ni)
  `MLN_ASSERT(late_op_mirrored, late_in_e2 |->
              u_exu.late_op_q == u_issue.e2_q[late_slot].uop.alu_op, clk_i, rst_ni)
  `MLN_ASSERT(w_results_mirrored, u_exu.w_result_q[0] == u_issue.w_q[0].result &&
              u_exu.w_result_q[1] == u_issue.w_q[1].result, clk_i, rst_ni)

endmodule
