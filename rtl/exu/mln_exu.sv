// Integer execution units

`include "mln_assert.svh"

// Holds the E1 stage register with its operands, the two early ALUs and the
// branch unit of E1, the late ALU of E2 with its own operand register, the
// three-stage multiplier and the iterative divider. The E1 register is loaded
// in the issue cycle from the operand select of mln_issue, and we keep copies
// of the W results, so every ALU and the branch compare start from our own
// flops. A non-branch that fetch predicted taken counts as a mispredict to its
// fall-through PC.
module mln_exu (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline control: the LSU stall, the registered hold of mln_issue, and
    // our own copies of the registered flush
    input logic lsu_stall_i,
    input logic pipe_hold_i,
    input logic flush_i,

    // Entries entering E1, the W results of the next cycle, which an E1 or E2
    // operand may pick up, and the NA flags of the W results of this cycle
    input mln_pipe_pkg::pipe_entry_t issue_entry_i   [mln_pipe_pkg::NumSlots],
    input mln_pkg::xlen_t            w_result_next_i [mln_pipe_pkg::NumSlots],
    input logic                      w_na_i          [mln_pipe_pkg::NumSlots],

    // E1 early ALUs and branch unit
    output mln_pkg::xlen_t      e1_operand_a_o    [mln_pipe_pkg::NumSlots],
    output mln_pkg::xlen_t      e1_operand_b_o    [mln_pipe_pkg::NumSlots],
    output mln_pkg::xlen_t      e1_result_o       [mln_pipe_pkg::NumSlots],
    output logic                e1_mispredict_o   [mln_pipe_pkg::NumSlots],
    output mln_pkg::pc_t        e1_next_pc_o      [mln_pipe_pkg::NumSlots],
    output mln_pkg::redirect_t  e1_redirect_o,
    output logic                e1_redirect_slot_o,
    output mln_pkg::bp_update_t bp_update_o,

    // E2 late ALU
    output mln_pkg::xlen_t late_result_o,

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

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;
  localparam int unsigned DivTagWidth = $bits(mln_pkg::reg_index_t);

  typedef mln_pipe_pkg::pipe_entry_t entry_t;

  // ---------------------------------------------------------------------------
  // E1 register
  // ---------------------------------------------------------------------------

  logic advance;
  logic kill_q;
  entry_t e1_payload_q[NumSlots];
  logic [NumSlots-1:0] e1_valid_q;
  entry_t e1_entry[NumSlots];
  entry_t e1_d[NumSlots];
  logic e1_na_a[NumSlots];
  logic e1_na_b[NumSlots];

  assign advance = !lsu_stall_i && !pipe_hold_i;

  // Copies of the W results of mln_issue, loaded from the same next state
  mln_pkg::xlen_t w_result_q[NumSlots];

  always_ff @(posedge clk_i) begin
    w_result_q <= w_result_next_i;
  end

  // In the cycle after a flush every slot is dead, and in the cycle after a
  // mispredict every ahead-thread slot is, because both were issued behind it.
  // Only the valids of what leaves the unit are masked, so that the copies of
  // the flush stay off the compare and result paths.
  logic e1_live[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_e1_entry
    always_comb begin
      e1_entry[slot] = e1_payload_q[slot];
      e1_entry[slot].valid = e1_valid_q[slot];
    end

    assign e1_live[slot] = e1_valid_q[slot] && !flush_i && !(kill_q && !e1_payload_q[slot].behind);

    // Operand pickup from W
    assign e1_operand_a_o[slot] = mln_pipe_pkg::pick_in_e1(
        e1_entry[slot].src_a, e1_entry[slot].operand_a, w_result_q[0], w_result_q[1]
    );
    assign e1_operand_b_o[slot] = mln_pipe_pkg::pick_in_e1(
        e1_entry[slot].src_b, e1_entry[slot].operand_b, w_result_q[0], w_result_q[1]
    );
    assign e1_na_a[slot] = mln_pipe_pkg::pick_na_in_e1(
        e1_entry[slot].src_a, e1_entry[slot].na_a, w_na_i[0], w_na_i[1]
    );
    assign e1_na_b[slot] = mln_pipe_pkg::pick_na_in_e1(
        e1_entry[slot].src_b, e1_entry[slot].na_b, w_na_i[0], w_na_i[1]
    );

    // Same rules as the E1 register of mln_issue: a held slot takes its W
    // operand once W is final
    always_comb begin
      e1_d[slot] = e1_entry[slot];
      e1_d[slot].valid = e1_live[slot];
      if (advance) begin
        e1_d[slot] = issue_entry_i[slot];
      end else if (!pipe_hold_i) begin
        e1_d[slot].operand_a = e1_operand_a_o[slot];
        e1_d[slot].operand_b = e1_operand_b_o[slot];
        e1_d[slot].na_a = e1_na_a[slot];
        e1_d[slot].na_b = e1_na_b[slot];
        if (mln_pipe_pkg::operand_in_e1(e1_entry[slot].src_a)) begin
          e1_d[slot].src_a = mln_pipe_pkg::OperandReady;
        end
        if (mln_pipe_pkg::operand_in_e1(e1_entry[slot].src_b)) begin
          e1_d[slot].src_b = mln_pipe_pkg::OperandReady;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        e1_valid_q[slot] <= 1'b0;
      end else begin
        e1_valid_q[slot] <= e1_d[slot].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      e1_payload_q[slot] <= e1_d[slot];
    end
  end

  mln_pkg::xlen_t alu_result[NumSlots];
  logic           is_branch [NumSlots];
  logic           is_mul    [NumSlots];
  logic           is_div    [NumSlots];

  // Early ALUs
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_early
    mln_alu u_alu (
        .op_i    (e1_entry[slot].uop.alu_op),
        .word_i  (e1_entry[slot].uop.word),
        .a_i     (e1_operand_a_o[slot]),
        .b_i     (e1_operand_b_o[slot]),
        .result_o(alu_result[slot])
    );

    assign is_branch[slot] = e1_entry[slot].valid && !e1_entry[slot].uop.exception.valid &&
        e1_entry[slot].uop.unit == mln_pkg::UnitBranch;
    assign is_mul[slot] = e1_live[slot] && !e1_entry[slot].uop.exception.valid &&
        e1_entry[slot].uop.unit == mln_pkg::UnitMul;
    assign is_div[slot] = e1_live[slot] && !e1_entry[slot].uop.exception.valid &&
        e1_entry[slot].uop.unit == mln_pkg::UnitDiv;
  end

  // Branch unit, shared by the two slots
  logic branch_slot;
  mln_pkg::xlen_t branch_rs1;
  mln_pkg::xlen_t branch_rs2;
  logic branch_taken;
  mln_pkg::pc_t branch_next_pc;
  logic branch_mispredict;
  mln_pkg::xlen_t branch_link;

  // A branch never picks up an operand in E1, so the compare starts from the
  // E1 register
  assign branch_slot = is_branch[1];
  assign branch_rs1  = e1_entry[branch_slot].operand_a;
  assign branch_rs2  = e1_entry[branch_slot].operand_b;

  mln_branch_unit u_branch_unit (
      .op_i        (e1_entry[branch_slot].uop.branch_op),
      .rs1_i       (branch_rs1),
      .rs2_i       (branch_rs2),
      .pc_i        (e1_entry[branch_slot].uop.pc),
      .imm_i       (e1_entry[branch_slot].uop.imm),
      .compressed_i(e1_entry[branch_slot].uop.compressed),
      .pred_i      (e1_entry[branch_slot].uop.pred),
      .taken_o     (branch_taken),
      .next_pc_o   (branch_next_pc),
      .mispredict_o(branch_mispredict),
      .link_o      (branch_link)
  );

  // Results and control-flow check per slot
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_result
    always_comb begin
      if (is_branch[slot]) begin
        e1_result_o[slot]     = branch_link;
        e1_next_pc_o[slot]    = branch_next_pc;
        e1_mispredict_o[slot] = branch_mispredict;
      end else begin
        e1_result_o[slot] = alu_result[slot];
        e1_next_pc_o[slot] = e1_entry[slot].next_pc;
        e1_mispredict_o[slot] = e1_entry[slot].valid && !e1_entry[slot].uop.exception.valid &&
            e1_entry[slot].uop.pred.taken;
      end
    end
  end

  // Mispredict of the ahead thread, oldest slot first. An ahead branch with
  // an NA operand follows its prediction and defers, and a replayed branch
  // that mispredicts fails speculation from W instead of redirecting here.
  logic [NumSlots-1:0] ahead_mismatch;
  logic [NumSlots-1:0] branch_na;
  logic mispredict_slot;

  // A branch has its NA flags in the register, like its operands
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_branch_na
    assign branch_na[slot] = e1_entry[slot].na_a || e1_entry[slot].na_b || e1_entry[slot].na_c;
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_mismatch
    assign ahead_mismatch[slot] = e1_entry[slot].valid && !e1_entry[slot].behind &&
        e1_mispredict_o[slot] && !(is_branch[slot] && branch_na[slot]);
  end

  assign mispredict_slot = !ahead_mismatch[0];

  always_comb begin
    e1_redirect_o = '0;
    e1_redirect_o.valid = (|ahead_mismatch) && advance && !flush_i && !kill_q;
    e1_redirect_o.pc = e1_next_pc_o[mispredict_slot];
    e1_redirect_o.cause = mln_pkg::RedirectMispredict;
  end

  assign e1_redirect_slot_o = mispredict_slot;

  // The slots behind a redirect are killed in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= e1_redirect_o.valid;
    end
  end

  // Predictor update
  function automatic logic is_link_register(mln_pkg::reg_index_t index);
    return index == 5'd1 || index == 5'd5;
  endfunction

  mln_pkg::btb_kind_e branch_kind;
  logic branch_rd_link;
  logic branch_update_valid;

  assign branch_rd_link = e1_entry[branch_slot].uop.rd_write && is_link_register(
      e1_entry[branch_slot].uop.rd
  );

  always_comb begin
    unique case (e1_entry[branch_slot].uop.branch_op)
      mln_pkg::BrJal: branch_kind = branch_rd_link ? mln_pkg::BtbCall : mln_pkg::BtbJump;
      mln_pkg::BrJalr: begin
        if (branch_rd_link) begin
          branch_kind = mln_pkg::BtbIndirectCall;
        end else if (is_link_register(e1_entry[branch_slot].uop.rs1)) begin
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
  assign branch_update_valid = (is_branch[0] || is_branch[1]) && advance && !flush_i && !kill_q &&
      !(branch_slot && e1_mispredict_o[0]) && !e1_entry[branch_slot].behind &&
      !branch_na[branch_slot];

  always_comb begin
    bp_update_o = '0;
    bp_update_o.valid = branch_update_valid;
    bp_update_o.pc = e1_entry[branch_slot].uop.pc;
    bp_update_o.compressed = e1_entry[branch_slot].uop.compressed;
    bp_update_o.kind = branch_kind;
    bp_update_o.conditional = !(e1_entry[branch_slot].uop.branch_op inside {mln_pkg::BrJal, mln_pkg::BrJalr});
    bp_update_o.taken = branch_taken;
    bp_update_o.target      = (e1_entry[branch_slot].uop.branch_op == mln_pkg::BrJalr) ? branch_next_pc :
        e1_entry[branch_slot].uop.pc + mln_pkg::pc_t'({{32{e1_entry[branch_slot].uop.imm[31]}}, e1_entry[branch_slot].uop.imm});
    bp_update_o.mispredict = branch_mispredict;
    bp_update_o.pred = e1_entry[branch_slot].uop.pred;
  end

  // ---------------------------------------------------------------------------
  // E2 late ALU
  // ---------------------------------------------------------------------------

  // The operands of the late op in E2 are kept here, equal in every cycle to
  // what the E2 pickup of mln_issue selects for that slot. They are picked
  // from the values that the cascade, E3 and W registers of mln_issue take at
  // the same edge: the E1 results and operands, the late result leaving E2
  // (an E3 source is always a late producer) and the next W results. A
  // consumer held in E2 keeps its value, except that under the registered
  // hold it follows a W source, because W may still take load data then.
  logic late_slot_d;
  mln_pkg::alu_op_e late_op_q;
  logic late_word_q;
  mln_pipe_pkg::operand_src_e late_src_d[2];
  mln_pipe_pkg::operand_src_e late_src_q[2];
  mln_pkg::xlen_t late_operand_d[2];
  mln_pkg::xlen_t late_operand_q[2];

  assign late_slot_d = e1_live[1] && e1_entry[1].late;

  function automatic mln_pkg::xlen_t pick_late(mln_pipe_pkg::operand_src_e source,
                                               mln_pkg::xlen_t operand, mln_pkg::xlen_t cascade,
                                               mln_pkg::xlen_t late_result,
                                               mln_pkg::xlen_t w_slot0, mln_pkg::xlen_t w_slot1);
    mln_pkg::xlen_t value;
    unique case (source)
      mln_pipe_pkg::OperandE2Cascade: value = cascade;
      mln_pipe_pkg::OperandE2FromE3Slot0, mln_pipe_pkg::OperandE2FromE3Slot1: value = late_result;
      mln_pipe_pkg::OperandE2FromW0: value = w_slot0;
      mln_pipe_pkg::OperandE2FromW1: value = w_slot1;
      default: value = operand;
    endcase
    return value;
  endfunction

  always_comb begin
    for (int unsigned operand = 0; operand < 2; operand++) begin
      late_src_d[operand] = late_src_q[operand];
      late_operand_d[operand] = late_operand_q[operand];
      if (advance) begin
        late_src_d[operand] = (operand == 0) ? e1_entry[late_slot_d].src_a :
            e1_entry[late_slot_d].src_b;
        if (mln_pipe_pkg::operand_in_e1(late_src_d[operand])) begin
          late_src_d[operand] = mln_pipe_pkg::OperandReady;
        end
        late_operand_d[operand] = pick_late(
            late_src_d[operand],
            (operand == 0) ? e1_operand_a_o[late_slot_d] : e1_operand_b_o[late_slot_d],
            e1_result_o[0],
            late_result_o,
            w_result_next_i[0],
            w_result_next_i[1]
        );
      end else if (!pipe_hold_i) begin
        late_src_d[operand] = mln_pipe_pkg::OperandReady;
      end else if (late_src_q[operand] == mln_pipe_pkg::OperandE2FromW0) begin
        late_operand_d[operand] = w_result_next_i[0];
      end else if (late_src_q[operand] == mln_pipe_pkg::OperandE2FromW1) begin
        late_operand_d[operand] = w_result_next_i[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      late_op_q   <= e1_entry[late_slot_d].uop.alu_op;
      late_word_q <= e1_entry[late_slot_d].uop.word;
    end
    late_src_q     <= late_src_d;
    late_operand_q <= late_operand_d;
  end

  mln_alu u_late_alu (
      .op_i    (late_op_q),
      .word_i  (late_word_q),
      .a_i     (late_operand_q[0]),
      .b_i     (late_operand_q[1]),
      .result_o(late_result_o)
  );

  // Multiplier
  logic mul_slot;

  assign mul_slot = is_mul[1];

  mln_multiplier u_multiplier (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .hold_i  (!advance),
      .valid_i (is_mul[0] || is_mul[1]),
      .op_i    (e1_entry[mul_slot].uop.mul_op),
      .word_i  (e1_entry[mul_slot].uop.word),
      .a_i     (e1_operand_a_o[mul_slot]),
      .b_i     (e1_operand_b_o[mul_slot]),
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
      .op_i       (e1_entry[div_slot].uop.div_op),
      .word_i     (e1_entry[div_slot].uop.word),
      .a_i        (e1_operand_a_o[div_slot]),
      .b_i        (e1_operand_b_o[div_slot]),
      .tag_i      (e1_entry[div_slot].uop.rd),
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
  `MLN_ASSERT(branch_operands_in_register,
              is_branch[branch_slot] |-> e1_entry[branch_slot].src_a == mln_pipe_pkg::OperandReady &&
              e1_entry[branch_slot].src_b == mln_pipe_pkg::OperandReady, clk_i, rst_ni)

  // Nothing of the list acts from a dead slot
  `MLN_ASSERT(no_redirect_after_flush, flush_i |-> !e1_redirect_o.valid && !bp_update_o.valid,
              clk_i, rst_ni)
  `MLN_ASSERT(no_redirect_after_kill, kill_q |-> !e1_redirect_o.valid, clk_i, rst_ni)
  `MLN_ASSERT(no_divide_after_flush, flush_i |-> !div_send_i, clk_i, rst_ni)

  // An E1 mispredict in the cycle after a flush, which must not redirect
  `MLN_COVER(cover_shadow_branch_e1, flush_i && e1_valid_q[branch_slot] &&
             e1_payload_q[branch_slot].uop.unit == mln_pkg::UnitBranch &&
             !e1_payload_q[branch_slot].behind && branch_mispredict, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(redirect_valid_known, e1_redirect_o.valid, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(bp_update_valid_known, bp_update_o.valid, clk_i, rst_ni)

endmodule
