// Divide scoreboard and completion port

`include "mln_assert.svh"

// One divide is in flight at a time. Its rd stays busy from issue until the
// divider result is written, which happens only after the divide has retired
// and only on a cycle when W leaves a register file write port free. A flush
// drops the divide only while it has not retired, and a divide that read an
// NA operand is never sent and is dropped when it defers at W. A retired
// divide whose epoch fails, or a replayed one caught by any fail, still takes
// its result from the divider but does not write it.
module mln_issue_scoreboard #(
    // The register file has a zero register that is never written
    parameter bit HasZero = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                div_issue_i,
    input mln_pkg::reg_index_t issue_rd_i,
    input logic                issue_rd_write_i,
    input logic                issue_behind_i,
    input mln_pkg::na_tag_t    issue_tag_i,
    input logic                kill_e1_i,
    input logic                flush_i,
    input logic                drop_i,
    input logic                div_retire_i,
    input logic                retire_speculative_i,
    input mln_pkg::epoch_t     retire_epoch_i,
    input mln_pkg::seq_t       retire_seq_i,
    input logic                retire_recorded_i,
    input mln_pkg::spec_ctl_t  spec_ctl_i,

    // Divider response and the W write ports it may borrow
    input  logic                                   rsp_valid_i,
    output logic                                   rsp_ready_o,
    input  logic [mln_pipe_pkg::NumWritePorts-1:0] port_busy_i,
    output logic                                   write_valid_o,
    output logic                                   write_port_o,

    output logic                outstanding_o,
    output logic                retired_o,
    output mln_pkg::reg_index_t rd_o,
    output logic                rd_write_o,
    output logic                behind_o,
    output logic                speculative_o,
    output mln_pkg::epoch_t     epoch_o,
    output mln_pkg::na_tag_t    tag_o,
    output mln_pkg::seq_t       seq_o,
    output logic                completing_o,
    output logic                discarded_o,
    output logic                recorded_o,
    output logic                divider_flush_o
);

  logic outstanding_q;
  logic retired_q;
  logic discard_q;
  mln_pkg::reg_index_t rd_q;
  logic rd_write_q;
  logic behind_q;
  mln_pkg::na_tag_t tag_q;
  mln_pkg::seq_t seq_q;
  logic speculative_q;
  logic speculative_d;
  logic recorded_q;
  mln_pkg::epoch_t epoch_q;
  mln_pkg::epoch_t epoch_d;
  logic dropped;
  logic discard;

  assign outstanding_o = outstanding_q;
  assign retired_o = retired_q;
  assign rd_o = rd_q;
  assign rd_write_o = rd_write_q && (!HasZero || rd_q != '0) && !discard_q;
  assign behind_o = behind_q;
  assign speculative_o = speculative_q;
  assign epoch_o = epoch_q;
  assign tag_o = tag_q;
  assign seq_o = seq_q;

  // Completion
  assign rsp_ready_o = outstanding_q && retired_q && (!rd_write_o || !(&port_busy_i));
  assign completing_o = rsp_valid_i && rsp_ready_o;
  // A fail of the divide's epoch in the completion cycle stops the write and
  // its late record in the same cycle
  assign write_valid_o = completing_o && rd_write_o && !discard;
  assign write_port_o = !port_busy_i[1];

  // A retired divide always completes
  assign dropped = outstanding_q && !retired_q && !div_retire_i && (flush_i || kill_e1_i || drop_i);
  // A divide killed behind a mispredict may already have been sent from E1
  assign divider_flush_o = dropped && (flush_i || kill_e1_i);
  // A replayed divide has left its DQ at W, so it is replayed again only
  // when its epoch fails; a rewind of the DQ does not reach it
  // A fail in the cycle the divide retires catches it too, with the epoch it
  // retires in
  assign discard = spec_ctl_i.fail &&
      ((retired_q && (speculative_q || behind_q) && spec_ctl_i.fail_epochs[epoch_q]) ||
       (div_retire_i && (retire_speculative_i || behind_q) && spec_ctl_i.fail_epochs[retire_epoch_i]));
  assign discarded_o = discard_q;
  assign recorded_o = recorded_q;

  // Epoch of the retired divide. The commit of that epoch is applied after
  // the capture, because a divide can retire in its epoch's commit cycle.
  always_comb begin
    speculative_d = speculative_q;
    epoch_d = epoch_q;
    if (div_retire_i) begin
      speculative_d = retire_speculative_i;
      epoch_d = retire_epoch_i;
    end
    if (spec_ctl_i.commit && spec_ctl_i.commit_epoch == epoch_d) begin
      speculative_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      retired_q     <= 1'b0;
      discard_q     <= 1'b0;
      rd_q          <= '0;
      rd_write_q    <= 1'b0;
      behind_q      <= 1'b0;
      tag_q         <= '0;
      seq_q         <= '0;
      speculative_q <= 1'b0;
      epoch_q       <= '0;
      recorded_q    <= 1'b0;
    end else begin
      if (div_issue_i) begin
        outstanding_q <= 1'b1;
        retired_q     <= 1'b0;
        discard_q     <= 1'b0;
        rd_q          <= issue_rd_i;
        rd_write_q    <= issue_rd_write_i;
        behind_q      <= issue_behind_i;
        tag_q         <= issue_tag_i;
      end else if (completing_o || dropped) begin
        outstanding_q <= 1'b0;
        retired_q     <= 1'b0;
        discard_q     <= 1'b0;
      end else begin
        if (div_retire_i) begin
          retired_q  <= 1'b1;
          seq_q      <= retire_seq_i;
          recorded_q <= retire_recorded_i;
        end
        if (discard) begin
          discard_q <= 1'b1;
        end
      end
      speculative_q <= speculative_d;
      epoch_q       <= epoch_d;
    end
  end

  // A retired divide that still counts as speculative names an open epoch
  logic epoch_open;

  assign epoch_open = spec_ctl_i.mode != mln_pkg::ModeNonSpeculative &&
      (epoch_q == spec_ctl_i.oldest_epoch || epoch_q == spec_ctl_i.current_epoch);

  `MLN_ASSERT(one_divide, div_issue_i |-> !outstanding_q, clk_i, rst_ni)
  `MLN_ASSERT(retire_outstanding, div_retire_i |-> outstanding_q && !retired_q, clk_i, rst_ni)
  `MLN_ASSERT(response_expected, rsp_valid_i && retired_q |-> outstanding_q, clk_i, rst_ni)
  `MLN_ASSERT(no_flush_after_retire, divider_flush_o |-> !retired_q, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_late_failed_epoch, completing_o && discard, clk_i, rst_ni)
  `MLN_ASSERT(drop_before_retire, drop_i |-> outstanding_q && !retired_q, clk_i, rst_ni)
  `MLN_ASSERT(speculative_epoch_open,
              outstanding_q && retired_q && speculative_q && !discard_q && !discard |-> epoch_open,
              clk_i, rst_ni)

endmodule
