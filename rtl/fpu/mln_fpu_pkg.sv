// FPU internal types and helpers

package mln_fpu_pkg;

  import mln_pkg::*;

  // Both formats share one datapath with double width. Single mantissas are
  // left-aligned in the 53-bit field and single exponents keep their own
  // bias, so only the rounding point and the exponent limits differ.
  localparam int unsigned Precision = 53;
  localparam int unsigned FractionWidth = Precision - 1;
  localparam int unsigned SingleFractionWidth = 23;
  localparam int unsigned SinglePad = FractionWidth - SingleFractionWidth;
  localparam int unsigned ExpFieldWidth = 11;
  localparam int unsigned SingleExpFieldWidth = 8;

  // Internal exponents are signed and wide enough for a product of two
  // largest doubles and for the offsets of the rounder
  localparam int unsigned ExpWidth = 14;

  localparam int unsigned DoubleBias = 1023;
  localparam int unsigned SingleBias = 127;
  localparam int unsigned DoubleExpMax = 2047;
  localparam int unsigned SingleExpMax = 255;

  // Sum window of the multiply-add, carry bit on top: a 2p-bit product with
  // two bits below it and p + 3 bits above for the addend
  localparam int unsigned SumWidth = 3 * Precision + 5;
  localparam int unsigned SumTop = SumWidth - 2;
  localparam int unsigned ProductWidth = 2 * Precision;
  localparam int unsigned ProductShift = 2;

  // Exponent of the sum's top data bit above the product's unit bit
  localparam int unsigned ProductToTop = SumTop - (ProductWidth - 2 + ProductShift);

  localparam int unsigned LzWidth = 8;

  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [Precision-1:0] mantissa_t;
  typedef logic [SumWidth-1:0] sum_t;

  localparam xlen_t CanonicalNanDouble = 64'h7FF8_0000_0000_0000;
  localparam xlen_t CanonicalNanSingle = 64'hFFFF_FFFF_7FC0_0000;
  localparam logic [31:0] SingleBox = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    RoundNearestEven = 3'd0,
    RoundTowardZero  = 3'd1,
    RoundDown        = 3'd2,
    RoundUp          = 3'd3,
    RoundNearestMax  = 3'd4
  } round_mode_e;

  // Operand after unboxing, in the shared layout
  typedef struct packed {
    logic                     sign;
    logic [ExpFieldWidth-1:0] exponent;
    mantissa_t                mantissa;
    logic                     is_zero;
    logic                     is_subnormal;
    logic                     is_normal;
    logic                     is_inf;
    logic                     is_nan;
    logic                     is_signaling;
    xlen_t                    bits;
  } fp_operand_t;

  // Result fixed by the operand classes alone
  typedef struct packed {
    logic      valid;
    xlen_t     result;
    fp_flags_t flags;
  } special_t;

  // Multiply-add: eight partial products of the 53 x 53 multiply, and the
  // stage-1 register that passes from the front half to the back half
  localparam int unsigned ProductLowWidth = 27;
  localparam int unsigned ChunkWidth = 14;
  localparam int unsigned NumChunks = 4;
  localparam int unsigned PartialWidth = ProductLowWidth + ChunkWidth;
  localparam int unsigned NumPartials = 2 * NumChunks;
  localparam int unsigned AlignedWidth = SumTop + 1;
  localparam int unsigned ShamtWidth = $clog2(AlignedWidth + 1);

  typedef logic [PartialWidth-1:0] partial_t;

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
  } fma_stage1_t;

  // Addend shift and the exponent of the sum window's top bit
  typedef struct packed {
    logic [ShamtWidth-1:0] shamt;
    exp_t                  exponent_top;
  } alignment_t;

  function automatic xlen_t unbox(xlen_t value, logic is_double);
    if (is_double || value[63:32] == SingleBox) begin
      return value;
    end
    return CanonicalNanSingle;
  endfunction

  function automatic fp_operand_t unpack(xlen_t value, logic is_double);
    fp_operand_t operand;
    xlen_t       boxed;
    logic        exponent_zero;
    logic        exponent_ones;
    logic        fraction_zero;
    logic        quiet_bit;

    boxed = unbox(value, is_double);
    operand = '0;
    operand.bits = is_double ? boxed : {32'b0, boxed[31:0]};
    if (is_double) begin
      operand.sign = boxed[63];
      operand.exponent = boxed[62:52];
      operand.mantissa[FractionWidth-1:0] = boxed[51:0];
      exponent_zero = (boxed[62:52] == '0);
      exponent_ones = (boxed[62:52] == '1);
      fraction_zero = (boxed[51:0] == '0);
      quiet_bit = boxed[51];
    end else begin
      operand.sign = boxed[31];
      operand.exponent = ExpFieldWidth'(boxed[30:23]);
      operand.mantissa[FractionWidth-1:0] = {boxed[22:0], SinglePad'(0)};
      exponent_zero = (boxed[30:23] == '0);
      exponent_ones = (boxed[30:23] == '1);
      fraction_zero = (boxed[22:0] == '0);
      quiet_bit = boxed[22];
    end
    operand.mantissa[FractionWidth] = !exponent_zero;
    operand.is_zero = exponent_zero && fraction_zero;
    operand.is_subnormal = exponent_zero && !fraction_zero;
    operand.is_normal = !exponent_zero && !exponent_ones;
    operand.is_inf = exponent_ones && fraction_zero;
    operand.is_nan = exponent_ones && !fraction_zero;
    operand.is_signaling = operand.is_nan && !quiet_bit;
    return operand;
  endfunction

  // Exponent with subnormals at the minimum normal exponent
  function automatic exp_t effective_exponent(logic [ExpFieldWidth-1:0] exponent);
    return exp_t'(exponent) + exp_t'(exponent == '0);
  endfunction

  // Mantissa and exponent straight from the register bits, without unboxing
  typedef struct packed {
    exp_t      exponent;
    mantissa_t mantissa;
  } raw_operand_t;

  function automatic raw_operand_t raw_fields(logic [XLen-2:0] value, logic is_double);
    raw_operand_t raw;
    if (is_double) begin
      raw.exponent = effective_exponent(value[62:52]);
      raw.mantissa = {value[62:52] != '0, value[51:0]};
    end else begin
      raw.exponent = effective_exponent(ExpFieldWidth'(value[30:23]));
      raw.mantissa = {value[30:23] != '0, value[22:0], SinglePad'(0)};
    end
    return raw;
  endfunction

  function automatic exp_t bias(logic is_double);
    return is_double ? exp_t'(DoubleBias) : exp_t'(SingleBias);
  endfunction

  function automatic xlen_t canonical_nan(logic is_double);
    return is_double ? CanonicalNanDouble : CanonicalNanSingle;
  endfunction

  function automatic xlen_t infinity(logic is_double, logic sign);
    return is_double ? {sign, 11'h7FF, 52'b0} : {SingleBox, sign, 8'hFF, 23'b0};
  endfunction

  function automatic xlen_t signed_zero(logic is_double, logic sign);
    return is_double ? {sign, 63'b0} : {SingleBox, sign, 31'b0};
  endfunction

  // Addend placement in the sum window for a product exponent and the exponent
  // of the product's top window bit
  function automatic alignment_t align_addend(exp_t exponent_product, exp_t exponent_top_product,
                                              exp_t exponent_addend, logic addend_zero,
                                              logic product_zero);
    alignment_t alignment;
    exp_t       difference;

    difference = exponent_addend - exponent_product;
    alignment.exponent_top = exponent_top_product;
    if (addend_zero) begin
      alignment.shamt = ShamtWidth'(AlignedWidth);
    end else if (product_zero || $signed(difference) > $signed(exp_t'(ProductToTop))) begin
      alignment.shamt = '0;
      alignment.exponent_top = exponent_addend;
    end else if ($signed(difference) < -$signed(exp_t'(ProductWidth + 1))) begin
      alignment.shamt = ShamtWidth'(AlignedWidth);
    end else begin
      alignment.shamt = ShamtWidth'(exp_t'(ProductToTop) - difference);
    end
    return alignment;
  endfunction

  // Value of every rounding mode given the bits below the last kept one
  function automatic logic round_up(round_mode_e mode, logic sign, logic last, logic round,
                                    logic sticky);
    unique case (mode)
      RoundNearestEven: return round && (sticky || last);
      RoundTowardZero: return 1'b0;
      RoundDown: return sign && (round || sticky);
      RoundUp: return !sign && (round || sticky);
      default: return round;
    endcase
  endfunction

endpackage
