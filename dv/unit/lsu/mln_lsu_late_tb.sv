// Late-mark queue: directed cases of full queues, parked loads, checkpoints and lost lines

`include "mln_assert.svh"

// We drive the queue's inputs the way the pipeline and the parked load would.
// In the first case three loads need an entry before any of them leaves, the
// mode then turns speculative, and the line of the first load is removed. The
// epoch must fail. In the second case the parked load looks its line up in the
// cycle it leaves W deferred, and no late mark may follow. In the third case
// two loads wait in the queue while the mode is not speculative, the sequencer
// snoops the line of one away and then evicts a line that neither read. When
// the mode turns speculative, the snooped load must fail the epoch with the
// snoop as cause, and the other must get its late mark and never fail it. In
// the fourth case a flush follows the snoop, and a later load's evicted line
// must fail the epoch as an eviction. In the fifth case a load whose line was
// snooped away is pushed into the spill by a third load, and the spill must
// fail the epoch with the snoop as cause once the mode turns speculative, or
// with the eviction in the sixth case, where no line is removed. In the last
// two cases two loads share the spill, and the snoop of either must decide
// its cause.
module mln_lsu_late_tb;

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  spec_ctl_t      spec_ctl;
  logic           flush;
  logic           pipe_marked;
  mark_req_t      pipe_candidate;
  logic           park_marked;
  mark_req_t      park_candidate;
  logic           park_release;
  logic           e3_leave;
  line_addr_t     lookup_line;
  logic           line_removed;
  line_addr_t     line_removed_line;
  mark_req_t      late_mark;
  spec_fail_req_t fail;
  fail_cause_e    removed_cause;

  always #5 clk = !clk;

  mln_lsu_late dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .spec_ctl_i         (spec_ctl),
      .flush_i            (flush),
      .pipe_marked_i      (pipe_marked),
      .pipe_candidate_i   (pipe_candidate),
      .park_marked_i      (park_marked),
      .park_candidate_i   (park_candidate),
      .park_release_i     (park_release),
      .e3_leave_i         (e3_leave),
      .lookup_line_i      (lookup_line),
      .line_removed_i     (line_removed),
      .line_removed_line_i(line_removed_line),
      .removed_cause_i    (removed_cause),
      .late_mark_o        (late_mark),
      .fail_o             (fail)
  );

  int errors = 0;
  int fails_seen = 0;
  int marks_seen = 0;
  spec_fail_req_t last_fail;
  mark_req_t last_mark;

  always @(posedge clk) begin
    if (rst_n && fail.valid) begin
      fails_seen++;
      last_fail = fail;
    end
    if (rst_n && late_mark.valid) begin
      marks_seen++;
      last_mark = late_mark;
    end
  end

  localparam line_addr_t LineA = line_addr_t'('h200_1000);
  localparam line_addr_t LineB = line_addr_t'('h200_1001);
  localparam line_addr_t LineC = line_addr_t'('h200_1002);
  localparam line_addr_t LineSnooped = line_addr_t'('h100);
  localparam line_addr_t LineFlushed = line_addr_t'('h200);
  localparam line_addr_t LineEvicted = line_addr_t'('h300);
  localparam line_addr_t LineOldest = line_addr_t'('h400);
  localparam line_addr_t LineMiddle = line_addr_t'('h500);
  localparam line_addr_t LineYoungest = line_addr_t'('h600);
  localparam line_addr_t LineFourth = line_addr_t'('h700);

  task automatic idle();
    pipe_candidate = '0;
    park_candidate = '0;
    pipe_marked = 1'b0;
    park_marked = 1'b0;
    park_release = 1'b0;
    e3_leave = 1'b0;
    line_removed = 1'b0;
    flush = 1'b0;
  endtask

  // One load that reads the L1D: from E3 (held there) or from the parked load
  task automatic load(bit parked, line_addr_t line, bit leaves);
    mark_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.set = set_t'(line);
    request.epochs = '1;
    idle();
    lookup_line = line;
    if (parked) begin
      park_candidate = request;
      park_release = leaves;
    end else begin
      pipe_candidate = request;
      e3_leave = leaves;
    end
    @(posedge clk);
    #1 idle();
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      $display("FAIL: %s", what);
      errors++;
    end
  endtask

  // A flush empties the queue before each case, outside speculation
  task automatic restart();
    spec_ctl.mode = ModeNonSpeculative;
    spec_ctl.current_epoch = '0;
    #1 flush = 1'b1;
    @(posedge clk);
    #1 idle();
    marks_seen = 0;
    fails_seen = 0;
  endtask

  // The sequencer removes a line in the next cycle
  task automatic remove(line_addr_t line, fail_cause_e cause);
    line_removed = 1'b1;
    line_removed_line = line;
    removed_cause = cause;
  endtask

  // Nothing fails outside speculation, and the spill then fails the new
  // epoch once with the cause given
  task automatic spill_fails(fail_cause_e cause, string what);
    check(fails_seen == 0, $sformatf("the spill of %s failed an epoch outside speculation", what));
    spec_ctl.mode = ModeSpeculative;
    spec_ctl.current_epoch = '1;
    #1 check(fail.valid && fail.epoch == spec_ctl.current_epoch && fail.cause == cause,
             $sformatf("the spill of %s did not fail the current epoch with cause %s", what,
                       cause.name()));
    repeat (3) @(posedge clk);
    #1 check(fails_seen == 1, $sformatf("the spill of %s did not fail the epoch exactly once", what));
  endtask

  // Three loads push the oldest into the spill, whose line was snooped away
  // before or stayed
  task automatic push_oldest(bit snooped);
    restart();
    load(1'b0, LineOldest, 1'b0);
    load(1'b0, LineMiddle, 1'b0);
    if (snooped) begin
      remove(LineOldest, FailSnoop);
    end
    @(posedge clk);
    #1 idle();
    load(1'b0, LineYoungest, 1'b0);
  endtask

  // The spill of one load, and the mode then turns speculative
  task automatic spill_case(bit snooped, fail_cause_e cause, string what);
    push_oldest(snooped);
    spill_fails(cause, what);
  endtask

  // A fourth load pushes a second one into the spill, the older or the
  // younger snooped away first, and the spill must fail with the snoop
  // either way
  task automatic shared_spill_case(bit older_snooped);
    string what;
    what = older_snooped ? "a snooped load and a clean one" : "a clean load and a snooped one";
    push_oldest(older_snooped);
    if (!older_snooped) begin
      remove(LineMiddle, FailSnoop);
    end
    @(posedge clk);
    #1 idle();
    load(1'b0, LineFourth, 1'b0);
    spill_fails(FailSnoop, what);
  endtask

  initial begin
    spec_ctl = '0;
    lookup_line = '0;
    line_removed_line = '0;
    removed_cause = FailSnoop;
    idle();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Full queue: A waits in E3, B comes from the parked load, C pushes A out
    load(1'b0, LineA, 1'b0);
    load(1'b1, LineB, 1'b0);
    load(1'b0, LineC, 1'b0);
    spec_ctl.mode = ModeSpeculative;
    spec_ctl.current_epoch = '0;
    line_removed = 1'b1;
    line_removed_line = LineA;
    @(posedge clk);
    #1 idle();
    repeat (2) @(posedge clk);
    check(fails_seen != 0, "losing the line of a load pushed out of the full queue failed no epoch");

    // Parked load that defers in the cycle of its lookup
    restart();
    load(1'b1, LineA, 1'b1);
    spec_ctl.mode = ModeSpeculative;
    spec_ctl.current_epoch = '1;
    line_removed = 1'b1;
    line_removed_line = LineA;
    @(posedge clk);
    #1 idle();
    repeat (2) @(posedge clk);
    check(marks_seen == 0, "a parked load that deferred got a late mark");
    check(fails_seen == 0, "a parked load that deferred failed the epoch it opened");

    // Loads across a checkpoint: A leaves E3 in its lookup cycle, B waits there
    restart();
    load(1'b0, LineA, 1'b1);
    load(1'b0, LineB, 1'b0);
    remove(LineA, FailSnoop);
    @(posedge clk);
    #1 line_removed_line = LineC;
    removed_cause = FailEviction;
    @(posedge clk);
    #1 idle();
    repeat (2) @(posedge clk);
    #1 spec_ctl.mode = ModeSpeculative;
    spec_ctl.current_epoch = '1;
    repeat (4) @(posedge clk);
    #1 check(fails_seen == 1,
             "a waiting load whose line was snooped away did not fail the epoch exactly once");
    check(last_fail.epoch == spec_ctl.current_epoch && last_fail.cause == FailSnoop,
          "the fail of a snooped line did not name the current epoch and the snoop");
    check(marks_seen == 1, "a waiting load whose line stayed did not get exactly one late mark");
    check(last_mark.set == set_t'(LineB) &&
          last_mark.epochs == (epoch_mask_t'(1) << spec_ctl.current_epoch),
          "the late mark did not name the waiting load's set and the current epoch");

    // Stale cause after a flush: a snooped load in the back slot, a new one in front
    restart();
    load(1'b0, LineSnooped, 1'b0);
    load(1'b0, LineFlushed, 1'b0);
    remove(LineSnooped, FailSnoop);
    @(posedge clk);
    #1 idle();
    flush = 1'b1;
    @(posedge clk);
    #1 idle();
    load(1'b0, LineEvicted, 1'b0);
    check(fails_seen == 0, "a load lost outside speculation failed an epoch too early");
    spec_ctl.mode = ModeSpeculative;
    spec_ctl.current_epoch = '1;
    remove(LineEvicted, FailEviction);
    @(posedge clk);
    #1 idle();
    repeat (2) @(posedge clk);
    #1 check(fails_seen == 1,
             "evicting the line of the load after a flush did not fail the epoch exactly once");
    check(last_fail.valid && last_fail.epoch == spec_ctl.current_epoch &&
          last_fail.cause == FailEviction,
          "the fail of an evicted line did not name the current epoch and the eviction");

    // Spill of a snooped load, and of one whose line stayed while the
    // sequencer's cause input names a snoop
    spill_case(1'b1, FailSnoop, "a snooped load");
    removed_cause = FailSnoop;
    spill_case(1'b0, FailEviction, "a load that lost no line");
    shared_spill_case(1'b1);
    shared_spill_case(1'b0);

    if (errors != 0) begin
      $fatal(1, "FAILED with %0d errors", errors);
    end
    $display("PASSED");
    $finish;
  end

endmodule
