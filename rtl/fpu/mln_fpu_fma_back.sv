// Multiply-add stages 2 to 4: product sum, addend shift, add, round

`include "mln_assert.svh"

// The back half of the multiply-add. Stage 2 sums the partial products and
// shifts the addend into the 3p + 5 bit sum window, stage 3 adds, or forms
// both differences so that no negation follows the adder, and counts leading
// zeros, and stage 4 rounds into the result register. Conversions to FP skip
// the multiply and enter the window in stage 3.
module mln_fpu_fma_back (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    advance_i,
    input  logic                     [3:1]                          stage_valid_i,
    input  mln_fpu_pkg::fma_stage1_t                                s1_i,
    input  mln_fpu_pkg::partial_t    [mln_fpu_pkg::NumPartials-1:0] partial_i,
    output mln_pkg::xlen_t                                          result_o,
    output mln_pkg::fp_flags_t                                      flags_o
);

  import mln_pkg::*;
  import mln_fpu_pkg::*;

  localparam int unsigned IntWidth = XLen;

  typedef logic [AlignedWidth-1:0] aligned_t;

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------

  logic [ProductWidth-1:0] product;

  always_comb begin
    product = '0;
    for (int chunk = 0; chunk < NumChunks; chunk++) begin
      product += ProductWidth'(partial_i[2*chunk]) << (chunk * ChunkWidth);
      product += ProductWidth'(partial_i[2*chunk+1]) << (chunk * ChunkWidth + ProductLowWidth);
    end
  end

  aligned_t addend_aligned;
  aligned_t addend_lost;
  logic     addend_sticky;

  assign {addend_aligned, addend_lost} =
      {s1_i.addend_mantissa, (2 * AlignedWidth - Precision)'(0)} >> s1_i.addend_shamt;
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
    s2_d.is_double = s1_i.is_double;
    s2_d.rm = s1_i.rm;
    s2_d.convert = s1_i.convert;
    s2_d.convert_value = s1_i.convert_value;
    s2_d.exponent_top = s1_i.exponent_top;
    s2_d.sign = s1_i.sign;
    s2_d.addend_sign = s1_i.addend_sign;
    s2_d.effective_subtraction = s1_i.effective_subtraction;
    s2_d.addend_sticky = addend_sticky;
    s2_d.special = s1_i.special;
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
  `MLN_ASSERT(shift_in_range, stage_valid_i[1] |-> s1_i.addend_shamt <= ShamtWidth'(AlignedWidth),
              clk_i, rst_ni)

  logic unused_stage_valid;
  assign unused_stage_valid = ^stage_valid_i;

endmodule
