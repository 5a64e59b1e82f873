// Two-entry buffer for the fill requests of one cache

`include "mln_assert.svh"

// Requests are taken whenever an entry is free and leave in order from entry
// 0. The ready towards the cache depends only on the count, so no path runs
// from the arbitration behind the buffer to the cache. Two entries keep one
// request a cycle.
module mln_biu_fill_buffer #(
    localparam int unsigned Depth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  mln_pkg::fill_req_t req_i,

    output logic               buffer_valid_o,
    input  logic               buffer_ready_i,
    output mln_pkg::fill_req_t buffer_o,

    // Every buffered request, with its entry's valid bit
    output logic               [Depth-1:0] entry_valid_o,
    output mln_pkg::fill_req_t [Depth-1:0] entry_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;

  mln_pkg::fill_req_t [Depth-1:0] entry_q;
  count_t                         count_q;
  logic                           push;
  logic                           pop;
  logic                           index;

  assign req_ready_o = count_q != count_t'(Depth);
  assign push = req_valid_i && req_ready_o;
  assign buffer_valid_o = count_q != '0;
  assign pop = buffer_valid_o && buffer_ready_i;
  assign index = (count_q == count_t'(2)) || ((count_q == count_t'(1)) && !pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        entry_q[0] <= entry_q[1];
      end
      if (push) begin
        entry_q[index] <= req_i;
      end
      count_q <= count_q + count_t'(push) - count_t'(pop);
    end
  end

  assign buffer_o = entry_q[0];
  assign entry_o  = entry_q;

  for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry_valid
    assign entry_valid_o[entry] = count_q > count_t'(entry);
  end

  `MLN_ASSERT_HANDSHAKE(fill_request, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `MLN_ASSERT(buffer_bounded, count_q <= count_t'(Depth), clk_i, rst_ni)

endmodule
