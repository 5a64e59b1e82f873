// Conversion from FP to a 32- or 64-bit integer

`include "mln_assert.svh"

// Stage 1 shifts the mantissa so that the binary point sits between bit 64 and
// bit 63 of a 128-bit field, stage 2 rounds the integer part, and stage 3
// negates and saturates. The fourth stage only passes the result on, which
// keeps the latency equal to that of the other pipelined operations.
module mln_fpu_to_int (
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

  localparam int unsigned IntWidth = XLen;
  localparam int unsigned FieldWidth = 2 * IntWidth;
  localparam int unsigned ShiftWidth = $clog2(IntWidth + 1);

  // Stage 1
  fp_operand_t                  operand;
  exp_t                         exponent;
  logic                         too_large;
  logic                         too_small;
  logic        [ShiftWidth-1:0] shift;
  logic        [FieldWidth-1:0] field;

  assign operand = unpack(req_i.operand_a, req_i.fp_double);
  assign exponent = effective_exponent(operand.exponent) - bias(req_i.fp_double);
  assign too_large = $signed(exponent) > $signed(exp_t'(IntWidth - 1));
  assign too_small = $signed(exponent) < -$signed(exp_t'(1));
  assign shift = (too_large || too_small) ? '0 : ShiftWidth'(exp_t'(IntWidth - 1) - exponent);
  assign field = {operand.mantissa, (FieldWidth - Precision)'(0)} >> shift;

  logic unused_request;
  assign unused_request = ^{req_i.op, req_i.operand_b, req_i.operand_c, req_i.tag, operand};

  typedef struct packed {
    logic        sign;
    logic        nan;
    logic        out_of_range;
    logic        word;
    logic        unsigned_result;
    round_mode_e rm;
    xlen_t       integer_part;
    logic        round;
    logic        sticky;
  } stage1_t;

  stage1_t s1_d, s1_q;

  always_comb begin
    s1_d.sign = operand.sign;
    s1_d.nan = operand.is_nan;
    s1_d.out_of_range = too_large || operand.is_inf;
    s1_d.word = req_i.int_word;
    s1_d.unsigned_result = req_i.int_unsigned;
    s1_d.rm = round_mode_e'(req_i.rm);
    if (too_small) begin
      s1_d.integer_part = '0;
      s1_d.round = 1'b0;
      s1_d.sticky = !operand.is_zero;
    end else begin
      s1_d.integer_part = field[FieldWidth-1-:IntWidth];
      s1_d.round = field[IntWidth-1];
      s1_d.sticky = (field[IntWidth-2:0] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s1_q <= s1_d;
    end
  end

  // Stage 2
  logic [IntWidth:0] magnitude;
  logic increment;

  assign increment = round_up(s1_q.rm, s1_q.sign, s1_q.integer_part[0], s1_q.round, s1_q.sticky);
  assign magnitude = {1'b0, s1_q.integer_part} + (IntWidth + 1)'(increment);

  typedef struct packed {
    logic              sign;
    logic              nan;
    logic              out_of_range;
    logic              word;
    logic              unsigned_result;
    logic              inexact;
    logic [IntWidth:0] magnitude;
  } stage2_t;

  stage2_t s2_d, s2_q;

  always_comb begin
    s2_d.sign = s1_q.sign;
    s2_d.nan = s1_q.nan;
    s2_d.out_of_range = s1_q.out_of_range;
    s2_d.word = s1_q.word;
    s2_d.unsigned_result = s1_q.unsigned_result;
    s2_d.inexact = s1_q.round || s1_q.sticky;
    s2_d.magnitude = magnitude;
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      s2_q <= s2_d;
    end
  end

  // Stage 3: range check against the limit of the integer type
  logic [IntWidth:0] limit;
  logic fits;
  logic invalid;
  xlen_t saturated;
  xlen_t value;
  xlen_t result;

  always_comb begin
    unique case ({
      s2_q.word, s2_q.unsigned_result
    })
      2'b00:
      limit = (IntWidth + 1)'(s2_q.sign ? 65'h1_0000_0000_0000_0000 >> 1 :
          (65'h1_0000_0000_0000_0000 >> 1) - 1);
      2'b01: limit = s2_q.sign ? '0 : {1'b0, {IntWidth{1'b1}}};
      2'b10:
      limit = s2_q.sign ? (IntWidth + 1)'(33'h0_8000_0000) : (IntWidth + 1)'(33'h0_7FFF_FFFF);
      default: limit = s2_q.sign ? '0 : (IntWidth + 1)'(33'h0_FFFF_FFFF);
    endcase
  end

  assign fits = !s2_q.nan && !s2_q.out_of_range && (s2_q.magnitude <= limit);
  assign invalid = !fits;

  // NaN saturates like a positive value
  always_comb begin
    unique case ({
      s2_q.word, s2_q.unsigned_result
    })
      2'b00:
      saturated = (s2_q.sign && !s2_q.nan) ? 64'h8000_0000_0000_0000 : 64'h7FFF_FFFF_FFFF_FFFF;
      2'b01: saturated = (s2_q.sign && !s2_q.nan) ? '0 : '1;
      2'b10:
      saturated = (s2_q.sign && !s2_q.nan) ? 64'hFFFF_FFFF_8000_0000 : 64'h0000_0000_7FFF_FFFF;
      default: saturated = (s2_q.sign && !s2_q.nan) ? '0 : '1;
    endcase
  end

  assign value = s2_q.sign ? -s2_q.magnitude[IntWidth-1:0] : s2_q.magnitude[IntWidth-1:0];

  always_comb begin
    if (invalid) begin
      result = saturated;
    end else if (s2_q.word) begin
      result = {{32{value[31]}}, value[31:0]};
    end else begin
      result = value;
    end
  end

  xlen_t     result_q;
  fp_flags_t flags_d;
  fp_flags_t flags_q;

  always_comb begin
    flags_d = '0;
    flags_d.invalid = invalid;
    flags_d.inexact = !invalid && s2_q.inexact;
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      result_q <= result;
      flags_q  <= flags_d;
    end
  end

  assign result_o = result_q;
  assign flags_o  = flags_q;

  `MLN_ASSERT(nan_never_fits, stage_valid_i[2] && s2_q.nan |-> invalid, clk_i, rst_ni)
  `MLN_ASSERT(saturated_not_inexact, stage_valid_i[2] && invalid |-> !flags_d.inexact, clk_i,
              rst_ni)

  logic unused_stage_valid;
  assign unused_stage_valid = ^stage_valid_i;

endmodule
