// Normalize, round and pack one result

`include "mln_assert.svh"

// The sum window is extended by p + 1 zero bits on top and shifted left once:
// by the leading-zero count for a normal result, or by the exponent for a
// subnormal one, which puts the bit of the minimum exponent on the hidden bit.
// A window below the subnormal range is not shifted and leaves every bit in
// the sticky. Rounding adds into exponent and fraction together, so a carry
// moves a subnormal to the minimum normal or a mantissa to the next binade.
module mln_fpu_round (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                check_i,
    input  mln_fpu_pkg::sum_t                                   sum_i,
    input  logic                     [mln_fpu_pkg::LzWidth-1:0] lz_i,
    input  mln_fpu_pkg::exp_t                                   exp_top_i,
    input  logic                                                sign_i,
    input  logic                                                sticky_i,
    input  logic                                                zero_sign_i,
    input  logic                                                double_i,
    input  mln_fpu_pkg::round_mode_e                            rm_i,
    output mln_pkg::xlen_t                                      result_o,
    output mln_pkg::fp_flags_t                                  flags_o
);

  import mln_pkg::*;
  import mln_fpu_pkg::*;

  localparam int unsigned Headroom = Precision + 1;
  localparam int unsigned ExtendedWidth = SumWidth + Headroom;
  localparam int unsigned Top = ExtendedWidth - 1;
  localparam int unsigned ShiftWidth = $clog2(ExtendedWidth + 1);
  localparam int unsigned PackedWidth = ExpWidth + FractionWidth;

  typedef logic [ExtendedWidth-1:0] extended_t;

  // Shift amount and exponent before rounding
  exp_t lz_exponent;
  logic normal;
  exp_t exponent;
  exp_t subnormal_shift;
  logic [ShiftWidth-1:0] shift;

  assign lz_exponent = exp_t'(lz_i);
  assign normal = $signed(exp_top_i) >= $signed(lz_exponent);
  assign exponent = normal ? exp_top_i + exp_t'(1) - lz_exponent : '0;
  assign subnormal_shift = exp_top_i + exp_t'(Headroom);

  always_comb begin
    if (normal) begin
      shift = ShiftWidth'(Headroom) + ShiftWidth'(lz_i);
    end else if ($signed(subnormal_shift) < 0) begin
      shift = '0;
    end else begin
      shift = ShiftWidth'(subnormal_shift);
    end
  end

  extended_t shifted;

  assign shifted = {Headroom'(0), sum_i} << shift;

  // Kept bits and the bits below them; the second bit and the ones below it
  // are kept apart as well for the tininess check
  logic [FractionWidth-1:0] fraction;
  logic last;
  logic round;
  logic second;
  logic sticky;
  logic sticky_below_second;
  logic fraction_ones;

  always_comb begin
    if (double_i) begin
      fraction = shifted[Top-1-:FractionWidth];
      round = shifted[Top-Precision];
      second = shifted[Top-Precision-1];
      sticky_below_second = (shifted[Top-Precision-2:0] != '0) || sticky_i;
      fraction_ones = (fraction == '1);
    end else begin
      fraction = {shifted[Top-1-:SingleFractionWidth], SinglePad'(0)};
      round = shifted[Top-SingleFractionWidth-1];
      second = shifted[Top-SingleFractionWidth-2];
      sticky_below_second = (shifted[Top-SingleFractionWidth-3:0] != '0) || sticky_i;
      fraction_ones = (fraction[FractionWidth-1-:SingleFractionWidth] == '1);
    end
  end

  assign sticky = second || sticky_below_second;
  assign last   = double_i ? fraction[0] : fraction[SinglePad];

  // Round
  logic increment;
  logic [PackedWidth-1:0] unit;
  logic [PackedWidth-1:0] rounded;
  exp_t rounded_exponent;

  assign increment = round_up(rm_i, sign_i, last, round, sticky);
  assign unit = double_i ? PackedWidth'(1) : PackedWidth'(1) << SinglePad;
  assign rounded = {exponent, fraction} + (increment ? unit : '0);
  assign rounded_exponent = rounded[PackedWidth-1-:ExpWidth];

  // Exceptions; tininess is judged after rounding, so a value that rounds up
  // to the minimum normal with an unbounded exponent is not tiny
  logic result_zero;
  logic overflow;
  logic inexact;
  logic tiny;
  logic underflow;
  exp_t exponent_max;

  assign result_zero = (lz_i == LzWidth'(SumWidth)) && !sticky_i;
  assign exponent_max = double_i ? exp_t'(DoubleExpMax) : exp_t'(SingleExpMax);
  assign overflow = $signed(rounded_exponent) >= $signed(exponent_max);
  assign inexact = round || sticky;
  assign tiny = (exponent == '0) && !(fraction_ones && round && round_up(
      rm_i, sign_i, 1'b1, second, sticky_below_second
  ));
  assign underflow = tiny && inexact;

  // Overflow goes to infinity or to the largest finite value by direction
  logic  overflow_to_infinity;
  xlen_t largest;

  always_comb begin
    unique case (rm_i)
      RoundTowardZero: overflow_to_infinity = 1'b0;
      RoundDown: overflow_to_infinity = sign_i;
      RoundUp: overflow_to_infinity = !sign_i;
      default: overflow_to_infinity = 1'b1;
    endcase
  end

  assign largest = double_i ? {sign_i, 11'h7FE, {FractionWidth{1'b1}}} :
      {SingleBox, sign_i, 8'hFE, {SingleFractionWidth{1'b1}}};

  // Pack
  always_comb begin
    flags_o = '0;
    if (result_zero) begin
      result_o = signed_zero(double_i, zero_sign_i);
    end else if (overflow) begin
      result_o = overflow_to_infinity ? infinity(double_i, sign_i) : largest;
      flags_o.overflow = 1'b1;
      flags_o.inexact = 1'b1;
    end else begin
      if (double_i) begin
        result_o = {sign_i, rounded[PackedWidth-ExpWidth+ExpFieldWidth-1:0]};
      end else begin
        result_o = {
          SingleBox,
          sign_i,
          rounded[FractionWidth+:SingleExpFieldWidth],
          rounded[SinglePad+:SingleFractionWidth]
        };
      end
      flags_o.underflow = underflow;
      flags_o.inexact   = inexact;
    end
  end

  // Checked on clock edges out of reset only, because before reset the stage
  // valid bits that drive check_i hold random values
  `MLN_ASSERT(normal_has_hidden_bit, check_i && !result_zero |-> !normal || shifted[Top], clk_i,
              rst_ni)
  `MLN_ASSERT(subnormal_below_hidden_bit, check_i && !result_zero |-> normal || !shifted[Top], clk_i,
              rst_ni)

endmodule
