// Speculative-read and deferred-alias bits of the L1D lines

`include "mln_assert.svh"

// Each line has one read bit and one alias bit per epoch, kept in flops so
// that a commit or fail clears an epoch's column in one cycle. Loads set them
// from the lookup result through two ports (the lookup owner and the late
// mark of a load caught in flight by a take), the sequencer reads a set's bits for victim choice
// and clears a line's bits when it leaves or arrives. A resolving store asks
// whether either candidate set of its line holds an alias bit of its epoch or
// a younger one; we answer for the whole set rather than the line, which can
// only fail an epoch too often, never too rarely.
module mln_lsu_marks #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Set by this cycle's lookup and by a load that was in flight at a take
    input mln_lsu_pkg::mark_req_t lookup_mark_i,
    input mln_lsu_pkg::mark_req_t late_mark_i,

    // Line leaving or arriving
    input logic              clear_line_i,
    input mln_lsu_pkg::set_t clear_set_i,
    input mln_lsu_pkg::way_t clear_way_i,

    // Commit and fail
    input logic                 commit_i,
    input mln_pkg::epoch_t      commit_epoch_i,
    input logic                 fail_i,
    input mln_pkg::epoch_mask_t fail_epochs_i,

    // Sequencer view of one set
    input  mln_lsu_pkg::set_t       seq_set_i,
    output mln_lsu_pkg::set_marks_t seq_marks_o,

    // Alias probe of a resolving store
    input  mln_lsu_pkg::set_t    probe_set_i,
    input  mln_pkg::epoch_mask_t probe_epochs_i,
    output logic                 probe_alias_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumSets = Cfg.l1d_sets;
  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam bit HasSynonyms = SetWidth > PhysicalSetWidth;

  set_marks_t marks_q[NumSets];

  assign seq_marks_o = marks_q[seq_set_i[SetWidth-1:0]];

  // Alias probe over both candidate sets
  localparam logic [SetWidth-1:0] SynonymFlip = SetWidth'(HasSynonyms ? (1 << PhysicalSetWidth) : 0);

  logic [SetWidth-1:0] probe_first;
  logic [SetWidth-1:0] probe_second;

  always_comb begin
    probe_first  = probe_set_i[SetWidth-1:0];
    probe_second = probe_first ^ SynonymFlip;
    probe_alias_o = 1'b0;
    for (int w = 0; w < NumWays; w++) begin
      probe_alias_o = probe_alias_o || (|(marks_q[probe_first][w].aliased & probe_epochs_i)) ||
          (|(marks_q[probe_second][w].aliased & probe_epochs_i));
    end
  end

  // Epochs whose bits go this cycle
  epoch_mask_t clear_epochs;

  always_comb begin
    clear_epochs = fail_i ? fail_epochs_i : '0;
    if (commit_i) begin
      clear_epochs[commit_epoch_i] = 1'b1;
    end
  end

  // Bits each port sets on one line
  function automatic line_marks_t port_bits(mark_req_t request, logic [SetWidth-1:0] set, way_t way);
    line_marks_t bits;
    bits = '0;
    if (request.valid && (request.set[SetWidth-1:0] == set) && (request.way == way)) begin
      bits.read = request.epochs;
      bits.aliased = request.aliased ? request.epochs : '0;
    end
    return bits;
  endfunction

  // Next state of every line: set, then line clear, then epoch clear
  set_marks_t marks_d[NumSets];

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        marks_d[s][w] = marks_q[s][w] | port_bits(lookup_mark_i, SetWidth'(s), way_t'(w)) |
            port_bits(late_mark_i, SetWidth'(s), way_t'(w));
        if (clear_line_i && (clear_set_i[SetWidth-1:0] == SetWidth'(s)) &&
            (clear_way_i == way_t'(w))) begin
          marks_d[s][w] = '0;
        end
        marks_d[s][w].read  = marks_d[s][w].read & ~clear_epochs;
        marks_d[s][w].aliased = marks_d[s][w].aliased & ~clear_epochs;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSets; s++) begin
        marks_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSets; s++) begin
        marks_q[s] <= marks_d[s];
      end
    end
  end

  // Assertions
  epoch_mask_t cleared_epochs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_epochs_q <= '0;
    end else begin
      cleared_epochs_q <= clear_epochs;
    end
  end

  logic stale_after_clear;
  logic alias_without_read;

  always_comb begin
    stale_after_clear = 1'b0;
    alias_without_read = 1'b0;
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        stale_after_clear = stale_after_clear ||
            (|((marks_q[s][w].read | marks_q[s][w].aliased) & cleared_epochs_q));
        alias_without_read = alias_without_read || (|(marks_q[s][w].aliased & ~marks_q[s][w].read));
      end
    end
  end

  `MLN_ASSERT(epoch_bits_cleared, !stale_after_clear, clk_i, rst_ni)
  `MLN_ASSERT(alias_implies_read, !alias_without_read, clk_i, rst_ni)
  `MLN_ASSERT(mark_set_in_range, (!lookup_mark_i.valid || (32'(lookup_mark_i.set) < NumSets)) &&
              (!late_mark_i.valid || (32'(late_mark_i.set) < NumSets)), clk_i, rst_ni)
  `MLN_ASSERT(sets_in_range, (32'(seq_set_i) < NumSets) && (32'(probe_set_i) < NumSets) &&
              (!clear_line_i || (32'(clear_set_i) < NumSets)), clk_i, rst_ni)

endmodule
