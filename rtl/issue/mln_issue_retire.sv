// W stage retire, defer, traps, interrupts and system operations

`include "mln_assert.svh"

// Works through the two W slots in program order. Without speculation an
// instruction retires or traps, and the first exception or an interrupt turns
// into one trap request to mln_priv. With speculation an ahead-thread
// instruction that read an NA operand, or a load still waiting for its miss,
// defers into the DQ instead, and a replayed instruction merges its result.
// Every decision here is made from the W registers, the parked-load state of
// the LSU and the speculation control flops.
module mln_issue_retire (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::pc_t              boot_pc_i,
    input mln_pipe_pkg::pipe_entry_t w_i      [mln_pipe_pkg::NumSlots],

    // Cycle after a registered flush, and the W slots it killed
    input logic                                shadow_i,
    input logic [mln_pipe_pkg::NumSlots-1:0]   dead_i,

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
    input  logic                     irq_pending_i,
    input  logic               [4:0] irq_cause_i,
    input  logic                     wfi_wake_i,

    // Interrupt gating
    input logic lsu_irrevocable_i,
    input logic ptw_swap_i,
    input logic e3_performed_i,

    // Parked load and older divides
    input  mln_pkg::lsu_park_t park_i,
    output logic               park_release_o,
    input  logic               div_older_pending_i,

    // Speculation control
    input  mln_pkg::spec_ctl_t                 spec_ctl_i,
    input  logic                               spec_allowed_i,
    input  logic                               cpf_free_i,
    input  logic                         [1:0] dq_room_i,
    input  logic                               dq_half_i,
    input  logic                               dq_three_quarter_i,
    input  logic                               replay_valid_i,
    input  mln_pkg::epoch_t                    new_epoch_i,
    input  mln_pkg::na_tag_t             [1:0] append_tag_i,
    input  logic                               fail_external_i,
    input  logic                               fail_i,
    input  mln_pkg::pc_t                       restart_pc_i,
    input  mln_pkg::seq_t                      restart_seq_i,
    output logic                               take_arf_o,
    output logic                               take_cpf_o,
    output logic                         [1:0] take_include_o,
    output mln_spec_pkg::epoch_start_t         start_o,
    output logic                         [1:0] append_valid_o,
    output logic                         [1:0] append_new_o,
    output mln_pkg::dq_entry_t           [1:0] append_entry_o,
    output logic                               scout_o,
    output logic                         [1:0] ahead_retire_o,
    output logic                         [1:0] behind_retire_o,
    output mln_spec_pkg::branch_fail_t         branch_fail_o,
    output logic                               replay_remiss_o,
    output logic                               replay_fault_o,
    output mln_pkg::seq_t                      replay_fault_seq_o,
    output logic                               squash_o,
    output mln_pkg::sq_retire_t                sq_retire_o,

    // Register writes: ahead thread into the WRF, replays as merges
    output logic                     [mln_pipe_pkg::NumSlots-1:0] rd_write_o,
    output mln_pkg::xlen_t           [mln_pipe_pkg::NumSlots-1:0] rd_value_o,
    output logic                     [mln_pipe_pkg::NumSlots-1:0] rd_na_o,
    output mln_pkg::na_tag_t         [mln_pipe_pkg::NumSlots-1:0] rd_tag_o,
    output logic                     [mln_pipe_pkg::NumSlots-1:0] merge_o,

    // Retire results
    output logic                     [mln_pipe_pkg::NumSlots-1:0] retire_o,
    output logic                     [mln_pipe_pkg::NumSlots-1:0] record_o,
    output logic                     [mln_pipe_pkg::NumSlots-1:0] record_speculative_o,
    output mln_pkg::epoch_t          [mln_pipe_pkg::NumSlots-1:0] record_epoch_o,
    output mln_pkg::seq_t                                         trap_seq_o,
    output logic                     [                       1:0] retire_count_o,
    output mln_pipe_pkg::trap_info_t                              trap_o,
    output logic                                                  trap_slot_o,

    // W stage control: hold, keep a waiting slot, finish a parked load
    output logic                                hold_o,
    output logic [mln_pipe_pkg::NumSlots-1:0]   keep_o,
    output logic [mln_pipe_pkg::NumSlots-1:0]   park_done_o,

    // Flush and redirect
    output logic                flush_o,
    output mln_pkg::seq_t       flush_seq_o,
    output mln_pkg::redirect_t  redirect_o,
    output logic                ic_flush_all_o,
    output logic                tlb_flush_valid_o,
    output mln_pkg::tlb_flush_t tlb_flush_o
);

  import mln_pkg::*;

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;
  localparam int unsigned CsrUimmLsb = 15;
  localparam int unsigned CsrUimmWidth = 5;

  priv_e priv;
  logic debug_mode;
  logic unused_csr_ctx;

  assign priv = csr_ctx_i.priv;
  assign debug_mode = csr_ctx_i.debug_mode;
  assign unused_csr_ctx = ^{csr_ctx_i.data_priv, csr_ctx_i.satp, csr_ctx_i.sum, csr_ctx_i.mxr,
                            csr_ctx_i.fs, csr_ctx_i.policy, csr_ctx_i.single_issue, csr_ctx_i.pmp};

  // Mode
  logic speculative;
  logic scout;
  logic sync_now;

  assign speculative = spec_ctl_i.mode != ModeNonSpeculative;
  assign scout = spec_ctl_i.mode == ModeScout;
  // Thread sync in this cycle, decided by speculation control from its flops
  assign sync_now = spec_ctl_i.commit && spec_ctl_i.commit_epoch == spec_ctl_i.current_epoch;

  // Slot classes
  logic w0_csr;
  logic w0_sys;
  logic w0_memory;
  logic w0_mret;
  logic w0_sret;
  logic w0_wfi;
  logic w0_dret;
  logic w0_fence_i;
  logic w0_sfence;
  logic w0_csr_write;

  assign w0_csr = w_i[0].valid && !w_i[0].uop.exception.valid && w_i[0].uop.unit == UnitCsr;
  assign w0_sys = w_i[0].valid && !w_i[0].uop.exception.valid && w_i[0].uop.unit == UnitSys;
  assign w0_memory = w_i[0].valid && mln_pipe_pkg::is_memory(
      w_i[0].uop.unit, w_i[0].uop.exception.valid
  );
  assign w0_mret = w0_sys && w_i[0].uop.sys_op == SysMret;
  assign w0_sret = w0_sys && w_i[0].uop.sys_op == SysSret;
  assign w0_wfi = w0_sys && w_i[0].uop.sys_op == SysWfi;
  assign w0_dret = w0_sys && w_i[0].uop.sys_op == SysDret;
  assign w0_fence_i = w0_memory && w_i[0].uop.lsu_op == LsuFenceI;
  assign w0_sfence = w0_memory && w_i[0].uop.lsu_op == LsuSfenceVma;
  assign w0_csr_write = w_i[0].uop.csr_op == CsrWrite ||
      w_i[0].uop.insn[CsrUimmLsb+:CsrUimmWidth] != '0;

  logic [NumSlots-1:0] valid;
  logic [NumSlots-1:0] behind;
  logic [NumSlots-1:0] memory;
  logic [NumSlots-1:0] parked;
  logic [NumSlots-1:0] mshr_held;
  logic [NumSlots-1:0] na_read;
  logic [NumSlots-1:0] is_store;
  logic [NumSlots-1:0] is_branch;
  mshr_index_t mshr_index[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_class
    assign valid[slot] = w_i[slot].valid;
    assign behind[slot] = w_i[slot].behind;
    assign memory[slot] = mln_pipe_pkg::is_memory(w_i[slot].uop.unit, w_i[slot].uop.exception.valid);
    // A load with an NA base, or a scout load, reports deferred but never parks
    assign parked[slot] = memory[slot] && w_i[slot].deferred && !w_i[slot].na_a &&
        !w_i[slot].poisoned && !w_i[slot].mem_exception.valid && !(scout && !behind[slot]);
    assign mshr_held[slot] = w_i[slot].mshr_wait || park_i.mshr_held;
    assign mshr_index[slot] = w_i[slot].mshr_wait ? w_i[slot].mshr_index : park_i.mshr_index;
    assign na_read[slot] = w_i[slot].na_a || w_i[slot].na_b || w_i[slot].na_c;
    assign is_store[slot] = memory[slot] && w_i[slot].uop.lsu_op == LsuStore;
    assign is_branch[slot] = w_i[slot].uop.unit == UnitBranch &&
        (w_i[slot].uop.branch_op != BrJal);
  end

  // Interrupt, without speculation only. Nothing that already performed an
  // irrevocable access is cancelled, and a wfi retires first so that the trap
  // returns behind it.
  logic w_performed;
  logic any_valid;
  logic first_slot;
  logic take_irq;

  assign any_valid = |valid;
  assign first_slot = !valid[0];
  assign w_performed = (valid[0] && w_i[0].performed) || (valid[1] && w_i[1].performed);
  assign take_irq = irq_pending_i && !speculative && !shadow_i &&
      (any_valid ? !w_performed && !(valid[0] && w0_wfi) && !behind[first_slot] :
                   !lsu_irrevocable_i && !ptw_swap_i && !e3_performed_i);

  // CSR access
  always_comb begin
    csr_req_o = '0;
    csr_req_o.valid = w0_csr && !take_irq;
    csr_req_o.op = w_i[0].uop.csr_op;
    csr_req_o.addr = w_i[0].uop.csr_addr;
    csr_req_o.wdata = w_i[0].uop.csr_imm ?
        xlen_t'(w_i[0].uop.insn[CsrUimmLsb+:CsrUimmWidth]) : w_i[0].operand_a;
    csr_req_o.read = w_i[0].uop.csr_op != CsrWrite || w_i[0].uop.rd_write;
    csr_req_o.write = w0_csr_write;
  end

  // Exceptions
  exception_t exception[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_exception
    logic illegal;

    always_comb begin
      illegal = 1'b0;
      if (w_i[slot].uop.unit == UnitSys) begin
        unique case (w_i[slot].uop.sys_op)
          // xRET is illegal in debug mode, so the debug module's code can
          // never change the privilege or mstatus with it
          SysMret: illegal = priv != PrivM || debug_mode;
          SysSret: illegal = priv == PrivU || (priv == PrivS && csr_ctx_i.tsr) || debug_mode;
          SysWfi:  illegal = priv == PrivU || (priv != PrivM && csr_ctx_i.tw);
          SysDret: illegal = !csr_ctx_i.debug_mode;
          default: illegal = 1'b0;
        endcase
      end else if (w_i[slot].uop.unit == UnitLsu && w_i[slot].uop.lsu_op == LsuSfenceVma) begin
        illegal = priv == PrivU || (priv == PrivS && csr_ctx_i.tvm);
      end else if (w_i[slot].uop.unit == UnitCsr) begin
        illegal = (slot == 0) && csr_illegal_i;
      end

      exception[slot] = '0;
      if (w_i[slot].uop.exception.valid) begin
        exception[slot] = w_i[slot].uop.exception;
      end else if (w_i[slot].uop.unit == UnitLsu && w_i[slot].mem_exception.valid) begin
        exception[slot] = w_i[slot].mem_exception;
      end else if (illegal) begin
        exception[slot].valid = 1'b1;
        exception[slot].cause = ExcIllegalInstr;
        exception[slot].tval  = xlen_t'(w_i[slot].uop.insn);
      end else if (w_i[slot].uop.unit == UnitSys && w_i[slot].uop.sys_op == SysEcall) begin
        exception[slot].valid = 1'b1;
        exception[slot].cause = exc_cause_e'(5'(ExcEcallU) + 5'(priv));
      end else if (w_i[slot].uop.unit == UnitSys && w_i[slot].uop.sys_op == SysEbreak) begin
        exception[slot].valid = 1'b1;
        exception[slot].cause = ExcBreakpoint;
        exception[slot].tval  = w_i[slot].uop.pc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-slot decision, oldest first
  // ---------------------------------------------------------------------------

  logic wfi_wait;

  assign wfi_wait = w0_wfi && !exception[0].valid && !wfi_wake_i;

  logic [NumSlots-1:0] act_retire;
  logic [NumSlots-1:0] act_defer;
  logic [NumSlots-1:0] act_drop;
  logic [NumSlots-1:0] act_trap;
  logic [NumSlots-1:0] act_wait;
  logic [NumSlots-1:0] act_squash;
  logic [NumSlots-1:0] slot_speculative;
  logic [NumSlots-1:0] slot_new_epoch;
  logic [NumSlots-1:0] slot_silent;
  logic take_arf;
  logic take_cpf;
  logic take_slot;
  logic take_after;
  logic scout_now;
  logic branch_fail;
  logic branch_fail_slot;
  logic fault_fail;

  always_comb begin
    logic stopped;
    logic spec_here;
    logic new_here;
    logic scout_here;
    logic appended_current;
    logic poisoned_here;

    act_retire = '0;
    act_defer = '0;
    act_drop = '0;
    act_trap = '0;
    act_wait = '0;
    act_squash = '0;
    slot_speculative = '0;
    slot_new_epoch = '0;
    slot_silent = '0;
    take_arf = 1'b0;
    take_cpf = 1'b0;
    take_slot = 1'b0;
    take_after = 1'b0;
    scout_now = 1'b0;
    branch_fail = 1'b0;
    branch_fail_slot = 1'b0;
    fault_fail = 1'b0;
    appended_current = '0;

    stopped = take_irq;
    spec_here = speculative;
    new_here = 1'b0;
    scout_here = scout;

    // The second checkpoint at three-quarters full goes in front of the pair
    if (!stopped && !fail_external_i && cpf_free_i && dq_three_quarter_i && any_valid &&
        !behind[first_slot] && !div_older_pending_i) begin
      take_cpf = 1'b1;
      take_slot = first_slot;
      new_here = 1'b1;
      stopped = 1'b1;
    end

    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      poisoned_here = w_i[slot].poisoned || (memory[slot] && exception[slot].valid);
      if (valid[slot] && !stopped && (behind[slot] || !fail_external_i)) begin
        if (behind[slot]) begin
          // Replay: a load that missed again waits for its fill, a fault
          // fails every epoch, and a mispredicted branch retires and then
          // fails.
          slot_speculative[slot] = 1'b1;
          if (parked[slot]) begin
            act_wait[slot] = 1'b1;
            stopped = 1'b1;
          end else if (w_i[slot].poisoned || exception[slot].valid) begin
            fault_fail = 1'b1;
            stopped = 1'b1;
          end else begin
            act_retire[slot] = 1'b1;
            if (w_i[slot].mispredicted) begin
              branch_fail = 1'b1;
              branch_fail_slot = 1'(slot);
              stopped = 1'b1;
            end
          end
        end else if (!spec_here) begin
          // Without speculation. An access the LSU refused while the core
          // was speculative (poisoned, or a store that found the store queue
          // full) is fetched again now that it is not.
          if (w_i[slot].poisoned || (is_store[slot] && w_i[slot].sq_full)) begin
            act_squash[slot] = 1'b1;
            stopped = 1'b1;
          end else if (parked[slot] && park_i.done) begin
            act_wait[slot] = 1'b1;
            stopped = 1'b1;
          end else if (parked[slot]) begin
            if (spec_allowed_i && mshr_held[slot] && !div_older_pending_i) begin
              take_arf = 1'b1;
              take_slot = 1'(slot);
              spec_here = 1'b1;
              new_here = 1'b1;
              slot_speculative[slot] = 1'b1;
              slot_new_epoch[slot] = 1'b1;
              act_defer[slot] = 1'b1;
            end else begin
              act_wait[slot] = 1'b1;
              stopped = 1'b1;
            end
          end else if (exception[slot].valid) begin
            act_trap[slot] = 1'b1;
            stopped = 1'b1;
          end else if (slot == 0 && wfi_wait) begin
            act_wait[slot] = 1'b1;
            stopped = 1'b1;
          end else begin
            act_retire[slot] = 1'b1;
          end
        end else begin
          // Ahead thread with speculation
          slot_speculative[slot] = 1'b1;
          slot_new_epoch[slot] = new_here;
          slot_silent[slot] = scout_here;
          if (scout_here && (na_read[slot] || w_i[slot].deferred || poisoned_here)) begin
            act_drop[slot] = 1'b1;
          end else if (parked[slot] && park_i.done) begin
            act_wait[slot] = 1'b1;
            stopped = 1'b1;
          end else if (parked[slot] && !mshr_held[slot]) begin
            // Every deferred miss must already be on the bus, so the load
            // waits for an MSHR, unless replay can start first
            if (replay_valid_i) begin
              act_squash[slot] = 1'b1;
            end else begin
              act_wait[slot] = 1'b1;
            end
            stopped = 1'b1;
          end else if (sync_now && ((is_store[slot] && w_i[slot].sq_full) || na_read[slot] ||
                                    parked[slot] || poisoned_here)) begin
            // The epoch closes this cycle, so the slot is fetched again and
            // runs without speculation. Waiting here instead would put W into
            // the hold of the pipeline in the same cycle.
            act_squash[slot] = 1'b1;
            stopped = 1'b1;
          end else if (is_store[slot] && w_i[slot].sq_full) begin
            // A store without a store-queue entry can never replay, so the
            // thread turns into a scout even when the store would defer
            scout_now = 1'b1;
            scout_here = 1'b1;
            slot_silent[slot] = 1'b1;
            act_drop[slot] = 1'b1;
          end else if (na_read[slot] || parked[slot] || poisoned_here) begin
            if (scout_here) begin
              act_drop[slot] = 1'b1;
            end else if (!new_here && !dq_room_i[appended_current]) begin
              scout_now = 1'b1;
              scout_here = 1'b1;
              slot_silent[slot] = 1'b1;
              act_drop[slot] = 1'b1;
            end else begin
              act_defer[slot] = 1'b1;
              if (!new_here) begin
                appended_current = 1'b1;
              end
              // The free checkpoint goes just after a deferred branch of low
              // confidence, or any deferred branch once the DQ is half full
              if (is_branch[slot] && cpf_free_i && !take_cpf && !take_arf &&
                  !div_older_pending_i &&
                  (w_i[slot].uop.pred.low_confidence || dq_half_i)) begin
                take_cpf = 1'b1;
                take_slot = 1'(slot);
                take_after = 1'b1;
                new_here = 1'b1;
                stopped = 1'b1;
              end
            end
          end else begin
            act_retire[slot] = 1'b1;
          end
        end
      end
    end
  end

  // Retire decision
  logic trap0;
  logic trap1;
  logic refetch;
  logic xret;
  logic squash;
  logic squash_slot;

  assign trap0 = act_trap[0];
  assign trap1 = act_trap[1];
  assign retire_o = act_retire;
  assign squash = |act_squash;
  assign squash_slot = !act_squash[0];

  assign xret = act_retire[0] && (w0_mret || w0_sret || w0_dret);
  assign refetch = act_retire[0] && ((w0_csr && w0_csr_write) || w0_wfi || w0_fence_i || w0_sfence);
  // Everything younger than a second checkpoint is fetched again, because
  // the memory ops in flight were sent with the older epoch's number and would
  // mark their lines for it
  logic cpf_refetch;

  assign cpf_refetch = take_cpf;
  assign flush_o = take_irq || trap0 || trap1 || xret || refetch || squash || cpf_refetch;

  assign mret_o = act_retire[0] && w0_mret;
  assign sret_o = act_retire[0] && w0_sret;
  assign dret_o = act_retire[0] && w0_dret;

  // Leaving debug mode drops every line of the debug module's range, so
  // stale program-buffer words never survive to the next halt
  assign ic_flush_all_o = act_retire[0] && (w0_fence_i || w0_dret);

  // W control: a waiting slot and everything behind it stay, an older one
  // that finished leaves
  assign hold_o = |act_wait;
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_keep
    assign keep_o[slot] = valid[slot] && !(act_retire[slot] || act_defer[slot] || act_drop[slot]);
    assign park_done_o[slot] = act_wait[slot] && parked[slot] && park_i.done;
  end

  // Parked load leaves W: deferred, flushed, or done, in which case W has
  // taken its data and retires it in the next cycle
  logic [NumSlots-1:0] parked_leaves;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_park_release
    assign parked_leaves[slot] = valid[slot] && parked[slot] &&
        (!act_wait[slot] || park_done_o[slot]);
  end

  assign park_release_o = |parked_leaves;

  // Register writes. A deferred jalr writes its link at once; every other
  // deferred or dropped instruction marks its destination NA.
  logic [NumSlots-1:0] writes_rd;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_write
    logic link_now;

    // A divide writes its value later through the completion port, but marks
    // its destination NA at once when it defers
    assign writes_rd[slot] = w_i[slot].uop.rd_write && (w_i[slot].uop.rd != '0 || w_i[slot].uop.rd_fp);
    assign link_now = act_defer[slot] && w_i[slot].uop.unit == UnitBranch && !parked[slot];
    assign rd_write_o[slot] = writes_rd[slot] && !behind[slot] &&
        ((act_retire[slot] && w_i[slot].uop.unit != UnitDiv) || act_defer[slot] ||
         act_drop[slot]);
    assign rd_na_o[slot] = (act_defer[slot] || act_drop[slot]) && !link_now;
    assign rd_tag_o[slot] = append_tag_i[slot];
    assign merge_o[slot] = writes_rd[slot] && behind[slot] && act_retire[slot] &&
        w_i[slot].uop.unit != UnitDiv;
  end

  assign rd_value_o[0] = w0_csr ? csr_rdata_i : w_i[0].result;
  assign rd_value_o[1] = w_i[1].result;

  // Checkpoints
  logic [NumSlots-1:0] older_than_take;

  assign older_than_take[0] = take_slot || take_after;
  assign older_than_take[1] = take_slot && take_after;

  assign take_arf_o = take_arf;
  assign take_cpf_o = take_cpf;
  assign take_include_o = older_than_take;

  // Sums of each slot. They are formed ahead of the slot selects, which
  // come from the W decision and arrive late.
  pc_t slot_fallthrough[NumSlots];
  pc_t slot_predicted[NumSlots];
  seq_t slot_seq_after[NumSlots];
  logic [NumSlots-1:0] slot_taken;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_sums
    assign slot_fallthrough[slot] = mln_pipe_pkg::fallthrough(w_i[slot].uop.pc,
                                                              w_i[slot].uop.compressed);
    assign slot_predicted[slot] = w_i[slot].uop.pred.taken ? w_i[slot].uop.pred.target :
        slot_fallthrough[slot];
    assign slot_seq_after[slot] = w_i[slot].seq + seq_t'(1);
    assign slot_taken[slot] = w_i[slot].next_pc != slot_fallthrough[slot];
  end

  // Where the new epoch starts: at the slot, or just after a branch
  pc_t take_pc;
  seq_t take_seq;
  logic take_conditional;
  logic take_predicted_taken;
  ghist_t take_history;
  logic [RasPointerWidth-1:0] take_ras_pointer;

  assign take_pc = w_i[take_slot].uop.pc;
  assign take_seq = w_i[take_slot].seq;
  assign take_conditional = !(w_i[take_slot].uop.branch_op inside {BrJal, BrJalr});
  assign take_predicted_taken = w_i[take_slot].uop.pred.taken;
  assign take_history = w_i[take_slot].uop.pred.history;
  assign take_ras_pointer = w_i[take_slot].uop.pred.ras_pointer;

  always_comb begin
    start_o = '0;
    start_o.ras_pointer = take_ras_pointer;
    if (take_after) begin
      start_o.pc = slot_predicted[take_slot];
      start_o.seq = slot_seq_after[take_slot];
      start_o.history = take_conditional ?
          {take_history[GhistWidth-2:0], take_predicted_taken} : take_history;
      start_o.after_branch = 1'b1;
      start_o.branch_seq = take_seq;
    end else begin
      start_o.pc = take_pc;
      start_o.seq = take_seq;
      start_o.history = take_history;
    end
  end

  // Deferred-queue entries
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_append
    always_comb begin
      append_entry_o[slot] = '0;
      append_entry_o[slot].uop = w_i[slot].uop;
      append_entry_o[slot].rs1_value = w_i[slot].operand_a;
      append_entry_o[slot].rs2_value = w_i[slot].operand_b;
      append_entry_o[slot].rs1_na = w_i[slot].na_a;
      append_entry_o[slot].rs2_na = w_i[slot].na_b;
      append_entry_o[slot].rs3_value = w_i[slot].operand_c;
      append_entry_o[slot].rs3_na = w_i[slot].na_c;
      append_entry_o[slot].sq_index = w_i[slot].sq_index;
      append_entry_o[slot].sq_age = w_i[slot].sq_age;
      append_entry_o[slot].poisoned = w_i[slot].poisoned || (memory[slot] && exception[slot].valid);
      append_entry_o[slot].poison_cause = exception[slot].cause;
      append_entry_o[slot].seq = w_i[slot].seq;
      append_entry_o[slot].mshr_wait = parked[slot] && mshr_held[slot];
      append_entry_o[slot].mshr_index = mshr_index[slot];
    end
  end

  // A slot with a lone defer is packed by speculation control
  assign append_valid_o = act_defer;
  assign append_new_o = slot_new_epoch;
  assign scout_o = scout_now;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_count
    assign ahead_retire_o[slot] = act_retire[slot] && !behind[slot] && slot_speculative[slot];
    assign behind_retire_o[slot] = act_retire[slot] && behind[slot];
  end

  // Replayed branch fail
  pc_t fail_next_pc;
  logic fail_taken;
  logic fail_conditional;
  ghist_t fail_history;

  assign fail_next_pc = w_i[branch_fail_slot].next_pc;
  assign fail_conditional = !(w_i[branch_fail_slot].uop.branch_op inside {BrJal, BrJalr});
  assign fail_taken = slot_taken[branch_fail_slot];
  assign fail_history = w_i[branch_fail_slot].uop.pred.history;

  always_comb begin
    branch_fail_o = '0;
    branch_fail_o.valid = branch_fail;
    branch_fail_o.seq = w_i[branch_fail_slot].seq;
    branch_fail_o.target = fail_next_pc;
    branch_fail_o.history = fail_conditional ?
        {fail_history[GhistWidth-2:0], fail_taken} : fail_history;
    branch_fail_o.ras_pointer = w_i[branch_fail_slot].uop.pred.ras_pointer;
  end

  assign replay_remiss_o = valid[first_slot] && behind[first_slot] && parked[first_slot];
  assign replay_fault_o = fault_fail;
  assign replay_fault_seq_o = w_i[!(valid[0] && behind[0])].seq;
  assign squash_o = squash || cpf_refetch;

  // Records
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_record
    assign record_o[slot] = act_retire[slot] && !slot_silent[slot];
    assign record_speculative_o[slot] = slot_speculative[slot];
    assign record_epoch_o[slot] = behind[slot] ? spec_ctl_i.oldest_epoch :
        !slot_speculative[slot] ? epoch_t'(0) :
        slot_new_epoch[slot] ? new_epoch_i : spec_ctl_i.current_epoch;
  end

  // Stores at W are committed at once, or tagged with their epoch
  logic store_slot;
  logic [NumSlots-1:0] store_leaves;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_store
    assign store_leaves[slot] = valid[slot] && !behind[slot] && is_store[slot] &&
        (act_retire[slot] || act_defer[slot]) && !slot_silent[slot] && !w_i[slot].poisoned &&
        !exception[slot].valid && !w_i[slot].sq_full;
  end

  assign store_slot = !store_leaves[0];

  always_comb begin
    sq_retire_o = '0;
    sq_retire_o.valid = |store_leaves;
    sq_retire_o.speculative = slot_speculative[store_slot];
    sq_retire_o.epoch = record_epoch_o[store_slot];
  end

  assign retire_count_o = 2'(act_retire[0] && !slot_speculative[0]) +
      2'(act_retire[1] && !slot_speculative[1]);

  // TLB flush
  always_comb begin
    tlb_flush_valid_o = 1'b0;
    tlb_flush_o       = '0;
    if (act_retire[0] && w0_sfence) begin
      tlb_flush_valid_o         = 1'b1;
      tlb_flush_o.all_addresses = w_i[0].uop.rs1 == '0;
      tlb_flush_o.all_asids     = w_i[0].uop.rs2 == '0;
      tlb_flush_o.vpn           = w_i[0].operand_a[PageOffsetWidth+:VpnWidth];
      tlb_flush_o.asid          = w_i[0].operand_b[AsidWidth-1:0];
    end else if (act_retire[0] && w0_csr && w0_csr_write && csr_tlb_flush_i) begin
      tlb_flush_valid_o         = 1'b1;
      tlb_flush_o.all_addresses = 1'b1;
      tlb_flush_o.all_asids     = 1'b1;
    end
  end

  // Next PC and sequence number of the ahead thread. A deferred branch has no
  // resolved next PC, so its prediction stands in.
  logic [NumSlots-1:0] moves_on;
  pc_t next_retire_pc;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_moves
    assign moves_on[slot] = !behind[slot] && (act_retire[slot] || act_defer[slot] || act_drop[slot]);
  end

  mln_issue_restart u_restart (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boot_pc_i       (boot_pc_i),
      .w_i             (w_i),
      .exception_i     (exception),
      .na_read_i       (na_read),
      .moves_on_i      (moves_on),
      .take_irq_i      (take_irq),
      .trap_i          ({trap1, trap0}),
      .xret_i          (xret),
      .refetch_i       (refetch),
      .cpf_refetch_i   (cpf_refetch),
      .squash_i        (squash),
      .squash_slot_i   (squash_slot),
      .start_i         (start_o),
      .irq_cause_i     (irq_cause_i),
      .trap_pc_i       (trap_pc_i),
      .xret_pc_i       (xret_pc_i),
      .fail_i          (fail_i),
      .restart_pc_i    (restart_pc_i),
      .restart_seq_i   (restart_seq_i),
      .trap_req_o      (trap_req_o),
      .trap_o          (trap_o),
      .trap_slot_o     (trap_slot_o),
      .trap_seq_o      (trap_seq_o),
      .redirect_o      (redirect_o),
      .flush_seq_o     (flush_seq_o),
      .next_retire_pc_o(next_retire_pc)
  );

  logic unused_inputs;
  assign unused_inputs = ^{park_i.data, park_i.exception, spec_ctl_i.fail, spec_ctl_i.fail_epochs};

  `MLN_ASSERT(serializing_in_slot0, w_i[1].valid |-> !mln_pipe_pkg::is_serializing(
                                    w_i[1].uop.exec_class, w_i[1].uop.exception.valid), clk_i,
              rst_ni)
  `MLN_ASSERT(no_na_without_speculation,
              !speculative && !take_arf |-> !(valid[0] && !behind[0] && na_read[0]), clk_i, rst_ni)
  `MLN_ASSERT(no_trap_while_speculative, speculative |-> !trap_o.valid, clk_i, rst_ni)
  `MLN_ASSERT(one_thread_at_w, valid[0] && valid[1] |-> behind[0] == behind[1], clk_i, rst_ni)
  `MLN_ASSERT(one_take, !(take_arf && take_cpf), clk_i, rst_ni)
  `MLN_ASSERT(hold_not_with_flush, hold_o |-> !flush_o, clk_i, rst_ni)
  `MLN_ASSERT(shadow_decides_nothing, shadow_i |-> !flush_o && !hold_o && !(|act_retire) &&
              !(|act_defer) && !(|act_drop) && !take_irq, clk_i, rst_ni)
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_order_check
    `MLN_ASSERT(retire_in_program_order,
                valid[slot] && !behind[slot] && (slot == 0 || !valid[0]) |->
                w_i[slot].uop.pc == next_retire_pc, clk_i, rst_ni)
  end
  `MLN_ASSERT_KNOWN(flush_known, flush_o, clk_i, rst_ni)

  // W slots and requests that the cycle after a flush must ignore
  logic [NumSlots-1:0] would_defer;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_would_defer
    assign would_defer[slot] = dead_i[slot] && !behind[slot] &&
        (na_read[slot] || w_i[slot].deferred || w_i[slot].poisoned);
  end

  `MLN_COVER(cover_shadow_csr_write_w, dead_i[0] && w_i[0].uop.unit == UnitCsr &&
             !w_i[0].uop.exception.valid && w0_csr_write, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_defer_pair_w, would_defer[0] && would_defer[1], clk_i, rst_ni)
  `MLN_COVER(cover_shadow_interrupt, shadow_i && irq_pending_i && irq_cause_i != DebugHaltCause,
             clk_i, rst_ni)
  `MLN_COVER(cover_shadow_halt_request, shadow_i && irq_pending_i &&
             irq_cause_i == DebugHaltCause, clk_i, rst_ni)

endmodule
