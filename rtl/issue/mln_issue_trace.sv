// Retire trace records

`include "mln_assert.svh"

// Builds one record per W slot that retires or traps and numbers them in
// program order. A divide is traced at retire with rd_late set, and its value
// follows in a late record carrying the same sequence number.
module mln_issue_trace (
    input logic clk_i,
    input logic rst_ni,

    input mln_pipe_pkg::pipe_entry_t w_entry_i[mln_pipe_pkg::NumSlots],
    input logic [mln_pipe_pkg::NumSlots-1:0] retire_i,
    input mln_pkg::xlen_t [mln_pipe_pkg::NumSlots-1:0] rd_value_i,
    input mln_pipe_pkg::trap_info_t trap_i,
    input logic trap_slot_i,
    input mln_pkg::priv_e priv_i,

    // Divide completion
    input logic                div_complete_i,
    input mln_pkg::reg_index_t div_rd_i,
    input mln_pkg::xlen_t      div_value_i,

    output mln_pkg::trace_retire_t [mln_pipe_pkg::NumSlots-1:0] trace_retire_o,
    output mln_pkg::trace_late_t                                trace_late_o
);

  mln_pkg::seq_t seq_q;
  mln_pkg::seq_t div_seq_q;
  logic [mln_pipe_pkg::NumSlots-1:0] record_valid;
  logic [mln_pipe_pkg::NumSlots-1:0] record_trap;
  logic [mln_pipe_pkg::NumSlots-1:0] div_retire;
  mln_pkg::seq_t record_seq[mln_pipe_pkg::NumSlots];

  // The interrupt record takes slot 0
  assign record_trap[0] = trap_i.valid && !trap_slot_i;
  assign record_trap[1] = trap_i.valid && trap_slot_i;
  assign record_valid   = retire_i | record_trap;

  assign record_seq[0]  = seq_q;
  assign record_seq[1]  = seq_q + mln_pkg::seq_t'(record_valid[0]);

  for (genvar slot = 0; slot < mln_pipe_pkg::NumSlots; slot++) begin : gen_record
    logic writes_rd;
    logic is_div;
    logic is_store;

    assign writes_rd = w_entry_i[slot].uop.rd_write && w_entry_i[slot].uop.rd != '0;
    assign is_div = w_entry_i[slot].uop.unit == mln_pkg::UnitDiv;
    assign is_store = mln_pipe_pkg::is_memory(
        w_entry_i[slot].uop.unit, w_entry_i[slot].uop.exception.valid
    ) && w_entry_i[slot].mem_write;
    assign div_retire[slot] = retire_i[slot] && is_div && writes_rd;

    always_comb begin
      trace_retire_o[slot]       = '0;
      trace_retire_o[slot].valid = record_valid[slot];
      trace_retire_o[slot].seq   = record_seq[slot];
      trace_retire_o[slot].priv  = priv_i;
      if (record_trap[slot]) begin
        trace_retire_o[slot].trap         = 1'b1;
        trace_retire_o[slot].is_interrupt = trap_i.is_interrupt;
        trace_retire_o[slot].cause        = trap_i.cause;
        trace_retire_o[slot].tval         = trap_i.tval;
        trace_retire_o[slot].pc           = trap_i.epc;
        trace_retire_o[slot].insn         = trap_i.is_interrupt ? '0 : w_entry_i[slot].uop.insn;
      end else begin
        trace_retire_o[slot].pc        = w_entry_i[slot].uop.pc;
        trace_retire_o[slot].insn      = w_entry_i[slot].uop.insn;
        trace_retire_o[slot].rd_write  = writes_rd;
        trace_retire_o[slot].rd_late   = is_div && writes_rd;
        trace_retire_o[slot].rd        = writes_rd ? w_entry_i[slot].uop.rd : '0;
        trace_retire_o[slot].rd_wdata  = writes_rd && !is_div ? rd_value_i[slot] : '0;
        trace_retire_o[slot].mem_write = is_store;
        if (is_store) begin
          trace_retire_o[slot].mem_vaddr = w_entry_i[slot].mem_vaddr;
          trace_retire_o[slot].mem_size  = w_entry_i[slot].uop.mem_size;
          trace_retire_o[slot].mem_wdata = w_entry_i[slot].mem_wdata;
        end
      end
    end
  end

  // Late divide value
  always_comb begin
    trace_late_o       = '0;
    trace_late_o.valid = div_complete_i;
    trace_late_o.seq   = div_seq_q;
    trace_late_o.rd    = div_rd_i;
    trace_late_o.wdata = div_value_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q     <= '0;
      div_seq_q <= '0;
    end else begin
      seq_q <= seq_q + mln_pkg::seq_t'(record_valid[0]) + mln_pkg::seq_t'(record_valid[1]);
      if (div_retire[0]) begin
        div_seq_q <= record_seq[0];
      end else if (div_retire[1]) begin
        div_seq_q <= record_seq[1];
      end
    end
  end

  `MLN_ASSERT(records_in_order, record_valid[1] |-> record_valid[0], clk_i, rst_ni)
  `MLN_ASSERT(trap_not_retired, !(|(record_trap & retire_i)), clk_i, rst_ni)
  `MLN_ASSERT(one_divide_retires, !(div_retire[0] && div_retire[1]), clk_i, rst_ni)
  `MLN_ASSERT(late_record_has_rd, trace_late_o.valid |-> trace_late_o.rd != '0, clk_i, rst_ni)

endmodule
