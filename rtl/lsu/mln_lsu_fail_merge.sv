// Fail merge: memory-side fails into one registered request

`include "mln_assert.svh"

// The sequencer, the pipeline, the parked load and the late marks can each
// find a fail in the same cycle. We keep the one that names the older epoch,
// which fails the other one too, and register it for speculation control. A
// fail of an epoch that fails or commits in the same cycle is dropped there.
module mln_lsu_fail_merge (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::spec_fail_req_t seq_fail_i,
    input mln_pkg::spec_fail_req_t pipe_fail_i,
    input mln_pkg::spec_fail_req_t park_fail_i,
    input mln_pkg::spec_fail_req_t late_fail_i,
    input mln_pkg::spec_ctl_t      spec_ctl_i,

    output mln_pkg::spec_fail_req_t spec_fail_o
);

  import mln_pkg::*;

  function automatic spec_fail_req_t older_fail(spec_fail_req_t first, spec_fail_req_t second,
                                                epoch_t oldest);
    if (!first.valid || (second.valid && (second.epoch == oldest) && (first.epoch != oldest))) begin
      return second;
    end
    return first;
  endfunction

  spec_fail_req_t fail_merged;
  spec_fail_req_t fail_q;
  logic           unused_spec_ctl;

  assign unused_spec_ctl = ^spec_ctl_i.current_epoch;

  assign fail_merged = older_fail(
      older_fail(
          older_fail(
              seq_fail_i, pipe_fail_i, spec_ctl_i.oldest_epoch
          ),
          park_fail_i,
          spec_ctl_i.oldest_epoch
      ),
      late_fail_i,
      spec_ctl_i.oldest_epoch
  );

  // A younger epoch that keeps losing a contended line to snoops can starve
  // the older one, whose replay needs the same line. After two such fails
  // without a commit we name the oldest epoch instead, so the whole window
  // fails and the next instruction retires without speculation.
  localparam int unsigned YoungFailLimit = 2;

  logic           [1:0] young_fails_q;
  logic                 line_fail;
  logic                 young_line_fail;
  spec_fail_req_t       fail_named;

  assign line_fail = (fail_merged.cause == FailSnoop) || (fail_merged.cause == FailEviction);
  assign young_line_fail = fail_q.valid && (fail_q.epoch != spec_ctl_i.oldest_epoch) &&
      ((fail_q.cause == FailSnoop) || (fail_q.cause == FailEviction));

  always_comb begin
    fail_named = fail_merged;
    if (line_fail && (young_fails_q >= 2'(YoungFailLimit))) begin
      fail_named.epoch = spec_ctl_i.oldest_epoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
      young_fails_q <= '0;
    end else begin
      fail_q <= fail_named;
      fail_q.valid <= fail_named.valid && (spec_ctl_i.mode != ModeNonSpeculative) &&
          !(spec_ctl_i.fail && spec_ctl_i.fail_epochs[fail_named.epoch]) &&
          !(spec_ctl_i.commit && (spec_ctl_i.commit_epoch == fail_named.epoch));
      if (spec_ctl_i.commit || (spec_ctl_i.mode == ModeNonSpeculative)) begin
        young_fails_q <= '0;
      end else if (young_line_fail && (young_fails_q < 2'(YoungFailLimit))) begin
        young_fails_q <= young_fails_q + 2'd1;
      end
    end
  end

  assign spec_fail_o = fail_q;

  // Assertions
  `MLN_ASSERT(young_fails_bounded, young_fails_q <= 2'(YoungFailLimit), clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(fail_known, spec_fail_o.valid, clk_i, rst_ni)

endmodule
