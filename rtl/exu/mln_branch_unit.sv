// Branch and jump resolution

`include "mln_assert.svh"

module mln_branch_unit (
    input  mln_pkg::branch_op_e        op_i,
    input  mln_pkg::xlen_t             rs1_i,
    input  mln_pkg::xlen_t             rs2_i,
    input  mln_pkg::pc_t               pc_i,
    input  logic                [31:0] imm_i,
    input  logic                       compressed_i,
    input  mln_pkg::bp_pred_t          pred_i,
    output logic                       taken_o,
    output mln_pkg::pc_t               next_pc_o,
    output logic                       mispredict_o,
    output mln_pkg::xlen_t             link_o
);

  import mln_pkg::*;

  // Condition from one subtract
  logic [XLen:0] difference;
  logic          equal;
  logic          less_signed;
  logic          less_unsigned;

  assign difference = {1'b0, rs1_i} - {1'b0, rs2_i};
  assign equal = (rs1_i == rs2_i);
  assign less_unsigned = difference[XLen];
  assign less_signed = (rs1_i[XLen-1] != rs2_i[XLen-1]) ? rs1_i[XLen-1] : difference[XLen-1];

  always_comb begin
    unique case (op_i)
      BrEq: taken_o = equal;
      BrNe: taken_o = !equal;
      BrLt: taken_o = less_signed;
      BrGe: taken_o = !less_signed;
      BrLtu: taken_o = less_unsigned;
      BrGeu: taken_o = !less_unsigned;
      BrJal, BrJalr: taken_o = 1'b1;
      default: taken_o = 1'b0;
    endcase
  end

  // Targets
  xlen_t offset;
  pc_t   target_base;
  pc_t   target;
  pc_t   fall_through;

  assign offset = {{(XLen - 32) {imm_i[31]}}, imm_i};
  assign target_base = (op_i == BrJalr) ? rs1_i : pc_i;
  assign target = (target_base + offset) & ~pc_t'(1);
  assign fall_through = pc_i + (compressed_i ? pc_t'(2) : pc_t'(4));

  assign next_pc_o = taken_o ? target : fall_through;
  assign link_o = fall_through;

  // Compare against the predicted next PC with one comparator per case, so the
  // compare does not wait for the taken select
  logic target_differs;
  logic fall_through_differs;
  logic target_is_fall_through;

  assign target_differs = (target != pred_i.target);
  assign fall_through_differs = (fall_through != pred_i.target);
  assign target_is_fall_through = (target == fall_through);

  always_comb begin
    unique case ({
      taken_o, pred_i.taken
    })
      2'b11:   mispredict_o = target_differs;
      2'b10:   mispredict_o = !target_is_fall_through;
      2'b01:   mispredict_o = fall_through_differs;
      default: mispredict_o = 1'b0;
    endcase
  end

  // Only the predicted direction and target are checked here
  logic unused_prediction_fields;

  assign unused_prediction_fields = ^{
    pred_i.btb_hit,
    pred_i.kind,
    pred_i.low_confidence,
    pred_i.choice_taken,
    pred_i.direction_taken,
    pred_i.history,
    pred_i.ras_pointer
  };

endmodule
