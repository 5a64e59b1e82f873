// Thread select, sequence numbers and the stops of the issue stage

`include "mln_assert.svh"

// Picks the thread that issues: the behind thread whenever its DQ head was
// ready in the cycle before, else the ahead thread unless it is stopped. The
// two uops it offers carry their sequence numbers, and the stop says when
// nothing may issue: the pipeline holds, a flush or kill is in its register, a
// barrier is in flight, the behind thread's head is no longer ready, or a
// single step has issued its instruction.
module mln_issue_select (
    input logic clk_i,
    input logic rst_ni,

    // Candidates
    input mln_pkg::uop_t    [mln_pipe_pkg::NumSlots-1:0] checked_uop_i,
    input logic                                          replay_valid_i,
    input mln_pkg::uop_t                                 replay_uop_i,
    input logic                                          replay_rs1_na_i,
    input logic                                          replay_rs2_na_i,
    input mln_pkg::seq_t                                 replay_seq_i,
    input logic                                          ahead_stop_i,
    input logic                                          speculative_i,
    input logic                                          debug_step_i,
    input logic                                          single_issue_i,

    // Pipeline
    input logic                      advance_i,
    input logic                      shadow_i,
    input logic                      kill_i,
    input logic                      barrier_i,
    input logic                      flush_i,
    input mln_pkg::seq_t             flush_seq_i,
    input logic                      mispredict_i,
    input logic                      mispredict_slot_i,
    input mln_pipe_pkg::pipe_entry_t e1_i[mln_pipe_pkg::NumSlots],

    // Issue decision
    input  logic          [mln_pipe_pkg::NumSlots-1:0] take_i,
    output mln_pkg::uop_t                              issue_uop_o[mln_pipe_pkg::NumSlots],
    output mln_pkg::seq_t                              slot_seq_o [mln_pipe_pkg::NumSlots],
    output logic                                       issue_behind_o,
    output logic                                       fault_issue_o,
    output logic                                       stop_o,
    output logic          [mln_pipe_pkg::NumSlots-1:0] issue_take_o,
    output logic                                       replay_take_o
);

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  logic stop;

  // A replayed load waits while a replayed store is in E1. The load searches
  // the store queue in E2, and right behind the store that search would come
  // in the store's E3 cycle, before the store has filled in its entry.
  logic replay_is_load;
  logic replay_store_in_e1;
  logic issue_behind;
  logic ahead_blocked;
  logic fault_issue;
  logic fault_halt_q;

  assign replay_is_load = replay_uop_i.unit == mln_pkg::UnitLsu &&
      replay_uop_i.lsu_op == mln_pkg::LsuLoad;
  assign replay_store_in_e1 = mln_pipe_pkg::is_replayed_store(
      e1_i[0].valid, e1_i[0].behind, e1_i[0].uop.unit, e1_i[0].uop.lsu_op
  ) || mln_pipe_pkg::is_replayed_store(
      e1_i[1].valid, e1_i[1].behind, e1_i[1].uop.unit, e1_i[1].uop.lsu_op
  );

  // The behind thread goes first whenever its head is ready. The choice is
  // made from a flop, because the head's ready comes late from speculation
  // control and would otherwise steer every operand and request of the pair.
  // A head that is no longer ready costs one empty issue cycle.
  logic behind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_q <= 1'b0;
    end else begin
      behind_q <= replay_valid_i;
    end
  end

  assign issue_behind = behind_q;
  assign ahead_blocked = issue_behind || ahead_stop_i || fault_halt_q;

  mln_pkg::uop_t issue_uop[NumSlots];
  mln_pkg::uop_t replay_uop;

  always_comb begin
    replay_uop = replay_uop_i;
    replay_uop.valid = 1'b1;
    replay_uop.rs1_read = replay_uop_i.rs1_read && replay_rs1_na_i;
    replay_uop.rs2_read = replay_uop_i.rs2_read && replay_rs2_na_i;
  end

  always_comb begin
    issue_uop[0] = checked_uop_i[0];
    issue_uop[1] = checked_uop_i[1];
    if (issue_behind) begin
      issue_uop[0] = replay_uop;
      issue_uop[1] = '0;
    end else if (ahead_stop_i || fault_halt_q) begin
      issue_uop[0].valid = 1'b0;
      issue_uop[1].valid = 1'b0;
    end
    if (debug_step_i || single_issue_i) begin
      issue_uop[1].valid = 1'b0;
    end
  end

  // A single step issues exactly one instruction, alone
  logic step_issued_q;

  assign stop = !advance_i || shadow_i || kill_i || barrier_i ||
      (issue_behind && (!replay_valid_i || (replay_is_load && replay_store_in_e1))) ||
      (debug_step_i && step_issued_q);

  // Sequence numbers, given in program order before issue
  mln_pkg::seq_t seq_q;
  mln_pkg::seq_t seq_d;
  mln_pkg::seq_t slot_seq[NumSlots];

  assign slot_seq[0] = issue_behind ? replay_seq_i : seq_q;
  assign slot_seq[1] = seq_q + mln_pkg::seq_t'(1);

  assign issue_take_o = ahead_blocked ? '0 : take_i;
  assign replay_take_o = issue_behind && take_i[0];

  // A fault from fetch or decode, an ecall or an ebreak of the ahead thread
  // goes down the pipeline poisoned and defers at W. Nothing younger issues
  // until a flush, because replay of the poisoned entry fails every epoch.
  assign fault_issue = take_i[0] && !issue_behind && speculative_i &&
      mln_pipe_pkg::is_deferred_fault(
      issue_uop[0].unit, issue_uop[0].sys_op, issue_uop[0].exception.valid
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_halt_q <= 1'b0;
    end else if (flush_i || mispredict_i) begin
      fault_halt_q <= 1'b0;
    end else if (fault_issue) begin
      fault_halt_q <= 1'b1;
    end
  end

  // The step has issued its instruction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_issued_q <= 1'b0;
    end else if (!debug_step_i) begin
      step_issued_q <= 1'b0;
    end else if (take_i[0] && !issue_behind && !ahead_blocked && !flush_i) begin
      step_issued_q <= 1'b1;
    end
  end

  // Next sequence number to give
  always_comb begin
    seq_d = seq_q;
    if (flush_i) begin
      seq_d = flush_seq_i;
    end else if (mispredict_i) begin
      seq_d = e1_i[mispredict_slot_i].seq + mln_pkg::seq_t'(1);
    end else if (!issue_behind) begin
      seq_d = seq_q + mln_pkg::seq_t'(take_i[0]) + mln_pkg::seq_t'(take_i[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else begin
      seq_q <= seq_d;
    end
  end

  assign issue_uop_o = issue_uop;
  assign slot_seq_o = slot_seq;
  assign issue_behind_o = issue_behind;
  assign fault_issue_o = fault_issue;
  assign stop_o = stop;

  `MLN_ASSERT(fault_halts_ahead, fault_halt_q |-> !(|issue_take_o), clk_i, rst_ni)
  `MLN_ASSERT(replay_alone, replay_take_o |-> !take_i[1], clk_i, rst_ni)
  `MLN_ASSERT(replay_take_ready, replay_take_o |-> replay_valid_i, clk_i, rst_ni)
  `MLN_COVER(cover_head_lost, behind_q && !replay_valid_i && !shadow_i, clk_i, rst_ni)

endmodule
