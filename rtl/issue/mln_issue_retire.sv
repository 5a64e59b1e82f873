// W stage retire, traps, interrupts and system operations

`include "mln_assert.svh"

// Retires the two W slots in order. The first exception or an interrupt turns
// into one trap request to mln_priv and flushes everything younger. CSR
// accesses and system ops are performed here, and every one that changes
// state the front end depends on ends in a refetch of the next instruction.
module mln_issue_retire (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::pc_t              boot_pc_i,
    input mln_pipe_pkg::pipe_entry_t w_i      [mln_pipe_pkg::NumSlots],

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

    // Interrupt gating by the LSU
    input logic lsu_irrevocable_i,
    input logic e3_performed_i,

    // Retire results
    output logic                     [mln_pipe_pkg::NumSlots-1:0] retire_o,
    output logic                     [mln_pipe_pkg::NumSlots-1:0] rd_write_o,
    output mln_pkg::xlen_t           [mln_pipe_pkg::NumSlots-1:0] rd_value_o,
    output logic                                                  store_commit_o,
    output logic                     [                       1:0] retire_count_o,
    output mln_pipe_pkg::trap_info_t                              trap_o,
    output logic                                                  trap_slot_o,
    output logic                                                  hold_o,

    // Flush and redirect
    output logic                flush_o,
    output mln_pkg::redirect_t  redirect_o,
    output logic                ic_flush_all_o,
    output logic                tlb_flush_valid_o,
    output mln_pkg::tlb_flush_t tlb_flush_o
);

  localparam int unsigned CsrUimmLsb = 15;
  localparam int unsigned CsrUimmWidth = 5;

  mln_pkg::priv_e priv;
  logic unused_csr_ctx;

  assign priv = csr_ctx_i.priv;
  assign unused_csr_ctx = ^{csr_ctx_i.data_priv, csr_ctx_i.satp, csr_ctx_i.sum, csr_ctx_i.mxr,
                            csr_ctx_i.fs, csr_ctx_i.policy, csr_ctx_i.debug_mode, csr_ctx_i.pmp};

  // Next PC to retire
  logic started_q;
  mln_pkg::pc_t next_pc_q;
  mln_pkg::pc_t next_pc_d;
  mln_pkg::pc_t next_retire_pc;

  assign next_retire_pc = started_q ? next_pc_q : boot_pc_i;

  // Slot classes
  logic w0_csr;
  logic w0_sys;
  logic w0_memory;
  logic w0_mret;
  logic w0_sret;
  logic w0_wfi;
  logic w0_fence_i;
  logic w0_sfence;
  logic w0_csr_write;

  assign w0_csr = w_i[0].valid && !w_i[0].uop.exception.valid && w_i[0].uop.unit == mln_pkg::UnitCsr;
  assign w0_sys = w_i[0].valid && !w_i[0].uop.exception.valid &&
      w_i[0].uop.unit == mln_pkg::UnitSys;
  assign w0_memory = w_i[0].valid && mln_pipe_pkg::is_memory(
      w_i[0].uop.unit, w_i[0].uop.exception.valid
  );
  assign w0_mret = w0_sys && w_i[0].uop.sys_op == mln_pkg::SysMret;
  assign w0_sret = w0_sys && w_i[0].uop.sys_op == mln_pkg::SysSret;
  assign w0_wfi = w0_sys && w_i[0].uop.sys_op == mln_pkg::SysWfi;
  assign w0_fence_i = w0_memory && w_i[0].uop.lsu_op == mln_pkg::LsuFenceI;
  assign w0_sfence = w0_memory && w_i[0].uop.lsu_op == mln_pkg::LsuSfenceVma;
  assign w0_csr_write = w_i[0].uop.csr_op == mln_pkg::CsrWrite ||
      w_i[0].uop.insn[CsrUimmLsb+:CsrUimmWidth] != '0;

  // Interrupt
  // Nothing that already performed an irrevocable access is cancelled, and a
  // wfi retires first so that the trap returns behind it.
  logic w_performed;
  logic take_irq;

  assign w_performed = (w_i[0].valid && w_i[0].performed) || (w_i[1].valid && w_i[1].performed);
  assign take_irq = irq_pending_i && (w_i[0].valid ? !w_performed && !w0_wfi :
                                                 !lsu_irrevocable_i && !e3_performed_i);

  // CSR access
  always_comb begin
    csr_req_o = '0;
    csr_req_o.valid = w0_csr && !take_irq;
    csr_req_o.op = w_i[0].uop.csr_op;
    csr_req_o.addr = w_i[0].uop.csr_addr;
    csr_req_o.wdata = w_i[0].uop.csr_imm ?
        mln_pkg::xlen_t'(w_i[0].uop.insn[CsrUimmLsb+:CsrUimmWidth]) : w_i[0].operand_a;
    csr_req_o.read = w_i[0].uop.csr_op != mln_pkg::CsrWrite || w_i[0].uop.rd_write;
    csr_req_o.write = w0_csr_write;
  end

  // Exceptions
  mln_pkg::exception_t exception[mln_pipe_pkg::NumSlots];

  for (genvar slot = 0; slot < mln_pipe_pkg::NumSlots; slot++) begin : gen_exception
    logic illegal;

    always_comb begin
      illegal = 1'b0;
      if (w_i[slot].uop.unit == mln_pkg::UnitSys) begin
        unique case (w_i[slot].uop.sys_op)
          mln_pkg::SysMret: illegal = priv != mln_pkg::PrivM;
          mln_pkg::SysSret:
          illegal = priv == mln_pkg::PrivU || (priv == mln_pkg::PrivS && csr_ctx_i.tsr);
          mln_pkg::SysWfi:
          illegal = priv == mln_pkg::PrivU || (priv != mln_pkg::PrivM && csr_ctx_i.tw);
          default: illegal = 1'b0;
        endcase
      end else if (w_i[slot].uop.unit == mln_pkg::UnitLsu &&
                   w_i[slot].uop.lsu_op == mln_pkg::LsuSfenceVma) begin
        illegal = priv == mln_pkg::PrivU || (priv == mln_pkg::PrivS && csr_ctx_i.tvm);
      end else if (w_i[slot].uop.unit == mln_pkg::UnitCsr) begin
        illegal = (slot == 0) && csr_illegal_i;
      end

      exception[slot] = '0;
      if (w_i[slot].uop.exception.valid) begin
        exception[slot] = w_i[slot].uop.exception;
      end else if (w_i[slot].uop.unit == mln_pkg::UnitLsu && w_i[slot].mem_exception.valid) begin
        exception[slot] = w_i[slot].mem_exception;
      end else if (illegal) begin
        exception[slot].valid = 1'b1;
        exception[slot].cause = mln_pkg::ExcIllegalInstr;
        exception[slot].tval  = mln_pkg::xlen_t'(w_i[slot].uop.insn);
      end else if (w_i[slot].uop.unit == mln_pkg::UnitSys &&
                   w_i[slot].uop.sys_op == mln_pkg::SysEcall) begin
        exception[slot].valid = 1'b1;
        exception[slot].cause = mln_pkg::exc_cause_e'(5'(mln_pkg::ExcEcallU) + 5'(priv));
      end else if (w_i[slot].uop.unit == mln_pkg::UnitSys &&
                   w_i[slot].uop.sys_op == mln_pkg::SysEbreak) begin
        exception[slot].valid = 1'b1;
        exception[slot].cause = mln_pkg::ExcBreakpoint;
        exception[slot].tval  = w_i[slot].uop.pc;
      end
    end
  end

  // Retire decision
  logic trap0;
  logic trap1;
  logic wfi_wait;
  logic refetch;
  logic xret;

  assign wfi_wait = w0_wfi && !exception[0].valid && !wfi_wake_i;
  assign trap0 = w_i[0].valid && !take_irq && exception[0].valid;
  assign retire_o[0] = w_i[0].valid && !take_irq && !exception[0].valid && !wfi_wait;
  assign trap1 = w_i[1].valid && retire_o[0] && exception[1].valid;
  assign retire_o[1] = w_i[1].valid && retire_o[0] && !exception[1].valid;
  assign hold_o = w_i[0].valid && !take_irq && wfi_wait;

  assign xret = retire_o[0] && (w0_mret || w0_sret);
  assign refetch = retire_o[0] && ((w0_csr && w0_csr_write) || w0_wfi || w0_fence_i || w0_sfence);
  assign flush_o = take_irq || trap0 || trap1 || xret || refetch;

  assign mret_o = retire_o[0] && w0_mret;
  assign sret_o = retire_o[0] && w0_sret;
  assign ic_flush_all_o = retire_o[0] && w0_fence_i;

  // Register writes, except divides
  for (genvar slot = 0; slot < mln_pipe_pkg::NumSlots; slot++) begin : gen_write
    assign rd_write_o[slot] = retire_o[slot] && w_i[slot].uop.rd_write &&
        w_i[slot].uop.rd != '0 && w_i[slot].uop.unit != mln_pkg::UnitDiv;
  end

  assign rd_value_o[0] = w0_csr ? csr_rdata_i : w_i[0].result;
  assign rd_value_o[1] = w_i[1].result;

  // Stores, SC and AMOs that wrote the store queue
  assign store_commit_o = (retire_o[0] && mln_pipe_pkg::is_memory(
      w_i[0].uop.unit, w_i[0].uop.exception.valid
  ) && w_i[0].mem_write) || (retire_o[1] && mln_pipe_pkg::is_memory(
      w_i[1].uop.unit, w_i[1].uop.exception.valid
  ) && w_i[1].mem_write);
  assign retire_count_o = {1'b0, retire_o[0]} + {1'b0, retire_o[1]};

  // TLB flush
  always_comb begin
    tlb_flush_valid_o = 1'b0;
    tlb_flush_o       = '0;
    if (retire_o[0] && w0_sfence) begin
      tlb_flush_valid_o         = 1'b1;
      tlb_flush_o.all_addresses = w_i[0].uop.rs1 == '0;
      tlb_flush_o.all_asids     = w_i[0].uop.rs2 == '0;
      tlb_flush_o.vpn           = w_i[0].operand_a[mln_pkg::PageOffsetWidth+:mln_pkg::VpnWidth];
      tlb_flush_o.asid          = w_i[0].operand_b[mln_pkg::AsidWidth-1:0];
    end else if (retire_o[0] && w0_csr && w0_csr_write && csr_tlb_flush_i) begin
      tlb_flush_valid_o         = 1'b1;
      tlb_flush_o.all_addresses = 1'b1;
      tlb_flush_o.all_asids     = 1'b1;
    end
  end

  // Trap request
  always_comb begin
    trap_o      = '0;
    trap_slot_o = 1'b0;
    if (take_irq) begin
      trap_o.valid        = 1'b1;
      trap_o.is_interrupt = 1'b1;
      trap_o.cause        = irq_cause_i;
      trap_o.epc          = next_retire_pc;
    end else if (trap0) begin
      trap_o.valid = 1'b1;
      trap_o.cause = exception[0].cause;
      trap_o.tval  = exception[0].tval;
      trap_o.epc   = w_i[0].uop.pc;
    end else if (trap1) begin
      trap_o.valid = 1'b1;
      trap_o.cause = exception[1].cause;
      trap_o.tval  = exception[1].tval;
      trap_o.epc   = w_i[1].uop.pc;
      trap_slot_o  = 1'b1;
    end
  end

  assign trap_req_o = '{
          valid: trap_o.valid,
          is_interrupt: trap_o.is_interrupt,
          cause: trap_o.cause,
          tval: trap_o.tval,
          epc: trap_o.epc
      };

  // Redirect
  always_comb begin
    redirect_o = '0;
    if (trap_o.valid) begin
      redirect_o = '{valid: 1'b1, pc: trap_pc_i, cause: mln_pkg::RedirectTrap, default: '0};
    end else if (xret) begin
      redirect_o = '{valid: 1'b1, pc: xret_pc_i, cause: mln_pkg::RedirectReturn, default: '0};
    end else if (refetch) begin
      redirect_o = '{valid: 1'b1, pc: w_i[0].next_pc, cause: mln_pkg::RedirectRefetch, default: '0};
    end
  end

  always_comb begin
    next_pc_d = next_retire_pc;
    if (trap_o.valid) begin
      next_pc_d = trap_pc_i;
    end else if (retire_o[1]) begin
      next_pc_d = w_i[1].next_pc;
    end else if (xret) begin
      next_pc_d = xret_pc_i;
    end else if (retire_o[0]) begin
      next_pc_d = w_i[0].next_pc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      next_pc_q <= '0;
    end else begin
      started_q <= 1'b1;
      next_pc_q <= next_pc_d;
    end
  end

  `MLN_ASSERT(slot1_behind_slot0, w_i[1].valid |-> w_i[0].valid, clk_i, rst_ni)
  `MLN_ASSERT(retire_in_program_order, w_i[0].valid |-> w_i[0].uop.pc == next_retire_pc, clk_i,
              rst_ni)
  `MLN_ASSERT(serializing_in_slot0, w_i[1].valid |-> !mln_pipe_pkg::is_serializing(
                                    w_i[1].uop.exec_class, w_i[1].uop.exception.valid), clk_i,
              rst_ni)
  `MLN_ASSERT(one_trap, !(trap0 && trap1), clk_i, rst_ni)
  `MLN_ASSERT(hold_alone, hold_o |-> !w_i[1].valid, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(flush_known, flush_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(trap_known, trap_req_o.valid, clk_i, rst_ni)

endmodule
