// Operand bypass select for one source register

`include "mln_assert.svh"

// Finds the youngest in-flight producer of the register in the consumer's own
// thread and says whether its value can be taken now, picked up later in E1 or
// E2, or not in time. The value comes with its NA flag.
module mln_issue_bypass (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::reg_index_t     rs_i,
    input logic                    rs_read_i,
    input mln_pipe_pkg::producer_t producers_i[mln_pipe_pkg::NumProducers],
    input mln_pkg::xlen_t          values_i   [mln_pipe_pkg::NumProducers],
    input mln_pkg::xlen_t          rf_value_i,
    input logic                    rf_na_i,
    input logic                    behind_i,

    output mln_pkg::xlen_t             value_o,
    output logic                       na_o,
    output mln_pipe_pkg::operand_src_e source_o,
    output logic                       ready_now_o,
    output logic                       ready_e1_o,
    output logic                       ready_e2_o,
    output logic                       memory_wait_o
);

  localparam int unsigned IndexWidth = $clog2(mln_pipe_pkg::NumProducers);

  logic [mln_pipe_pkg::NumProducers-1:0] match;
  logic found;
  logic [IndexWidth-1:0] selected;

  for (genvar index = 0; index < mln_pipe_pkg::NumProducers; index++) begin : gen_match
    assign match[index] = rs_read_i && rs_i != '0 && producers_i[index].write &&
        producers_i[index].rd == rs_i && producers_i[index].behind == behind_i;
  end

  // Youngest match
  always_comb begin
    found    = 1'b0;
    selected = '0;
    for (int unsigned index = 0; index < mln_pipe_pkg::NumProducers; index++) begin
      if (!found && match[index]) begin
        found    = 1'b1;
        selected = IndexWidth'(index);
      end
    end
  end

  always_comb begin
    value_o       = rf_value_i;
    na_o          = rs_read_i && rs_i != '0 && rf_na_i;
    source_o      = mln_pipe_pkg::OperandReady;
    ready_now_o   = 1'b1;
    ready_e1_o    = 1'b1;
    ready_e2_o    = 1'b1;
    memory_wait_o = 1'b0;
    if (found) begin
      value_o = values_i[selected];
      na_o    = producers_i[selected].na;
      if (!producers_i[selected].ready) begin
        source_o      = producers_i[selected].source;
        ready_now_o   = 1'b0;
        ready_e1_o    = mln_pipe_pkg::operand_in_e1(producers_i[selected].source);
        ready_e2_o    = ready_e1_o || mln_pipe_pkg::operand_in_e2(producers_i[selected].source);
        memory_wait_o = producers_i[selected].memory;
      end
    end
  end

  `MLN_ASSERT(ready_levels_nest, (!ready_now_o || ready_e1_o) && (!ready_e1_o || ready_e2_o),
              clk_i, rst_ni)
  `MLN_ASSERT(source_with_wait, ready_now_o |-> source_o == mln_pipe_pkg::OperandReady, clk_i,
              rst_ni)

endmodule
