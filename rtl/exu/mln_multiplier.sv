// Pipelined 64x64 multiplier

`include "mln_assert.svh"

// Radix-4 Booth recoding of the sign- or zero-extended 65-bit operands gives 33
// partial products, which a Wallace tree of 3:2 compressors reduces to two rows.
// E1 forms the partial products and runs four tree levels (34 rows to 8), E2
// runs the last four levels and adds the low 64 bits, and E3 adds the high 64
// bits with the carry from below. A hold freezes both register stages.
module mln_multiplier (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             hold_i,
    input  logic             valid_i,
    input  mln_pkg::mul_op_e op_i,
    input  logic             word_i,
    input  mln_pkg::xlen_t   a_i,
    input  mln_pkg::xlen_t   b_i,
    output logic             valid_o,
    output mln_pkg::xlen_t   result_o
);

  import mln_pkg::*;

  localparam int unsigned WordWidth = 32;
  localparam int unsigned OperandWidth = XLen + 1;
  localparam int unsigned PartialWidth = OperandWidth + 1;
  localparam int unsigned ProductWidth = 2 * XLen;
  localparam int unsigned NumDigits = (OperandWidth + 1) / 2;
  localparam int unsigned NumRows = NumDigits + 1;

  typedef logic [ProductWidth-1:0] row_t;
  typedef row_t [NumRows-1:0] row_array_t;
  typedef logic [OperandWidth-1:0] operand_t;
  typedef logic [PartialWidth-1:0] partial_t;

  // Rows left after one level of 3:2 compressors
  function automatic int unsigned reduced_rows(int unsigned rows);
    return rows - rows / 3;
  endfunction

  // Every partial product is biased by +2^65 (its sign bit inverted) so that no
  // row needs sign extension; this constant takes the biases back out.
  function automatic row_t bias_correction();
    row_t correction;
    correction = '0;
    for (int unsigned digit = 0; digit < NumDigits; digit++) begin
      correction = correction - (row_t'(1) << (PartialWidth - 1 + 2 * digit));
    end
    return correction;
  endfunction

  localparam row_t BiasCorrection = bias_correction();

  // One tree level over the first rows_in rows; the rows that do not fill a
  // group of three pass through
  function automatic row_array_t compress_level(row_array_t rows, int unsigned rows_in);
    row_array_t  compressed;
    int unsigned groups;
    groups = rows_in / 3;
    compressed = '0;
    for (int unsigned group = 0; group < groups; group++) begin
      row_t x;
      row_t y;
      row_t z;
      x = rows[3*group];
      y = rows[3*group+1];
      z = rows[3*group+2];
      compressed[2*group] = x ^ y ^ z;
      compressed[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    for (int unsigned extra = 3 * groups; extra < rows_in; extra++) begin
      compressed[extra-groups] = rows[extra];
    end
    return compressed;
  endfunction

  // E1: operand extension and Booth recoding
  logic                        signed_a;
  logic                        signed_b;
  operand_t                    operand_a;
  operand_t                    operand_b;
  logic     [OperandWidth+1:0] booth_bits;

  assign signed_a   = (op_i == MulHigh) || (op_i == MulHighSignedUnsigned);
  assign signed_b   = (op_i == MulHigh);
  assign operand_a  = {signed_a & a_i[XLen-1], a_i};
  assign operand_b  = {signed_b & b_i[XLen-1], b_i};
  assign booth_bits = {operand_b[OperandWidth-1], operand_b, 1'b0};

  // E1: partial products and the correction row
  row_array_t partial_rows;

  always_comb begin
    row_t correction_row;
    correction_row = BiasCorrection;
    for (int unsigned digit = 0; digit < NumDigits; digit++) begin
      logic     [2:0] window;
      logic           select_one;
      logic           select_two;
      logic           negate;
      partial_t       magnitude;
      partial_t       partial;

      window = booth_bits[2*digit+:3];
      select_one = window[1] ^ window[0];
      select_two = (window == 3'b100) || (window == 3'b011);
      negate = window[2];

      magnitude = '0;
      if (select_one) begin
        magnitude = {operand_a[OperandWidth-1], operand_a};
      end else if (select_two) begin
        magnitude = {operand_a, 1'b0};
      end
      partial = magnitude ^ {PartialWidth{negate}};

      partial_rows[digit] = row_t'({~partial[PartialWidth-1], partial[PartialWidth-2:0]}) <<
          (2 * digit);
      correction_row[2*digit] = negate;
    end
    partial_rows[NumRows-1] = correction_row;
  end

  // E1: first four tree levels
  localparam int unsigned Level1Rows = reduced_rows(NumRows);
  localparam int unsigned Level2Rows = reduced_rows(Level1Rows);
  localparam int unsigned Level3Rows = reduced_rows(Level2Rows);
  localparam int unsigned Stage1Rows = reduced_rows(Level3Rows);

  row_t [Stage1Rows-1:0] stage1_rows_d;
  row_t [Stage1Rows-1:0] stage1_rows_q;

  always_comb begin
    row_array_t rows;
    rows = compress_level(partial_rows, NumRows);
    rows = compress_level(rows, Level1Rows);
    rows = compress_level(rows, Level2Rows);
    rows = compress_level(rows, Level3Rows);
    stage1_rows_d = rows[Stage1Rows-1:0];
  end

  // E1 to E2 register
  logic    stage1_valid_q;
  mul_op_e stage1_op_q;
  logic    stage1_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else if (!hold_i) begin
      stage1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_i && valid_i) begin
      stage1_rows_q <= stage1_rows_d;
      stage1_op_q   <= op_i;
      stage1_word_q <= word_i;
    end
  end

  // E2: last four tree levels
  localparam int unsigned Level5Rows = reduced_rows(Stage1Rows);
  localparam int unsigned Level6Rows = reduced_rows(Level5Rows);
  localparam int unsigned Level7Rows = reduced_rows(Level6Rows);

  row_t sum_row;
  row_t carry_row;

  always_comb begin
    row_array_t rows;
    rows = '0;
    rows[Stage1Rows-1:0] = stage1_rows_q;
    rows = compress_level(rows, Stage1Rows);
    rows = compress_level(rows, Level5Rows);
    rows = compress_level(rows, Level6Rows);
    rows = compress_level(rows, Level7Rows);
    sum_row = rows[0];
    carry_row = rows[1];
  end

  // E2: low half of the final add
  logic [XLen:0] low_sum_d;

  assign low_sum_d = {1'b0, sum_row[XLen-1:0]} + {1'b0, carry_row[XLen-1:0]};

  // E2 to E3 register
  logic             stage2_valid_q;
  mul_op_e          stage2_op_q;
  logic             stage2_word_q;
  logic    [XLen:0] low_sum_q;
  xlen_t            high_sum_q;
  xlen_t            high_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else if (!hold_i) begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_i && stage1_valid_q) begin
      low_sum_q     <= low_sum_d;
      high_sum_q    <= sum_row[ProductWidth-1:XLen];
      high_carry_q  <= carry_row[ProductWidth-1:XLen];
      stage2_op_q   <= stage1_op_q;
      stage2_word_q <= stage1_word_q;
    end
  end

  // E3: high half and result select
  xlen_t high_product;

  assign high_product = high_sum_q + high_carry_q + xlen_t'(low_sum_q[XLen]);

  always_comb begin
    if (stage2_op_q != MulLow) begin
      result_o = high_product;
    end else if (stage2_word_q) begin
      result_o = {{(XLen - WordWidth) {low_sum_q[WordWidth-1]}}, low_sum_q[WordWidth-1:0]};
    end else begin
      result_o = low_sum_q[XLen-1:0];
    end
  end

  assign valid_o = stage2_valid_q;

  `MLN_ASSERT_KNOWN(valid_in_known, valid_i, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(hold_known, hold_i, clk_i, rst_ni)
  `MLN_ASSERT(word_only_low, valid_i && word_i |-> op_i == MulLow, clk_i, rst_ni)
  `MLN_ASSERT(hold_keeps_result, hold_i && valid_o |=> valid_o && $stable(result_o), clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(result_known, valid_o ? result_o : '0, clk_i, rst_ni)

endmodule
