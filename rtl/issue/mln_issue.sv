// Issue stage, pipeline registers and retire

`include "mln_assert.svh"

// Issues up to two uops a cycle from the decode slots into E1 and carries them
// through E2, E3 and W. Operands come from the register file or through the
// bypass from any later stage, and an operand that is not ready at issue is
// picked up from the W or E3 registers while its consumer is in E1 or E2. E1..E3
// hold on an LSU stall while W drains, a mispredict in E1 kills the younger
// work, and a trap or refetch at W flushes everything behind it.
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

    // Register file
    output mln_pkg::reg_index_t [ mln_pipe_pkg::NumReadPorts-1:0] rf_read_addr_o,
    input  mln_pkg::xlen_t      [ mln_pipe_pkg::NumReadPorts-1:0] rf_read_data_i,
    output logic                [mln_pipe_pkg::NumWritePorts-1:0] rf_write_valid_o,
    output mln_pkg::reg_index_t [mln_pipe_pkg::NumWritePorts-1:0] rf_write_addr_o,
    output mln_pkg::xlen_t      [mln_pipe_pkg::NumWritePorts-1:0] rf_write_data_o,

    // Execution units
    output logic                      exu_hold_o,
    output mln_pipe_pkg::pipe_entry_t exu_e1_entry_o      [mln_pipe_pkg::NumSlots],
    output mln_pkg::xlen_t            exu_e1_operand_a_o  [mln_pipe_pkg::NumSlots],
    output mln_pkg::xlen_t            exu_e1_operand_b_o  [mln_pipe_pkg::NumSlots],
    output logic                      exu_e1_advance_o,
    input  mln_pkg::xlen_t            exu_e1_result_i     [mln_pipe_pkg::NumSlots],
    input  logic                      exu_e1_mispredict_i [mln_pipe_pkg::NumSlots],
    input  mln_pkg::pc_t              exu_e1_next_pc_i    [mln_pipe_pkg::NumSlots],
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
    output logic              lsu_oldest_o,
    output logic              store_commit_o,
    output logic              lsu_flush_o,
    input  logic              lsu_irrevocable_i,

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
    input  mln_pkg::pc_t             xret_pc_i,
    input  logic                     irq_pending_i,
    input  logic               [4:0] irq_cause_i,
    input  logic                     wfi_wake_i,
    output logic               [1:0] retire_count_o,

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

  // Decode slots
  mln_pkg::uop_t issue_uop[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    assign issue_uop[slot] = issue_uop_i[slot];
  end

  // Pipeline control
  logic advance;
  logic flush;
  logic w_hold;
  logic mispredict;
  logic mispredict_slot;
  logic kill_e1_slot1;
  logic pipe_busy;
  logic barrier_in_flight;
  logic stop;

  assign advance = !lsu_stall_i;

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

  // E1 mispredict, oldest slot first
  logic [NumSlots-1:0] e1_mismatch;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_mismatch
    assign e1_mismatch[slot] = e1_q[slot].valid && exu_e1_mispredict_i[slot];
  end

  assign mispredict = (|e1_mismatch) && advance && !flush;
  assign mispredict_slot = !e1_mismatch[0];
  assign kill_e1_slot1 = mispredict && !mispredict_slot;
  assign stop = !advance || flush || mispredict || barrier_in_flight;

  // Operand pickup in E1 and E2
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

  mln_pkg::xlen_t e1_operand_a[NumSlots];
  mln_pkg::xlen_t e1_operand_b[NumSlots];
  mln_pkg::xlen_t e2_operand_a[NumSlots];
  mln_pkg::xlen_t e2_operand_b[NumSlots];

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

  // Register read and bypass select
  logic div_outstanding;
  mln_pkg::reg_index_t div_rd;
  logic div_rd_write;
  logic div_completing;
  logic [NumSlots-1:0] take;
  mln_pkg::xlen_t operand_value[NumSlots][2];
  mln_pipe_pkg::operand_src_e operand_source[NumSlots][2];
  logic slot_now[NumSlots];
  logic slot_e1[NumSlots];
  logic slot_e2[NumSlots];
  logic slot1_cascade;
  logic slot0_memory_wait;

  mln_issue_operands u_operands (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_i            (issue_uop),
      .e1_i             (e1_q),
      .e2_i             (e2_q),
      .e3_i             (e3_q),
      .w_i              (w_q),
      .e1_result_i      (exu_e1_result_i),
      .late_result_i    (exu_late_result_i),
      .div_outstanding_i(div_outstanding),
      .div_rd_i         (div_rd),
      .div_rd_write_i   (div_rd_write),
      .div_completing_i (div_completing),
      .div_result_i     (exu_div_result_i),
      .rf_read_addr_o   (rf_read_addr_o),
      .rf_read_data_i   (rf_read_data_i),
      .value_o          (operand_value),
      .source_o         (operand_source),
      .ready_now_o      (slot_now),
      .ready_e1_o       (slot_e1),
      .ready_e2_o       (slot_e2),
      .cascade_o        (slot1_cascade),
      .memory_wait_o    (slot0_memory_wait)
  );

  // Issue decision
  logic slot_late[NumSlots];
  logic cascade_pair;
  logic load_use_bubble;

  mln_issue_pairing u_pairing (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_i            (issue_uop),
      .ready_now_i      (slot_now),
      .ready_e1_i       (slot_e1),
      .ready_e2_i       (slot_e2),
      .cascade_i        (slot1_cascade),
      .memory_wait_i    (slot0_memory_wait),
      .stop_i           (stop),
      .pipe_busy_i      (pipe_busy),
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

  assign issue_take_o = take;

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

      // ALU operand select
      if (issue_uop[slot].unit == mln_pkg::UnitAlu) begin
        unique case (issue_uop[slot].opa_sel)
          mln_pkg::OpaPc: begin
            issued[slot].operand_a = issue_uop[slot].pc;
            issued[slot].src_a     = mln_pipe_pkg::OperandReady;
          end
          mln_pkg::OpaZero: begin
            issued[slot].operand_a = '0;
            issued[slot].src_a     = mln_pipe_pkg::OperandReady;
          end
          default: ;
        endcase
        unique case (issue_uop[slot].opb_sel)
          mln_pkg::OpbImm: begin
            issued[slot].operand_b = mln_pkg::xlen_t'($signed(issue_uop[slot].imm));
            issued[slot].src_b     = mln_pipe_pkg::OperandReady;
          end
          mln_pkg::OpbInstrLength: begin
            issued[slot].operand_b = issue_uop[slot].compressed ? mln_pkg::xlen_t'(2) :
                mln_pkg::xlen_t'(4);
            issued[slot].src_b = mln_pipe_pkg::OperandReady;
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
    lsu_req_o.store_data = operand_value[lsu_slot][1];
    lsu_req_o.rs1_zero = issue_uop[lsu_slot].rs1 == '0;
    lsu_req_o.rs2_zero = issue_uop[lsu_slot].rs2 == '0;
  end

  assign exec_hold_o = !advance;
  assign kill_e1_o = kill_e1_slot1 && e1_q[1].valid && mln_pipe_pkg::is_memory(
      e1_q[1].uop.unit, e1_q[1].uop.exception.valid
  );
  assign lsu_oldest_o = !w_q[0].valid;
  assign pipeline_empty_o = !issue_uop[0].valid && !pipe_busy;

  // Retire
  logic [NumSlots-1:0] retire;
  logic [NumSlots-1:0] rd_write;
  mln_pkg::xlen_t [NumSlots-1:0] rd_value;
  mln_pipe_pkg::trap_info_t trap_info;
  logic trap_slot;
  logic e3_performed;
  mln_pkg::redirect_t w_redirect;

  assign e3_performed = (e3_q[0].valid && e3_q[0].performed) ||
      (e3_q[1].valid && e3_q[1].performed);

  mln_issue_retire u_retire (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .boot_pc_i        (boot_pc_i),
      .w_i              (w_q),
      .csr_ctx_i        (csr_ctx_i),
      .csr_req_o        (csr_req_o),
      .csr_rdata_i      (csr_rdata_i),
      .csr_illegal_i    (csr_illegal_i),
      .csr_tlb_flush_i  (csr_tlb_flush_i),
      .trap_req_o       (trap_req_o),
      .trap_pc_i        (trap_pc_i),
      .mret_o           (mret_o),
      .sret_o           (sret_o),
      .xret_pc_i        (xret_pc_i),
      .irq_pending_i    (irq_pending_i),
      .irq_cause_i      (irq_cause_i),
      .wfi_wake_i       (wfi_wake_i),
      .lsu_irrevocable_i(lsu_irrevocable_i),
      .e3_performed_i   (e3_performed),
      .retire_o         (retire),
      .rd_write_o       (rd_write),
      .rd_value_o       (rd_value),
      .store_commit_o   (store_commit_o),
      .retire_count_o   (retire_count_o),
      .trap_o           (trap_info),
      .trap_slot_o      (trap_slot),
      .hold_o           (w_hold),
      .flush_o          (flush),
      .redirect_o       (w_redirect),
      .ic_flush_all_o   (ic_flush_all_o),
      .tlb_flush_valid_o(tlb_flush_valid_o),
      .tlb_flush_o      (tlb_flush_o)
  );

  assign lsu_flush_o = flush;
  assign decode_flush_o = flush || mispredict;

  always_comb begin
    redirect_o = w_redirect;
    if (!w_redirect.valid && mispredict) begin
      redirect_o = '{
          valid: 1'b1,
          pc: exu_e1_next_pc_i[mispredict_slot],
          cause: mln_pkg::RedirectMispredict,
          default: '0
      };
    end
  end

  // Divide tracking and completion
  logic [NumSlots-1:0] div_issue;
  logic [NumSlots-1:0] div_retire;
  logic div_write_valid;
  logic div_write_port;
  logic [NumSlots-1:0] e1_div;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_div
    assign div_issue[slot] = take[slot] && issue_uop[slot].unit == mln_pkg::UnitDiv &&
        !issue_uop[slot].exception.valid;
    assign div_retire[slot] = retire[slot] && w_q[slot].uop.unit == mln_pkg::UnitDiv;
    assign e1_div[slot] = e1_q[slot].valid && e1_q[slot].uop.unit == mln_pkg::UnitDiv &&
        !e1_q[slot].uop.exception.valid;
  end

  assign exu_div_send_o = advance && !flush && (e1_div[0] || (e1_div[1] && !kill_e1_slot1));

  mln_issue_scoreboard u_scoreboard (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .div_issue_i     (|div_issue),
      .issue_rd_i      (issue_uop[div_issue[1]].rd),
      .issue_rd_write_i(issue_uop[div_issue[1]].rd_write),
      .kill_e1_i       (kill_e1_slot1 && e1_div[1]),
      .flush_i         (flush),
      .div_retire_i    (|div_retire),
      .rsp_valid_i     (exu_div_rsp_valid_i),
      .rsp_ready_o     (exu_div_rsp_ready_o),
      .port_busy_i     (rd_write),
      .write_valid_o   (div_write_valid),
      .write_port_o    (div_write_port),
      .outstanding_o   (div_outstanding),
      .rd_o            (div_rd),
      .rd_write_o      (div_rd_write),
      .completing_o    (div_completing),
      .divider_flush_o (exu_div_flush_o)
  );

  // Register file writes
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      rf_write_valid_o[slot] = rd_write[slot];
      rf_write_addr_o[slot]  = w_q[slot].uop.rd;
      rf_write_data_o[slot]  = rd_value[slot];
    end
    if (div_write_valid) begin
      rf_write_valid_o[div_write_port] = 1'b1;
      rf_write_addr_o[div_write_port]  = div_rd;
      rf_write_data_o[div_write_port]  = exu_div_result_i;
    end
  end

  // Trace
  mln_issue_trace u_trace (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .w_entry_i     (w_q),
      .retire_i      (retire),
      .rd_value_i    (rd_value),
      .trap_i        (trap_info),
      .trap_slot_i   (trap_slot),
      .priv_i        (csr_ctx_i.priv),
      .div_complete_i(div_write_valid),
      .div_rd_i      (div_rd),
      .div_value_i   (exu_div_result_i),
      .trace_retire_o(trace_retire_o),
      .trace_late_o  (trace_late_o)
  );

  // Performance events
  always_comb begin
    hpm_o = '0;
    hpm_o[mln_pkg::HpmDualIssue] = mln_pkg::HpmIncrementWidth'(&take);
    hpm_o[mln_pkg::HpmCascadedPair] = mln_pkg::HpmIncrementWidth'(cascade_pair);
    hpm_o[mln_pkg::HpmLoadUseBubble] = mln_pkg::HpmIncrementWidth'(load_use_bubble);
    hpm_o[mln_pkg::HpmBranchMispredict] = mln_pkg::HpmIncrementWidth'(mispredict);
  end

  // Stage registers
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      // E1
      e1_d[slot] = e1_q[slot];
      if (flush) begin
        e1_d[slot].valid = 1'b0;
      end else if (advance) begin
        e1_d[slot] = issued[slot];
      end else begin
        e1_d[slot].operand_a = e1_operand_a[slot];
        e1_d[slot].operand_b = e1_operand_b[slot];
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
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_a)) begin
          e2_d[slot].src_a = mln_pipe_pkg::OperandReady;
        end
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_b)) begin
          e2_d[slot].src_b = mln_pipe_pkg::OperandReady;
        end
        e2_d[slot].result  = exu_e1_result_i[slot];
        e2_d[slot].next_pc = exu_e1_next_pc_i[slot];
      end else begin
        e2_d[slot].operand_a = e2_operand_a[slot];
        e2_d[slot].operand_b = e2_operand_b[slot];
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

      // W
      w_d[slot] = w_q[slot];
      if (w_hold) begin
        w_d[slot] = w_q[slot];
      end else if (flush || !advance) begin
        w_d[slot].valid = 1'b0;
      end else begin
        w_d[slot] = e3_q[slot];
        if (mln_pipe_pkg::is_memory(e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid)) begin
          w_d[slot].result = lsu_rsp_i.data;
          w_d[slot].mem_exception = lsu_rsp_i.exception;
          w_d[slot].mem_write = lsu_rsp_i.mem_write;
          w_d[slot].mem_vaddr = lsu_rsp_i.vaddr;
          w_d[slot].mem_wdata = lsu_rsp_i.mem_wdata;
          w_d[slot].performed     = e3_q[slot].performed || lsu_irrevocable_i ||
              e3_q[slot].uop.lsu_op inside {mln_pkg::LsuAmo, mln_pkg::LsuLr, mln_pkg::LsuSc};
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
  `MLN_ASSERT(hold_with_empty_pipe, w_hold |-> !(|e1_valid_q) && !(|e2_valid_q) && !(|e3_valid_q),
              clk_i, rst_ni)
  `MLN_ASSERT(take_legal, issue_take_o != 2'b10, clk_i, rst_ni)
  `MLN_ASSERT(take_valid,
              (!issue_take_o[0] || issue_uop[0].valid) && (!issue_take_o[1] || issue_uop[1].valid),
              clk_i, rst_ni)
  `MLN_ASSERT(one_memory_op, !(mln_pipe_pkg::is_memory(
              issue_uop[0].unit, issue_uop[0].exception.valid) && mln_pipe_pkg::is_memory(
              issue_uop[1].unit, issue_uop[1].exception.valid) && take[1]), clk_i, rst_ni)
  `MLN_ASSERT(lsu_response_expected, lsu_rsp_i.valid |-> !lsu_stall_i, clk_i, rst_ni)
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
                issue_take_o[slot] && div_outstanding && !div_completing &&
                issue_uop[slot].rd_write |-> issue_uop[slot].rd != div_rd,
                clk_i, rst_ni)
  end
  `MLN_ASSERT(div_tag_matches,
              exu_div_rsp_valid_i && exu_div_rsp_ready_o |-> exu_div_tag_i == div_rd, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(take_known, issue_take_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(redirect_known, redirect_o.valid, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(lsu_req_known, lsu_req_o.valid, clk_i, rst_ni)

endmodule
