// Iterative divide and square root

`include "mln_assert.svh"

// One operation at a time. After acceptance, one cycle normalizes subnormal
// mantissas and works out the result exponent, a radix-2 restoring recurrence
// then produces one quotient or root bit per cycle (55 for double, 26 for
// single), and a last cycle rounds. Special operands take the same number of
// cycles, so the latency depends only on the format.
module mln_fpu_divsqrt (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              valid_i,
    output logic              ready_o,
    input  mln_pkg::fpu_req_t req_i,
    output logic              rsp_valid_o,
    input  logic              rsp_ready_i,
    output mln_pkg::fpu_rsp_t rsp_o
);

  import mln_pkg::*;
  import mln_fpu_pkg::*;

  localparam int unsigned DoubleSteps = Precision + 2;
  localparam int unsigned SingleSteps = SingleFractionWidth + 3;
  localparam int unsigned CountWidth = $clog2(DoubleSteps);
  localparam int unsigned QuotientWidth = DoubleSteps;
  localparam int unsigned RemainderWidth = Precision + 2;
  localparam int unsigned RootRemainderWidth = QuotientWidth + 3;
  localparam int unsigned RadicandWidth = 2 * QuotientWidth;
  localparam int unsigned NormWidth = $clog2(Precision + 1);

  typedef enum logic [2:0] {
    StateIdle,
    StatePrepare,
    StateIterate,
    StateRound,
    StateDone
  } state_e;

  state_e state_q, state_d;
  logic [CountWidth-1:0] count_q, count_d;

  // Request held for the whole operation
  fpu_req_t request_q;
  logic     accept;

  // Ready is a flop of its own, cleared by reset and loaded with the next
  // state's idle, so the reset net never reaches a data pin. It rises at the
  // first clock edge after reset is released.
  logic ready_q;

  assign ready_o = ready_q;
  assign accept  = valid_i && ready_o && !flush_i;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      request_q <= req_i;
    end
  end

  logic is_double;
  logic is_sqrt;

  assign is_double = request_q.fp_double;
  assign is_sqrt   = (request_q.op == FpuSqrt);

  // Normalize the operands
  fp_operand_t operand_a;
  fp_operand_t operand_b;
  logic [NormWidth-1:0] zeros_a;
  logic [NormWidth-1:0] zeros_b;
  logic unused_zero_a;
  logic unused_zero_b;
  mantissa_t mantissa_a;
  mantissa_t mantissa_b;
  exp_t exponent_a;
  exp_t exponent_b;

  assign operand_a = unpack(request_q.operand_a, is_double);
  assign operand_b = unpack(request_q.operand_b, is_double);

  logic unused_fields;
  assign unused_fields = ^{request_q, operand_a, operand_b};

  mln_fpu_lzc #(
      .Width     (Precision),
      .CountWidth(NormWidth)
  ) u_lzc_a (
      .value_i(operand_a.mantissa),
      .count_o(zeros_a),
      .zero_o (unused_zero_a)
  );

  mln_fpu_lzc #(
      .Width     (Precision),
      .CountWidth(NormWidth)
  ) u_lzc_b (
      .value_i(operand_b.mantissa),
      .count_o(zeros_b),
      .zero_o (unused_zero_b)
  );

  assign mantissa_a = operand_a.mantissa << zeros_a;
  assign mantissa_b = operand_b.mantissa << zeros_b;
  assign exponent_a = effective_exponent(operand_a.exponent) - exp_t'(zeros_a);
  assign exponent_b = effective_exponent(operand_b.exponent) - exp_t'(zeros_b);

  // Result exponent; an odd square-root exponent moves one bit into the
  // mantissa
  exp_t exponent_quotient;
  exp_t exponent_unbiased;
  logic exponent_odd;
  exp_t exponent_even;
  exp_t exponent_root;

  assign exponent_quotient = exponent_a - exponent_b + bias(is_double);
  assign exponent_unbiased = exponent_a - bias(is_double);
  assign exponent_odd = exponent_unbiased[0];
  assign exponent_even = exponent_unbiased - exp_t'(exponent_odd);
  assign exponent_root = exp_t'($signed(exponent_even) >>> 1) + bias(is_double);

  // Special operands
  special_t special_d, special_q;
  logic quotient_sign;

  assign quotient_sign = operand_a.sign ^ operand_b.sign;

  always_comb begin
    special_d = '0;
    if (is_sqrt) begin
      if (operand_a.is_nan) begin
        special_d.valid = 1'b1;
        special_d.result = canonical_nan(is_double);
        special_d.flags.invalid = operand_a.is_signaling;
      end else if (operand_a.is_zero) begin
        special_d.valid  = 1'b1;
        special_d.result = signed_zero(is_double, operand_a.sign);
      end else if (operand_a.sign) begin
        special_d.valid = 1'b1;
        special_d.result = canonical_nan(is_double);
        special_d.flags.invalid = 1'b1;
      end else if (operand_a.is_inf) begin
        special_d.valid  = 1'b1;
        special_d.result = infinity(is_double, 1'b0);
      end
    end else begin
      if (operand_a.is_nan || operand_b.is_nan) begin
        special_d.valid = 1'b1;
        special_d.result = canonical_nan(is_double);
        special_d.flags.invalid = operand_a.is_signaling || operand_b.is_signaling;
      end else if ((operand_a.is_inf && operand_b.is_inf) ||
                   (operand_a.is_zero && operand_b.is_zero)) begin
        special_d.valid = 1'b1;
        special_d.result = canonical_nan(is_double);
        special_d.flags.invalid = 1'b1;
      end else if (operand_a.is_inf) begin
        special_d.valid  = 1'b1;
        special_d.result = infinity(is_double, quotient_sign);
      end else if (operand_b.is_zero) begin
        special_d.valid = 1'b1;
        special_d.result = infinity(is_double, quotient_sign);
        special_d.flags.divide_by_zero = 1'b1;
      end else if (operand_a.is_zero || operand_b.is_inf) begin
        special_d.valid  = 1'b1;
        special_d.result = signed_zero(is_double, quotient_sign);
      end
    end
  end

  // Recurrence state
  logic [RemainderWidth-1:0] remainder_q, remainder_d;
  logic [RemainderWidth-1:0] divisor_q, divisor_d;
  logic [RootRemainderWidth-1:0] root_remainder_q, root_remainder_d;
  logic [RadicandWidth-1:0] radicand_q, radicand_d;
  logic [QuotientWidth-1:0] quotient_q, quotient_d;
  exp_t exponent_q, exponent_d;
  logic sign_q, sign_d;

  // Divide step
  logic [RemainderWidth:0] divide_difference;
  logic divide_bit;

  assign divide_difference = {1'b0, remainder_q} - {1'b0, divisor_q};
  assign divide_bit = !divide_difference[RemainderWidth];

  // Square-root step
  logic [RootRemainderWidth-1:0] root_partial;
  logic [RootRemainderWidth-1:0] root_trial;
  logic [RootRemainderWidth:0] root_difference;
  logic root_bit;

  assign root_partial = {root_remainder_q[RootRemainderWidth-3:0], radicand_q[RadicandWidth-1-:2]};
  assign root_trial = RootRemainderWidth'({quotient_q, 2'b01});
  assign root_difference = {1'b0, root_partial} - {1'b0, root_trial};
  assign root_bit = !root_difference[RootRemainderWidth];

  // Control
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    remainder_d = remainder_q;
    divisor_d = divisor_q;
    root_remainder_d = root_remainder_q;
    radicand_d = radicand_q;
    quotient_d = quotient_q;
    exponent_d = exponent_q;
    sign_d = sign_q;

    unique case (state_q)
      StateIdle: begin
        if (accept) begin
          state_d = StatePrepare;
        end
      end

      StatePrepare: begin
        state_d = StateIterate;
        count_d = is_double ? CountWidth'(DoubleSteps - 1) : CountWidth'(SingleSteps - 1);
        remainder_d = RemainderWidth'(mantissa_a);
        divisor_d = RemainderWidth'(mantissa_b);
        root_remainder_d = '0;
        radicand_d = {
          exponent_odd ? {mantissa_a, 1'b0} : {1'b0, mantissa_a},
          (RadicandWidth - Precision - 1)'(0)
        };
        quotient_d = '0;
        exponent_d = is_sqrt ? exponent_root : exponent_quotient;
        sign_d = is_sqrt ? 1'b0 : quotient_sign;
      end

      StateIterate: begin
        if (is_sqrt) begin
          root_remainder_d = root_bit ? root_difference[RootRemainderWidth-1:0] : root_partial;
          radicand_d = radicand_q << 2;
          quotient_d = {quotient_q[QuotientWidth-2:0], root_bit};
        end else begin
          remainder_d = (divide_bit ? divide_difference[RemainderWidth-1:0] : remainder_q) << 1;
          quotient_d  = {quotient_q[QuotientWidth-2:0], divide_bit};
        end
        count_d = count_q - 1'b1;
        if (count_q == '0) begin
          state_d = StateRound;
        end
      end

      StateRound: state_d = StateDone;

      StateDone: begin
        if (rsp_ready_i) begin
          state_d = StateIdle;
        end
      end

      default: state_d = StateIdle;
    endcase

    if (flush_i) begin
      state_d = StateIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      ready_q <= (state_d == StateIdle);
    end
  end

  always_ff @(posedge clk_i) begin
    remainder_q <= remainder_d;
    divisor_q <= divisor_d;
    root_remainder_q <= root_remainder_d;
    radicand_q <= radicand_d;
    quotient_q <= quotient_d;
    exponent_q <= exponent_d;
    sign_q <= sign_d;
    if (state_q == StatePrepare) begin
      special_q <= special_d;
    end
  end

  // Round: the quotient's unit bit goes on the window's top data bit, and a
  // quotient below one has its leading one just under it
  logic [QuotientWidth-1:0] quotient_aligned;
  logic sticky;
  sum_t window;
  logic [LzWidth-1:0] leading_zeros;
  xlen_t rounded_result;
  fp_flags_t rounded_flags;

  assign quotient_aligned = is_double ? quotient_q :
      {quotient_q[SingleSteps-1:0], (QuotientWidth - SingleSteps)'(0)};
  assign sticky = is_sqrt ? (root_remainder_q != '0) : (remainder_q != '0);
  assign window = SumWidth'({quotient_aligned, (SumTop + 1 - QuotientWidth)'(0)});
  assign leading_zeros = quotient_aligned[QuotientWidth-1] ? LzWidth'(1) : LzWidth'(2);

  mln_fpu_round u_round (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .check_i    (state_q == StateRound && !special_q.valid),
      .sum_i      (window),
      .lz_i       (leading_zeros),
      .exp_top_i  (exponent_q),
      .sign_i     (sign_q),
      .sticky_i   (sticky),
      .zero_sign_i(sign_q),
      .double_i   (is_double),
      .rm_i       (round_mode_e'(request_q.rm)),
      .result_o   (rounded_result),
      .flags_o    (rounded_flags)
  );

  fpu_rsp_t response_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StateRound) begin
      response_q.result <= special_q.valid ? special_q.result : rounded_result;
      response_q.flags <= special_q.valid ? special_q.flags : rounded_flags;
      response_q.tag <= request_q.tag;
    end
  end

  assign rsp_valid_o = (state_q == StateDone);
  assign rsp_o = response_q;

  // Checks
  `MLN_ASSERT(request_is_div_sqrt, valid_i |-> req_i.op inside {FpuDiv, FpuSqrt}, clk_i, rst_ni)
  `MLN_ASSERT(response_held, rsp_valid_o && !rsp_ready_i && !flush_i |=> rsp_valid_o, clk_i, rst_ni)
  `MLN_ASSERT(response_stable, rsp_valid_o && !rsp_ready_i && !flush_i |=> $stable(rsp_o), clk_i,
              rst_ni)
  `MLN_ASSERT(request_held, valid_i && !ready_o && !flush_i |=> valid_i || flush_i, clk_i, rst_ni)
  `MLN_ASSERT(
      quotient_normalized,
      state_q == StateRound && !special_q.valid |-> quotient_aligned[QuotientWidth-1-:2] != '0,
      clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `MLN_ASSERT(ready_only_idle, ready_o |-> state_q == StateIdle, clk_i, rst_ni)
  `MLN_ASSERT(idle_then_ready, state_q == StateIdle && !accept |=> ready_o, clk_i, rst_ni)

endmodule
