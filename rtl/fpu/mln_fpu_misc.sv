// Compare, min and max, sign injection, classify and moves

`include "mln_assert.svh"

module mln_fpu_misc (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               check_i,
    input  mln_pkg::fpu_req_t  req_i,
    output mln_pkg::xlen_t     result_o,
    output mln_pkg::fp_flags_t flags_o
);

  import mln_pkg::*;
  import mln_fpu_pkg::*;

  localparam int unsigned MagnitudeWidth = XLen - 1;
  localparam int unsigned ClassWidth = 10;

  logic        is_double;
  fp_operand_t operand_a;
  fp_operand_t operand_b;

  assign is_double = req_i.fp_double;
  assign operand_a = unpack(req_i.operand_a, is_double);
  assign operand_b = unpack(req_i.operand_b, is_double);

  // Order; the magnitudes of unboxed singles sit in the low bits
  logic [MagnitudeWidth-1:0] magnitude_a;
  logic [MagnitudeWidth-1:0] magnitude_b;
  logic any_nan;
  logic any_signaling;
  logic both_zero;
  logic equal;
  logic less;
  logic less_signed_zero;
  logic magnitude_less;
  logic magnitude_greater;

  always_comb begin
    if (is_double) begin
      magnitude_a = operand_a.bits[MagnitudeWidth-1:0];
      magnitude_b = operand_b.bits[MagnitudeWidth-1:0];
    end else begin
      magnitude_a = MagnitudeWidth'(operand_a.bits[30:0]);
      magnitude_b = MagnitudeWidth'(operand_b.bits[30:0]);
    end
  end

  assign any_nan = operand_a.is_nan || operand_b.is_nan;
  assign any_signaling = operand_a.is_signaling || operand_b.is_signaling;
  assign both_zero = operand_a.is_zero && operand_b.is_zero;
  assign magnitude_less = magnitude_a < magnitude_b;
  assign magnitude_greater = magnitude_b < magnitude_a;
  assign equal = both_zero || (operand_a.sign == operand_b.sign && magnitude_a == magnitude_b);

  // -0 counts as below +0 for min and max, not for the comparisons
  always_comb begin
    if (operand_a.sign != operand_b.sign) begin
      less_signed_zero = operand_a.sign;
    end else begin
      less_signed_zero = operand_a.sign ? magnitude_greater : magnitude_less;
    end
  end

  assign less = less_signed_zero && !both_zero;

  // Class mask
  logic [ClassWidth-1:0] class_mask;

  always_comb begin
    class_mask = '0;
    class_mask[0] = operand_a.sign && operand_a.is_inf;
    class_mask[1] = operand_a.sign && operand_a.is_normal;
    class_mask[2] = operand_a.sign && operand_a.is_subnormal;
    class_mask[3] = operand_a.sign && operand_a.is_zero;
    class_mask[4] = !operand_a.sign && operand_a.is_zero;
    class_mask[5] = !operand_a.sign && operand_a.is_subnormal;
    class_mask[6] = !operand_a.sign && operand_a.is_normal;
    class_mask[7] = !operand_a.sign && operand_a.is_inf;
    class_mask[8] = operand_a.is_signaling;
    class_mask[9] = operand_a.is_nan && !operand_a.is_signaling;
  end

  // FP results
  function automatic xlen_t box(logic [31:0] value);
    return {SingleBox, value};
  endfunction

  function automatic xlen_t with_sign(logic [XLen-2:0] bits, logic sign, logic double_format);
    return double_format ? {sign, bits[XLen-2:0]} : box({sign, bits[30:0]});
  endfunction

  function automatic xlen_t as_result(xlen_t bits, logic double_format);
    return double_format ? bits : box(bits[31:0]);
  endfunction

  xlen_t minimum;
  xlen_t maximum;

  always_comb begin
    if (operand_a.is_nan && operand_b.is_nan) begin
      minimum = canonical_nan(is_double);
      maximum = canonical_nan(is_double);
    end else if (operand_a.is_nan) begin
      minimum = as_result(operand_b.bits, is_double);
      maximum = as_result(operand_b.bits, is_double);
    end else if (operand_b.is_nan) begin
      minimum = as_result(operand_a.bits, is_double);
      maximum = as_result(operand_a.bits, is_double);
    end else begin
      minimum = less_signed_zero ? as_result(operand_a.bits, is_double) :
          as_result(operand_b.bits, is_double);
      maximum = less_signed_zero ? as_result(operand_b.bits, is_double) :
          as_result(operand_a.bits, is_double);
    end
  end

  logic unused_request;
  assign unused_request = ^{req_i.int_word, req_i.int_unsigned, req_i.rm, req_i.operand_c,
                            req_i.tag, operand_a, operand_b};

  // Result select
  always_comb begin
    result_o = '0;
    flags_o  = '0;
    unique case (req_i.op)
      FpuSgnj: result_o = with_sign(operand_a.bits[XLen-2:0], operand_b.sign, is_double);
      FpuSgnjn: result_o = with_sign(operand_a.bits[XLen-2:0], !operand_b.sign, is_double);
      FpuSgnjx:
      result_o = with_sign(operand_a.bits[XLen-2:0], operand_a.sign ^ operand_b.sign, is_double);
      FpuMin: begin
        result_o = minimum;
        flags_o.invalid = any_signaling;
      end
      FpuMax: begin
        result_o = maximum;
        flags_o.invalid = any_signaling;
      end
      FpuEq: begin
        result_o = xlen_t'(equal && !any_nan);
        flags_o.invalid = any_signaling;
      end
      FpuLt: begin
        result_o = xlen_t'(less && !any_nan);
        flags_o.invalid = any_nan;
      end
      FpuLe: begin
        result_o = xlen_t'((less || equal) && !any_nan);
        flags_o.invalid = any_nan;
      end
      FpuClass: result_o = xlen_t'(class_mask);
      FpuMvXF: begin
        result_o = is_double ? req_i.operand_a : {{32{req_i.operand_a[31]}}, req_i.operand_a[31:0]};
      end
      FpuMvFX: result_o = is_double ? req_i.operand_a : box(req_i.operand_a[31:0]);
      default: ;
    endcase
  end

  `MLN_ASSERT(compare_is_bit,
              check_i && req_i.op inside {FpuEq, FpuLt, FpuLe} |-> result_o[XLen-1:1] == '0,
              clk_i, rst_ni)
  `MLN_ASSERT(lt_excludes_eq, check_i |-> any_nan || !(less && equal), clk_i, rst_ni)

  logic unused_check;
  assign unused_check = check_i;

endmodule
