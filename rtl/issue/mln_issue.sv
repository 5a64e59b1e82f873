// Issue stage, pipeline registers and retire

`include "mln_assert.svh"

// Issues up to two uops a cycle from the decode slots, or one replay from the
// DQ head, into E1 and carries them through E2, E3 and W. Operands come from the
// register file or through the bypass from any later stage of the same thread,
// each with its NA flag. A trap, refetch or speculation fail decided at W, and
// a mispredict in E1, act from registers in the next cycle: the flush kills
// everything behind W, the mispredict the younger work of the ahead thread.
module mln_issue (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::pc_t boot_pc_i,

    // Decode
    input  mln_pkg::uop_t [mln_pipe_pkg::NumSlots-1:0] issue_uop_i,
    output logic          [mln_pipe_pkg::NumSlots-1:0] issue_take_o,
    output logic                                       decode_flush_o,

    // Fetch
    output mln_pkg::redirect_t redirect_o,
    output logic               priv_flush_o,
    output logic               mmu_flush_o,

    // Register state
    output logic                                                  rf_read_behind_o,
    output mln_pkg::reg_index_t [ mln_pipe_pkg::NumReadPorts-1:0] rf_read_addr_o,
    input  mln_pkg::xlen_t      [ mln_pipe_pkg::NumReadPorts-1:0] rf_read_data_i,
    input  logic                [ mln_pipe_pkg::NumReadPorts-1:0] rf_read_na_i,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_write_valid_o,
    output mln_pkg::reg_index_t [mln_pipe_pkg::NumWritePorts-1:0] rf_write_addr_o,
    output mln_pkg::xlen_t      [mln_pipe_pkg::NumWritePorts-1:0] rf_write_data_o,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_write_na_o,
    output mln_pkg::na_tag_t    [mln_pipe_pkg::NumWritePorts-1:0] rf_write_tag_o,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_valid_o,
    output mln_pkg::reg_index_t [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_addr_o,
    output mln_pkg::xlen_t      [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_data_o,
    output mln_pkg::na_tag_t    [mln_pipe_pkg::NumWritePorts-1:0] rf_merge_tag_o,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_take_include_o,

    // Speculation control
    input  mln_pkg::spec_ctl_t                spec_ctl_i,
    input  logic                              spec_allowed_i,
    input  logic                              ahead_stop_i,
    input  logic                              cpf_free_i,
    input  logic                        [1:0] dq_room_i,
    input  logic                              dq_half_i,
    input  logic                              dq_three_quarter_i,
    input  mln_pkg::epoch_t                   new_epoch_i,
    input  mln_pkg::na_tag_t            [1:0] append_tag_i,
    input  logic                              fail_external_i,
    input  logic                              fail_i,
    input  mln_pkg::redirect_t                fail_redirect_i,
    input  mln_pkg::seq_t                     restart_seq_i,
    input  logic                              replay_valid_i,
    input  mln_pkg::dq_entry_t                replay_entry_i,
    input  mln_pkg::na_tag_t                  replay_tag_i,
    output logic                              replay_take_o,
    output logic                              take_arf_o,
    output logic                              take_cpf_o,
    output mln_spec_pkg::epoch_start_t        start_o,
    output logic                        [1:0] append_valid_o,
    output logic                        [1:0] append_new_o,
    output mln_pkg::dq_entry_t          [1:0] append_entry_o,
    output logic                              scout_o,
    output logic                        [1:0] ahead_retire_o,
    output logic                        [1:0] behind_retire_o,
    output logic                        [1:0] record_valid_o,
    output mln_pkg::seq_t               [1:0] record_seq_o,
    output logic                              inflight_na_o,
    output mln_spec_pkg::branch_fail_t        branch_fail_o,
    output mln_spec_pkg::branch_resolve_t     branch_resolve_o,
    output logic                              replay_remiss_o,
    output logic                              replay_fault_o,
    output mln_pkg::seq_t                     replay_fault_seq_o,
    output logic                              squash_o,
    output logic                              behind_div_pending_o,
    output mln_pkg::na_tag_t                  behind_div_tag_o,
    output logic                              spec_flush_o,

    // Execution units
    output logic                      exu_pipe_hold_o,
    output logic                      exu_flush_o,
    output mln_pipe_pkg::pipe_entry_t exu_issue_entry_o   [mln_pipe_pkg::NumSlots],
    output mln_pkg::xlen_t            exu_w_result_next_o [mln_pipe_pkg::NumSlots],
    output logic                      exu_w_na_o          [mln_pipe_pkg::NumSlots],
    input  mln_pkg::xlen_t            exu_e1_operand_a_i  [mln_pipe_pkg::NumSlots],
    input  mln_pkg::xlen_t            exu_e1_operand_b_i  [mln_pipe_pkg::NumSlots],
    input  mln_pkg::xlen_t            exu_e1_result_i     [mln_pipe_pkg::NumSlots],
    input  logic                      exu_e1_mispredict_i [mln_pipe_pkg::NumSlots],
    input  mln_pkg::pc_t              exu_e1_next_pc_i    [mln_pipe_pkg::NumSlots],
    input  logic                      exu_e1_redirect_valid_i,
    input  logic                      exu_e1_redirect_slot_i,
    input  mln_pkg::xlen_t            exu_late_result_i,
    input  logic                      exu_mul_valid_i,
    input  mln_pkg::xlen_t            exu_mul_result_i,
    output logic                      exu_div_send_o,
    output logic                      exu_div_flush_o,
    input  logic                      exu_div_ready_i,
    input  logic                      exu_div_rsp_valid_i,
    output logic                      exu_div_rsp_ready_o,
    input  mln_pkg::xlen_t            exu_div_result_i,
    input  mln_pkg::reg_index_t       exu_div_tag_i,

    // Load-store unit
    output mln_pkg::lsu_req_t lsu_req_o,
    output logic              exec_hold_o,
    output logic              kill_e1_o,
    output logic              kill_e2_o,
    input  logic              lsu_stall_i,
    input  mln_pkg::lsu_rsp_t lsu_rsp_i,
    output logic                lsu_oldest_o,
    output mln_pkg::sq_retire_t sq_retire_o,
    output logic                lsu_flush_o,
    input  logic                lsu_irrevocable_i,
    input  logic                ptw_swap_i,
    input  mln_pkg::lsu_park_t  park_i,
    output logic                park_release_o,

    // Privilege unit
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
    output logic                     dret_o,
    input  mln_pkg::pc_t             xret_pc_i,
    input  logic                     debug_entry_i,
    input  mln_pkg::debug_cause_e    debug_cause_i,
    input  logic                     debug_step_i,
    input  logic                     irq_pending_i,
    input  logic               [4:0] irq_cause_i,
    input  logic                     wfi_wake_i,
    output logic               [1:0] retire_count_o,
    input  logic               [2:0] frm_i,
    output logic                     fp_dirty_o,
    output logic                     fp_flags_valid_o,
    output mln_pkg::fp_flags_t       fp_flags_o,

    // FP register file and FPU
    output logic                      fp_read_behind_o,
    output mln_pkg::reg_index_t [2:0] fp_read_addr_o,
    input  mln_pkg::xlen_t      [2:0] fp_read_data_i,
    input  logic                [2:0] fp_read_na_i,
    output logic                      fp_write_valid_o,
    output mln_pkg::reg_index_t       fp_write_addr_o,
    output mln_pkg::xlen_t            fp_write_data_o,
    output logic                      fp_write_na_o,
    output mln_pkg::na_tag_t          fp_write_tag_o,
    output logic                      fp_merge_valid_o,
    output mln_pkg::reg_index_t       fp_merge_addr_o,
    output mln_pkg::xlen_t            fp_merge_data_o,
    output mln_pkg::na_tag_t          fp_merge_tag_o,
    output logic                      fp_take_include_o,
    output logic                      fpu_hold_o,
    output logic                      fpu_flush_o,
    output logic                      fpu_kill_e1_o,
    output logic                      fpu_kill_e2_o,
    output logic                      fpu_div_flush_o,
    output logic                      fpu_pipe_valid_o,
    output mln_pkg::fpu_req_t         fpu_pipe_req_o,
    input  logic                      fpu_pipe_valid_i,
    input  mln_pkg::fpu_rsp_t         fpu_pipe_rsp_i,
    output logic                      fpu_div_valid_o,
    input  logic                      fpu_div_ready_i,
    output mln_pkg::fpu_req_t         fpu_div_req_o,
    input  logic                      fpu_div_rsp_valid_i,
    output logic                      fpu_div_rsp_ready_o,
    input  mln_pkg::fpu_rsp_t         fpu_div_rsp_i,

    // Caches and TLBs
    output logic                ic_flush_all_o,
    output logic                pipeline_empty_o,
    output logic                tlb_flush_valid_o,
    output mln_pkg::tlb_flush_t tlb_flush_o,

    // Trace and events
    output mln_pkg::trace_retire_t   [mln_pipe_pkg::NumSlots-1:0] trace_retire_o,
    output mln_pkg::trace_late_t                                  trace_late_o,
    output mln_pkg::hpm_increments_t                              hpm_o
);

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  typedef mln_pipe_pkg::pipe_entry_t entry_t;

  entry_t e1_q[NumSlots];
  entry_t e2_q[NumSlots];
  entry_t e3_q[NumSlots];
  entry_t w_q[NumSlots];
  entry_t issued[NumSlots];

  // Pipeline control
  logic advance;
  logic hold_q;
  logic flush;
  logic shadow;
  logic kill;
  logic kill_slot;
  logic retire_flush;
  logic w_hold;
  logic mispredict;
  logic mispredict_slot;
  logic pipe_busy;
  logic barrier_in_flight;
  logic stop;
  logic speculative;

  // The decision of this cycle; it acts from mln_issue_flush in the next one
  assign flush = retire_flush || fail_i;
  assign speculative = spec_ctl_i.mode != mln_pkg::ModeNonSpeculative;
  assign mispredict = exu_e1_redirect_valid_i;
  assign mispredict_slot = exu_e1_redirect_slot_i;

  always_comb begin
    pipe_busy = 1'b0;
    barrier_in_flight = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      pipe_busy = pipe_busy || e1_q[slot].valid || e2_q[slot].valid || e3_q[slot].valid ||
          w_q[slot].valid;
      barrier_in_flight = barrier_in_flight || (e1_q[slot].valid && e1_q[slot].barrier) ||
          (e2_q[slot].valid && e2_q[slot].barrier) || (e3_q[slot].valid && e3_q[slot].barrier) ||
          (w_q[slot].valid && w_q[slot].barrier);
    end
  end

  // Stage registers
  logic e1_na[NumSlots];
  logic e2_na[NumSlots];
  logic e3_na[NumSlots];
  logic w_na[NumSlots];
  logic e1_behind_mismatch[NumSlots];
  logic e1_killed[NumSlots];
  logic e2_killed[NumSlots];
  logic [NumSlots-1:0] w_keep;
  logic [NumSlots-1:0] w_park_done;
  logic [NumSlots-1:0] w_dead;

  mln_pipe_pkg::fp_writer_t w_fp_writer_next;

  mln_issue_stages u_stages (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lsu_stall_i         (lsu_stall_i),
      .flush_i             (flush),
      .shadow_i            (shadow),
      .kill_i              (kill),
      .kill_slot_i         (kill_slot),
      .take_cpf_i          (take_cpf_o),
      .advance_o           (advance),
      .hold_o              (hold_q),
      .issued_i            (issued),
      .exu_e1_operand_a_i  (exu_e1_operand_a_i),
      .exu_e1_operand_b_i  (exu_e1_operand_b_i),
      .exu_e1_result_i     (exu_e1_result_i),
      .exu_e1_mispredict_i (exu_e1_mispredict_i),
      .exu_e1_next_pc_i    (exu_e1_next_pc_i),
      .exu_late_result_i   (exu_late_result_i),
      .exu_mul_result_i    (exu_mul_result_i),
      .lsu_rsp_i           (lsu_rsp_i),
      .park_i              (park_i),
      .lsu_irrevocable_i   (lsu_irrevocable_i),
      .ptw_swap_i          (ptw_swap_i),
      .w_keep_i            (w_keep),
      .w_park_done_i       (w_park_done),
      .e1_o                (e1_q),
      .e2_o                (e2_q),
      .e3_o                (e3_q),
      .w_o                 (w_q),
      .e1_killed_o         (e1_killed),
      .e2_killed_o         (e2_killed),
      .w_dead_o            (w_dead),
      .w_result_next_o     (exu_w_result_next_o),
      .w_fp_writer_next_o  (w_fp_writer_next),
      .e1_na_o             (e1_na),
      .e2_na_o             (e2_na),
      .e3_na_o             (e3_na),
      .w_na_o              (w_na),
      .e1_behind_mismatch_o(e1_behind_mismatch)
  );

  // A replayed branch that mispredicted is seen by speculation control one
  // cycle later, from a flop, which counts the redirect latency from E1
  logic branch_resolve_q;
  mln_pkg::seq_t branch_resolve_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_resolve_q     <= 1'b0;
      branch_resolve_seq_q <= '0;
    end else begin
      branch_resolve_q     <= (e1_behind_mismatch[0] || e1_behind_mismatch[1]) && advance;
      branch_resolve_seq_q <= e1_q[!e1_behind_mismatch[0]].seq;
    end
  end

  always_comb begin
    branch_resolve_o = '0;
    branch_resolve_o.valid = branch_resolve_q && !shadow;
    branch_resolve_o.seq = branch_resolve_seq_q;
  end

  // The privilege unit registers the address of the CSR op in E3 and reads
  // from it once the op is in W
  assign csr_next_valid_o = e3_q[0].valid && e3_q[0].uop.unit == mln_pkg::UnitCsr;
  assign csr_next_addr_o  = e3_q[0].uop.csr_addr;

  // Execution unit hookup
  assign exu_pipe_hold_o = hold_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_exu
    assign exu_issue_entry_o[slot] = issued[slot];
    assign exu_w_na_o[slot] = w_na[slot];
  end

  // ---------------------------------------------------------------------------
  // Thread select and the issuing pair
  logic [NumSlots-1:0] take;
  logic unused_replay_entry;
  assign unused_replay_entry = ^{replay_entry_i.rs3_value, replay_entry_i.rs3_na,
                                 replay_entry_i.poisoned, replay_entry_i.poison_cause,
                                 replay_entry_i.mshr_wait, replay_entry_i.mshr_index};

  // ---------------------------------------------------------------------------

  // F and D instructions
  mln_pkg::uop_t [NumSlots-1:0] fp_checked_uop;
  logic [NumSlots-1:0] fp_uop;
  logic [NumSlots-1:0] fp_ready;
  mln_pkg::xlen_t fp_operand[3];
  logic fp_na[3];
  logic fp_divide_outstanding;
  logic fp_divide_older_pending;
  logic fp_divide_behind_pending;
  mln_pkg::na_tag_t fp_divide_tag;
  logic fp_divide_complete;
  mln_pkg::reg_index_t fp_divide_rd;
  mln_pkg::xlen_t fp_divide_value;
  mln_pkg::seq_t fp_divide_seq;
  mln_pkg::hpm_increments_t fp_hpm;
  logic div_write_valid;
  logic [NumSlots-1:0] fp_w_fpu;
  logic [NumSlots-1:0] fp_w_has_value;
  mln_pkg::xlen_t [NumSlots-1:0] fp_w_value;
  mln_pkg::xlen_t fp_int_value[NumSlots];
  logic fp_int_na[NumSlots];
  logic fp_int_ready[NumSlots];

  // W decisions, also seen by the FP side
  logic [NumSlots-1:0] retire;
  logic [NumSlots-1:0] rd_write;
  logic [NumSlots-1:0] rd_na;
  mln_pkg::na_tag_t [NumSlots-1:0] rd_tag;
  logic [NumSlots-1:0] merge;
  logic [NumSlots-1:0] record;
  logic [NumSlots-1:0] record_speculative;
  mln_pkg::epoch_t [NumSlots-1:0] record_epoch;
  logic [1:0] take_include;

  // Thread select and the issuing pair
  logic issue_behind;
  logic fault_issue;
  mln_pkg::uop_t issue_uop[NumSlots];
  mln_pkg::seq_t slot_seq[NumSlots];
  mln_pkg::seq_t flush_seq;

  mln_issue_select u_select (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .checked_uop_i    (fp_checked_uop),
      .replay_valid_i   (replay_valid_i),
      .replay_uop_i     (replay_entry_i.uop),
      .replay_rs1_na_i  (replay_entry_i.rs1_na),
      .replay_rs2_na_i  (replay_entry_i.rs2_na),
      .replay_seq_i     (replay_entry_i.seq),
      .ahead_stop_i     (ahead_stop_i),
      .speculative_i    (speculative),
      .debug_step_i     (debug_step_i),
      .single_issue_i   (csr_ctx_i.single_issue),
      .advance_i        (advance),
      .shadow_i         (shadow),
      .kill_i           (kill),
      .barrier_i        (barrier_in_flight),
      .flush_i          (flush),
      .flush_seq_i      (flush_seq),
      .mispredict_i     (mispredict),
      .mispredict_slot_i(mispredict_slot),
      .e1_i             (e1_q),
      .take_i           (take),
      .issue_uop_o      (issue_uop),
      .slot_seq_o       (slot_seq),
      .issue_behind_o   (issue_behind),
      .fault_issue_o    (fault_issue),
      .stop_o           (stop),
      .issue_take_o     (issue_take_o),
      .replay_take_o    (replay_take_o)
  );

  // Register read and bypass select
  logic div_outstanding;
  mln_pkg::reg_index_t div_rd;
  logic div_rd_write;
  logic div_behind;
  mln_pkg::seq_t div_seq;
  logic div_completing;
  logic div_recorded;
  mln_pkg::xlen_t bypass_value[NumSlots][2];
  logic bypass_na[NumSlots][2];
  mln_pipe_pkg::operand_src_e bypass_source[NumSlots][2];
  mln_pkg::xlen_t operand_value[NumSlots][2];
  logic operand_na[NumSlots][2];
  mln_pipe_pkg::operand_src_e operand_source[NumSlots][2];
  logic slot_now[NumSlots];
  logic slot_e1[NumSlots];
  logic slot_e2[NumSlots];
  logic slot1_cascade;
  logic slot0_memory_wait;
  logic int_now[NumSlots];
  logic int_e1[NumSlots];
  logic int_e2[NumSlots];
  mln_pkg::uop_t int_uop[NumSlots];
  assign rf_read_behind_o = issue_behind;

  // The integer bypass sees only the integer operands
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_int_uop
    always_comb begin
      int_uop[slot] = issue_uop[slot];
      int_uop[slot].rs1_read = issue_uop[slot].rs1_read && !issue_uop[slot].rs1_fp;
      int_uop[slot].rs2_read = issue_uop[slot].rs2_read && !issue_uop[slot].rs2_fp;
    end

    assign slot_now[slot] = int_now[slot] && fp_ready[slot];
    assign slot_e1[slot]  = int_e1[slot] && fp_ready[slot];
    assign slot_e2[slot]  = int_e2[slot] && fp_ready[slot];
  end

  mln_issue_operands u_operands (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_i            (int_uop),
      .e1_i             (e1_q),
      .e2_i             (e2_q),
      .e3_i             (e3_q),
      .w_i              (w_q),
      .e1_result_i      (exu_e1_result_i),
      .late_result_i    (exu_late_result_i),
      .w_fpu_i          (fp_w_fpu),
      .fpu_result_i     (fpu_pipe_rsp_i.result),
      .behind_i         (issue_behind),
      .e1_na_i          (e1_na),
      .e2_na_i          (e2_na),
      .div_outstanding_i(div_outstanding),
      .div_rd_i         (div_rd),
      .div_rd_write_i   (div_rd_write),
      .div_completing_i (div_completing),
      .div_result_i     (exu_div_result_i),
      .div_behind_i     (div_behind),
      .rf_read_addr_o   (rf_read_addr_o),
      .rf_read_data_i   (rf_read_data_i),
      .rf_read_na_i     (rf_read_na_i),
      .value_o          (bypass_value),
      .na_o             (bypass_na),
      .source_o         (bypass_source),
      .ready_now_o      (int_now),
      .ready_e1_o       (int_e1),
      .ready_e2_o       (int_e2),
      .cascade_o        (slot1_cascade),
      .memory_wait_o    (slot0_memory_wait),
      .fpu_value_o      (fp_int_value),
      .fpu_na_o         (fp_int_na),
      .fpu_ready_o      (fp_int_ready)
  );

  // A replay takes the operands that were ready when it deferred from its
  // entry, and only the NA ones from the BRF
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned operand = 0; operand < 2; operand++) begin
        operand_value[slot][operand]  = bypass_value[slot][operand];
        operand_na[slot][operand]     = bypass_na[slot][operand];
        operand_source[slot][operand] = bypass_source[slot][operand];
      end
    end
    if (issue_behind) begin
      if (!replay_entry_i.rs1_na) begin
        operand_value[0][0]  = replay_entry_i.rs1_value;
        operand_source[0][0] = mln_pipe_pkg::OperandReady;
      end
      if (!replay_entry_i.rs2_na) begin
        operand_value[0][1]  = replay_entry_i.rs2_value;
        operand_source[0][1] = mln_pipe_pkg::OperandReady;
      end
      operand_na[0][0] = 1'b0;
      operand_na[0][1] = 1'b0;
    end
  end

  // Issue decision
  logic slot_late[NumSlots];
  logic cascade_pair;
  logic load_use_bubble;

  mln_issue_pairing u_pairing (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_i            (issue_uop),
      .fp_i             (fp_uop),
      .ready_now_i      (slot_now),
      .ready_e1_i       (slot_e1),
      .ready_e2_i       (slot_e2),
      .cascade_i        (slot1_cascade),
      .memory_wait_i    (slot0_memory_wait),
      .stop_i           (stop),
      .pipe_busy_i      (pipe_busy || fp_divide_outstanding),
      .serial_ok_i      (!speculative),
      .fault_ok_i       (speculative && !issue_behind),
      .div_outstanding_i(div_outstanding),
      .div_rd_i         (div_rd),
      .div_rd_write_i   (div_rd_write),
      .div_completing_i (div_completing),
      .div_ready_i      (exu_div_ready_i),
      .take_o           (take),
      .late_o           (slot_late),
      .cascade_o        (cascade_pair),
      .load_use_bubble_o(load_use_bubble)
  );

  mln_issue_fp u_fp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .uop_i               (issue_uop_i),
      .uop_o               (fp_checked_uop),
      .fs_i                (csr_ctx_i.fs),
      .frm_i               (frm_i),
      .issue_uop_i         (issue_uop),
      .behind_i            (issue_behind),
      .replay_entry_i      (replay_entry_i),
      .replay_tag_i        (replay_tag_i),
      .take_i              (take),
      .int_value_i         (fp_int_value),
      .int_na_i            (fp_int_na),
      .int_ready_i         (fp_int_ready),
      .fp_o                (fp_uop),
      .ready_o             (fp_ready),
      .operand_o           (fp_operand),
      .na_o                (fp_na),
      .read_behind_o       (fp_read_behind_o),
      .read_addr_o         (fp_read_addr_o),
      .read_data_i         (fp_read_data_i),
      .read_na_i           (fp_read_na_i),
      .write_valid_o       (fp_write_valid_o),
      .write_addr_o        (fp_write_addr_o),
      .write_data_o        (fp_write_data_o),
      .write_na_o          (fp_write_na_o),
      .write_tag_o         (fp_write_tag_o),
      .merge_valid_o       (fp_merge_valid_o),
      .merge_addr_o        (fp_merge_addr_o),
      .merge_data_o        (fp_merge_data_o),
      .merge_tag_o         (fp_merge_tag_o),
      .take_include_o      (fp_take_include_o),
      .advance_i           (advance),
      .shadow_i            (shadow),
      .e1_killed_i         (e1_killed),
      .e2_killed_i         (e2_killed),
      .e1_i                (e1_q),
      .e2_i                (e2_q),
      .e3_i                (e3_q),
      .w_i                 (w_q),
      .w_fp_writer_next_i  (w_fp_writer_next),
      .retire_i            (retire),
      .rd_write_i          (rd_write),
      .rd_na_i             (rd_na),
      .rd_tag_i            (rd_tag),
      .merge_i             (merge),
      .take_include_i      (take_include),
      .record_i            (record),
      .record_speculative_i(record_speculative),
      .record_epoch_i      (record_epoch),
      .w_fpu_o             (fp_w_fpu),
      .w_fp_value_o        (fp_w_has_value),
      .w_value_o           (fp_w_value),
      .int_div_writing_i   (div_write_valid),
      .divide_outstanding_o(fp_divide_outstanding),
      .divide_older_pending_o(fp_divide_older_pending),
      .divide_behind_pending_o(fp_divide_behind_pending),
      .divide_tag_o        (fp_divide_tag),
      .divide_complete_o   (fp_divide_complete),
      .divide_rd_o         (fp_divide_rd),
      .divide_value_o      (fp_divide_value),
      .divide_seq_o        (fp_divide_seq),
      .fpu_hold_o          (fpu_hold_o),
      .fpu_div_flush_o     (fpu_div_flush_o),
      .fpu_pipe_valid_o    (fpu_pipe_valid_o),
      .fpu_pipe_req_o      (fpu_pipe_req_o),
      .fpu_pipe_valid_i    (fpu_pipe_valid_i),
      .fpu_pipe_rsp_i      (fpu_pipe_rsp_i),
      .fpu_div_valid_o     (fpu_div_valid_o),
      .fpu_div_ready_i     (fpu_div_ready_i),
      .fpu_div_req_o       (fpu_div_req_o),
      .fpu_div_rsp_valid_i (fpu_div_rsp_valid_i),
      .fpu_div_rsp_ready_o (fpu_div_rsp_ready_o),
      .fpu_div_rsp_i       (fpu_div_rsp_i),
      .spec_ctl_i          (spec_ctl_i),
      .fp_dirty_o          (fp_dirty_o),
      .flags_valid_o       (fp_flags_valid_o),
      .flags_o             (fp_flags_o),
      .hpm_o               (fp_hpm)
  );

  mln_issue_entry u_entry (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .take_i          (take),
      .uop_i           (issue_uop),
      .late_i          (slot_late),
      .seq_i           (slot_seq),
      .behind_i        (issue_behind),
      .tag_i           (replay_tag_i),
      .poison_i        (fault_issue),
      .sq_index_i      (replay_entry_i.sq_index),
      .sq_age_i        (replay_entry_i.sq_age),
      .spec_ctl_i      (spec_ctl_i),
      .speculative_i   (speculative),
      .operand_value_i (operand_value),
      .operand_na_i    (operand_na),
      .operand_source_i(operand_source),
      .fp_i            (fp_uop),
      .fp_operand_i    (fp_operand),
      .fp_na_i         (fp_na),
      .issued_o        (issued),
      .lsu_req_o       (lsu_req_o)
  );

  assign exec_hold_o = !advance;
  assign lsu_oldest_o = !w_q[0].valid && !w_q[1].valid && !speculative && !shadow;
  assign pipeline_empty_o = !issue_uop_i[0].valid && !pipe_busy;

  // ---------------------------------------------------------------------------
  // Retire
  // ---------------------------------------------------------------------------

  mln_pkg::xlen_t [NumSlots-1:0] rd_value;
  mln_pkg::seq_t trap_seq;
  mln_pipe_pkg::trap_info_t trap_info;
  logic trap_slot;
  logic e3_performed;
  mln_pkg::redirect_t w_redirect;
  logic div_older_pending;

  assign e3_performed = (e3_q[0].valid && e3_q[0].performed) ||
      (e3_q[1].valid && e3_q[1].performed);

  mln_issue_retire u_retire (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .boot_pc_i           (boot_pc_i),
      .w_i                 (w_q),
      .csr_ctx_i           (csr_ctx_i),
      .csr_req_o           (csr_req_o),
      .csr_rdata_i         (csr_rdata_i),
      .csr_illegal_i       (csr_illegal_i),
      .csr_tlb_flush_i     (csr_tlb_flush_i),
      .trap_req_o          (trap_req_o),
      .trap_pc_i           (trap_pc_i),
      .mret_o              (mret_o),
      .sret_o              (sret_o),
      .dret_o              (dret_o),
      .xret_pc_i           (xret_pc_i),
      .shadow_i            (shadow),
      .dead_i              (w_dead),
      .irq_pending_i       (irq_pending_i),
      .irq_cause_i         (irq_cause_i),
      .wfi_wake_i          (wfi_wake_i),
      .lsu_irrevocable_i   (lsu_irrevocable_i),
      .ptw_swap_i          (ptw_swap_i),
      .e3_performed_i      (e3_performed),
      .park_i              (park_i),
      .park_release_o      (park_release_o),
      .div_older_pending_i (div_older_pending),
      .spec_ctl_i          (spec_ctl_i),
      .spec_allowed_i      (spec_allowed_i),
      .cpf_free_i          (cpf_free_i),
      .dq_room_i           (dq_room_i),
      .dq_half_i           (dq_half_i),
      .dq_three_quarter_i  (dq_three_quarter_i),
      .replay_valid_i      (replay_valid_i),
      .new_epoch_i         (new_epoch_i),
      .append_tag_i        (append_tag_i),
      .fail_external_i     (fail_external_i),
      .fail_i              (fail_i),
      .restart_pc_i        (fail_redirect_i.pc),
      .restart_seq_i       (restart_seq_i),
      .take_arf_o          (take_arf_o),
      .take_cpf_o          (take_cpf_o),
      .take_include_o      (take_include),
      .start_o             (start_o),
      .append_valid_o      (append_valid_o),
      .append_new_o        (append_new_o),
      .append_entry_o      (append_entry_o),
      .scout_o             (scout_o),
      .ahead_retire_o      (ahead_retire_o),
      .behind_retire_o     (behind_retire_o),
      .branch_fail_o       (branch_fail_o),
      .replay_remiss_o     (replay_remiss_o),
      .replay_fault_o      (replay_fault_o),
      .replay_fault_seq_o  (replay_fault_seq_o),
      .squash_o            (squash_o),
      .sq_retire_o         (sq_retire_o),
      .rd_write_o          (rd_write),
      .rd_value_o          (rd_value),
      .rd_na_o             (rd_na),
      .rd_tag_o            (rd_tag),
      .merge_o             (merge),
      .retire_o            (retire),
      .record_o            (record),
      .record_speculative_o(record_speculative),
      .record_epoch_o      (record_epoch),
      .trap_seq_o          (trap_seq),
      .retire_count_o      (retire_count_o),
      .trap_o              (trap_info),
      .trap_slot_o         (trap_slot),
      .hold_o              (w_hold),
      .keep_o              (w_keep),
      .park_done_o         (w_park_done),
      .flush_o             (retire_flush),
      .flush_seq_o         (flush_seq),
      .redirect_o          (w_redirect),
      .ic_flush_all_o      (ic_flush_all_o),
      .tlb_flush_valid_o   (tlb_flush_valid_o),
      .tlb_flush_o         (tlb_flush_o)
  );

  // Registered flush and kill

  mln_issue_flush u_flush (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .retire_flush_i   (retire_flush),
      .retire_redirect_i(w_redirect),
      .fail_i           (fail_i),
      .fail_redirect_i  (fail_redirect_i),
      .mispredict_i     (mispredict),
      .mispredict_slot_i(mispredict_slot),
      .e1_slot1_memory_i(e1_q[1].valid && mln_pipe_pkg::is_memory(
          e1_q[1].uop.unit, e1_q[1].uop.exception.valid
      )),
      .issue_memory_i   (lsu_req_o.valid && !issue_behind),
      .issue_fpu_i      (fpu_pipe_valid_o && !issue_behind),
      .e1_slot1_fpu_i   (e1_q[1].valid && e1_q[1].uop.unit == mln_pkg::UnitFpu &&
          !e1_q[1].uop.exception.valid),
      .shadow_o         (shadow),
      .kill_o           (kill),
      .kill_slot_o      (kill_slot),
      .redirect_o       (redirect_o),
      .decode_flush_o   (decode_flush_o),
      .exu_flush_o      (exu_flush_o),
      .lsu_flush_o      (lsu_flush_o),
      .lsu_kill_e1_o    (kill_e1_o),
      .lsu_kill_e2_o    (kill_e2_o),
      .fpu_flush_o      (fpu_flush_o),
      .fpu_kill_e1_o    (fpu_kill_e1_o),
      .fpu_kill_e2_o    (fpu_kill_e2_o),
      .spec_flush_o     (spec_flush_o),
      .mmu_flush_o      (mmu_flush_o),
      .priv_flush_o     (priv_flush_o)
  );


  // Records that end a block after a fail, and in-flight NA readers that hold
  // a commit back. The readers come from the stage registers only; a pair
  // issuing now is seen in E1 in the cycle the commit would take effect.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_spec_records
    assign record_valid_o[slot] = (record[slot] && !record_speculative[slot]) ||
        (trap_info.valid && 1'(slot) == trap_slot);
    assign record_seq_o[slot] = (trap_info.valid && 1'(slot) == trap_slot) ? trap_seq :
        w_q[slot].seq;
  end

  always_comb begin
    inflight_na_o = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      inflight_na_o = inflight_na_o ||
          (e1_q[slot].valid && !e1_q[slot].behind && e1_na[slot]) ||
          (e2_q[slot].valid && !e2_q[slot].behind && e2_na[slot]) ||
          (e3_q[slot].valid && !e3_q[slot].behind && e3_na[slot]) ||
          (w_q[slot].valid && !w_q[slot].behind && w_na[slot]);
    end
  end

  // Register-state writes and the divide completion

  mln_issue_writeback u_writeback (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .advance_i                 (advance),
      .flush_i                   (flush),
      .shadow_i                  (shadow),
      .take_i                    (take),
      .uop_i                     (issue_uop),
      .behind_i                  (issue_behind),
      .tag_i                     (replay_tag_i),
      .e1_i                      (e1_q),
      .e2_i                      (e2_q),
      .w_i                       (w_q),
      .e1_na_i                   (e1_na),
      .w_na_i                    (w_na),
      .e1_killed_i               (e1_killed),
      .e2_killed_i               (e2_killed),
      .spec_ctl_i                (spec_ctl_i),
      .w_keep_i                  (w_keep),
      .retire_i                  (retire),
      .rd_write_i                (rd_write),
      .rd_value_i                (rd_value),
      .rd_na_i                   (rd_na),
      .rd_tag_i                  (rd_tag),
      .merge_i                   (merge),
      .take_include_i            (take_include),
      .record_i                  (record),
      .record_speculative_i      (record_speculative),
      .record_epoch_i            (record_epoch),
      .fp_w_fpu_i                (fp_w_fpu),
      .fp_w_value_i              (fp_w_value),
      .fp_divide_older_pending_i (fp_divide_older_pending),
      .fp_divide_behind_pending_i(fp_divide_behind_pending),
      .fp_divide_tag_i           (fp_divide_tag),
      .div_older_pending_o       (div_older_pending),
      .behind_div_pending_o      (behind_div_pending_o),
      .behind_div_tag_o          (behind_div_tag_o),
      .exu_div_send_o            (exu_div_send_o),
      .exu_div_flush_o           (exu_div_flush_o),
      .exu_div_rsp_valid_i       (exu_div_rsp_valid_i),
      .exu_div_rsp_ready_o       (exu_div_rsp_ready_o),
      .exu_div_result_i          (exu_div_result_i),
      .div_write_valid_o         (div_write_valid),
      .div_outstanding_o         (div_outstanding),
      .div_rd_o                  (div_rd),
      .div_rd_write_o            (div_rd_write),
      .div_behind_o              (div_behind),
      .div_seq_o                 (div_seq),
      .div_completing_o          (div_completing),
      .div_recorded_o            (div_recorded),
      .rf_write_valid_o          (rf_write_valid_o),
      .rf_write_addr_o           (rf_write_addr_o),
      .rf_write_data_o           (rf_write_data_o),
      .rf_write_na_o             (rf_write_na_o),
      .rf_write_tag_o            (rf_write_tag_o),
      .rf_merge_valid_o          (rf_merge_valid_o),
      .rf_merge_addr_o           (rf_merge_addr_o),
      .rf_merge_data_o           (rf_merge_data_o),
      .rf_merge_tag_o            (rf_merge_tag_o),
      .rf_take_include_o         (rf_take_include_o)
  );

  // ---------------------------------------------------------------------------
  // Trace and events
  // ---------------------------------------------------------------------------

  // FP results and FP load values come from the FP side
  mln_pkg::xlen_t [NumSlots-1:0] trace_rd_value;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_trace_value
    assign trace_rd_value[slot] = fp_w_has_value[slot] ? fp_w_value[slot] : rd_value[slot];
  end

  // A debug entry is traced with dcsr.cause in place of the trap's own cause
  mln_pipe_pkg::trap_info_t trace_trap;

  always_comb begin
    trace_trap = trap_info;
    if (trap_info.is_interrupt && (trap_info.cause == mln_pkg::TriggerCountCause)) begin
      trace_trap.is_interrupt = 1'b0;
      trace_trap.cause        = 5'(mln_pkg::ExcBreakpoint);
      trace_trap.tval         = '0;
    end
    if (debug_entry_i) begin
      trace_trap.debug        = 1'b1;
      trace_trap.is_interrupt = 1'b0;
      trace_trap.cause        = 5'(debug_cause_i);
      trace_trap.tval         = '0;
    end
  end

  mln_issue_trace u_trace (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .w_entry_i     (w_q),
      .record_i      (record),
      .speculative_i (record_speculative),
      .epoch_i       (record_epoch),
      .rd_value_i    (trace_rd_value),
      .trap_i        (trace_trap),
      .trap_slot_i   (trap_slot),
      .trap_seq_i    (trap_seq),
      .priv_i        (csr_ctx_i.priv),
      .div_complete_i((div_write_valid && div_recorded) || fp_divide_complete),
      .div_rd_i      (fp_divide_complete ? fp_divide_rd : div_rd),
      .div_value_i   (fp_divide_complete ? fp_divide_value : exu_div_result_i),
      .div_seq_i     (fp_divide_complete ? fp_divide_seq : div_seq),
      .div_rd_fp_i   (fp_divide_complete),
      .trace_retire_o(trace_retire_o),
      .trace_late_o  (trace_late_o)
  );

  always_comb begin
    hpm_o = fp_hpm;
    hpm_o[mln_pkg::HpmDualIssue] = mln_pkg::HpmIncrementWidth'(&take);
    hpm_o[mln_pkg::HpmCascadedPair] = mln_pkg::HpmIncrementWidth'(cascade_pair);
    hpm_o[mln_pkg::HpmLoadUseBubble] = mln_pkg::HpmIncrementWidth'(load_use_bubble);
    hpm_o[mln_pkg::HpmBranchMispredict] = mln_pkg::HpmIncrementWidth'(kill);
  end

  // Hazards the issue rules must exclude
  `MLN_ASSERT(take_legal, take != 2'b10, clk_i, rst_ni)
  `MLN_ASSERT(hold_covers_wait, w_hold |-> hold_q, clk_i, rst_ni)
  `MLN_ASSERT(w_empties_on_advance, advance && !flush |-> !(|w_keep), clk_i, rst_ni)
  `MLN_ASSERT(take_valid,
              (!take[0] || issue_uop[0].valid) && (!take[1] || issue_uop[1].valid),
              clk_i, rst_ni)
  `MLN_ASSERT(lsu_response_expected, lsu_rsp_i.valid |-> !lsu_stall_i, clk_i, rst_ni)
  `MLN_ASSERT(no_na_without_speculation, !speculative && !take_arf_o |->
              !(w_q[0].valid && !w_q[0].behind && w_na[0] && !w_q[0].deferred), clk_i, rst_ni)
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_check
    `MLN_ASSERT(lsu_response_present,
                e3_q[slot].valid && mln_pipe_pkg::is_memory(
                    e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid
                ) && advance |-> lsu_rsp_i.valid,
                clk_i, rst_ni)
    `MLN_ASSERT(mul_result_present,
                e3_q[slot].valid && !e3_q[slot].uop.exception.valid &&
                e3_q[slot].uop.unit == mln_pkg::UnitMul |-> exu_mul_valid_i,
                clk_i, rst_ni)
    `MLN_ASSERT(div_waits_for_rd,
                take[slot] && div_outstanding && div_rd_write && !div_completing &&
                issue_uop[slot].rd_write |-> issue_uop[slot].rd != div_rd,
                clk_i, rst_ni)
    `MLN_ASSERT(behind_never_na, w_q[slot].valid && w_q[slot].behind |->
                !w_q[slot].na_a && !w_q[slot].na_b, clk_i, rst_ni)
  end
  `MLN_ASSERT(div_tag_matches,
              exu_div_rsp_valid_i && exu_div_rsp_ready_o |-> exu_div_tag_i == div_rd, clk_i, rst_ni)

  // Nothing of the slots acts in the cycle after a flush. The late writes of
  // the divider and the FMA are not slots and go ahead.
  `MLN_ASSERT(shadow_no_issue, shadow |-> !(|take) && !replay_take_o && !lsu_req_o.valid &&
              !fpu_pipe_valid_o && !fpu_div_valid_o && !exu_div_send_o, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_retire, shadow |-> !(|retire) && !(|record) && !(|record_valid_o) &&
              retire_count_o == '0 && !(|ahead_retire_o) && !(|behind_retire_o), clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_defer, shadow |-> !(|append_valid_o) && !take_arf_o && !take_cpf_o &&
              !scout_o && !squash_o && !replay_fault_o && !branch_fail_o.valid, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_store_mark, shadow |-> !sq_retire_o.valid && !park_release_o, clk_i,
              rst_ni)
  `MLN_ASSERT(shadow_no_system, shadow |-> !csr_req_o.valid && !trap_req_o.valid && !mret_o &&
              !sret_o && !dret_o && !ic_flush_all_o && !tlb_flush_valid_o && !lsu_oldest_o,
              clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_slot_write, shadow |-> !(|(rd_write | merge)), clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_event, shadow |-> !(|take) && hpm_o[mln_pkg::HpmDualIssue] == '0 &&
              hpm_o[mln_pkg::HpmCascadedPair] == '0, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_redirect, shadow |-> !exu_e1_redirect_valid_i && !branch_resolve_o.valid,
              clk_i, rst_ni)
  `MLN_COVER(cover_shadow_io_w, (|(w_dead & {mln_pipe_pkg::is_memory(
             w_q[1].uop.unit, w_q[1].uop.exception.valid), mln_pipe_pkg::is_memory(
             w_q[0].uop.unit, w_q[0].uop.exception.valid)})) && (redirect_o.cause inside
             {mln_pkg::RedirectTrap, mln_pkg::RedirectReturn}), clk_i, rst_ni)
  `MLN_ASSERT(kill_no_issue, kill |-> !(|take) && !exu_e1_redirect_valid_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(take_known, issue_take_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(redirect_known, redirect_o.valid, clk_i, rst_ni)
  `MLN_COVER(cover_kill_and_flush, kill && shadow, clk_i, rst_ni)

endmodule
