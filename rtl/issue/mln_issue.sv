// Issue stage, pipeline registers and retire

`include "mln_assert.svh"

// Issues up to two uops a cycle from the decode slots, or one replay from the
// DQ head, into E1 and carries them through E2, E3 and W. Operands come from the
// register file or through the bypass from any later stage of the same thread,
// each with its NA flag, and an operand that is not ready at issue is picked up
// from the W or E3 registers while its consumer is in E1 or E2. E1..E3 hold on
// an LSU stall or on a registered hold that covers every cycle in which W
// waits, a mispredict in E1 kills the younger work, and a trap, refetch or
// speculation fail at W flushes everything behind it.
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
    output logic                              replay_fault_o,
    output mln_pkg::seq_t                     replay_fault_seq_o,
    output logic                              squash_o,
    output logic                              behind_div_pending_o,
    output mln_pkg::na_tag_t                  behind_div_tag_o,

    // Execution units
    output logic                      exu_hold_o,
    output mln_pipe_pkg::pipe_entry_t exu_e1_entry_o      [mln_pipe_pkg::NumSlots],
    output mln_pkg::xlen_t            exu_e1_operand_a_o  [mln_pipe_pkg::NumSlots],
    output mln_pkg::xlen_t            exu_e1_operand_b_o  [mln_pipe_pkg::NumSlots],
    output logic                      exu_e1_advance_o,
    input  mln_pkg::xlen_t            exu_e1_result_i     [mln_pipe_pkg::NumSlots],
    input  logic                      exu_e1_mispredict_i [mln_pipe_pkg::NumSlots],
    input  mln_pkg::pc_t              exu_e1_next_pc_i    [mln_pipe_pkg::NumSlots],
    output logic                      exu_e1_train_o      [mln_pipe_pkg::NumSlots],
    output mln_pkg::alu_op_e          exu_late_op_o,
    output logic                      exu_late_word_o,
    output mln_pkg::xlen_t            exu_late_operand_a_o,
    output mln_pkg::xlen_t            exu_late_operand_b_o,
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
    input  logic              lsu_stall_i,
    input  mln_pkg::lsu_rsp_t lsu_rsp_i,
    output logic                lsu_oldest_o,
    output mln_pkg::sq_retire_t sq_retire_o,
    output logic                lsu_flush_o,
    input  logic                lsu_irrevocable_i,
    input  mln_pkg::lsu_park_t  park_i,
    output logic                park_release_o,

    // Privilege unit
    input  mln_pkg::csr_ctx_t        csr_ctx_i,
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
  entry_t e1_d[NumSlots];
  entry_t e2_d[NumSlots];
  entry_t e3_d[NumSlots];
  entry_t w_d[NumSlots];

  // Pipeline control
  logic advance;
  logic flush;
  logic retire_flush;
  logic w_hold;
  logic hold_q;
  logic hold_d;
  logic mispredict;
  logic mispredict_slot;
  logic kill_e1_slot1;
  logic pipe_busy;
  logic barrier_in_flight;
  logic stop;
  logic speculative;

  assign advance = !lsu_stall_i && !hold_q;
  assign flush = retire_flush || fail_i;
  assign speculative = spec_ctl_i.mode != mln_pkg::ModeNonSpeculative;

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

  // ---------------------------------------------------------------------------
  // Operand pickup in E1 and E2, with NA flags
  // ---------------------------------------------------------------------------

  function automatic mln_pkg::xlen_t pick_in_e1(mln_pipe_pkg::operand_src_e source,
                                                mln_pkg::xlen_t operand, mln_pkg::xlen_t w_slot0,
                                                mln_pkg::xlen_t w_slot1);
    mln_pkg::xlen_t value;
    unique case (source)
      mln_pipe_pkg::OperandE1FromW0: value = w_slot0;
      mln_pipe_pkg::OperandE1FromW1: value = w_slot1;
      default: value = operand;
    endcase
    return value;
  endfunction

  function automatic mln_pkg::xlen_t pick_in_e2(mln_pipe_pkg::operand_src_e source,
                                                mln_pkg::xlen_t operand, mln_pkg::xlen_t cascade,
                                                mln_pkg::xlen_t e3_slot0, mln_pkg::xlen_t e3_slot1,
                                                mln_pkg::xlen_t w_slot0, mln_pkg::xlen_t w_slot1);
    mln_pkg::xlen_t value;
    unique case (source)
      mln_pipe_pkg::OperandE2Cascade: value = cascade;
      mln_pipe_pkg::OperandE2FromE3Slot0: value = e3_slot0;
      mln_pipe_pkg::OperandE2FromE3Slot1: value = e3_slot1;
      mln_pipe_pkg::OperandE2FromW0: value = w_slot0;
      mln_pipe_pkg::OperandE2FromW1: value = w_slot1;
      default: value = operand;
    endcase
    return value;
  endfunction

  function automatic logic pick_na_in_e1(mln_pipe_pkg::operand_src_e source, logic na,
                                         logic w_slot0, logic w_slot1);
    logic value;
    unique case (source)
      mln_pipe_pkg::OperandE1FromW0: value = w_slot0;
      mln_pipe_pkg::OperandE1FromW1: value = w_slot1;
      default: value = na;
    endcase
    return value;
  endfunction

  function automatic logic pick_na_in_e2(mln_pipe_pkg::operand_src_e source, logic na,
                                         logic cascade, logic e3_slot0, logic e3_slot1,
                                         logic w_slot0, logic w_slot1);
    logic value;
    unique case (source)
      mln_pipe_pkg::OperandE2Cascade: value = cascade;
      mln_pipe_pkg::OperandE2FromE3Slot0: value = e3_slot0;
      mln_pipe_pkg::OperandE2FromE3Slot1: value = e3_slot1;
      mln_pipe_pkg::OperandE2FromW0: value = w_slot0;
      mln_pipe_pkg::OperandE2FromW1: value = w_slot1;
      default: value = na;
    endcase
    return value;
  endfunction

  mln_pkg::xlen_t e1_operand_a[NumSlots];
  mln_pkg::xlen_t e1_operand_b[NumSlots];
  mln_pkg::xlen_t e2_operand_a[NumSlots];
  mln_pkg::xlen_t e2_operand_b[NumSlots];
  logic e1_na_a[NumSlots];
  logic e1_na_b[NumSlots];
  logic e2_na_a[NumSlots];
  logic e2_na_b[NumSlots];
  logic e1_na[NumSlots];
  logic e2_na[NumSlots];
  logic w_na[NumSlots];
  logic e3_na[NumSlots];
  logic cascade_na;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_result_na
    assign w_na[slot] = mln_pipe_pkg::result_na(
        w_q[slot].na_a, w_q[slot].na_b, w_q[slot].na_c, w_q[slot].deferred
    );
    assign e3_na[slot] = mln_pipe_pkg::result_na(
        e3_q[slot].na_a, e3_q[slot].na_b, e3_q[slot].na_c, e3_q[slot].deferred
    );
  end

  assign cascade_na = mln_pipe_pkg::result_na(
      e2_q[0].na_a, e2_q[0].na_b, e2_q[0].na_c, e2_q[0].deferred
  );

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_pickup
    assign e1_operand_a[slot] = pick_in_e1(
        e1_q[slot].src_a, e1_q[slot].operand_a, w_q[0].result, w_q[1].result
    );
    assign e1_operand_b[slot] = pick_in_e1(
        e1_q[slot].src_b, e1_q[slot].operand_b, w_q[0].result, w_q[1].result
    );
    assign e2_operand_a[slot] = pick_in_e2(
        e2_q[slot].src_a,
        e2_q[slot].operand_a,
        e2_q[0].result,
        e3_q[0].result,
        e3_q[1].result,
        w_q[0].result,
        w_q[1].result
    );
    assign e2_operand_b[slot] = pick_in_e2(
        e2_q[slot].src_b,
        e2_q[slot].operand_b,
        e2_q[0].result,
        e3_q[0].result,
        e3_q[1].result,
        w_q[0].result,
        w_q[1].result
    );
    assign e1_na_a[slot] = pick_na_in_e1(e1_q[slot].src_a, e1_q[slot].na_a, w_na[0], w_na[1]);
    assign e1_na_b[slot] = pick_na_in_e1(e1_q[slot].src_b, e1_q[slot].na_b, w_na[0], w_na[1]);
    assign e2_na_a[slot] = pick_na_in_e2(
        e2_q[slot].src_a, e2_q[slot].na_a, cascade_na, e3_na[0], e3_na[1], w_na[0], w_na[1]
    );
    assign e2_na_b[slot] = pick_na_in_e2(
        e2_q[slot].src_b, e2_q[slot].na_b, cascade_na, e3_na[0], e3_na[1], w_na[0], w_na[1]
    );
    assign e1_na[slot] = e1_na_a[slot] || e1_na_b[slot] || e1_q[slot].na_c;
    assign e2_na[slot] = e2_na_a[slot] || e2_na_b[slot] || e2_q[slot].na_c;
  end

  // E1 mispredict, oldest slot first. An ahead branch with an NA operand
  // follows its prediction and defers, and a replayed branch that mispredicts
  // fails speculation from W instead of redirecting here.
  logic [NumSlots-1:0] e1_mismatch;
  logic [NumSlots-1:0] e1_behind_mismatch;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_mismatch
    logic is_branch;

    assign is_branch = e1_q[slot].uop.unit == mln_pkg::UnitBranch;
    assign e1_mismatch[slot] = e1_q[slot].valid && !e1_q[slot].behind && exu_e1_mispredict_i[slot] &&
        !(is_branch && e1_na[slot]);
    assign e1_behind_mismatch[slot] = e1_q[slot].valid && e1_q[slot].behind && is_branch &&
        exu_e1_mispredict_i[slot];
    assign exu_e1_train_o[slot] = !e1_q[slot].behind && !e1_na[slot];
  end

  assign mispredict = (|e1_mismatch) && advance && !flush;
  assign mispredict_slot = !e1_mismatch[0];
  assign kill_e1_slot1 = mispredict && !mispredict_slot;

  always_comb begin
    branch_resolve_o = '0;
    branch_resolve_o.valid = (|e1_behind_mismatch) && advance && !flush;
    branch_resolve_o.seq = e1_q[!e1_behind_mismatch[0]].seq;
  end

  // Execution unit hookup
  logic late_slot;

  assign late_slot = e2_q[1].valid && e2_q[1].late;
  assign exu_hold_o = !advance;
  assign exu_e1_advance_o = advance && !flush;
  assign exu_late_op_o = e2_q[late_slot].uop.alu_op;
  assign exu_late_word_o = e2_q[late_slot].uop.word;
  assign exu_late_operand_a_o = e2_operand_a[late_slot];
  assign exu_late_operand_b_o = e2_operand_b[late_slot];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_exu
    assign exu_e1_entry_o[slot] = e1_q[slot];
    assign exu_e1_operand_a_o[slot] = e1_operand_a[slot];
    assign exu_e1_operand_b_o[slot] = e1_operand_b[slot];
  end

  // ---------------------------------------------------------------------------
  // Thread select and the issuing pair
  // ---------------------------------------------------------------------------

  // A replayed load waits while a replayed store is in E3, because the store's
  // address is only in the store queue once it leaves E3.
  logic replay_is_load;
  logic replay_store_in_e3;
  logic issue_behind;
  logic ahead_blocked;
  logic fault_issue;
  logic fault_halt_q;

  assign replay_is_load = replay_entry_i.uop.unit == mln_pkg::UnitLsu &&
      replay_entry_i.uop.lsu_op == mln_pkg::LsuLoad;
  assign replay_store_in_e3 = (e3_q[0].valid && e3_q[0].behind &&
                               e3_q[0].uop.unit == mln_pkg::UnitLsu &&
                               e3_q[0].uop.lsu_op == mln_pkg::LsuStore) ||
      (e3_q[1].valid && e3_q[1].behind && e3_q[1].uop.unit == mln_pkg::UnitLsu &&
       e3_q[1].uop.lsu_op == mln_pkg::LsuStore);

  // The behind thread goes first whenever its head is ready
  assign issue_behind = replay_valid_i;
  assign ahead_blocked = issue_behind || ahead_stop_i || fault_halt_q;

  mln_pkg::uop_t issue_uop[NumSlots];
  mln_pkg::uop_t replay_uop;

  logic unused_replay_entry;
  assign unused_replay_entry = ^{replay_entry_i.rs3_value, replay_entry_i.rs3_na,
                                 replay_entry_i.poisoned, replay_entry_i.poison_cause,
                                 replay_entry_i.mshr_wait, replay_entry_i.mshr_index};

  always_comb begin
    replay_uop = replay_entry_i.uop;
    replay_uop.valid = 1'b1;
    replay_uop.rs1_read = replay_entry_i.uop.rs1_read && replay_entry_i.rs1_na;
    replay_uop.rs2_read = replay_entry_i.uop.rs2_read && replay_entry_i.rs2_na;
  end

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

  always_comb begin
    issue_uop[0] = fp_checked_uop[0];
    issue_uop[1] = fp_checked_uop[1];
    if (issue_behind) begin
      issue_uop[0] = replay_uop;
      issue_uop[1] = '0;
    end else if (ahead_stop_i || fault_halt_q) begin
      issue_uop[0].valid = 1'b0;
      issue_uop[1].valid = 1'b0;
    end
    if (debug_step_i || csr_ctx_i.single_issue) begin
      issue_uop[1].valid = 1'b0;
    end
  end

  // A single step issues exactly one instruction, alone
  logic step_issued_q;

  assign stop = !advance || flush || mispredict || barrier_in_flight ||
      (issue_behind && replay_is_load && replay_store_in_e3) || (debug_step_i && step_issued_q);

  // Sequence numbers, given in program order before issue
  mln_pkg::seq_t seq_q;
  mln_pkg::seq_t seq_d;
  mln_pkg::seq_t flush_seq;
  mln_pkg::seq_t slot_seq[NumSlots];

  assign slot_seq[0] = issue_behind ? replay_entry_i.seq : seq_q;
  assign slot_seq[1] = seq_q + mln_pkg::seq_t'(1);

  // Register read and bypass select
  logic div_outstanding;
  logic div_retired;
  mln_pkg::reg_index_t div_rd;
  logic div_rd_write;
  logic div_behind;
  mln_pkg::na_tag_t div_tag;
  mln_pkg::seq_t div_seq;
  logic div_completing;
  logic div_discarded;
  logic div_recorded;
  logic [NumSlots-1:0] take;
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
      .flush_i             (flush),
      .kill_e1_slot1_i     (kill_e1_slot1),
      .e1_i                (e1_q),
      .e2_i                (e2_q),
      .e3_i                (e3_q),
      .w_i                 (w_q),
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
      .fpu_flush_o         (fpu_flush_o),
      .fpu_kill_e1_o       (fpu_kill_e1_o),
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

  assign issue_take_o = ahead_blocked ? '0 : take;
  assign replay_take_o = issue_behind && take[0];

  // A fault from fetch or decode, an ecall or an ebreak of the ahead thread
  // goes down the pipeline poisoned and defers at W. Nothing younger issues
  // until a flush, because replay of the poisoned entry fails every epoch.
  assign fault_issue = take[0] && !issue_behind && speculative &&
      mln_pipe_pkg::is_deferred_fault(
      issue_uop[0].unit, issue_uop[0].sys_op, issue_uop[0].exception.valid
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_halt_q <= 1'b0;
    end else if (flush || mispredict) begin
      fault_halt_q <= 1'b0;
    end else if (fault_issue) begin
      fault_halt_q <= 1'b1;
    end
  end

  // The step has issued its instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_issued_q <= 1'b0;
    end else if (!debug_step_i) begin
      step_issued_q <= 1'b0;
    end else if (take[0] && !issue_behind && !ahead_blocked && !flush) begin
      step_issued_q <= 1'b1;
    end
  end

  // Next sequence number to give
  always_comb begin
    seq_d = seq_q;
    if (flush) begin
      seq_d = flush_seq;
    end else if (mispredict) begin
      seq_d = e1_q[mispredict_slot].seq + mln_pkg::seq_t'(1);
    end else if (!issue_behind) begin
      seq_d = seq_q + mln_pkg::seq_t'(take[0]) + mln_pkg::seq_t'(take[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else begin
      seq_q <= seq_d;
    end
  end

  // New E1 entries
  entry_t issued[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_issued
    always_comb begin
      issued[slot] = '0;
      issued[slot].valid = take[slot];
      issued[slot].uop = issue_uop[slot];
      issued[slot].late = slot_late[slot];
      issued[slot].barrier = mln_pipe_pkg::is_barrier(issue_uop[slot].unit, issue_uop[slot].lsu_op,
                                                      issue_uop[slot].exception.valid);
      issued[slot].kind = mln_pipe_pkg::result_kind(
          issue_uop[slot].unit, issue_uop[slot].exception.valid, slot_late[slot]);
      issued[slot].next_pc =
          mln_pipe_pkg::fallthrough(issue_uop[slot].pc, issue_uop[slot].compressed);
      issued[slot].operand_a = operand_value[slot][0];
      issued[slot].src_a = operand_source[slot][0];
      issued[slot].operand_b = operand_value[slot][1];
      issued[slot].src_b = operand_source[slot][1];
      issued[slot].na_a = operand_na[slot][0];
      issued[slot].na_b = operand_na[slot][1];
      issued[slot].behind = issue_behind;
      issued[slot].seq = slot_seq[slot];
      issued[slot].tag = replay_tag_i;
      issued[slot].poisoned = slot == 0 && fault_issue;

      // FP operands, and the integer source of an FPU op, come from the FP side
      if (fp_uop[slot] && (issue_uop[slot].rs1_fp || issue_uop[slot].unit == mln_pkg::UnitFpu)) begin
        issued[slot].operand_a = fp_operand[0];
        issued[slot].src_a     = mln_pipe_pkg::OperandReady;
        issued[slot].na_a      = fp_na[0];
      end
      if (fp_uop[slot] && issue_uop[slot].rs2_fp) begin
        issued[slot].operand_b = fp_operand[1];
        issued[slot].src_b     = mln_pipe_pkg::OperandReady;
        issued[slot].na_b      = fp_na[1];
      end
      if (fp_uop[slot] && issue_uop[slot].rs3_fp) begin
        issued[slot].operand_c = fp_operand[2];
        issued[slot].na_c      = fp_na[2];
      end

      // ALU operand select
      if (issue_uop[slot].unit == mln_pkg::UnitAlu) begin
        unique case (issue_uop[slot].opa_sel)
          mln_pkg::OpaPc: begin
            issued[slot].operand_a = issue_uop[slot].pc;
            issued[slot].src_a     = mln_pipe_pkg::OperandReady;
            issued[slot].na_a      = 1'b0;
          end
          mln_pkg::OpaZero: begin
            issued[slot].operand_a = '0;
            issued[slot].src_a     = mln_pipe_pkg::OperandReady;
            issued[slot].na_a      = 1'b0;
          end
          default: ;
        endcase
        unique case (issue_uop[slot].opb_sel)
          mln_pkg::OpbImm: begin
            issued[slot].operand_b = mln_pkg::xlen_t'($signed(issue_uop[slot].imm));
            issued[slot].src_b     = mln_pipe_pkg::OperandReady;
            issued[slot].na_b      = 1'b0;
          end
          mln_pkg::OpbInstrLength: begin
            issued[slot].operand_b = issue_uop[slot].compressed ? mln_pkg::xlen_t'(2) :
                mln_pkg::xlen_t'(4);
            issued[slot].src_b = mln_pipe_pkg::OperandReady;
            issued[slot].na_b  = 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // LSU request for the memory op entering E1
  logic lsu_slot;

  assign lsu_slot = take[1] && mln_pipe_pkg::is_memory(
      issue_uop[1].unit, issue_uop[1].exception.valid
  );

  always_comb begin
    lsu_req_o = '0;
    lsu_req_o.valid = take[lsu_slot] &&
        mln_pipe_pkg::is_memory(issue_uop[lsu_slot].unit, issue_uop[lsu_slot].exception.valid);
    lsu_req_o.op = issue_uop[lsu_slot].lsu_op;
    lsu_req_o.amo_op = issue_uop[lsu_slot].amo_op;
    lsu_req_o.size = issue_uop[lsu_slot].mem_size;
    lsu_req_o.mem_unsigned = issue_uop[lsu_slot].mem_unsigned;
    lsu_req_o.aq = issue_uop[lsu_slot].aq;
    lsu_req_o.rl = issue_uop[lsu_slot].rl;
    lsu_req_o.base = operand_value[lsu_slot][0];
    lsu_req_o.offset = issue_uop[lsu_slot].imm;
    lsu_req_o.store_data = issue_uop[lsu_slot].rs2_fp ? fp_operand[1] : operand_value[lsu_slot][1];
    lsu_req_o.rs1_zero = issue_uop[lsu_slot].rs1 == '0;
    lsu_req_o.rs2_zero = issue_uop[lsu_slot].rs2 == '0 && !issue_uop[lsu_slot].rs2_fp;
    lsu_req_o.seq = slot_seq[lsu_slot];
    lsu_req_o.epoch = issue_behind ? spec_ctl_i.oldest_epoch : spec_ctl_i.current_epoch;
    lsu_req_o.speculative = issue_behind || speculative;
    lsu_req_o.behind = issue_behind;
    lsu_req_o.scout = !issue_behind && spec_ctl_i.mode == mln_pkg::ModeScout;
    lsu_req_o.base_na = operand_na[lsu_slot][0];
    lsu_req_o.data_na = issue_uop[lsu_slot].rs2_fp ? fp_na[1] : operand_na[lsu_slot][1];
    lsu_req_o.sq_index = replay_entry_i.sq_index;
    lsu_req_o.sq_age = replay_entry_i.sq_age;
  end

  assign exec_hold_o = !advance;
  assign kill_e1_o = kill_e1_slot1 && e1_q[1].valid && mln_pipe_pkg::is_memory(
      e1_q[1].uop.unit, e1_q[1].uop.exception.valid
  );
  assign lsu_oldest_o = !w_q[0].valid && !w_q[1].valid && !speculative;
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
  logic [NumSlots-1:0] w_keep;
  logic [NumSlots-1:0] w_park_done;
  logic div_older_pending;
  logic [NumSlots-1:0] w_div;

  assign e3_performed = (e3_q[0].valid && e3_q[0].performed) ||
      (e3_q[1].valid && e3_q[1].performed);

  // A checkpoint waits for an older divide still to write its result
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_w_div
    assign w_div[slot] = w_q[slot].valid && !w_q[slot].behind &&
        w_q[slot].uop.unit == mln_pkg::UnitDiv && !w_q[slot].uop.exception.valid;
  end

  // The flag leaves out a divide completing now, which would close a loop
  // through the write-port choice; the take then waits one cycle longer.
  assign div_older_pending = (div_outstanding && !div_behind && (div_retired || w_div[0])) ||
      fp_divide_older_pending;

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
      .irq_pending_i       (irq_pending_i),
      .irq_cause_i         (irq_cause_i),
      .wfi_wake_i          (wfi_wake_i),
      .lsu_irrevocable_i   (lsu_irrevocable_i),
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

  assign lsu_flush_o = flush;
  assign decode_flush_o = flush || mispredict;

  // A replayed divide that has left its DQ still owes its result, which
  // holds the commit of its epoch
  logic int_behind_div_pending;

  assign int_behind_div_pending = div_outstanding && div_behind && div_retired && !div_discarded;
  assign behind_div_pending_o = int_behind_div_pending || fp_divide_behind_pending;
  assign behind_div_tag_o = int_behind_div_pending ? div_tag : fp_divide_tag;

  always_comb begin
    redirect_o = w_redirect;
    if (fail_i) begin
      redirect_o = fail_redirect_i;
    end else if (!w_redirect.valid && mispredict) begin
      redirect_o = '{
          valid: 1'b1,
          pc: exu_e1_next_pc_i[mispredict_slot],
          cause: mln_pkg::RedirectMispredict,
          default: '0
      };
    end
  end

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

  // ---------------------------------------------------------------------------
  // Divide tracking and completion
  // ---------------------------------------------------------------------------

  logic [NumSlots-1:0] div_issue;
  logic [NumSlots-1:0] div_retire;
  logic [NumSlots-1:0] div_drop;
  logic div_write_port;
  logic [NumSlots-1:0] e1_div;
  logic div_retire_slot;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_div
    assign div_issue[slot] = take[slot] && issue_uop[slot].unit == mln_pkg::UnitDiv &&
        !issue_uop[slot].exception.valid;
    assign div_retire[slot] = retire[slot] && w_q[slot].uop.unit == mln_pkg::UnitDiv;
    assign div_drop[slot] = w_div[slot] && w_na[slot] && !retire[slot] && !w_keep[slot] && !flush;
    assign e1_div[slot] = e1_q[slot].valid && e1_q[slot].uop.unit == mln_pkg::UnitDiv &&
        !e1_q[slot].uop.exception.valid && !e1_na[slot];
  end

  assign div_retire_slot = !div_retire[0];
  assign exu_div_send_o = advance && !flush && (e1_div[0] || (e1_div[1] && !kill_e1_slot1));

  mln_issue_scoreboard u_scoreboard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .div_issue_i         (|div_issue),
      .issue_rd_i          (issue_uop[div_issue[1]].rd),
      .issue_rd_write_i    (issue_uop[div_issue[1]].rd_write),
      .issue_behind_i      (issue_behind),
      .issue_tag_i         (replay_tag_i),
      .kill_e1_i           (kill_e1_slot1 && e1_q[1].valid && e1_q[1].uop.unit == mln_pkg::UnitDiv),
      .flush_i             (flush),
      .drop_i              (|div_drop),
      .div_retire_i        (|div_retire),
      .retire_speculative_i(record_speculative[div_retire_slot]),
      .retire_epoch_i      (record_epoch[div_retire_slot]),
      .retire_seq_i        (w_q[div_retire_slot].seq),
      .retire_recorded_i   (record[div_retire_slot]),
      .fail_i              (fail_i),
      .fail_epochs_i       (spec_ctl_i.fail_epochs),
      .rsp_valid_i         (exu_div_rsp_valid_i),
      .rsp_ready_o         (exu_div_rsp_ready_o),
      .port_busy_i         (rd_write | merge),
      .write_valid_o       (div_write_valid),
      .write_port_o        (div_write_port),
      .outstanding_o       (div_outstanding),
      .retired_o           (div_retired),
      .rd_o                (div_rd),
      .rd_write_o          (div_rd_write),
      .behind_o            (div_behind),
      .tag_o               (div_tag),
      .seq_o               (div_seq),
      .completing_o        (div_completing),
      .discarded_o         (div_discarded),
      .recorded_o          (div_recorded),
      .divider_flush_o     (exu_div_flush_o)
  );

  // Register state writes: the ahead thread into the WRF, replays as merges
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      rf_write_valid_o[slot]  = rd_write[slot] && !w_q[slot].uop.rd_fp;
      rf_write_addr_o[slot]   = w_q[slot].uop.rd;
      rf_write_data_o[slot]   = fp_w_fpu[slot] ? fp_w_value[slot] : rd_value[slot];
      rf_write_na_o[slot]     = rd_na[slot];
      rf_write_tag_o[slot]    = rd_tag[slot];
      rf_merge_valid_o[slot]  = merge[slot] && !w_q[slot].uop.rd_fp;
      rf_merge_addr_o[slot]   = w_q[slot].uop.rd;
      rf_merge_data_o[slot]   = fp_w_fpu[slot] ? fp_w_value[slot] : rd_value[slot];
      rf_merge_tag_o[slot]    = w_q[slot].tag;
      rf_take_include_o[slot] = take_include[slot];
    end
    if (div_write_valid && !div_behind) begin
      rf_write_valid_o[div_write_port]  = 1'b1;
      rf_write_addr_o[div_write_port]   = div_rd;
      rf_write_data_o[div_write_port]   = exu_div_result_i;
      rf_write_na_o[div_write_port]     = 1'b0;
      rf_take_include_o[div_write_port] = 1'b1;
    end
    if (div_write_valid && div_behind) begin
      rf_merge_valid_o[div_write_port] = 1'b1;
      rf_merge_addr_o[div_write_port]  = div_rd;
      rf_merge_data_o[div_write_port]  = exu_div_result_i;
      rf_merge_tag_o[div_write_port]   = div_tag;
    end
  end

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
    hpm_o[mln_pkg::HpmBranchMispredict] = mln_pkg::HpmIncrementWidth'(mispredict);
  end

  // ---------------------------------------------------------------------------
  // Registered hold
  // ---------------------------------------------------------------------------

  function automatic logic is_wfi(mln_pkg::unit_e unit, mln_pkg::sys_op_e sys_op, logic exception);
    return unit == mln_pkg::UnitSys && sys_op == mln_pkg::SysWfi && !exception;
  endfunction

  // W only ever waits on a parked load or a wfi in slot 0. We hold in the next
  // cycle whenever the pair that W will then see may contain one, so the
  // hold comes from a flop and W still decides exactly which slot stays. A
  // guess that W turns out not to need costs one bubble.
  logic [NumSlots-1:0] e3_may_park;
  logic [NumSlots-1:0] w_may_park;
  logic e3_may_wait;
  logic w_may_wait;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_may_park
    assign e3_may_park[slot] = e3_q[slot].valid && mln_pipe_pkg::is_memory(
        e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid
    ) && lsu_rsp_i.deferred && !e3_q[slot].na_a && !lsu_rsp_i.poisoned &&
        !lsu_rsp_i.exception.valid;
    assign w_may_park[slot] = w_keep[slot] && mln_pipe_pkg::is_memory(
        w_q[slot].uop.unit, w_q[slot].uop.exception.valid
    ) && w_q[slot].deferred && !w_park_done[slot] && !w_q[slot].na_a && !w_q[slot].poisoned &&
        !w_q[slot].mem_exception.valid;
  end

  assign e3_may_wait = (|e3_may_park) || (e3_q[0].valid && is_wfi(
      e3_q[0].uop.unit, e3_q[0].uop.sys_op, e3_q[0].uop.exception.valid
  ));
  assign w_may_wait = (|w_may_park) || (w_keep[0] && is_wfi(
      w_q[0].uop.unit, w_q[0].uop.sys_op, w_q[0].uop.exception.valid
  ));
  assign hold_d = !flush && (advance ? e3_may_wait : w_may_wait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  // Under the registered hold W may still wait on a load, so a held consumer
  // picks its W operand only when the pipeline moves on or the LSU alone
  // stalls, and W is then final
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      // E1
      e1_d[slot] = e1_q[slot];
      if (flush) begin
        e1_d[slot].valid = 1'b0;
      end else if (advance) begin
        e1_d[slot] = issued[slot];
      end else if (!hold_q) begin
        e1_d[slot].operand_a = e1_operand_a[slot];
        e1_d[slot].operand_b = e1_operand_b[slot];
        e1_d[slot].na_a = e1_na_a[slot];
        e1_d[slot].na_b = e1_na_b[slot];
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_a)) begin
          e1_d[slot].src_a = mln_pipe_pkg::OperandReady;
        end
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_b)) begin
          e1_d[slot].src_b = mln_pipe_pkg::OperandReady;
        end
      end

      // E2
      e2_d[slot] = e2_q[slot];
      if (flush) begin
        e2_d[slot].valid = 1'b0;
      end else if (advance) begin
        e2_d[slot] = e1_q[slot];
        e2_d[slot].valid = e1_q[slot].valid && !(slot == 1 && kill_e1_slot1);
        e2_d[slot].operand_a = e1_operand_a[slot];
        e2_d[slot].operand_b = e1_operand_b[slot];
        e2_d[slot].na_a = e1_na_a[slot];
        e2_d[slot].na_b = e1_na_b[slot];
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_a)) begin
          e2_d[slot].src_a = mln_pipe_pkg::OperandReady;
        end
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_b)) begin
          e2_d[slot].src_b = mln_pipe_pkg::OperandReady;
        end
        e2_d[slot].result  = exu_e1_result_i[slot];
        e2_d[slot].next_pc = exu_e1_next_pc_i[slot];
        e2_d[slot].mispredicted = e1_behind_mismatch[slot];
      end else if (!hold_q) begin
        e2_d[slot].operand_a = e2_operand_a[slot];
        e2_d[slot].operand_b = e2_operand_b[slot];
        e2_d[slot].na_a      = e2_na_a[slot];
        e2_d[slot].na_b      = e2_na_b[slot];
        e2_d[slot].src_a     = mln_pipe_pkg::OperandReady;
        e2_d[slot].src_b     = mln_pipe_pkg::OperandReady;
      end

      // E3
      e3_d[slot] = e3_q[slot];
      if (flush) begin
        e3_d[slot].valid = 1'b0;
      end else if (advance) begin
        e3_d[slot] = e2_q[slot];
        e3_d[slot].operand_a = e2_operand_a[slot];
        e3_d[slot].operand_b = e2_operand_b[slot];
        e3_d[slot].na_a = e2_na_a[slot];
        e3_d[slot].na_b = e2_na_b[slot];
        e3_d[slot].src_a = mln_pipe_pkg::OperandReady;
        e3_d[slot].src_b = mln_pipe_pkg::OperandReady;
        e3_d[slot].performed = 1'b0;
        if (e2_q[slot].late) begin
          e3_d[slot].result = exu_late_result_i;
        end
      end else if (mln_pipe_pkg::is_memory(
              e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid
          )) begin
        e3_d[slot].performed = e3_q[slot].performed || lsu_irrevocable_i;
      end

      // W: a slot that has to wait stays, a slot that finished is cleared
      // but keeps its payload for operands still to be picked up from it
      w_d[slot] = w_q[slot];
      if (flush) begin
        w_d[slot].valid = 1'b0;
      end else if (!advance) begin
        w_d[slot].valid = w_keep[slot];
        if (w_park_done[slot]) begin
          w_d[slot].result = park_i.data;
          w_d[slot].mem_exception = park_i.exception;
          w_d[slot].deferred = 1'b0;
        end
      end else begin
        w_d[slot] = e3_q[slot];
        if (mln_pipe_pkg::is_memory(e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid)) begin
          w_d[slot].result = lsu_rsp_i.data;
          w_d[slot].mem_exception = lsu_rsp_i.exception;
          w_d[slot].mem_write = lsu_rsp_i.mem_write;
          w_d[slot].mem_vaddr = lsu_rsp_i.vaddr;
          w_d[slot].mem_paddr = lsu_rsp_i.paddr;
          w_d[slot].mem_wdata = lsu_rsp_i.mem_wdata;
          w_d[slot].performed     = e3_q[slot].performed || lsu_irrevocable_i ||
              e3_q[slot].uop.lsu_op inside {mln_pkg::LsuAmo, mln_pkg::LsuLr, mln_pkg::LsuSc};
          w_d[slot].deferred = lsu_rsp_i.deferred;
          w_d[slot].mshr_wait = lsu_rsp_i.mshr_wait;
          w_d[slot].mshr_index = lsu_rsp_i.mshr_index;
          w_d[slot].poisoned = lsu_rsp_i.poisoned;
          w_d[slot].sq_full = lsu_rsp_i.sq_full;
          w_d[slot].sq_index = lsu_rsp_i.sq_index;
          w_d[slot].sq_age = lsu_rsp_i.sq_age;
        end else if (e3_q[slot].uop.unit == mln_pkg::UnitMul) begin
          w_d[slot].result = exu_mul_result_i;
        end
      end
    end
  end

  // Stage registers, valid bits reset
  entry_t e1_payload_q[NumSlots];
  entry_t e2_payload_q[NumSlots];
  entry_t e3_payload_q[NumSlots];
  entry_t w_payload_q[NumSlots];
  logic [NumSlots-1:0] e1_valid_q;
  logic [NumSlots-1:0] e2_valid_q;
  logic [NumSlots-1:0] e3_valid_q;
  logic [NumSlots-1:0] w_valid_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        e1_valid_q[slot] <= 1'b0;
        e2_valid_q[slot] <= 1'b0;
        e3_valid_q[slot] <= 1'b0;
        w_valid_q[slot]  <= 1'b0;
      end else begin
        e1_valid_q[slot] <= e1_d[slot].valid;
        e2_valid_q[slot] <= e2_d[slot].valid;
        e3_valid_q[slot] <= e3_d[slot].valid;
        w_valid_q[slot]  <= w_d[slot].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      e1_payload_q[slot] <= e1_d[slot];
      e2_payload_q[slot] <= e2_d[slot];
      e3_payload_q[slot] <= e3_d[slot];
      w_payload_q[slot]  <= w_d[slot];
    end

    always_comb begin
      e1_q[slot]       = e1_payload_q[slot];
      e1_q[slot].valid = e1_valid_q[slot];
      e2_q[slot]       = e2_payload_q[slot];
      e2_q[slot].valid = e2_valid_q[slot];
      e3_q[slot]       = e3_payload_q[slot];
      e3_q[slot].valid = e3_valid_q[slot];
      w_q[slot]        = w_payload_q[slot];
      w_q[slot].valid  = w_valid_q[slot];
    end
  end

  // Hazards the issue rules must exclude
  `MLN_ASSERT(slot1_behind_slot0_e1, e1_valid_q[1] |-> e1_valid_q[0], clk_i, rst_ni)
  `MLN_ASSERT(slot1_behind_slot0_e2, e2_valid_q[1] |-> e2_valid_q[0], clk_i, rst_ni)
  `MLN_ASSERT(slot1_behind_slot0_e3, e3_valid_q[1] |-> e3_valid_q[0], clk_i, rst_ni)
  `MLN_ASSERT(one_late_op, !(e2_q[0].valid && e2_q[0].late && e2_q[1].valid && e2_q[1].late),
              clk_i, rst_ni)
  `MLN_ASSERT(take_legal, take != 2'b10, clk_i, rst_ni)
  `MLN_ASSERT(hold_covers_wait, w_hold |-> hold_q, clk_i, rst_ni)
  `MLN_ASSERT(w_empties_on_advance, advance && !flush |-> !(|w_keep), clk_i, rst_ni)
  `MLN_ASSERT(take_valid,
              (!take[0] || issue_uop[0].valid) && (!take[1] || issue_uop[1].valid),
              clk_i, rst_ni)
  `MLN_ASSERT(replay_alone, replay_take_o |-> !take[1], clk_i, rst_ni)
  `MLN_ASSERT(fault_halts_ahead, fault_halt_q |-> !(|issue_take_o), clk_i, rst_ni)
  `MLN_ASSERT(one_thread_per_stage, e1_valid_q[1] |-> e1_q[0].behind == e1_q[1].behind, clk_i,
              rst_ni)
  `MLN_ASSERT(one_memory_op, !(mln_pipe_pkg::is_memory(
              issue_uop[0].unit, issue_uop[0].exception.valid) && mln_pipe_pkg::is_memory(
              issue_uop[1].unit, issue_uop[1].exception.valid) && take[1]), clk_i, rst_ni)
  `MLN_ASSERT(lsu_response_expected, lsu_rsp_i.valid |-> !lsu_stall_i, clk_i, rst_ni)
  `MLN_ASSERT(no_na_without_speculation, !speculative && !take_arf_o |->
              !(w_q[0].valid && !w_q[0].behind && w_na[0] && !w_q[0].deferred), clk_i, rst_ni)
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_check
    `MLN_ASSERT(lsu_response_present,
                e3_q[slot].valid && mln_pipe_pkg::is_memory(
                    e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid
                ) && advance && !flush |-> lsu_rsp_i.valid,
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
  `MLN_ASSERT_KNOWN(take_known, issue_take_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(redirect_known, redirect_o.valid, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(lsu_req_known, lsu_req_o.valid, clk_i, rst_ni)

endmodule
