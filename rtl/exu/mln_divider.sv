// Iterative integer divider

`include "mln_assert.svh"

// We divide magnitudes with a radix-4 restoring recurrence that compares the
// partial remainder against one, two and three times the divisor in parallel.
// The dividend is first shifted left past its leading zero pairs, so small
// dividends take fewer steps (one to 32). Signs are applied in a last cycle and
// the result is held until it is taken.
module mln_divider #(
    parameter int unsigned TagWidth = 8
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  mln_pkg::div_op_e                op_i,
    input  logic                            word_i,
    input  mln_pkg::xlen_t                  a_i,
    input  mln_pkg::xlen_t                  b_i,
    input  logic             [TagWidth-1:0] tag_i,
    output logic                            rsp_valid_o,
    input  logic                            rsp_ready_i,
    output mln_pkg::xlen_t                  result_o,
    output logic             [TagWidth-1:0] tag_o
);

  import mln_pkg::*;

  localparam int unsigned WordWidth = 32;
  localparam int unsigned UpperWidth = XLen - WordWidth;
  localparam int unsigned DigitWidth = 2;
  localparam int unsigned MaxSteps = XLen / DigitWidth;
  localparam int unsigned StepCountWidth = $clog2(MaxSteps + 1);
  localparam int unsigned PartialWidth = XLen + DigitWidth;
  localparam int unsigned DifferenceWidth = PartialWidth + 1;

  typedef logic [StepCountWidth-1:0] step_count_t;
  typedef logic [PartialWidth-1:0] partial_t;
  typedef logic [DifferenceWidth-1:0] difference_t;

  typedef enum logic [2:0] {
    DivIdle,
    DivAbsolute,
    DivNormalize,
    DivIterate,
    DivFinish,
    DivDone
  } div_state_e;

  div_state_e state_d, state_q;
  div_op_e op_q;
  logic word_q;
  logic [TagWidth-1:0] tag_q;
  xlen_t dividend_d, dividend_q;
  xlen_t divisor_d, divisor_q;
  partial_t divisor_triple_d, divisor_triple_q;
  xlen_t remainder_d, remainder_q;
  step_count_t steps_d, steps_q;
  logic negate_quotient_d, negate_quotient_q;
  logic negate_remainder_d, negate_remainder_q;
  xlen_t result_d, result_q;

  logic accept;

  assign req_ready_o = (state_q == DivIdle);
  assign accept = req_valid_i && req_ready_o && !flush_i;

  // Operands as 64-bit values, W forms extended from the low word
  logic  is_signed;
  xlen_t dividend_extended;
  xlen_t divisor_extended;
  logic  dividend_negative;
  logic  divisor_negative;

  assign is_signed = (op_q == DivSigned) || (op_q == RemSigned);

  always_comb begin
    dividend_extended = dividend_q;
    divisor_extended  = divisor_q;
    if (word_q) begin
      dividend_extended = {
        {UpperWidth{is_signed & dividend_q[WordWidth-1]}}, dividend_q[WordWidth-1:0]
      };
      divisor_extended = {
        {UpperWidth{is_signed & divisor_q[WordWidth-1]}}, divisor_q[WordWidth-1:0]
      };
    end
  end

  assign dividend_negative = is_signed & dividend_extended[XLen-1];
  assign divisor_negative  = is_signed & divisor_extended[XLen-1];

  // Leading zero pairs are shifted out in halving steps, which also gives the
  // step count; a zero dividend keeps one step
  xlen_t       dividend_normalized;
  step_count_t normalized_steps;

  always_comb begin
    dividend_normalized = dividend_q;
    normalized_steps = step_count_t'(MaxSteps);
    for (int unsigned width = XLen >> 1; width >= DigitWidth; width = width >> 1) begin
      if ((dividend_normalized & ~({XLen{1'b1}} >> width)) == '0) begin
        dividend_normalized = dividend_normalized << width;
        normalized_steps = normalized_steps - step_count_t'(width >> 1);
      end
    end
  end

  // One radix-4 step: the largest multiple that fits picks the digit
  partial_t                     partial_remainder;
  difference_t                  difference_one;
  difference_t                  difference_two;
  difference_t                  difference_three;
  logic        [DigitWidth-1:0] quotient_digit;
  xlen_t                        next_remainder;

  assign partial_remainder = {remainder_q, dividend_q[XLen-1-:DigitWidth]};
  assign difference_one = {1'b0, partial_remainder} - {3'b000, divisor_q};
  assign difference_two = {1'b0, partial_remainder} - {2'b00, divisor_q, 1'b0};
  assign difference_three = {1'b0, partial_remainder} - {1'b0, divisor_triple_q};

  always_comb begin
    if (!difference_three[DifferenceWidth-1]) begin
      quotient_digit = 2'd3;
      next_remainder = difference_three[XLen-1:0];
    end else if (!difference_two[DifferenceWidth-1]) begin
      quotient_digit = 2'd2;
      next_remainder = difference_two[XLen-1:0];
    end else if (!difference_one[DifferenceWidth-1]) begin
      quotient_digit = 2'd1;
      next_remainder = difference_one[XLen-1:0];
    end else begin
      quotient_digit = 2'd0;
      next_remainder = partial_remainder[XLen-1:0];
    end
  end

  // Sign fix-up and W extension
  logic  want_remainder;
  xlen_t magnitude;
  xlen_t signed_result;
  xlen_t finished_result;

  assign want_remainder = (op_q == RemSigned) || (op_q == RemUnsigned);
  assign magnitude = want_remainder ? remainder_q : dividend_q;
  assign signed_result = ((want_remainder ? negate_remainder_q : negate_quotient_q) ? -magnitude :
      magnitude);

  assign finished_result = word_q ?
      {{UpperWidth{signed_result[WordWidth-1]}}, signed_result[WordWidth-1:0]} :
      signed_result;

  // Sequencer
  always_comb begin
    state_d = state_q;
    dividend_d = dividend_q;
    divisor_d = divisor_q;
    divisor_triple_d = divisor_triple_q;
    remainder_d = remainder_q;
    steps_d = steps_q;
    negate_quotient_d = negate_quotient_q;
    negate_remainder_d = negate_remainder_q;
    result_d = result_q;

    unique case (state_q)
      DivIdle: begin
        if (accept) begin
          state_d = DivAbsolute;
          dividend_d = a_i;
          divisor_d = b_i;
        end
      end

      DivAbsolute: begin
        state_d = DivNormalize;
        dividend_d = dividend_negative ? -dividend_extended : dividend_extended;
        divisor_d = divisor_negative ? -divisor_extended : divisor_extended;
        negate_quotient_d = dividend_negative ^ divisor_negative;
        negate_remainder_d = dividend_negative;
      end

      // Division by zero skips the steps: the quotient is all ones and the
      // remainder is the dividend, both without a sign change on the quotient
      DivNormalize: begin
        remainder_d = '0;
        divisor_triple_d = {divisor_q, 1'b0} + {2'b00, divisor_q};
        if (divisor_q == '0) begin
          state_d = DivFinish;
          dividend_d = '1;
          remainder_d = dividend_q;
          negate_quotient_d = 1'b0;
        end else begin
          state_d = DivIterate;
          dividend_d = dividend_normalized;
          steps_d = normalized_steps;
        end
      end

      DivIterate: begin
        dividend_d = {dividend_q[XLen-DigitWidth-1:0], quotient_digit};
        remainder_d = next_remainder;
        steps_d = steps_q - step_count_t'(1);
        if (steps_q == step_count_t'(1)) begin
          state_d = DivFinish;
        end
      end

      DivFinish: begin
        state_d  = DivDone;
        result_d = finished_result;
      end

      DivDone: begin
        if (rsp_ready_i) begin
          state_d = DivIdle;
        end
      end

      default: state_d = DivIdle;
    endcase

    if (flush_i) begin
      state_d = DivIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivIdle;
      steps_q <= '0;
    end else begin
      state_q <= state_d;
      steps_q <= steps_d;
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (accept) begin
      op_q   <= op_i;
      word_q <= word_i;
      tag_q  <= tag_i;
    end
    dividend_q <= dividend_d;
    divisor_q <= divisor_d;
    divisor_triple_q <= divisor_triple_d;
    remainder_q <= remainder_d;
    negate_quotient_q <= negate_quotient_d;
    negate_remainder_q <= negate_remainder_d;
    result_q <= result_d;
  end

  assign rsp_valid_o = (state_q == DivDone);
  assign result_o = result_q;
  assign tag_o = tag_q;

  `MLN_ASSERT_KNOWN(request_known, req_valid_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(response_ready_known, rsp_ready_i, clk_i, rst_ni)
  `MLN_ASSERT(response_held, rsp_valid_o && !rsp_ready_i && !flush_i |=> rsp_valid_o && $stable
                             (result_o) && $stable(tag_o), clk_i, rst_ni)
  `MLN_ASSERT(one_operation, req_ready_o |-> !rsp_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(steps_in_range,
              state_q == DivIterate |-> steps_q != '0 && steps_q <= step_count_t'(MaxSteps), clk_i,
              rst_ni)
  `MLN_ASSERT(remainder_below_divisor, state_q == DivIterate |-> remainder_q < divisor_q, clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(result_known, rsp_valid_o ? {result_o, tag_o} : '0, clk_i, rst_ni)

endmodule
