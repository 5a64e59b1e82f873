// Late read marks of loads caught in flight by a take

`include "mln_assert.svh"

// The last ahead loads that read the L1D stay here until the next memory op
// leaves E3 after them, by which time they have left W. If a checkpoint is
// taken, or the epoch changes, while one is still here, its line gets the read
// bit of the epoch it now belongs to through the second marks port. Until that
// bit is in place we watch the lines the sequencer removes, and removing the
// line of such an entry fails the current epoch.
//
// A third load that comes while both entries are busy pushes the older one
// into the spill register, which keeps its age, marks and loss but not its
// line. Because we can no longer mark or watch that line, the spill fails the
// current epoch in any cycle in which the entry would have needed a late mark.
module mln_lsu_late (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::spec_ctl_t spec_ctl_i,
    input logic               flush_i,

    // Loads that read the L1D, and their own marks
    input logic                   pipe_marked_i,
    input mln_lsu_pkg::mark_req_t pipe_candidate_i,
    input logic                   park_marked_i,
    input mln_lsu_pkg::mark_req_t park_candidate_i,
    input logic                   park_release_i,
    input logic                   e3_leave_i,
    input mln_pkg::line_addr_t    lookup_line_i,

    // Lines the sequencer removes
    input logic                 line_removed_i,
    input mln_pkg::line_addr_t  line_removed_line_i,
    input mln_pkg::fail_cause_e removed_cause_i,

    output mln_lsu_pkg::mark_req_t  late_mark_o,
    output mln_pkg::spec_fail_req_t fail_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  typedef struct packed {
    logic        valid;
    logic        left;
    logic        marked;
    logic        lost;
    fail_cause_e cause;
    epoch_t      epoch;
    line_addr_t  line;
    mark_req_t   request;
  } late_entry_t;

  typedef struct packed {
    logic        valid;
    logic        left;
    logic        marked;
    logic        lost;
    fail_cause_e cause;
    epoch_t      epoch;
  } spill_t;

  localparam int unsigned NumLateEntries = 2;

  late_entry_t [NumLateEntries-1:0] entry_q;
  late_entry_t [NumLateEntries-1:0] entry_d;
  late_entry_t                      arriving;
  spill_t                           spill_q;
  spill_t                           spill_d;
  logic        [NumLateEntries-1:0] covered;
  logic        [NumLateEntries-1:0] due;
  logic        [NumLateEntries-1:0] removed;
  logic        [NumLateEntries-1:0] failing;
  logic        [NumLateEntries-1:0] stale_loss;
  logic                             spill_covered;
  logic                             spill_failing;
  logic                             pick;
  logic                             park_candidate;
  logic                             candidate;
  logic                             push_out;
  logic                             spec_reading;

  logic                             unused_spec_ctl;

  assign unused_spec_ctl = ^{spec_ctl_i.oldest_epoch, spec_ctl_i.commit, spec_ctl_i.commit_epoch,
                             spec_ctl_i.fail, spec_ctl_i.fail_epochs};
  assign spec_reading = (spec_ctl_i.mode == ModeSpeculative) || (spec_ctl_i.mode == ModeReexecute);

  // A parked load that leaves W in the cycle of its lookup has deferred, and
  // its replay reads the line again, so its lookup needs no late mark. This
  // is the missing load on which an epoch is opened.
  assign park_candidate = park_candidate_i.valid && !park_release_i;
  assign candidate = pipe_candidate_i.valid || park_candidate;

  // Entry state
  always_comb begin
    for (int i = 0; i < NumLateEntries; i++) begin
      covered[i] = entry_q[i].marked && (entry_q[i].epoch == spec_ctl_i.current_epoch);
      due[i] = entry_q[i].valid && spec_reading && !covered[i] && !entry_q[i].lost;
      removed[i] = entry_q[i].valid && !covered[i] && line_removed_i &&
          (line_removed_line_i == entry_q[i].line);
      failing[i] = entry_q[i].valid && spec_reading && (entry_q[i].lost || removed[i]);
      stale_loss[i] = !entry_q[i].valid && entry_q[i].lost;
    end
  end

  assign spill_covered = spill_q.marked && (spill_q.epoch == spec_ctl_i.current_epoch);
  assign spill_failing = spill_q.valid && spec_reading && !spill_covered;

  // Mark port
  assign pick = !due[0];

  always_comb begin
    late_mark_o = entry_q[pick].request;
    late_mark_o.valid = due[pick] && !flush_i;
    late_mark_o.epochs = '0;
    late_mark_o.epochs[spec_ctl_i.current_epoch] = 1'b1;
  end

  // Lost line. A spill that lost no line names no line, so we say eviction,
  // the cause of most losses it stands for. An entry that is no longer valid
  // keeps its lost bit and cause until the slot is reused, and names nothing.
  always_comb begin
    fail_o = '0;
    fail_o.valid = (|failing) || spill_failing;
    fail_o.epoch = spec_ctl_i.current_epoch;
    fail_o.cause = removed_cause_i;
    if (spill_failing) begin
      fail_o.cause = spill_q.lost ? spill_q.cause : FailEviction;
    end
    for (int i = NumLateEntries - 1; i >= 0; i--) begin
      if (entry_q[i].valid && entry_q[i].lost) begin
        fail_o.cause = entry_q[i].cause;
      end
    end
  end

  // New entry
  always_comb begin
    arriving = '0;
    arriving.valid = 1'b1;
    arriving.left = park_candidate || e3_leave_i;
    arriving.marked = park_candidate ? park_marked_i : pipe_marked_i;
    arriving.cause = FailNone;
    arriving.epoch = spec_ctl_i.current_epoch;
    arriving.line = lookup_line_i;
    arriving.request = park_candidate ? park_candidate_i : pipe_candidate_i;
  end

  // Next state: mark, loss and leave per entry, then the new one in front.
  // An older entry moves back only while it is still valid, and one pushed
  // out of the back goes to the spill.
  always_comb begin
    entry_d = entry_q;
    for (int i = 0; i < NumLateEntries; i++) begin
      if (late_mark_o.valid && (pick == 1'(i))) begin
        entry_d[i].marked = 1'b1;
        entry_d[i].epoch  = spec_ctl_i.current_epoch;
      end
      if (removed[i] && !spec_reading) begin
        entry_d[i].lost  = 1'b1;
        entry_d[i].cause = removed_cause_i;
      end
      if (failing[i]) begin
        entry_d[i].valid = 1'b0;
      end
      if (entry_q[i].valid && e3_leave_i) begin
        entry_d[i].left = 1'b1;
        if (entry_q[i].left) begin
          entry_d[i].valid = 1'b0;
        end
      end
    end

    spill_d = spill_q;
    if (spill_failing) begin
      spill_d.valid = 1'b0;
    end
    if (spill_q.valid && e3_leave_i) begin
      spill_d.left = 1'b1;
      if (spill_q.left) begin
        spill_d.valid = 1'b0;
      end
    end

    // The spill takes the younger life, keeps a mark only if both had it and
    // keeps the first loss
    push_out = candidate && entry_d[0].valid && entry_d[1].valid;
    if (push_out) begin
      spill_d.marked = entry_d[1].marked && !entry_d[1].lost &&
          (!spill_d.valid || (spill_d.marked && (spill_d.epoch == entry_d[1].epoch)));
      if (!spill_d.valid || !spill_d.lost) begin
        spill_d.lost  = entry_d[1].lost;
        spill_d.cause = entry_d[1].cause;
      end
      spill_d.valid = 1'b1;
      spill_d.left  = entry_d[1].left;
      spill_d.epoch = entry_d[1].epoch;
    end

    if (candidate) begin
      if (entry_d[0].valid) begin
        entry_d[1] = entry_d[0];
      end
      entry_d[0] = arriving;
    end

    if (flush_i) begin
      for (int i = 0; i < NumLateEntries; i++) begin
        entry_d[i].valid = 1'b0;
      end
      spill_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      spill_q <= '0;
    end else begin
      entry_q <= entry_d;
      spill_q <= spill_d;
    end
  end

  // Assertions
  `MLN_ASSERT(late_entry_kept, (push_out && !flush_i) |=> spill_q.valid, clk_i, rst_ni)
  `MLN_ASSERT(marked_spill_not_lost, spill_q.valid && spill_q.marked |-> !spill_q.lost, clk_i,
              rst_ni)
  `MLN_ASSERT_ONEHOT0(single_candidate, {pipe_candidate_i.valid, park_candidate_i.valid}, clk_i,
                      rst_ni)
  `MLN_COVER(cover_deferred_park_lookup, park_candidate_i.valid && park_release_i, clk_i, rst_ni)
  `MLN_COVER(cover_spill, push_out, clk_i, rst_ni)
  `MLN_COVER(cover_spill_fail, spill_failing, clk_i, rst_ni)
  `MLN_COVER(cover_fail_beside_stale_loss, fail_o.valid && (|stale_loss), clk_i, rst_ni)

endmodule
