// Trap request, redirect and the next PC of the ahead thread at W

`include "mln_assert.svh"

module mln_issue_restart (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::pc_t              boot_pc_i,
    input mln_pipe_pkg::pipe_entry_t w_i        [mln_pipe_pkg::NumSlots],
    input mln_pkg::exception_t       exception_i[mln_pipe_pkg::NumSlots],
    input logic [mln_pipe_pkg::NumSlots-1:0] na_read_i,
    input logic [mln_pipe_pkg::NumSlots-1:0] moves_on_i,

    // Decisions of W
    input logic                              take_irq_i,
    input logic [mln_pipe_pkg::NumSlots-1:0] trap_i,
    input logic                              xret_i,
    input logic                              refetch_i,
    input logic                              cpf_refetch_i,
    input logic                              squash_i,
    input logic                              squash_slot_i,
    input mln_spec_pkg::epoch_start_t        start_i,

    // Privilege unit and speculation control
    input logic         [4:0] irq_cause_i,
    input mln_pkg::pc_t       trap_pc_i,
    input mln_pkg::pc_t       xret_pc_i,
    input logic               fail_i,
    input mln_pkg::pc_t       restart_pc_i,
    input mln_pkg::seq_t      restart_seq_i,

    output mln_pkg::trap_req_t       trap_req_o,
    output mln_pipe_pkg::trap_info_t trap_o,
    output logic                     trap_slot_o,
    output mln_pkg::seq_t            trap_seq_o,
    output mln_pkg::redirect_t       redirect_o,
    output mln_pkg::seq_t            flush_seq_o,
    output mln_pkg::pc_t             next_retire_pc_o
);

  import mln_pkg::*;

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  // Next PC and sequence number of the ahead thread at W
  logic started_q;
  pc_t next_pc_q;
  pc_t next_pc_d;
  pc_t next_retire_pc;
  seq_t next_seq_q;
  seq_t next_seq_d;

  assign next_retire_pc = started_q ? next_pc_q : boot_pc_i;
  assign next_retire_pc_o = next_retire_pc;

  // A deferred branch has no resolved next PC, so its prediction stands in.
  // The sequence number after each slot is summed before the slot select.
  pc_t ahead_next_pc[NumSlots];
  seq_t seq_after[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_next_pc
    assign seq_after[slot] = w_i[slot].seq + seq_t'(1);
    assign ahead_next_pc[slot] = (w_i[slot].uop.unit == UnitBranch && na_read_i[slot]) ?
        (w_i[slot].uop.pred.taken ? w_i[slot].uop.pred.target :
                                    mln_pipe_pkg::fallthrough(w_i[slot].uop.pc, w_i[slot].uop.compressed)) :
        w_i[slot].next_pc;
  end

  // Trap request
  always_comb begin
    trap_o      = '0;
    trap_slot_o = 1'b0;
    trap_seq_o  = next_seq_q;
    if (take_irq_i) begin
      trap_o.valid        = 1'b1;
      trap_o.is_interrupt = 1'b1;
      trap_o.cause        = irq_cause_i;
      trap_o.epc          = next_retire_pc;
    end else if (trap_i[0]) begin
      trap_o.valid = 1'b1;
      trap_o.cause = exception_i[0].cause;
      trap_o.tval  = exception_i[0].tval;
      trap_o.epc   = w_i[0].uop.pc;
      trap_seq_o   = w_i[0].seq;
    end else if (trap_i[1]) begin
      trap_o.valid = 1'b1;
      trap_o.cause = exception_i[1].cause;
      trap_o.tval  = exception_i[1].tval;
      trap_o.epc   = w_i[1].uop.pc;
      trap_seq_o   = w_i[1].seq;
      trap_slot_o  = 1'b1;
    end
  end

  // An ebreak instruction, as against a trigger that also reports a breakpoint
  logic [NumSlots-1:0] ebreak;
  logic trap_ebreak;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_ebreak
    assign ebreak[slot] = w_i[slot].uop.unit == UnitSys && w_i[slot].uop.sys_op == SysEbreak &&
        !w_i[slot].uop.exception.valid;
  end

  assign trap_ebreak = !take_irq_i && (trap_i[0] ? ebreak[0] : (trap_i[1] && ebreak[1]));

  // Kind of data access that trapped, so that a trigger hit marks only the
  // triggers of that kind
  logic [NumSlots-1:0] access_load;
  logic [NumSlots-1:0] access_store;
  logic trap_access_load;
  logic trap_access_store;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_access
    logic data_access;

    assign data_access = w_i[slot].uop.unit == UnitLsu && !w_i[slot].uop.exception.valid;
    assign access_load[slot] = data_access &&
        (w_i[slot].uop.lsu_op inside {LsuLoad, LsuLr, LsuAmo});
    assign access_store[slot] = data_access &&
        (w_i[slot].uop.lsu_op inside {LsuStore, LsuSc, LsuAmo});
  end

  assign trap_access_load = !take_irq_i && (trap_i[0] ? access_load[0] : (trap_i[1] && access_load[1]));
  assign trap_access_store = !take_irq_i && (trap_i[0] ? access_store[0] : (trap_i[1] && access_store[1]));

  assign trap_req_o = '{
          valid: trap_o.valid,
          is_interrupt: trap_o.is_interrupt,
          cause: trap_o.cause,
          tval: trap_o.tval,
          epc: trap_o.epc,
          ebreak: trap_ebreak,
          access_load: trap_access_load,
          access_store: trap_access_store
      };

  // Redirect
  always_comb begin
    redirect_o = '0;
    if (trap_o.valid) begin
      redirect_o = '{valid: 1'b1, pc: trap_pc_i, cause: RedirectTrap, default: '0};
    end else if (xret_i) begin
      redirect_o = '{valid: 1'b1, pc: xret_pc_i, cause: RedirectReturn, default: '0};
    end else if (refetch_i) begin
      redirect_o = '{valid: 1'b1, pc: w_i[0].next_pc, cause: RedirectRefetch, default: '0};
    end else if (cpf_refetch_i) begin
      redirect_o = '{
          valid: 1'b1,
          pc: start_i.pc,
          cause: RedirectRefetch,
          repair: 1'b1,
          history: start_i.history,
          ras_pointer: start_i.ras_pointer
      };
    end else if (squash_i) begin
      redirect_o = '{
          valid: 1'b1,
          pc: w_i[squash_slot_i].uop.pc,
          cause: RedirectRefetch,
          repair: 1'b1,
          history: w_i[squash_slot_i].uop.pred.history,
          ras_pointer: w_i[squash_slot_i].uop.pred.ras_pointer
      };
    end
  end

  always_comb begin
    next_pc_d  = next_retire_pc;
    next_seq_d = next_seq_q;
    if (fail_i) begin
      next_pc_d  = restart_pc_i;
      next_seq_d = restart_seq_i;
    end else if (take_irq_i) begin
      next_pc_d  = trap_pc_i;
      next_seq_d = next_seq_q + seq_t'(1);
    end else if (trap_o.valid) begin
      next_pc_d  = trap_pc_i;
      next_seq_d = trap_i[0] ? seq_after[0] : seq_after[1];
    end else if (cpf_refetch_i) begin
      next_pc_d  = start_i.pc;
      next_seq_d = start_i.seq;
    end else if (squash_i) begin
      next_pc_d  = w_i[squash_slot_i].uop.pc;
      next_seq_d = w_i[squash_slot_i].seq;
    end else if (moves_on_i[1]) begin
      next_pc_d  = ahead_next_pc[1];
      next_seq_d = seq_after[1];
    end else if (xret_i) begin
      next_pc_d  = xret_pc_i;
      next_seq_d = seq_after[0];
    end else if (moves_on_i[0]) begin
      next_pc_d  = ahead_next_pc[0];
      next_seq_d = seq_after[0];
    end
  end

  assign flush_seq_o = next_seq_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      next_pc_q  <= '0;
      next_seq_q <= '0;
    end else begin
      started_q  <= 1'b1;
      next_pc_q  <= next_pc_d;
      next_seq_q <= next_seq_d;
    end
  end

  logic unused_start;
  assign unused_start = ^{start_i.after_branch, start_i.branch_seq};

  `MLN_ASSERT(one_trap, !(trap_i[0] && trap_i[1]), clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(trap_known, trap_req_o.valid, clk_i, rst_ni)

endmodule
