// Integer functional units against reference arithmetic

module mln_fu_tb;

  import mln_pkg::*;

  localparam int unsigned NumAluChecks = 200000;
  localparam int unsigned NumBranchChecks = 100000;
  localparam int unsigned NumMulCycles = 100000;
  localparam int unsigned NumDivCycles = 300000;
  localparam int unsigned DivTagWidth = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  int unsigned errors = 0;

  // Operand mix: corner values, small values and full random words
  function automatic xlen_t pick_operand();
    xlen_t corners[14] = '{
        64'h0,
        64'h1,
        64'hffff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        64'h0000_0000_8000_0000,
        64'h0000_0000_7fff_ffff,
        64'h0000_0000_ffff_ffff,
        64'hffff_ffff_8000_0000,
        64'h2,
        64'hffff_ffff_ffff_fffe,
        64'h3,
        64'h0000_0001_0000_0000,
        64'h8000_0000_0000_0001
    };
    int unsigned kind = $urandom_range(9);
    xlen_t value = {$urandom, $urandom};
    if (kind < 3) begin
      return corners[$urandom_range(13)];
    end else if (kind < 5) begin
      return value >> $urandom_range(63);
    end else if (kind == 5) begin
      return -(value >> $urandom_range(63));
    end
    return value;
  endfunction

  function automatic xlen_t sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  // -------------------------------------------------------------------------
  // ALU
  // -------------------------------------------------------------------------

  alu_op_e alu_op;
  logic    alu_word;
  xlen_t   alu_a;
  xlen_t   alu_b;
  xlen_t   alu_result;

  mln_alu alu (
      .op_i    (alu_op),
      .word_i  (alu_word),
      .a_i     (alu_a),
      .b_i     (alu_b),
      .result_o(alu_result)
  );

  function automatic xlen_t alu_model(alu_op_e op, logic word, xlen_t a, xlen_t b);
    logic [31:0] a32 = a[31:0];
    logic [31:0] b32 = b[31:0];
    if (word) begin
      case (op)
        AluAdd:  return sext32(a32 + b32);
        AluSub:  return sext32(a32 - b32);
        AluSll:  return sext32(a32 << b32[4:0]);
        AluSrl:  return sext32(a32 >> b32[4:0]);
        AluSra:  return sext32($signed(a32) >>> b32[4:0]);
        default: return 'x;
      endcase
    end
    case (op)
      AluAdd:  return a + b;
      AluSub:  return a - b;
      AluSll:  return a << b[5:0];
      AluSlt:  return xlen_t'($signed(a) < $signed(b));
      AluSltu: return xlen_t'(a < b);
      AluXor:  return a ^ b;
      AluSrl:  return a >> b[5:0];
      AluSra:  return $signed(a) >>> b[5:0];
      AluOr:   return a | b;
      AluAnd:  return a & b;
      default: return 'x;
    endcase
  endfunction

  task automatic check_alu();
    alu_op_e word_ops[5] = '{AluAdd, AluSub, AluSll, AluSrl, AluSra};
    for (int unsigned check = 0; check < NumAluChecks; check++) begin
      xlen_t expected;
      alu_word = ($urandom_range(3) == 0);
      alu_op = alu_word ? word_ops[$urandom_range(4)] : alu_op_e'($urandom_range(int'(AluAnd)));
      alu_a = pick_operand();
      alu_b = pick_operand();
      #1;
      expected = alu_model(alu_op, alu_word, alu_a, alu_b);
      if (alu_result !== expected) begin
        errors++;
        $error("alu %s word %0b a %h b %h: got %h expected %h", alu_op.name(), alu_word, alu_a,
               alu_b, alu_result, expected);
      end
    end
    $display("alu: %0d checks", NumAluChecks);
  endtask

  // -------------------------------------------------------------------------
  // Branch unit
  // -------------------------------------------------------------------------

  branch_op_e        branch_op;
  xlen_t             branch_rs1;
  xlen_t             branch_rs2;
  pc_t               branch_pc;
  logic       [31:0] branch_imm;
  logic              branch_compressed;
  bp_pred_t          branch_pred;
  logic              branch_taken;
  pc_t               branch_next_pc;
  logic              branch_mispredict;
  xlen_t             branch_link;

  mln_branch_unit branch_unit (
      .op_i        (branch_op),
      .rs1_i       (branch_rs1),
      .rs2_i       (branch_rs2),
      .pc_i        (branch_pc),
      .imm_i       (branch_imm),
      .compressed_i(branch_compressed),
      .pred_i      (branch_pred),
      .taken_o     (branch_taken),
      .next_pc_o   (branch_next_pc),
      .mispredict_o(branch_mispredict),
      .link_o      (branch_link)
  );

  task automatic check_branch();
    int unsigned mispredicts = 0;
    for (int unsigned check = 0; check < NumBranchChecks; check++) begin
      logic  taken;
      pc_t   target;
      pc_t   fall_through;
      pc_t   next_pc;
      pc_t   predicted_next;
      xlen_t offset;

      branch_op = branch_op_e'($urandom_range(int'(BrJalr)));
      branch_rs1 = pick_operand();
      branch_rs2 = ($urandom_range(3) == 0) ? branch_rs1 : pick_operand();
      branch_pc = {$urandom, $urandom} & ~64'h1;
      branch_compressed = 1'($urandom_range(1));
      branch_imm = ($urandom_range(1) == 1) ? ($urandom & ~32'h1) :
          32'(($urandom & 32'h1ffe) - 32'h1000);
      if (branch_op == BrJalr) begin
        branch_imm = 32'($signed(branch_imm[11:0]));
        if ($urandom_range(3) == 0) begin
          branch_imm[0] = 1'b1;
        end
      end
      if ($urandom_range(15) == 0) begin
        branch_imm = branch_compressed ? 32'd2 : 32'd4;
      end
      branch_pred = '0;
      branch_pred.history = ghist_t'($urandom);
      branch_pred.kind = btb_kind_e'($urandom_range(int'(BtbIndirectCall)));

      offset = {{32{branch_imm[31]}}, branch_imm};
      case (branch_op)
        BrEq: taken = branch_rs1 == branch_rs2;
        BrNe: taken = branch_rs1 != branch_rs2;
        BrLt: taken = $signed(branch_rs1) < $signed(branch_rs2);
        BrGe: taken = $signed(branch_rs1) >= $signed(branch_rs2);
        BrLtu: taken = branch_rs1 < branch_rs2;
        BrGeu: taken = branch_rs1 >= branch_rs2;
        default: taken = 1'b1;
      endcase
      if (branch_op == BrJalr) begin
        target = (branch_rs1 + offset) & ~64'h1;
      end else begin
        target = branch_pc + offset;
      end
      fall_through = branch_pc + (branch_compressed ? 64'd2 : 64'd4);
      next_pc = taken ? target : fall_through;

      // Predictions: right, wrong direction, wrong target, or target equal to the fall-through
      branch_pred.taken = 1'($urandom_range(1));
      case ($urandom_range(
          3
      ))
        0: branch_pred.target = target;
        1: branch_pred.target = fall_through;
        2: branch_pred.target = {$urandom, $urandom} & ~64'h1;
        default: branch_pred.target = taken ? target : fall_through;
      endcase
      predicted_next = branch_pred.taken ? branch_pred.target : fall_through;
      #1;
      if (branch_taken !== taken || branch_next_pc !== next_pc ||
          branch_mispredict !== (next_pc != predicted_next) || branch_link !== fall_through) begin
        errors++;
        $display("  expected %0b %h %0b %h (compressed %0b, predicted %0b %h)", taken, next_pc,
                 next_pc != predicted_next, fall_through, branch_compressed, branch_pred.taken,
                 branch_pred.target);
        $error("branch %s rs1 %h rs2 %h pc %h imm %h: got %0b %h %0b %h", branch_op.name(),
               branch_rs1, branch_rs2, branch_pc, branch_imm, branch_taken, branch_next_pc,
               branch_mispredict, branch_link);
      end
      mispredicts += (next_pc != predicted_next) ? 1 : 0;
    end
    $display("branch: %0d checks, %0d mispredicts", NumBranchChecks, mispredicts);
  endtask

  // -------------------------------------------------------------------------
  // Multiplier
  // -------------------------------------------------------------------------

  logic    mul_hold = 1'b0;
  logic    mul_valid_in = 1'b0;
  mul_op_e mul_op = MulLow;
  logic    mul_word = 1'b0;
  xlen_t   mul_a = '0;
  xlen_t   mul_b = '0;
  logic    mul_valid_out;
  xlen_t   mul_result;

  mln_multiplier multiplier (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .hold_i  (mul_hold),
      .valid_i (mul_valid_in),
      .op_i    (mul_op),
      .word_i  (mul_word),
      .a_i     (mul_a),
      .b_i     (mul_b),
      .valid_o (mul_valid_out),
      .result_o(mul_result)
  );

  function automatic xlen_t mul_model(mul_op_e op, logic word, xlen_t a, xlen_t b);
    logic [127:0] a_wide;
    logic [127:0] b_wide;
    logic [127:0] product;
    logic [ 31:0] product32;
    if (word) begin
      product32 = a[31:0] * b[31:0];
      return sext32(product32);
    end
    a_wide  = (op == MulHighUnsigned) ? {64'h0, a} : {{64{a[63]}}, a};
    b_wide  = (op == MulHigh) ? {{64{b[63]}}, b} : {64'h0, b};
    product = a_wide * b_wide;
    return (op == MulLow) ? product[63:0] : product[127:64];
  endfunction

  task automatic check_multiplier();
    xlen_t expected_queue[$];
    int unsigned results = 0;
    int unsigned hold_cycles = 0;
    int unsigned cycle = 0;
    while (cycle < NumMulCycles || expected_queue.size() > 0) begin
      @(negedge clk);
      mul_hold = ($urandom_range(7) == 0);
      mul_valid_in = (cycle < NumMulCycles) && ($urandom_range(7) != 0);
      mul_word = ($urandom_range(3) == 0);
      mul_op = mul_word ? MulLow : mul_op_e'($urandom_range(int'(MulHighUnsigned)));
      mul_a = pick_operand();
      mul_b = pick_operand();
      #1;
      if (!mul_hold) begin
        if (mul_valid_out) begin
          xlen_t expected;
          if (expected_queue.size() == 0) begin
            errors++;
            $error("multiplier: result %h with nothing in flight", mul_result);
          end else begin
            expected = expected_queue.pop_front();
            if (mul_result !== expected) begin
              errors++;
              $error("multiplier: got %h expected %h", mul_result, expected);
            end
            results++;
          end
        end
        if (mul_valid_in) begin
          expected_queue.push_back(mul_model(mul_op, mul_word, mul_a, mul_b));
        end
      end else begin
        hold_cycles++;
      end
      cycle++;
    end
    @(negedge clk);
    mul_valid_in = 1'b0;
    mul_hold = 1'b0;
    $display("multiplier: %0d results, %0d hold cycles", results, hold_cycles);
  endtask

  // Directed corner products, streamed back to back
  task automatic check_multiplier_corners();
    xlen_t values[6] = '{
        64'h0,
        64'h1,
        64'hffff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        64'h0000_0000_8000_0000
    };
    xlen_t expected_queue[$];
    int unsigned results = 0;
    int unsigned inputs = 0;
    int unsigned total = 6 * 6 * 5;
    while (results < total) begin
      @(negedge clk);
      mul_hold = 1'b0;
      mul_valid_in = (inputs < total);
      if (mul_valid_in) begin
        int unsigned pair = inputs / 5;
        int unsigned kind = inputs % 5;
        mul_a = values[pair/6];
        mul_b = values[pair%6];
        mul_word = (kind == 4);
        mul_op = mul_word ? MulLow : mul_op_e'(kind);
      end
      #1;
      if (mul_valid_out) begin
        xlen_t expected = expected_queue.pop_front();
        if (mul_result !== expected) begin
          errors++;
          $error("multiplier corner: got %h expected %h", mul_result, expected);
        end
        results++;
      end
      if (mul_valid_in) begin
        expected_queue.push_back(mul_model(mul_op, mul_word, mul_a, mul_b));
        inputs++;
      end
    end
    @(negedge clk);
    mul_valid_in = 1'b0;
    $display("multiplier corners: %0d results", results);
  endtask

  // -------------------------------------------------------------------------
  // Divider
  // -------------------------------------------------------------------------

  logic                      div_flush = 1'b0;
  logic                      div_req_valid = 1'b0;
  logic                      div_req_ready;
  div_op_e                   div_op = DivSigned;
  logic                      div_word = 1'b0;
  xlen_t                     div_a = '0;
  xlen_t                     div_b = '0;
  logic    [DivTagWidth-1:0] div_tag = '0;
  logic                      div_rsp_valid;
  logic                      div_rsp_ready = 1'b0;
  xlen_t                     div_result;
  logic    [DivTagWidth-1:0] div_tag_out;

  mln_divider #(
      .TagWidth(DivTagWidth)
  ) divider (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (div_flush),
      .req_valid_i(div_req_valid),
      .req_ready_o(div_req_ready),
      .op_i       (div_op),
      .word_i     (div_word),
      .a_i        (div_a),
      .b_i        (div_b),
      .tag_i      (div_tag),
      .rsp_valid_o(div_rsp_valid),
      .rsp_ready_i(div_rsp_ready),
      .result_o   (div_result),
      .tag_o      (div_tag_out)
  );

  // The ISA's results, including division by zero and signed overflow
  function automatic xlen_t div_model(div_op_e op, logic word, xlen_t a, xlen_t b);
    logic is_signed = (op == DivSigned) || (op == RemSigned);
    logic is_remainder = (op == RemSigned) || (op == RemUnsigned);
    if (word) begin
      logic signed [31:0] a32 = a[31:0];
      logic signed [31:0] b32 = b[31:0];
      logic [31:0] quotient;
      logic [31:0] remainder;
      if (b32 == 0) begin
        quotient  = '1;
        remainder = a32;
      end else if (is_signed && a32 == 32'sh8000_0000 && b32 == -1) begin
        quotient  = a32;
        remainder = '0;
      end else if (is_signed) begin
        quotient  = a32 / b32;
        remainder = a32 % b32;
      end else begin
        quotient  = unsigned'(a32) / unsigned'(b32);
        remainder = unsigned'(a32) % unsigned'(b32);
      end
      return sext32(is_remainder ? remainder : quotient);
    end else begin
      xlen_t quotient;
      xlen_t remainder;
      if (b == 0) begin
        quotient  = '1;
        remainder = a;
      end else if (is_signed && a == 64'h8000_0000_0000_0000 && b == '1) begin
        quotient  = a;
        remainder = '0;
      end else if (is_signed) begin
        quotient  = $signed(a) / $signed(b);
        remainder = $signed(a) % $signed(b);
      end else begin
        quotient  = a / b;
        remainder = a % b;
      end
      return is_remainder ? remainder : quotient;
    end
  endfunction

  task automatic check_divider();
    xlen_t expected_result;
    logic [DivTagWidth-1:0] expected_tag;
    logic busy = 1'b0;
    int unsigned results = 0;
    int unsigned flushes = 0;
    int unsigned longest = 0;
    int unsigned started = 0;
    for (int unsigned cycle = 0; cycle < NumDivCycles; cycle++) begin
      @(negedge clk);
      div_req_valid = ($urandom_range(3) == 0);
      div_op = div_op_e'($urandom_range(int'(RemUnsigned)));
      div_word = ($urandom_range(2) == 0);
      div_a = pick_operand();
      div_b = ($urandom_range(15) == 0) ? '0 : pick_operand();
      div_tag = DivTagWidth'($urandom);
      div_rsp_ready = ($urandom_range(2) != 0);
      div_flush = ($urandom_range(499) == 0);
      #1;
      if (div_flush) begin
        flushes += busy ? 1 : 0;
        busy = 1'b0;
      end else begin
        if (div_rsp_valid && div_rsp_ready) begin
          if (!busy) begin
            errors++;
            $error("divider: response with nothing in flight");
          end else if (div_result !== expected_result || div_tag_out !== expected_tag) begin
            errors++;
            $error("divider: got %h tag %h expected %h tag %h", div_result, div_tag_out,
                   expected_result, expected_tag);
          end
          if (cycle - started > longest) begin
            longest = cycle - started;
          end
          busy = 1'b0;
          results++;
        end
        if (div_req_valid && div_req_ready) begin
          if (busy) begin
            errors++;
            $error("divider: ready while an operation is in flight");
          end
          expected_result = div_model(div_op, div_word, div_a, div_b);
          expected_tag = div_tag;
          busy = 1'b1;
          started = cycle;
        end
      end
    end
    @(negedge clk);
    div_req_valid = 1'b0;
    div_flush = 1'b0;
    $display("divider: %0d results, %0d flushed, longest %0d cycles", results, flushes, longest);
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------

  initial begin
    check_alu();
    check_branch();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_multiplier_corners();
    check_multiplier();
    check_divider();

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
