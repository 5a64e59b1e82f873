// I-cache invalidation snoop

`include "mln_assert.svh"

// A snoop reads the tag row of every set that can hold the line, one read per
// candidate set, and clears the matching ways the cycle after each read, so
// the compare of one set overlaps the read of the next. A snoop to a line whose
// fill has received data waits until that fill has written its tag, so the new
// copy is invalidated too. A fill that has received nothing does not hold the
// snoop, because the L2 may serve that fill only after the acknowledge.
module mln_icache_snoop #(
    parameter int unsigned Sets = 128,
    localparam int unsigned SetIndexWidth = $clog2(Sets),
    localparam int unsigned Mshrs = mln_fetch_pkg::IcacheMshrs
) (
    input logic clk_i,
    input logic rst_ni,

    input logic running_i,

    input  logic                snoop_valid_i,
    output logic                snoop_ready_o,
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_done_o,

    // Lines that fills own
    input logic                [Mshrs-1:0] mshr_busy_i,
    input logic                [Mshrs-1:0] mshr_has_data_i,
    input mln_pkg::line_addr_t [Mshrs-1:0] mshr_line_i,

    // Tag RAM port
    output logic                                               read_request_o,
    output logic                           [SetIndexWidth-1:0] read_set_o,
    input  logic                                               read_grant_i,
    input  mln_fetch_pkg::icache_tag_row_t                     tag_rdata_i,

    // Ways to invalidate
    output logic                                 clear_o,
    output logic [            SetIndexWidth-1:0] clear_set_o,
    output logic [mln_fetch_pkg::IcacheWays-1:0] clear_ways_o
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  localparam bit HasAlias = (SetIndexWidth + LineOffsetWidth) > PageOffsetWidth;
  localparam int unsigned PageSetBits = PageOffsetWidth - LineOffsetWidth;

  typedef logic [SetIndexWidth-1:0] set_index_t;

  logic        active_q;
  line_addr_t  line_q;
  logic        second_pass_q;
  logic        reads_done_q;
  logic        compare_q;
  set_index_t  compare_set_q;
  logic        conflict;
  logic        accept;
  icache_tag_t tag;

  always_comb begin
    conflict = 1'b0;
    for (int index = 0; index < Mshrs; index++) begin
      conflict = conflict || (mshr_busy_i[index] && mshr_has_data_i[index]
                              && (mshr_line_i[index] == snoop_line_i));
    end

    // The page offset gives the low set bits; bit 12 takes both values
    read_set_o = set_index_t'(line_q[PageSetBits-1:0]);
    if (HasAlias) begin
      read_set_o[SetIndexWidth-1] = second_pass_q;
    end

    tag = line_q[LineAddrWidth-1:LineAddrWidth-IcacheTagWidth];
    for (int way = 0; way < IcacheWays; way++) begin
      clear_ways_o[way] = tag_rdata_i[way] == tag;
    end
  end

  assign snoop_ready_o = running_i && !active_q && !conflict;
  assign accept = snoop_valid_i && snoop_ready_o;
  assign read_request_o = active_q && !reads_done_q;
  assign clear_o = compare_q;
  assign clear_set_o = compare_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      line_q        <= '0;
      second_pass_q <= 1'b0;
      reads_done_q  <= 1'b0;
      compare_q     <= 1'b0;
      compare_set_q <= '0;
    end else begin
      compare_q <= read_grant_i;
      if (read_grant_i) begin
        compare_set_q <= read_set_o;
        second_pass_q <= 1'b1;
        if (!HasAlias || second_pass_q) begin
          reads_done_q <= 1'b1;
        end
      end

      if (compare_q && reads_done_q) begin
        active_q <= 1'b0;
      end

      if (accept) begin
        active_q      <= 1'b1;
        line_q        <= snoop_line_i;
        second_pass_q <= 1'b0;
        reads_done_q  <= 1'b0;
      end
    end
  end

  assign snoop_done_o = compare_q && reads_done_q;

  // Invariants
  `MLN_ASSERT_HANDSHAKE(snoop, snoop_valid_i, snoop_ready_o, snoop_line_i, clk_i, rst_ni)
  `MLN_ASSERT(grant_requested, read_grant_i |-> read_request_o, clk_i, rst_ni)
  `MLN_ASSERT(done_once, snoop_done_o |=> !snoop_done_o, clk_i, rst_ni)
  `MLN_ASSERT(no_accept_in_reset, !running_i |-> !snoop_ready_o, clk_i, 1'b1)

endmodule
