// Fail merge: directed cases of the younger epoch's fail limit

`include "mln_assert.svh"

// We send the fails that the sequencer would find when snoops keep taking a
// line that the younger epoch has read. The first two must name the younger
// epoch and the third the oldest one. A commit or a cycle without speculation
// starts the count again, and a fail that is not a snoop or an eviction keeps
// its own epoch.
module mln_lsu_fail_merge_tb;

  import mln_pkg::*;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  spec_fail_req_t seq_fail;
  spec_ctl_t      spec_ctl;
  spec_fail_req_t spec_fail;

  always #5 clk = !clk;

  mln_lsu_fail_merge dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .seq_fail_i (seq_fail),
      .pipe_fail_i('0),
      .park_fail_i('0),
      .late_fail_i('0),
      .spec_ctl_i (spec_ctl),
      .spec_fail_o(spec_fail)
  );

  int errors = 0;

  // One fail found in one cycle, and the request that must follow it
  task automatic send(fail_cause_e cause, epoch_t epoch, epoch_t expected, string name);
    @(negedge clk);
    seq_fail = '{valid: 1'b1, cause: cause, epoch: epoch};
    @(negedge clk);
    seq_fail = '0;
    if (!spec_fail.valid || spec_fail.cause != cause || spec_fail.epoch != expected) begin
      $display("ERROR %s: request valid %0d cause %s epoch %0d, expected %s of epoch %0d", name,
               spec_fail.valid, spec_fail.cause.name(), spec_fail.epoch, cause.name(), expected);
      errors++;
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic pulse_commit(epoch_t epoch);
    @(negedge clk);
    spec_ctl.commit = 1'b1;
    spec_ctl.commit_epoch = epoch;
    @(negedge clk);
    spec_ctl.commit = 1'b0;
    spec_ctl.oldest_epoch = !epoch;
    spec_ctl.current_epoch = epoch;
  endtask

  task automatic start(epoch_t oldest);
    @(negedge clk);
    spec_ctl = '0;
    spec_ctl.mode = ModeSpeculative;
    spec_ctl.oldest_epoch = oldest;
    spec_ctl.current_epoch = !oldest;
    repeat (2) @(negedge clk);
  endtask

  initial begin
    seq_fail = '0;
    spec_ctl = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Two snoop or eviction fails of the younger epoch, then the oldest
    start(1'b0);
    send(FailSnoop, 1'b1, 1'b1, "first young snoop");
    send(FailEviction, 1'b1, 1'b1, "second young eviction");
    send(FailSnoop, 1'b1, 1'b0, "third young snoop");
    send(FailSnoop, 1'b1, 1'b0, "fourth young snoop");

    // Other causes keep their epoch past the limit
    send(FailAlias, 1'b1, 1'b1, "young alias past the limit");

    // A commit starts the count again, with the epochs swapped
    pulse_commit(1'b0);
    send(FailSnoop, 1'b0, 1'b0, "first young snoop after the commit");
    send(FailSnoop, 1'b0, 1'b0, "second young snoop after the commit");
    send(FailEviction, 1'b0, 1'b1, "third young eviction after the commit");

    // So does a cycle without speculation
    @(negedge clk);
    spec_ctl.mode = ModeNonSpeculative;
    start(1'b0);
    send(FailSnoop, 1'b1, 1'b1, "first young snoop after the mode change");
    send(FailSnoop, 1'b1, 1'b1, "second young snoop after the mode change");
    send(FailSnoop, 1'b1, 1'b0, "third young snoop after the mode change");

    // Fails of the oldest epoch do not count
    @(negedge clk);
    spec_ctl.mode = ModeNonSpeculative;
    start(1'b0);
    send(FailSnoop, 1'b0, 1'b0, "oldest snoop");
    send(FailSnoop, 1'b0, 1'b0, "oldest snoop");
    send(FailSnoop, 1'b1, 1'b1, "young snoop after two of the oldest");

    if (errors != 0) $fatal(1, "mln_lsu_fail_merge_tb: %0d errors", errors);
    $display("mln_lsu_fail_merge_tb: PASS");
    $finish;
  end

endmodule
