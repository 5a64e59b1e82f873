// Multiply-add stage 1: unpack, special cases, addend alignment, partial products

`include "mln_assert.svh"

// The front half of the multiply-add. It unpacks the operands, decides the
// special results, works out the addend shift from the exponents and forms
// the eight partial products of the 53 x 53 multiply, all into the stage-1
// register, so that the half can be laid out alone with flops on its outputs.
// The multiplier and the exponent arithmetic start on the raw operand fields
// and the operation picks its case at the end, which keeps the opcode decode
// and the unboxing off the input paths.
module mln_fpu_fma_front (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    advance_i,
    input  mln_pkg::fpu_req_t                                       req_i,
    output mln_fpu_pkg::fma_stage1_t                                s1_o,
    output mln_fpu_pkg::partial_t    [mln_fpu_pkg::NumPartials-1:0] partial_o
);

  import mln_pkg::*;
  import mln_fpu_pkg::*;

  localparam int unsigned IntWidth = XLen;

  // Operand classes and the operation
  logic        is_double;
  logic        is_add_sub;
  logic        is_mul;
  logic        is_from_int;
  logic        is_from_float;
  logic        negate_product;
  logic        negate_addend;
  fp_operand_t operand_a;
  fp_operand_t operand_b;
  fp_operand_t operand_c;
  fp_operand_t multiplier;
  fp_operand_t addend;
  fp_operand_t one;

  assign is_double = req_i.fp_double;
  assign is_add_sub = (req_i.op == FpuAdd) || (req_i.op == FpuSub);
  assign is_mul = (req_i.op == FpuMul);
  assign is_from_int = (req_i.op == FpuCvtIF);
  assign is_from_float = (req_i.op == FpuCvtFF);
  assign negate_product = (req_i.op == FpuNmsub) || (req_i.op == FpuNmadd);
  assign negate_addend = (req_i.op == FpuMsub) || (req_i.op == FpuNmadd) || (req_i.op == FpuSub);

  assign operand_a = unpack(req_i.operand_a, is_from_float ? !is_double : is_double);
  assign operand_b = unpack(req_i.operand_b, is_double);
  assign operand_c = unpack(req_i.operand_c, is_double);

  always_comb begin
    one = '0;
    one.exponent = is_double ? ExpFieldWidth'(DoubleBias) : ExpFieldWidth'(SingleBias);
    one.mantissa = {1'b1, FractionWidth'(0)};
    one.is_normal = 1'b1;
  end

  // fadd and fsub multiply by one; fmul adds a zero of the product's sign
  logic product_sign;
  logic addend_sign;
  logic effective_subtraction;

  always_comb begin
    multiplier = is_add_sub ? one : operand_b;
    addend = is_add_sub ? operand_b : operand_c;
    if (is_mul) begin
      addend = '0;
      addend.is_zero = 1'b1;
    end
  end

  assign product_sign = operand_a.sign ^ multiplier.sign ^ negate_product;
  assign addend_sign = is_mul ? product_sign : addend.sign ^ negate_addend;
  assign effective_subtraction = product_sign ^ addend_sign;

  // Special operands
  special_t special_fma;
  special_t special_convert;
  special_t special;
  logic     any_nan;
  logic     any_signaling;
  logic     infinity_times_zero;
  logic     product_infinite;

  assign any_nan = operand_a.is_nan || multiplier.is_nan || addend.is_nan;
  assign any_signaling = operand_a.is_signaling || multiplier.is_signaling || addend.is_signaling;
  assign infinity_times_zero = (operand_a.is_inf && multiplier.is_zero) ||
      (operand_a.is_zero && multiplier.is_inf);
  assign product_infinite = operand_a.is_inf || multiplier.is_inf;

  always_comb begin
    special_fma = '0;
    if (any_nan || infinity_times_zero) begin
      special_fma.valid = 1'b1;
      special_fma.result = canonical_nan(is_double);
      special_fma.flags.invalid = any_signaling || infinity_times_zero;
    end else if (product_infinite && addend.is_inf && effective_subtraction) begin
      special_fma.valid = 1'b1;
      special_fma.result = canonical_nan(is_double);
      special_fma.flags.invalid = 1'b1;
    end else if (product_infinite) begin
      special_fma.valid  = 1'b1;
      special_fma.result = infinity(is_double, product_sign);
    end else if (addend.is_inf) begin
      special_fma.valid  = 1'b1;
      special_fma.result = infinity(is_double, addend_sign);
    end
  end

  always_comb begin
    special_convert = '0;
    if (operand_a.is_nan) begin
      special_convert.valid = 1'b1;
      special_convert.result = canonical_nan(is_double);
      special_convert.flags.invalid = operand_a.is_signaling;
    end else if (operand_a.is_inf) begin
      special_convert.valid  = 1'b1;
      special_convert.result = infinity(is_double, operand_a.sign);
    end else if (operand_a.is_zero) begin
      special_convert.valid  = 1'b1;
      special_convert.result = signed_zero(is_double, operand_a.sign);
    end
  end

  always_comb begin
    special = '0;
    if (is_from_float) begin
      special = special_convert;
    end else if (!is_from_int) begin
      special = special_fma;
    end
  end

  // Raw fields for the datapath. An operand that is not NaN-boxed reads as a
  // NaN, whose special result replaces the datapath's in stage 4, so the
  // multiplier and the exponents can take the low word as it is.
  raw_operand_t raw_a;
  raw_operand_t raw_b;
  raw_operand_t raw_c;
  mantissa_t    mantissa_a;
  mantissa_t    mantissa_b;
  mantissa_t    mantissa_c;
  exp_t         exponent_a;
  exp_t         exponent_b;
  exp_t         exponent_c;
  logic         raw_zero_a;
  logic         raw_zero_b;
  logic         raw_zero_c;

  assign raw_a = raw_fields(req_i.operand_a[XLen-2:0], is_double);
  assign raw_b = raw_fields(req_i.operand_b[XLen-2:0], is_double);
  assign raw_c = raw_fields(req_i.operand_c[XLen-2:0], is_double);
  assign mantissa_a = raw_a.mantissa;
  assign mantissa_b = raw_b.mantissa;
  assign mantissa_c = raw_c.mantissa;
  assign exponent_a = raw_a.exponent;
  assign exponent_b = raw_b.exponent;
  assign exponent_c = raw_c.exponent;
  assign raw_zero_a = (mantissa_a == '0);
  assign raw_zero_b = (mantissa_b == '0);
  assign raw_zero_c = (mantissa_c == '0);

  // Addend alignment, worked out for a multiply-add (a x b + c) and for an
  // add (a x 1 + b) side by side. The addend's unit bit sits ProductToTop bits
  // above the product's at equal exponents. An addend more than that far above
  // turns the product into sticky bits, one too far below is sticky itself.
  exp_t exponent_product;
  exp_t exponent_top_product;
  exp_t exponent_top_sum;
  alignment_t align_fma;
  alignment_t align_add;
  alignment_t align_mul;
  alignment_t alignment;

  assign exponent_product = exponent_a + exponent_b - bias(is_double);
  assign exponent_top_product = exponent_product + exp_t'(ProductToTop);
  assign exponent_top_sum = exponent_a + exp_t'(ProductToTop);

  assign align_fma = align_addend(exponent_product, exponent_top_product, exponent_c, raw_zero_c,
                                  raw_zero_a || raw_zero_b);
  assign align_add = align_addend(exponent_a, exponent_top_sum, exponent_b, raw_zero_b, raw_zero_a);
  assign align_mul = '{shamt: ShamtWidth'(AlignedWidth), exponent_top: exponent_top_product};

  always_comb begin
    alignment = align_fma;
    if (is_add_sub) begin
      alignment = align_add;
    end else if (is_mul) begin
      alignment = align_mul;
    end
  end

  // Integer source for conversions to FP
  xlen_t integer_source;
  logic  integer_negative;
  xlen_t integer_magnitude;

  always_comb begin
    integer_source = req_i.operand_a;
    if (req_i.int_word) begin
      integer_source = req_i.int_unsigned ? {32'b0, req_i.operand_a[31:0]} :
          {{32{req_i.operand_a[31]}}, req_i.operand_a[31:0]};
    end
  end

  assign integer_negative  = !req_i.int_unsigned && integer_source[IntWidth-1];
  assign integer_magnitude = integer_negative ? -integer_source : integer_source;

  logic unused_fields;
  assign unused_fields = ^{req_i.tag, operand_a, multiplier, addend};

  // Partial products of a x b. An add multiplies by one instead, so its rows
  // are the chunks of a placed at the hidden bit of b, in chunk NumChunks - 1.
  localparam int unsigned OneChunkShift = FractionWidth - (NumChunks - 1) * ChunkWidth;

  partial_t [NumPartials-1:0] partial_product;
  partial_t [NumPartials-1:0] partial_add;
  partial_t [NumPartials-1:0] partial;
  logic [NumChunks*ChunkWidth-1:0] multiplier_wide;

  assign multiplier_wide = (NumChunks * ChunkWidth)'(mantissa_b);

  for (genvar chunk = 0; chunk < NumChunks; chunk++) begin : g_partial
    logic [ChunkWidth-1:0] multiplier_chunk;
    assign multiplier_chunk = multiplier_wide[chunk*ChunkWidth+:ChunkWidth];
    assign partial_product[2*chunk] = PartialWidth'(mantissa_a[ProductLowWidth-1:0]) *
        PartialWidth'(multiplier_chunk);
    assign partial_product[2*chunk+1] =
        PartialWidth'(mantissa_a[Precision-1:ProductLowWidth]) * PartialWidth'(multiplier_chunk);
  end

  always_comb begin
    partial_add = '0;
    partial_add[NumPartials-2] = PartialWidth'(mantissa_a[ProductLowWidth-1:0]) << OneChunkShift;
    partial_add[NumPartials-1] = PartialWidth'(mantissa_a[Precision-1:ProductLowWidth]) <<
        OneChunkShift;
  end

  assign partial = is_add_sub ? partial_add : partial_product;

  // Stage 1 register
  fma_stage1_t s1_d;

  always_comb begin
    s1_d.is_double = is_double;
    s1_d.rm = round_mode_e'(req_i.rm);
    s1_d.convert = is_from_int || is_from_float;
    s1_d.special = special;
    s1_d.addend_mantissa = is_mul ? '0 : (is_add_sub ? mantissa_b : mantissa_c);
    s1_d.addend_shamt = alignment.shamt;
    s1_d.effective_subtraction = effective_subtraction;
    s1_d.addend_sign = addend_sign;
    if (is_from_int) begin
      s1_d.convert_value = integer_magnitude;
      s1_d.exponent_top = bias(is_double) + exp_t'(IntWidth - 1);
      s1_d.sign = integer_negative;
    end else if (is_from_float) begin
      s1_d.convert_value = {operand_a.mantissa, (IntWidth - Precision)'(0)};
      s1_d.exponent_top = effective_exponent(operand_a.exponent) - bias(!is_double) +
          bias(is_double);
      s1_d.sign = operand_a.sign;
    end else begin
      s1_d.convert_value = '0;
      s1_d.exponent_top = alignment.exponent_top;
      s1_d.sign = product_sign;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s1_o <= s1_d;
      partial_o <= partial;
    end
  end

  `MLN_ASSERT_KNOWN(advance_known, advance_i, clk_i, rst_ni)
  `MLN_ASSERT(shift_in_range, s1_d.addend_shamt <= ShamtWidth'(AlignedWidth), clk_i, rst_ni)

endmodule
