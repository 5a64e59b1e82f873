// Integer execution units

`include "mln_assert.svh"

// Holds the two early ALUs and the branch unit of E1, the late ALU of E2, the
// three-stage multiplier and the iterative divider. The stage registers and the
// operand bypass belong to mln_issue, which hands over resolved operands and
// takes the results back. A non-branch that fetch predicted taken counts as a
// mispredict to its fall-through PC.
module mln_exu (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // E1 early ALUs and branch unit
    input  mln_pipe_pkg::pipe_entry_t e1_entry_i     [mln_pipe_pkg::NumSlots],
    input  mln_pkg::xlen_t            e1_operand_a_i [mln_pipe_pkg::NumSlots],
    input  mln_pkg::xlen_t            e1_operand_b_i [mln_pipe_pkg::NumSlots],
    input  logic                      e1_advance_i,
    output mln_pkg::xlen_t            e1_result_o    [mln_pipe_pkg::NumSlots],
    output logic                      e1_mispredict_o[mln_pipe_pkg::NumSlots],
    output mln_pkg::pc_t              e1_next_pc_o   [mln_pipe_pkg::NumSlots],
    output mln_pkg::bp_update_t       bp_update_o,
    input  logic                      e1_train_i     [mln_pipe_pkg::NumSlots],

    // E2 late ALU
    input  mln_pkg::alu_op_e late_op_i,
    input  logic             late_word_i,
    input  mln_pkg::xlen_t   late_operand_a_i,
    input  mln_pkg::xlen_t   late_operand_b_i,
    output mln_pkg::xlen_t   late_result_o,

    // E3 multiplier result
    output logic           mul_valid_o,
    output mln_pkg::xlen_t mul_result_o,

    // Divider, started when its op leaves E1
    input  logic                div_send_i,
    input  logic                div_flush_i,
    output logic                div_ready_o,
    output logic                div_rsp_valid_o,
    input  logic                div_rsp_ready_i,
    output mln_pkg::xlen_t      div_result_o,
    output mln_pkg::reg_index_t div_tag_o
);

  localparam int unsigned DivTagWidth = $bits(mln_pkg::reg_index_t);

  mln_pkg::xlen_t alu_result[mln_pipe_pkg::NumSlots];
  logic           is_branch [mln_pipe_pkg::NumSlots];
  logic           is_mul    [mln_pipe_pkg::NumSlots];
  logic           is_div    [mln_pipe_pkg::NumSlots];

  // Early ALUs
  for (genvar slot = 0; slot < mln_pipe_pkg::NumSlots; slot++) begin : gen_early
    mln_alu u_alu (
        .op_i    (e1_entry_i[slot].uop.alu_op),
        .word_i  (e1_entry_i[slot].uop.word),
        .a_i     (e1_operand_a_i[slot]),
        .b_i     (e1_operand_b_i[slot]),
        .result_o(alu_result[slot])
    );

    assign is_branch[slot] = e1_entry_i[slot].valid && !e1_entry_i[slot].uop.exception.valid &&
        e1_entry_i[slot].uop.unit == mln_pkg::UnitBranch;
    assign is_mul[slot] = e1_entry_i[slot].valid && !e1_entry_i[slot].uop.exception.valid &&
        e1_entry_i[slot].uop.unit == mln_pkg::UnitMul;
    assign is_div[slot] = e1_entry_i[slot].valid && !e1_entry_i[slot].uop.exception.valid &&
        e1_entry_i[slot].uop.unit == mln_pkg::UnitDiv;
  end

  // Branch unit, shared by the two slots
  logic branch_slot;
  mln_pkg::xlen_t branch_rs1;
  mln_pkg::xlen_t branch_rs2;
  logic branch_taken;
  mln_pkg::pc_t branch_next_pc;
  logic branch_mispredict;
  mln_pkg::xlen_t branch_link;

  assign branch_slot = is_branch[1];
  assign branch_rs1  = e1_operand_a_i[branch_slot];
  assign branch_rs2  = e1_operand_b_i[branch_slot];

  mln_branch_unit u_branch_unit (
      .op_i        (e1_entry_i[branch_slot].uop.branch_op),
      .rs1_i       (branch_rs1),
      .rs2_i       (branch_rs2),
      .pc_i        (e1_entry_i[branch_slot].uop.pc),
      .imm_i       (e1_entry_i[branch_slot].uop.imm),
      .compressed_i(e1_entry_i[branch_slot].uop.compressed),
      .pred_i      (e1_entry_i[branch_slot].uop.pred),
      .taken_o     (branch_taken),
      .next_pc_o   (branch_next_pc),
      .mispredict_o(branch_mispredict),
      .link_o      (branch_link)
  );

  // Results and control-flow check per slot
  for (genvar slot = 0; slot < mln_pipe_pkg::NumSlots; slot++) begin : gen_result
    always_comb begin
      if (is_branch[slot]) begin
        e1_result_o[slot]     = branch_link;
        e1_next_pc_o[slot]    = branch_next_pc;
        e1_mispredict_o[slot] = branch_mispredict;
      end else begin
        e1_result_o[slot] = alu_result[slot];
        e1_next_pc_o[slot] = e1_entry_i[slot].next_pc;
        e1_mispredict_o[slot] = e1_entry_i[slot].valid && !e1_entry_i[slot].uop.exception.valid &&
            e1_entry_i[slot].uop.pred.taken;
      end
    end
  end

  // Predictor update
  function automatic logic is_link_register(mln_pkg::reg_index_t index);
    return index == 5'd1 || index == 5'd5;
  endfunction

  mln_pkg::btb_kind_e branch_kind;
  logic branch_rd_link;
  logic branch_update_valid;

  assign branch_rd_link = e1_entry_i[branch_slot].uop.rd_write && is_link_register(
      e1_entry_i[branch_slot].uop.rd
  );

  always_comb begin
    unique case (e1_entry_i[branch_slot].uop.branch_op)
      mln_pkg::BrJal: branch_kind = branch_rd_link ? mln_pkg::BtbCall : mln_pkg::BtbJump;
      mln_pkg::BrJalr: begin
        if (branch_rd_link) begin
          branch_kind = mln_pkg::BtbIndirectCall;
        end else if (is_link_register(e1_entry_i[branch_slot].uop.rs1)) begin
          branch_kind = mln_pkg::BtbReturn;
        end else begin
          branch_kind = mln_pkg::BtbIndirect;
        end
      end
      default: branch_kind = mln_pkg::BtbBranch;
    endcase
  end

  // A branch in slot 1 behind a mispredicted slot 0 is on the wrong path
  // A replayed branch, or one whose operands are NA, does not train fetch
  assign branch_update_valid = (is_branch[0] || is_branch[1]) && e1_advance_i &&
      !(branch_slot && e1_mispredict_o[0]) && e1_train_i[branch_slot];

  always_comb begin
    bp_update_o = '0;
    bp_update_o.valid = branch_update_valid;
    bp_update_o.pc = e1_entry_i[branch_slot].uop.pc;
    bp_update_o.compressed = e1_entry_i[branch_slot].uop.compressed;
    bp_update_o.kind = branch_kind;
    bp_update_o.conditional = !(e1_entry_i[branch_slot].uop.branch_op inside {mln_pkg::BrJal, mln_pkg::BrJalr});
    bp_update_o.taken = branch_taken;
    bp_update_o.target      = (e1_entry_i[branch_slot].uop.branch_op == mln_pkg::BrJalr) ? branch_next_pc :
        e1_entry_i[branch_slot].uop.pc + mln_pkg::pc_t'({{32{e1_entry_i[branch_slot].uop.imm[31]}}, e1_entry_i[branch_slot].uop.imm});
    bp_update_o.mispredict = branch_mispredict;
    bp_update_o.pred = e1_entry_i[branch_slot].uop.pred;
  end

  // Late ALU
  mln_alu u_late_alu (
      .op_i    (late_op_i),
      .word_i  (late_word_i),
      .a_i     (late_operand_a_i),
      .b_i     (late_operand_b_i),
      .result_o(late_result_o)
  );

  // Multiplier
  logic mul_slot;

  assign mul_slot = is_mul[1];

  mln_multiplier u_multiplier (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .hold_i  (hold_i),
      .valid_i (is_mul[0] || is_mul[1]),
      .op_i    (e1_entry_i[mul_slot].uop.mul_op),
      .word_i  (e1_entry_i[mul_slot].uop.word),
      .a_i     (e1_operand_a_i[mul_slot]),
      .b_i     (e1_operand_b_i[mul_slot]),
      .valid_o (mul_valid_o),
      .result_o(mul_result_o)
  );

  // Divider
  logic div_slot;

  assign div_slot = is_div[1];

  mln_divider #(
      .TagWidth(DivTagWidth)
  ) u_divider (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (div_flush_i),
      .req_valid_i(div_send_i),
      .req_ready_o(div_ready_o),
      .op_i       (e1_entry_i[div_slot].uop.div_op),
      .word_i     (e1_entry_i[div_slot].uop.word),
      .a_i        (e1_operand_a_i[div_slot]),
      .b_i        (e1_operand_b_i[div_slot]),
      .tag_i      (e1_entry_i[div_slot].uop.rd),
      .rsp_valid_o(div_rsp_valid_o),
      .rsp_ready_i(div_rsp_ready_i),
      .result_o   (div_result_o),
      .tag_o      (div_tag_o)
  );

  // One branch, one multiply or divide per pair
  `MLN_ASSERT(one_branch, !(is_branch[0] && is_branch[1]), clk_i, rst_ni)
  `MLN_ASSERT(one_muldiv, !((is_mul[0] || is_div[0]) && (is_mul[1] || is_div[1])), clk_i, rst_ni)
  `MLN_ASSERT(div_send_from_e1, div_send_i |-> (is_div[0] || is_div[1]), clk_i, rst_ni)
  `MLN_ASSERT(div_send_accepted, div_send_i |-> div_ready_o, clk_i, rst_ni)
  `MLN_ASSERT(div_rsp_held, div_rsp_valid_o && !div_rsp_ready_i && !div_flush_i |=> div_rsp_valid_o,
              clk_i, rst_ni)
  `MLN_ASSERT(div_rsp_stable, div_rsp_valid_o && !div_rsp_ready_i && !div_flush_i |=> $stable
                              (div_result_o), clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(bp_update_valid_known, bp_update_o.valid, clk_i, rst_ni)

endmodule
