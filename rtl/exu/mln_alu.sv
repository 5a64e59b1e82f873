// Integer ALU

`include "mln_assert.svh"

module mln_alu (
    input  mln_pkg::alu_op_e op_i,
    input  logic             word_i,
    input  mln_pkg::xlen_t   a_i,
    input  mln_pkg::xlen_t   b_i,
    output mln_pkg::xlen_t   result_o
);

  import mln_pkg::*;

  localparam int unsigned WordWidth = 32;
  localparam int unsigned UpperWidth = XLen - WordWidth;
  localparam int unsigned ShiftWidth = $clog2(XLen);

  // Adder shared by add, sub and the compares, with the carry-in as a low bit
  logic           subtract;
  logic  [XLen:0] sum_with_carry;
  xlen_t          sum;
  logic           unused_carry_position;

  assign subtract = (op_i != AluAdd);
  assign sum_with_carry = {a_i, 1'b1} + {(subtract ? ~b_i : b_i), subtract};
  assign {sum, unused_carry_position} = sum_with_carry;

  // Signed less-than from the sign bits and the difference
  logic less_signed;
  logic less_unsigned;

  assign less_signed   = (a_i[XLen-1] != b_i[XLen-1]) ? a_i[XLen-1] : sum[XLen-1];
  assign less_unsigned = (a_i[XLen-1] != b_i[XLen-1]) ? b_i[XLen-1] : sum[XLen-1];

  // Shifts
  logic  [ShiftWidth-1:0] shift_amount;
  xlen_t                  shift_source;
  xlen_t                  shift_left;
  xlen_t                  shift_right;

  assign shift_amount = word_i ? {1'b0, b_i[ShiftWidth-2:0]} : b_i[ShiftWidth-1:0];

  // W forms shift the low word, sign- or zero-extended for right shifts
  always_comb begin
    shift_source = a_i;
    if (word_i) begin
      shift_source = {{UpperWidth{(op_i == AluSra) & a_i[WordWidth-1]}}, a_i[WordWidth-1:0]};
    end
  end

  assign shift_left = a_i << shift_amount;
  assign shift_right = xlen_t'($signed(
      {(op_i == AluSra) & shift_source[XLen-1], shift_source}
  ) >>> shift_amount);

  // Result select
  xlen_t result;

  always_comb begin
    unique case (op_i)
      AluAdd, AluSub: result = sum;
      AluSll: result = shift_left;
      AluSlt: result = XLen'(less_signed);
      AluSltu: result = XLen'(less_unsigned);
      AluXor: result = a_i ^ b_i;
      AluSrl, AluSra: result = shift_right;
      AluOr: result = a_i | b_i;
      AluAnd: result = a_i & b_i;
      default: result = '0;
    endcase
  end

  assign result_o = word_i ? {{UpperWidth{result[WordWidth-1]}}, result[WordWidth-1:0]} : result;

endmodule
