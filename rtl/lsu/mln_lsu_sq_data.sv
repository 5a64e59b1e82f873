// Store data of the store queue entries

`include "mln_assert.svh"

// The data of every entry, written at the tail by a store leaving E3 and
// filled in by a replayed store, and read for a forward and by the drain at
// the head. It is a layout sub-unit of its own, apart from the queue's
// addresses and their search; mln_lsu_sq gives it the entry numbers.
module mln_lsu_sq_data #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Writes
    input logic                                      write_i,
    input logic               [$clog2(Cfg.sq_entries)-1:0] write_index_i,
    input mln_lsu_pkg::word_t                        write_data_i,
    input logic                                      update_i,
    input logic               [$clog2(Cfg.sq_entries)-1:0] update_index_i,
    input mln_lsu_pkg::word_t                        update_data_i,

    // Reads
    input  mln_pkg::sq_index_t                             forward_index_i,
    output mln_lsu_pkg::word_t                             forward_data_o,
    input  logic               [$clog2(Cfg.sq_entries)-1:0] head_index_i,
    output mln_lsu_pkg::word_t                             head_data_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumEntries = Cfg.sq_entries;

  word_t [NumEntries-1:0] data_q;

  // Forward read as an AND-OR tree. A priority chain over the entries was
  // the worst path to the load data of the response.
  logic [NumEntries-1:0] forward_select;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      forward_select[i] = forward_index_i == sq_index_t'(i);
    end
  end

  for (genvar b = 0; b < $bits(word_t); b++) begin : gen_forward_bit
    logic [NumEntries-1:0] column;

    for (genvar i = 0; i < NumEntries; i++) begin : gen_entry
      assign column[i] = data_q[i][b];
    end

    assign forward_data_o[b] = |(column & forward_select);
  end

  assign head_data_o = data_q[head_index_i];

  // A replay never fills in the entry the tail is writing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else begin
      if (update_i) begin
        data_q[update_index_i] <= update_data_i;
      end
      if (write_i) begin
        data_q[write_index_i] <= write_data_i;
      end
    end
  end

  // Assertions
  `MLN_ASSERT(write_and_update_apart, !(write_i && update_i && (write_index_i == update_index_i)),
              clk_i, rst_ni)
  `MLN_ASSERT(indices_in_range, (!write_i || (32'(write_index_i) < NumEntries)) &&
              (!update_i || (32'(update_index_i) < NumEntries)) &&
              (32'(head_index_i) < NumEntries), clk_i, rst_ni)

endmodule
