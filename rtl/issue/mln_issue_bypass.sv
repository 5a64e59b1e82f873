// Operand bypass select for one source register

`include "mln_assert.svh"

// Finds the youngest in-flight producer of the register in the consumer's own
// thread and says whether its value can be taken now, picked up later in E1 or
// E2, or not in time. The value comes with its NA flag. The register file is
// the oldest candidate, and a tree of two-way merges picks the youngest that
// matches, so each level is steered by the match bits of its own subtree and
// only the root waits for all of them.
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

  localparam int unsigned NumCandidates = mln_pipe_pkg::NumProducers + 1;
  localparam int unsigned NumLeaves = 2 ** $clog2(NumCandidates);
  localparam int unsigned NumNodes = 2 * NumLeaves - 1;
  localparam int unsigned FirstLeaf = NumLeaves - 1;

  typedef struct packed {
    logic                       found;
    mln_pkg::xlen_t             value;
    logic                       na;
    logic                       ready;
    mln_pipe_pkg::operand_src_e source;
    logic                       memory;
  } candidate_t;

  logic reads;
  candidate_t tree[NumNodes];

  assign reads = rs_read_i && rs_i != '0;

  // Leaves, youngest producer first, then the register file
  for (genvar index = 0; index < NumLeaves; index++) begin : gen_leaf
    if (index < mln_pipe_pkg::NumProducers) begin : gen_producer
      mln_pipe_pkg::producer_t producer;

      assign producer = producers_i[index];
      assign tree[FirstLeaf+index] = '{
              found: reads && producer.write && producer.rd == rs_i && producer.behind == behind_i,
              value: values_i[index],
              na: producer.na,
              ready: producer.ready,
              source: producer.ready ? mln_pipe_pkg::OperandReady : producer.source,
              memory: !producer.ready && producer.memory
          };
    end else if (index == mln_pipe_pkg::NumProducers) begin : gen_register_file
      assign tree[FirstLeaf+index] = '{
              found: 1'b1,
              value: rf_value_i,
              na: reads && rf_na_i,
              ready: 1'b1,
              source: mln_pipe_pkg::OperandReady,
              memory: 1'b0
          };
    end else begin : gen_unused
      assign tree[FirstLeaf+index] = '0;
    end
  end

  // Youngest match, the left child being the younger
  for (genvar node = 0; node < FirstLeaf; node++) begin : gen_merge
    assign tree[node] = tree[2*node+1].found ? tree[2*node+1] : tree[2*node+2];
  end

  assign value_o       = tree[0].value;
  assign na_o          = tree[0].na;
  assign source_o      = tree[0].source;
  assign ready_now_o   = tree[0].ready;
  assign ready_e1_o    = tree[0].ready || mln_pipe_pkg::operand_in_e1(tree[0].source);
  assign ready_e2_o    = ready_e1_o || mln_pipe_pkg::operand_in_e2(tree[0].source);
  assign memory_wait_o = tree[0].memory;

  logic unused_found;
  assign unused_found = tree[0].found;

  `MLN_ASSERT(ready_levels_nest, (!ready_now_o || ready_e1_o) && (!ready_e1_o || ready_e2_o),
              clk_i, rst_ni)
  `MLN_ASSERT(source_with_wait, ready_now_o |-> source_o == mln_pipe_pkg::OperandReady, clk_i,
              rst_ni)

endmodule
