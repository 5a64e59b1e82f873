// Issue decision for the two slots

`include "mln_assert.svh"

// Slot 0 issues when its operands arrive in time for the unit it uses, and slot
// 1 joins it when the pair rules allow. A simple ALU op whose operand only comes
// in E2 (the result of slot 0, a late ALU result or load data) runs on the one
// late ALU.
module mln_issue_pairing (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::uop_t uop_i[mln_pipe_pkg::NumSlots],

    // The slot holds an instruction with an FP operand or destination
    input logic [mln_pipe_pkg::NumSlots-1:0] fp_i,

    // Operand readiness of each slot, both operands together
    input logic ready_now_i[mln_pipe_pkg::NumSlots],
    input logic ready_e1_i[mln_pipe_pkg::NumSlots],
    input logic ready_e2_i[mln_pipe_pkg::NumSlots],
    input logic cascade_i,
    input logic memory_wait_i,

    input logic stop_i,
    input logic pipe_busy_i,
    input logic serial_ok_i,
    input logic fault_ok_i,

    // Divide in flight, from issue until its result is written
    input logic                div_outstanding_i,
    input mln_pkg::reg_index_t div_rd_i,
    input logic                div_rd_write_i,
    input logic                div_completing_i,
    input logic                div_ready_i,

    output logic [mln_pipe_pkg::NumSlots-1:0] take_o,
    output logic                              late_o           [mln_pipe_pkg::NumSlots],
    output logic                              cascade_o,
    output logic                              load_use_bubble_o
);

  logic serializing[mln_pipe_pkg::NumSlots];
  logic fault      [mln_pipe_pkg::NumSlots];
  logic is_alu     [mln_pipe_pkg::NumSlots];
  logic is_memory  [mln_pipe_pkg::NumSlots];
  logic is_branch  [mln_pipe_pkg::NumSlots];
  logic is_muldiv  [mln_pipe_pkg::NumSlots];
  logic div_clear  [mln_pipe_pkg::NumSlots];
  logic operands_ok[mln_pipe_pkg::NumSlots];

  for (genvar slot = 0; slot < mln_pipe_pkg::NumSlots; slot++) begin : gen_class
    assign serializing[slot] = mln_pipe_pkg::is_serializing(
        uop_i[slot].exec_class, uop_i[slot].exception.valid
    );
    assign fault[slot] = mln_pipe_pkg::is_deferred_fault(
        uop_i[slot].unit, uop_i[slot].sys_op, uop_i[slot].exception.valid
    );
    assign is_alu[slot] = uop_i[slot].unit == mln_pkg::UnitAlu && !uop_i[slot].exception.valid;
    assign is_memory[slot] = mln_pipe_pkg::is_memory(uop_i[slot].unit, uop_i[slot].exception.valid);
    assign is_branch[slot] = uop_i[slot].unit == mln_pkg::UnitBranch;
    assign is_muldiv[slot] = uop_i[slot].unit inside {mln_pkg::UnitMul, mln_pkg::UnitDiv};
    assign late_o[slot] = is_alu[slot] && !ready_e1_i[slot];

    // The divider takes one op at a time, and nothing may write its rd
    // before the result lands, or the late write would win.
    assign div_clear[slot] =
        !(div_outstanding_i && div_rd_write_i && !div_completing_i &&
          uop_i[slot].rd_write && uop_i[slot].rd == div_rd_i) &&
        !(uop_i[slot].unit == mln_pkg::UnitDiv && !uop_i[slot].exception.valid &&
          (div_outstanding_i || !div_ready_i));

    always_comb begin
      if (fault[slot] && fault_ok_i) begin
        operands_ok[slot] = 1'b1;
      end else if (serializing[slot]) begin
        operands_ok[slot] = ready_now_i[slot] && !pipe_busy_i && serial_ok_i;
      end else if (is_memory[slot] || fp_i[slot] || is_branch[slot]) begin
        // A branch compares in E1 from the execution unit's own operand
        // register, so it cannot pick an operand up from W there
        operands_ok[slot] = ready_now_i[slot];
      end else if (is_alu[slot]) begin
        operands_ok[slot] = ready_e2_i[slot];
      end else begin
        operands_ok[slot] = ready_e1_i[slot];
      end
    end
  end

  // Pair rules
  logic pair_allowed;
  logic div_write_after_write;

  assign pair_allowed = !serializing[0] && !serializing[1] && !(is_memory[0] && is_memory[1]) &&
      !(is_branch[0] && is_branch[1]) && !(is_muldiv[0] && is_muldiv[1]) &&
      !(late_o[0] && late_o[1]) && !(fp_i[0] && fp_i[1]);

  assign div_write_after_write = uop_i[0].unit == mln_pkg::UnitDiv && uop_i[0].rd_write &&
      uop_i[1].rd_write && uop_i[1].rd == uop_i[0].rd;

  assign take_o[0] = uop_i[0].valid && !stop_i && operands_ok[0] && div_clear[0];
  assign take_o[1] = take_o[0] && uop_i[1].valid && pair_allowed && operands_ok[1] &&
      div_clear[1] && !div_write_after_write;

  assign cascade_o = take_o[1] && cascade_i;
  assign load_use_bubble_o = uop_i[0].valid && !stop_i && !take_o[0] && memory_wait_i;

  `MLN_ASSERT(take_in_order, take_o[1] |-> take_o[0], clk_i, rst_ni)
  `MLN_ASSERT(cascade_on_early_producer, cascade_o |-> is_alu[0] && !late_o[0] && late_o[1], clk_i,
              rst_ni)
  `MLN_ASSERT(serializing_alone, take_o[0] && serializing[0] |-> !take_o[1], clk_i, rst_ni)

endmodule
