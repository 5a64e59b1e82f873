// Cover points of speculation control for the corner cases and review rows

`include "mln_assert.svh"

module mln_tb_cover_spec (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::spec_policy_e         policy_i,
    input mln_pkg::spec_mode_e           mode,
    input logic                          two_open,
    input logic                          fail_o,
    input logic                          fail_young,
    input mln_pkg::fail_cause_e          fail_cause,
    input mln_spec_pkg::branch_fail_t    branch_fail_i,
    input mln_pkg::spec_fail_req_t       lsu_fail_i,
    input logic                          irq_pending_i,
    input logic                          flush_i,
    input logic                          commit_pending_q,
    input logic                          fail_q,
    input mln_pkg::spec_fail_req_t       lsu_fail_q,
    input logic                          irq_q,
    input logic                          behind_div_pending_i,
    input mln_pkg::epoch_t               oldest_q,
    input mln_pkg::epoch_t               current_q,
    input logic                          inflight_na_i,
    input logic                          head_present,
    input mln_pkg::dq_entry_t            head,
    input logic                          resolved_q,
    input logic                          resolved_young_q,
    input logic                          redirect_done
);

  import mln_pkg::*;

  logic reexecute;

  assign reexecute = mode == ModeReexecute;

  // A replayed branch fails while the second checkpoint is open, alone or
  // with every epoch
  `MLN_COVER(cover_deferred_mispredict_two_epochs, fail_o && branch_fail_i.valid && two_open,
             clk_i, rst_ni)
  `MLN_COVER(cover_deferred_mispredict_young_only, fail_young && branch_fail_i.valid, clk_i,
             rst_ni)

  // Snoop on a line read under speculation, reported while the oldest DQ replays
  `MLN_COVER(cover_snoop_fail_reexecute,
             lsu_fail_i.valid && lsu_fail_i.cause == FailSnoop && reexecute, clk_i, rst_ni)

  // Interrupt raised in re-execute mode, and the fail it causes there
  `MLN_COVER(cover_irq_arrives_reexecute, $rose(irq_pending_i) && reexecute && !flush_i, clk_i,
             rst_ni)
  `MLN_COVER(cover_irq_fail_reexecute, fail_o && fail_cause == FailInterrupt && reexecute, clk_i,
             rst_ni)

  // The poisoned entry of an ahead page fault reaches the DQ head and fails
  // every epoch
  `MLN_COVER(cover_poisoned_page_fault_fails,
             fail_o && head_present && head.poisoned &&
             head.poison_cause inside {ExcInstrPageFault, ExcLoadPageFault, ExcStorePageFault},
             clk_i, rst_ni)

  // Review O1: under the simultaneous policy the commit is held only by an
  // ahead instruction in flight that read an NA register
  `MLN_COVER(cover_commit_held_inflight_na,
             policy_i == PolicySimultaneous && commit_pending_q && !fail_q && !lsu_fail_q.valid &&
             !irq_q && !behind_div_pending_i && oldest_q == current_q && inflight_na_i,
             clk_i, rst_ni)

  // Longest redirect of a replayed branch, for each restart point, without the
  // saturation of events 19 to 22. The flag rises two cycles after the
  // branch resolves and the redirect leaves one cycle after the fail.
  longint unsigned cycle;
  longint unsigned rise_cycle;
  longint unsigned latency_max[2];
  logic resolved_before;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      rise_cycle <= 0;
      resolved_before <= 1'b0;
      latency_max[0] <= 0;
      latency_max[1] <= 0;
    end else begin
      cycle <= cycle + 1;
      resolved_before <= resolved_q;
      if (resolved_q && !resolved_before) begin
        rise_cycle <= cycle;
      end
      if (redirect_done && (cycle - rise_cycle + 4 > latency_max[resolved_young_q])) begin
        latency_max[resolved_young_q] <= cycle - rise_cycle + 4;
      end
    end
  end

  final begin
    if (latency_max[0] > 0 || latency_max[1] > 0) begin
      $display("mln_tb: longest replayed-branch redirect %0d cycles to the checkpoint, %0d to the committed PC",
               latency_max[1], latency_max[0]);
    end
  end

endmodule

bind mln_spec mln_tb_cover_spec u_tb_cover_spec (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .policy_i            (policy_i),
    .mode                (mode),
    .two_open            (two_open),
    .fail_o              (fail_o),
    .fail_young          (fail_young),
    .fail_cause          (fail_cause),
    .branch_fail_i       (branch_fail_i),
    .lsu_fail_i          (lsu_fail_i),
    .irq_pending_i       (irq_pending_i),
    .flush_i             (flush_i),
    .commit_pending_q    (commit_pending_q),
    .fail_q              (fail_q),
    .lsu_fail_q          (lsu_fail_q),
    .irq_q               (irq_q),
    .behind_div_pending_i(behind_div_pending_i),
    .oldest_q            (oldest_q),
    .current_q           (current_q),
    .inflight_na_i       (inflight_na_i),
    .head_present        (head_present),
    .head                (head),
    .resolved_q          (resolved_q),
    .resolved_young_q    (resolved_young_q),
    .redirect_done       (redirect_done)
);
