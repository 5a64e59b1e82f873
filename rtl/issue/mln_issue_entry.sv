// E1 entries and the LSU request of the issuing pair

`include "mln_assert.svh"

module mln_issue_entry (
    input logic clk_i,
    input logic rst_ni,

    // Issuing pair
    input logic          [mln_pipe_pkg::NumSlots-1:0] take_i,
    input mln_pkg::uop_t                              uop_i [mln_pipe_pkg::NumSlots],
    input logic                                       late_i[mln_pipe_pkg::NumSlots],
    input mln_pkg::seq_t                              seq_i [mln_pipe_pkg::NumSlots],
    input logic                                       behind_i,
    input mln_pkg::na_tag_t                           tag_i,
    input logic                                       poison_i,
    input mln_pkg::sq_index_t                         sq_index_i,
    input mln_pkg::sq_pointer_t                       sq_age_i,
    input mln_pkg::spec_ctl_t                         spec_ctl_i,
    input logic                                       speculative_i,

    // Integer operands from the bypass, and the FP side's operands
    input mln_pkg::xlen_t             operand_value_i [mln_pipe_pkg::NumSlots][2],
    input logic                       operand_na_i    [mln_pipe_pkg::NumSlots][2],
    input mln_pipe_pkg::operand_src_e operand_source_i[mln_pipe_pkg::NumSlots][2],
    input logic [mln_pipe_pkg::NumSlots-1:0] fp_i,
    input mln_pkg::xlen_t             fp_operand_i[3],
    input logic                       fp_na_i     [3],

    output mln_pipe_pkg::pipe_entry_t issued_o[mln_pipe_pkg::NumSlots],
    output mln_pkg::lsu_req_t         lsu_req_o
);

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  mln_pipe_pkg::pipe_entry_t issued[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_issued
    always_comb begin
      issued[slot] = '0;
      issued[slot].valid = take_i[slot];
      issued[slot].uop = uop_i[slot];
      issued[slot].late = late_i[slot];
      issued[slot].barrier = mln_pipe_pkg::is_barrier(uop_i[slot].unit, uop_i[slot].lsu_op,
                                                      uop_i[slot].exception.valid);
      issued[slot].kind = mln_pipe_pkg::result_kind(
          uop_i[slot].unit, uop_i[slot].exception.valid, late_i[slot]);
      issued[slot].next_pc =
          mln_pipe_pkg::fallthrough(uop_i[slot].pc, uop_i[slot].compressed);
      issued[slot].operand_a = operand_value_i[slot][0];
      issued[slot].src_a = operand_source_i[slot][0];
      issued[slot].operand_b = operand_value_i[slot][1];
      issued[slot].src_b = operand_source_i[slot][1];
      issued[slot].na_a = operand_na_i[slot][0];
      issued[slot].na_b = operand_na_i[slot][1];
      issued[slot].behind = behind_i;
      issued[slot].seq = seq_i[slot];
      issued[slot].tag = tag_i;
      issued[slot].poisoned = slot == 0 && poison_i;

      // FP operands, and the integer source of an FPU op, come from the FP side
      if (fp_i[slot] && (uop_i[slot].rs1_fp || uop_i[slot].unit == mln_pkg::UnitFpu)) begin
        issued[slot].operand_a = fp_operand_i[0];
        issued[slot].src_a     = mln_pipe_pkg::OperandReady;
        issued[slot].na_a      = fp_na_i[0];
      end
      if (fp_i[slot] && uop_i[slot].rs2_fp) begin
        issued[slot].operand_b = fp_operand_i[1];
        issued[slot].src_b     = mln_pipe_pkg::OperandReady;
        issued[slot].na_b      = fp_na_i[1];
      end
      if (fp_i[slot] && uop_i[slot].rs3_fp) begin
        issued[slot].operand_c = fp_operand_i[2];
        issued[slot].na_c      = fp_na_i[2];
      end

      // ALU operand select
      if (uop_i[slot].unit == mln_pkg::UnitAlu) begin
        unique case (uop_i[slot].opa_sel)
          mln_pkg::OpaPc: begin
            issued[slot].operand_a = uop_i[slot].pc;
            issued[slot].src_a     = mln_pipe_pkg::OperandReady;
            issued[slot].na_a      = 1'b0;
          end
          mln_pkg::OpaZero: begin
            issued[slot].operand_a = '0;
            issued[slot].src_a     = mln_pipe_pkg::OperandReady;
            issued[slot].na_a      = 1'b0;
          end
          default: ;
        endcase
        unique case (uop_i[slot].opb_sel)
          mln_pkg::OpbImm: begin
            issued[slot].operand_b = mln_pkg::xlen_t'($signed(uop_i[slot].imm));
            issued[slot].src_b     = mln_pipe_pkg::OperandReady;
            issued[slot].na_b      = 1'b0;
          end
          mln_pkg::OpbInstrLength: begin
            issued[slot].operand_b = uop_i[slot].compressed ? mln_pkg::xlen_t'(2) :
                mln_pkg::xlen_t'(4);
            issued[slot].src_b = mln_pipe_pkg::OperandReady;
            issued[slot].na_b  = 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // LSU request for the memory op entering E1. A pair never holds two memory
  // ops, so the slot is chosen from the uops alone and the take only sets the
  // valid.
  logic lsu_slot;

  assign lsu_slot = mln_pipe_pkg::is_memory(uop_i[1].unit, uop_i[1].exception.valid) &&
      !mln_pipe_pkg::is_memory(uop_i[0].unit, uop_i[0].exception.valid);

  always_comb begin
    lsu_req_o = '0;
    lsu_req_o.valid = take_i[lsu_slot] &&
        mln_pipe_pkg::is_memory(uop_i[lsu_slot].unit, uop_i[lsu_slot].exception.valid);
    lsu_req_o.op = uop_i[lsu_slot].lsu_op;
    lsu_req_o.amo_op = uop_i[lsu_slot].amo_op;
    lsu_req_o.size = uop_i[lsu_slot].mem_size;
    lsu_req_o.mem_unsigned = uop_i[lsu_slot].mem_unsigned;
    lsu_req_o.aq = uop_i[lsu_slot].aq;
    lsu_req_o.rl = uop_i[lsu_slot].rl;
    lsu_req_o.base = operand_value_i[lsu_slot][0];
    lsu_req_o.offset = uop_i[lsu_slot].imm;
    lsu_req_o.store_data = uop_i[lsu_slot].rs2_fp ? fp_operand_i[1] : operand_value_i[lsu_slot][1];
    lsu_req_o.rs1_zero = uop_i[lsu_slot].rs1 == '0;
    lsu_req_o.rs2_zero = uop_i[lsu_slot].rs2 == '0 && !uop_i[lsu_slot].rs2_fp;
    lsu_req_o.seq = seq_i[lsu_slot];
    lsu_req_o.epoch = behind_i ? spec_ctl_i.oldest_epoch : spec_ctl_i.current_epoch;
    lsu_req_o.speculative = behind_i || speculative_i;
    lsu_req_o.behind = behind_i;
    lsu_req_o.scout = !behind_i && spec_ctl_i.mode == mln_pkg::ModeScout;
    lsu_req_o.base_na = operand_na_i[lsu_slot][0];
    lsu_req_o.data_na = uop_i[lsu_slot].rs2_fp ? fp_na_i[1] : operand_na_i[lsu_slot][1];
    lsu_req_o.sq_index = sq_index_i;
    lsu_req_o.sq_age = sq_age_i;
  end

  assign issued_o = issued;

  logic unused_control;
  assign unused_control = ^{spec_ctl_i.commit, spec_ctl_i.commit_epoch, spec_ctl_i.fail,
                            spec_ctl_i.fail_epochs};

  `MLN_ASSERT(one_memory_op, !(mln_pipe_pkg::is_memory(
              uop_i[0].unit, uop_i[0].exception.valid) && mln_pipe_pkg::is_memory(
              uop_i[1].unit, uop_i[1].exception.valid) && take_i[1]), clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(lsu_req_known, lsu_req_o.valid, clk_i, rst_ni)

endmodule
