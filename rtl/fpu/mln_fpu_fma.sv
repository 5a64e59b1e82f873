// Fused multiply-add pipeline, also used by conversions to FP

`include "mln_assert.svh"

// Stage 1 unpacks the operands, forms eight partial products of the 53 x 53
// multiply and works out the addend alignment from the exponents. Stage 2 sums
// the partial products and shifts the addend into the 3p + 5 bit sum window.
// Stage 3 adds, or forms both differences so that no negation follows the
// adder, and counts leading zeros; stage 4 rounds. Conversions to FP skip the
// multiply and enter the window in stage 3.
module mln_fpu_fma (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     advance_i,
    input  logic               [3:1] stage_valid_i,
    input  mln_pkg::fpu_req_t        req_i,
    output mln_pkg::xlen_t           result_o,
    output mln_pkg::fp_flags_t       flags_o
);

  import mln_pkg::*;
  import mln_fpu_pkg::*;

  localparam int unsigned ProductLowWidth = 27;
  localparam int unsigned ChunkWidth = 14;
  localparam int unsigned NumChunks = 4;
  localparam int unsigned PartialWidth = ProductLowWidth + ChunkWidth;
  localparam int unsigned NumPartials = 2 * NumChunks;
  localparam int unsigned AlignedWidth = SumTop + 1;
  localparam int unsigned ShamtWidth = $clog2(AlignedWidth + 1);
  localparam int unsigned IntWidth = XLen;

  typedef logic [PartialWidth-1:0] partial_t;
  typedef logic [AlignedWidth-1:0] aligned_t;

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------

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

  // Addend alignment: the addend's unit bit sits ProductToTop bits above the
  // product's at equal exponents. An addend more than that far above turns the
  // product into sticky bits, one too far below is sticky itself.
  exp_t exponent_a;
  exp_t exponent_b;
  exp_t exponent_c;
  exp_t exponent_product;
  exp_t exponent_difference;
  exp_t exponent_top_product;
  exp_t exponent_top_fma;
  logic [ShamtWidth-1:0] addend_shamt;
  logic product_zero;

  assign exponent_a = effective_exponent(operand_a.exponent);
  assign exponent_b = effective_exponent(multiplier.exponent);
  assign exponent_c = effective_exponent(addend.exponent);
  assign exponent_product = exponent_a + exponent_b - bias(is_double);
  assign exponent_difference = exponent_c - exponent_product;
  assign exponent_top_product = exponent_product + exp_t'(ProductToTop);
  assign product_zero = operand_a.is_zero || multiplier.is_zero;

  always_comb begin
    if (addend.is_zero) begin
      addend_shamt = ShamtWidth'(AlignedWidth);
      exponent_top_fma = exponent_top_product;
    end else if (product_zero || $signed(exponent_difference) > $signed(exp_t'(ProductToTop))) begin
      addend_shamt = '0;
      exponent_top_fma = exponent_c;
    end else if ($signed(exponent_difference) < -$signed(exp_t'(ProductWidth + 1))) begin
      addend_shamt = ShamtWidth'(AlignedWidth);
      exponent_top_fma = exponent_top_product;
    end else begin
      addend_shamt = ShamtWidth'(exp_t'(ProductToTop) - exponent_difference);
      exponent_top_fma = exponent_top_product;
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

  // Partial products
  partial_t [NumPartials-1:0] partial;
  logic [NumChunks*ChunkWidth-1:0] multiplier_wide;

  assign multiplier_wide = (NumChunks * ChunkWidth)'(multiplier.mantissa);

  for (genvar chunk = 0; chunk < NumChunks; chunk++) begin : g_partial
    logic [ChunkWidth-1:0] multiplier_chunk;
    assign multiplier_chunk = multiplier_wide[chunk*ChunkWidth+:ChunkWidth];
    assign partial[2*chunk] = PartialWidth'(operand_a.mantissa[ProductLowWidth-1:0]) *
        PartialWidth'(multiplier_chunk);
    assign partial[2*chunk+1] = PartialWidth'(operand_a.mantissa[Precision-1:ProductLowWidth]) *
        PartialWidth'(multiplier_chunk);
  end

  // Stage 1 register
  typedef struct packed {
    logic                  is_double;
    round_mode_e           rm;
    logic                  convert;
    xlen_t                 convert_value;
    exp_t                  exponent_top;
    logic                  sign;
    logic                  addend_sign;
    logic                  effective_subtraction;
    mantissa_t             addend_mantissa;
    logic [ShamtWidth-1:0] addend_shamt;
    special_t              special;
  } stage1_t;

  stage1_t s1_d, s1_q;
  partial_t [NumPartials-1:0] partial_q;

  always_comb begin
    s1_d.is_double = is_double;
    s1_d.rm = round_mode_e'(req_i.rm);
    s1_d.convert = is_from_int || is_from_float;
    s1_d.special = special;
    s1_d.addend_mantissa = addend.mantissa;
    s1_d.addend_shamt = addend_shamt;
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
      s1_d.exponent_top = exponent_top_fma;
      s1_d.sign = product_sign;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s1_q <= s1_d;
      partial_q <= partial;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------

  logic [ProductWidth-1:0] product;

  always_comb begin
    product = '0;
    for (int chunk = 0; chunk < NumChunks; chunk++) begin
      product += ProductWidth'(partial_q[2*chunk]) << (chunk * ChunkWidth);
      product += ProductWidth'(partial_q[2*chunk+1]) << (chunk * ChunkWidth + ProductLowWidth);
    end
  end

  aligned_t addend_aligned;
  aligned_t addend_lost;
  logic     addend_sticky;

  assign {addend_aligned, addend_lost} =
      {s1_q.addend_mantissa, (2 * AlignedWidth - Precision)'(0)} >> s1_q.addend_shamt;
  assign addend_sticky = (addend_lost != '0);

  typedef struct packed {
    logic        is_double;
    round_mode_e rm;
    logic        convert;
    xlen_t       convert_value;
    exp_t        exponent_top;
    logic        sign;
    logic        addend_sign;
    logic        effective_subtraction;
    logic        addend_sticky;
    special_t    special;
  } stage2_t;

  stage2_t s2_d, s2_q;
  logic [ProductWidth-1:0] product_q;
  aligned_t addend_q;

  always_comb begin
    s2_d.is_double = s1_q.is_double;
    s2_d.rm = s1_q.rm;
    s2_d.convert = s1_q.convert;
    s2_d.convert_value = s1_q.convert_value;
    s2_d.exponent_top = s1_q.exponent_top;
    s2_d.sign = s1_q.sign;
    s2_d.addend_sign = s1_q.addend_sign;
    s2_d.effective_subtraction = s1_q.effective_subtraction;
    s2_d.addend_sticky = addend_sticky;
    s2_d.special = s1_q.special;
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_q <= s2_d;
      product_q <= product;
      addend_q <= addend_aligned;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3
  // ---------------------------------------------------------------------------

  // With an effective subtraction both differences are formed. The addend can
  // exceed the product only when none of its bits were shifted out, so then
  // C - P is exact; otherwise the carry-in is held back to account for the
  // lost bits, which keeps P - C truncated with the sticky set.
  sum_t product_window;
  sum_t addend_window;
  logic [SumWidth:0] sum_product_first;
  sum_t sum_addend_first;
  logic sum_negative;
  sum_t sum_fma;
  sum_t sum;
  logic sum_sign;

  assign product_window = SumWidth'({product_q, ProductShift'(0)});
  assign addend_window  = SumWidth'(addend_q);

  always_comb begin
    if (s2_q.effective_subtraction) begin
      sum_product_first = {1'b0, product_window} + {1'b1, ~addend_window} +
          (SumWidth + 1)'(!s2_q.addend_sticky);
    end else begin
      sum_product_first = {1'b0, product_window} + {1'b0, addend_window};
    end
  end

  assign sum_addend_first = addend_window - product_window;
  assign sum_negative = s2_q.effective_subtraction && sum_product_first[SumWidth];
  assign sum_fma = sum_negative ? sum_addend_first : sum_product_first[SumWidth-1:0];

  always_comb begin
    sum = sum_fma;
    sum_sign = sum_negative ? s2_q.addend_sign : s2_q.sign;
    if (s2_q.convert) begin
      sum = SumWidth'({s2_q.convert_value, (SumTop + 1 - IntWidth)'(0)});
      sum_sign = s2_q.sign;
    end
  end

  logic [LzWidth-1:0] leading_zeros;
  logic               unused_sum_zero;

  mln_fpu_lzc #(
      .Width     (SumWidth),
      .CountWidth(LzWidth)
  ) u_lzc (
      .value_i(sum),
      .count_o(leading_zeros),
      .zero_o (unused_sum_zero)
  );

  // An exact zero from operands of opposite sign is +0, or -0 rounding down
  logic zero_sign;

  assign zero_sign = (s2_q.effective_subtraction && !s2_q.convert) ?
      (s2_q.rm == RoundDown) : s2_q.sign;

  typedef struct packed {
    logic               is_double;
    round_mode_e        rm;
    exp_t               exponent_top;
    logic               sign;
    logic               zero_sign;
    logic               sticky;
    logic [LzWidth-1:0] leading_zeros;
    special_t           special;
  } stage3_t;

  stage3_t s3_d, s3_q;
  sum_t sum_q;

  always_comb begin
    s3_d.is_double = s2_q.is_double;
    s3_d.rm = s2_q.rm;
    s3_d.exponent_top = s2_q.exponent_top;
    s3_d.sign = sum_sign;
    s3_d.zero_sign = zero_sign;
    s3_d.sticky = s2_q.addend_sticky && !s2_q.convert;
    s3_d.leading_zeros = leading_zeros;
    s3_d.special = s2_q.special;
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s3_q  <= s3_d;
      sum_q <= sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4
  // ---------------------------------------------------------------------------

  xlen_t     rounded_result;
  fp_flags_t rounded_flags;

  mln_fpu_round u_round (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .check_i    (stage_valid_i[3] && !s3_q.special.valid),
      .sum_i      (sum_q),
      .lz_i       (s3_q.leading_zeros),
      .exp_top_i  (s3_q.exponent_top),
      .sign_i     (s3_q.sign),
      .sticky_i   (s3_q.sticky),
      .zero_sign_i(s3_q.zero_sign),
      .double_i   (s3_q.is_double),
      .rm_i       (s3_q.rm),
      .result_o   (rounded_result),
      .flags_o    (rounded_flags)
  );

  // The result is registered here rather than in mln_fpu, so that the
  // multiply-add can be laid out alone with flops on both of its edges
  xlen_t     result_q;
  fp_flags_t flags_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      result_q <= s3_q.special.valid ? s3_q.special.result : rounded_result;
      flags_q  <= s3_q.special.valid ? s3_q.special.flags : rounded_flags;
    end
  end

  assign result_o = result_q;
  assign flags_o  = flags_q;

  // The addend wins a subtraction only when none of its bits were shifted out
  `MLN_ASSERT(addend_exceeds_only_exact, stage_valid_i[2] && sum_negative |-> !s2_q.addend_sticky,
              clk_i, rst_ni)
  `MLN_ASSERT(shift_in_range, stage_valid_i[1] |-> s1_q.addend_shamt <= ShamtWidth'(AlignedWidth),
              clk_i, rst_ni)

  logic unused_stage_valid;
  assign unused_stage_valid = ^stage_valid_i;

endmodule
