// Retire trace records

`include "mln_assert.svh"

// Builds one record per W slot that retires or traps, with the instruction's
// own sequence number, thread and epoch. A record of slot 1 moves to slot 0
// when slot 0 gives none, so that slot 1 is only used behind slot 0. A divide is
// traced at retire with rd_late set, and its value follows in a late record
// carrying the same sequence number.
module mln_issue_trace (
    input logic clk_i,
    input logic rst_ni,

    input mln_pipe_pkg::pipe_entry_t w_entry_i[mln_pipe_pkg::NumSlots],
    input logic [mln_pipe_pkg::NumSlots-1:0] record_i,
    input logic [mln_pipe_pkg::NumSlots-1:0] speculative_i,
    input mln_pkg::epoch_t [mln_pipe_pkg::NumSlots-1:0] epoch_i,
    input mln_pkg::xlen_t [mln_pipe_pkg::NumSlots-1:0] rd_value_i,
    input mln_pipe_pkg::trap_info_t trap_i,
    input logic trap_slot_i,
    input mln_pkg::seq_t trap_seq_i,
    input mln_pkg::priv_e priv_i,

    // Divide completion
    input logic                div_complete_i,
    input mln_pkg::reg_index_t div_rd_i,
    input mln_pkg::xlen_t      div_value_i,
    input mln_pkg::seq_t       div_seq_i,
    input logic                div_rd_fp_i,

    output mln_pkg::trace_retire_t [mln_pipe_pkg::NumSlots-1:0] trace_retire_o,
    output mln_pkg::trace_late_t                                trace_late_o
);

  mln_pkg::trace_retire_t record[mln_pipe_pkg::NumSlots];
  logic [mln_pipe_pkg::NumSlots-1:0] record_trap;

  // The interrupt record takes slot 0
  assign record_trap[0] = trap_i.valid && !trap_slot_i;
  assign record_trap[1] = trap_i.valid && trap_slot_i;

  for (genvar slot = 0; slot < mln_pipe_pkg::NumSlots; slot++) begin : gen_record
    logic writes_rd;
    logic is_div;
    logic is_access;
    logic is_store;

    assign writes_rd = w_entry_i[slot].uop.rd_write &&
        (w_entry_i[slot].uop.rd_fp || w_entry_i[slot].uop.rd != '0);
    assign is_div = w_entry_i[slot].uop.unit == mln_pkg::UnitDiv ||
        (w_entry_i[slot].uop.unit == mln_pkg::UnitFpu && !w_entry_i[slot].uop.exception.valid &&
         w_entry_i[slot].uop.fpu_op inside {mln_pkg::FpuDiv, mln_pkg::FpuSqrt});
    // Fences leave the LSU with the DTLB's last translation, which is not theirs
    assign is_access = mln_pipe_pkg::is_access(
        w_entry_i[slot].uop.unit, w_entry_i[slot].uop.exception.valid, w_entry_i[slot].uop.lsu_op
    );
    assign is_store = is_access && w_entry_i[slot].mem_write;

    always_comb begin
      record[slot]             = '0;
      record[slot].valid       = record_i[slot] || record_trap[slot];
      record[slot].speculative = speculative_i[slot] && !record_trap[slot];
      record[slot].behind      = w_entry_i[slot].behind && !record_trap[slot];
      record[slot].epoch       = speculative_i[slot] ? epoch_i[slot] : '0;
      record[slot].seq         = w_entry_i[slot].seq;
      record[slot].priv        = priv_i;
      if (record_trap[slot]) begin
        record[slot].trap         = 1'b1;
        record[slot].is_interrupt = trap_i.is_interrupt;
        record[slot].cause        = trap_i.cause;
        record[slot].tval         = trap_i.tval;
        record[slot].debug        = trap_i.debug;
        record[slot].pc           = trap_i.epc;
        record[slot].seq          = trap_seq_i;
        record[slot].insn         = trap_i.is_interrupt ? '0 : w_entry_i[slot].uop.insn;
      end else begin
        record[slot].pc        = w_entry_i[slot].uop.pc;
        record[slot].insn      = w_entry_i[slot].uop.insn;
        record[slot].rd_write  = writes_rd;
        record[slot].rd_late   = is_div && writes_rd;
        record[slot].rd_fp     = writes_rd && w_entry_i[slot].uop.rd_fp;
        record[slot].rd        = writes_rd ? w_entry_i[slot].uop.rd : '0;
        record[slot].rd_wdata  = writes_rd && !is_div ? rd_value_i[slot] : '0;
        record[slot].mem_write = is_store;
        record[slot].mem_paddr = is_access ? w_entry_i[slot].mem_paddr : '0;
        if (is_store) begin
          record[slot].mem_vaddr = w_entry_i[slot].mem_vaddr;
          record[slot].mem_size  = w_entry_i[slot].uop.mem_size;
          record[slot].mem_wdata = w_entry_i[slot].mem_wdata;
        end
      end
    end
  end

  // Pack
  always_comb begin
    trace_retire_o[0] = record[0];
    trace_retire_o[1] = record[1];
    if (!record[0].valid) begin
      trace_retire_o[0] = record[1];
      trace_retire_o[1] = '0;
    end
  end

  // Late divide value
  always_comb begin
    trace_late_o       = '0;
    trace_late_o.valid = div_complete_i;
    trace_late_o.seq   = div_seq_i;
    trace_late_o.rd_fp = div_rd_fp_i;
    trace_late_o.rd    = div_rd_i;
    trace_late_o.wdata = div_value_i;
  end

  `MLN_ASSERT(records_packed, trace_retire_o[1].valid |-> trace_retire_o[0].valid, clk_i, rst_ni)
  `MLN_ASSERT(trap_not_retired, !(|(record_trap & record_i)), clk_i, rst_ni)
  `MLN_ASSERT(late_record_has_rd, trace_late_o.valid |-> trace_late_o.rd_fp || trace_late_o.rd != '0,
              clk_i, rst_ni)
  `MLN_ASSERT(records_in_order,
              record[0].valid && record[1].valid |-> record[1].seq == record[0].seq + 1'b1, clk_i,
              rst_ni)

endmodule
