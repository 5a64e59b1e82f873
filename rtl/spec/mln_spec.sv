// Speculation control

`include "mln_assert.svh"

// Owns the deferred queues, the epochs and the mode. The issue stage asks for
// checkpoints and appends deferred instructions at W; we hand it the DQ head
// of the oldest epoch to replay once its miss has returned. An epoch commits
// when its DQ has drained and nothing in flight can still defer into it, and
// fails by the causes of the fail table. The fail is decided at W, where the
// issue stage registers it with its own flushes, and in the next (shadow)
// cycle our flops restore the register state, clear the failed DQs and rewind
// the others.
module mln_spec #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::spec_policy_e policy_i,

    // State for issue and the memory system
    output mln_pkg::spec_ctl_t       spec_ctl_o,
    output logic                     spec_allowed_o,
    output logic                     ahead_stop_o,
    output logic                     cpf_free_o,
    output logic               [1:0] dq_room_o,
    output logic                     dq_half_o,
    output logic                     dq_three_quarter_o,

    // Requests from W
    input  logic                             take_arf_i,
    input  logic                             take_cpf_i,
    input  mln_spec_pkg::epoch_start_t       start_i,
    input  logic                       [1:0] append_valid_i,
    input  logic                       [1:0] append_new_i,
    input  mln_pkg::dq_entry_t         [1:0] append_entry_i,
    output mln_pkg::na_tag_t           [1:0] append_tag_o,
    input  logic                             scout_i,
    input  logic                       [1:0] ahead_retire_i,
    input  logic                       [1:0] behind_retire_i,
    input  logic                       [1:0] record_valid_i,
    input  mln_pkg::seq_t              [1:0] record_seq_i,
    input  logic                             inflight_na_i,
    input  logic                             behind_div_pending_i,
    input  mln_pkg::na_tag_t                 behind_div_tag_i,

    // Replay
    output logic                                       replay_valid_o,
    output mln_pkg::dq_entry_t                         replay_entry_o,
    output mln_pkg::na_tag_t                           replay_tag_o,
    input  logic                                       replay_take_i,
    input  logic               [mln_pkg::MaxMshrs-1:0] mshr_pending_i,

    // Fail sources
    input mln_spec_pkg::branch_fail_t    branch_fail_i,
    input mln_spec_pkg::branch_resolve_t branch_resolve_i,
    input logic                          replay_remiss_i,
    input logic                          replay_fault_i,
    input mln_pkg::seq_t                 replay_fault_seq_i,
    input logic                          squash_i,
    input logic                          flush_i,
    input mln_pkg::spec_fail_req_t       lsu_fail_i,
    input logic                          irq_pending_i,

    // NA state of the register files, for the invariant checks only
    input logic             [31:0] wrf_na_i,
    input mln_pkg::na_tag_t [31:0] wrf_tag_i,
    input logic             [31:0] cpf_na_i,
    input mln_pkg::na_tag_t [31:0] cpf_tag_i,

    // Register state copies
    output logic restore_arf_o,
    output logic restore_cpf_o,
    output logic commit_copy_o,

    // Fail outcome for issue and fetch
    output logic                     fail_external_o,
    output logic                     fail_o,
    output mln_pkg::epoch_t          new_epoch_o,
    output mln_pkg::redirect_t       fail_redirect_o,
    output mln_pkg::seq_t            restart_seq_o,
    output mln_priv_pkg::instret_t   commit_instret_o,
    output mln_pkg::trace_event_t    trace_event_o,
    output mln_pkg::hpm_increments_t hpm_o
);

  import mln_pkg::*;
  import mln_spec_pkg::*;

  localparam int unsigned NumDqs = Cfg.num_checkpoints;
  localparam int unsigned Entries = Cfg.dq_entries;
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned PointerWidth = IndexWidth + 1;
  localparam bit TwoEpochs = NumDqs > 1;

  typedef logic [PointerWidth-1:0] pointer_t;

  // ---------------------------------------------------------------------------
  // Epoch state
  // ---------------------------------------------------------------------------

  logic [NumEpochs-1:0] open_q, open_d;
  logic [NumEpochs-1:0] committable_q, committable_d;
  epoch_t oldest_q, oldest_d;
  epoch_t current_q, current_d;
  epoch_start_t start_q[NumEpochs];
  mln_priv_pkg::instret_t instret_q[NumEpochs];
  logic replaying_q, replaying_d;
  logic scout_q, scout_d;
  logic block_q, block_d;
  seq_t block_seq_q, block_seq_d;
  spec_fail_req_t lsu_fail_q;
  logic irq_q;

  // Our fail of the last cycle, which acts now, and our own copy of the
  // flush. While speculative, every flush is one of our fails or a squash.
  logic flush_q;
  logic fail_all_q;
  logic fail_young_q;
  logic fail_q;
  epoch_mask_t fail_mask_q;

  assign fail_q = fail_all_q || fail_young_q;

  logic   speculative;
  logic   two_open;
  epoch_t younger;

  assign speculative = |open_q;
  assign two_open = TwoEpochs && (&open_q);
  assign younger = two_open ? ~oldest_q : oldest_q;

  // ---------------------------------------------------------------------------
  // Deferred queues
  // ---------------------------------------------------------------------------

  logic [1:0] dq_append_valid[NumEpochs];
  dq_entry_t [1:0] dq_append_entry[NumEpochs];
  logic dq_head_valid[NumEpochs];
  dq_entry_t dq_head_entry[NumEpochs];
  logic dq_replay_take[NumEpochs];
  logic [1:0] dq_retire_count[NumEpochs];
  logic dq_clear[NumEpochs];
  logic dq_rewind;
  pointer_t dq_tail[NumEpochs];
  pointer_t dq_second_tail[NumEpochs];
  pointer_t dq_replay[NumEpochs];
  pointer_t dq_head[NumEpochs];
  logic [1:0] dq_room[NumEpochs];
  logic dq_half[NumEpochs];
  logic dq_three_quarter[NumEpochs];
  logic dq_empty[NumEpochs];
  logic dq_replay_empty[NumEpochs];

  // Target epoch of each append: the current one, or the one a checkpoint of
  // this cycle opens
  epoch_t new_epoch;
  epoch_t append_epoch[2];

  assign new_epoch   = speculative ? ~current_q : oldest_q;
  assign new_epoch_o = new_epoch;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_append_epoch
    assign append_epoch[slot] = append_new_i[slot] ? new_epoch : current_q;
  end

  // Appends into one queue are packed in order. Nothing is appended in the
  // shadow cycle of a flush.
  logic [1:0] append_valid;

  assign append_valid = flush_i ? 2'b00 : append_valid_i;

  for (genvar dq = 0; dq < NumEpochs; dq++) begin : gen_dq_inputs
    logic [1:0] here;

    assign here[0] = append_valid[0] && append_epoch[0] == epoch_t'(dq);
    assign here[1] = append_valid[1] && append_epoch[1] == epoch_t'(dq);

    always_comb begin
      dq_append_valid[dq] = 2'b00;
      dq_append_entry[dq] = append_entry_i;
      if (here[0]) begin
        dq_append_valid[dq] = {here[1], 1'b1};
      end else if (here[1]) begin
        dq_append_valid[dq] = 2'b01;
        dq_append_entry[dq][0] = append_entry_i[1];
      end
    end
  end

  // Tags: entry index in its queue. Each DQ keeps its tail and the tail plus
  // one in flops, and the W decision only selects between them. Adders behind
  // the select would be merged into one after it by synthesis.
  typedef logic [IndexWidth-1:0] index_t;

  index_t current_position[2];
  index_t new_position[2];
  index_t append_position[2];
  logic one_epoch;
  logic second_behind_first;

  assign current_position[0] = dq_tail[current_q][IndexWidth-1:0];
  assign current_position[1] = dq_second_tail[current_q][IndexWidth-1:0];
  assign new_position[0] = dq_tail[new_epoch][IndexWidth-1:0];
  assign new_position[1] = dq_second_tail[new_epoch][IndexWidth-1:0];

  assign one_epoch = new_epoch == current_q;
  assign second_behind_first = append_valid_i[0] &&
      (append_new_i[0] == append_new_i[1] || one_epoch);

  assign append_position[0] = append_new_i[0] ? new_position[0] : current_position[0];
  assign append_position[1] = append_new_i[1] ? new_position[second_behind_first] :
      current_position[second_behind_first];

  for (genvar slot = 0; slot < 2; slot++) begin : gen_tag
    assign append_tag_o[slot] = '{
            dq: append_epoch[slot],
            entry: dq_index_t'(append_position[slot])
        };
  end

  for (genvar dq = 0; dq < NumEpochs; dq++) begin : gen_dq
    if (dq < NumDqs) begin : gen_queue
      mln_spec_dq #(
          .Entries(Entries)
      ) u_dq (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .append_valid_i (dq_append_valid[dq]),
          .append_entry_i (dq_append_entry[dq]),
          .head_valid_o   (dq_head_valid[dq]),
          .head_entry_o   (dq_head_entry[dq]),
          .replay_take_i  (dq_replay_take[dq]),
          .retire_count_i (dq_retire_count[dq]),
          .rewind_i       (dq_rewind),
          .clear_i        (dq_clear[dq]),
          .tail_o         (dq_tail[dq]),
          .second_tail_o  (dq_second_tail[dq]),
          .replay_o       (dq_replay[dq]),
          .head_o         (dq_head[dq]),
          .room_o         (dq_room[dq]),
          .half_o         (dq_half[dq]),
          .three_quarter_o(dq_three_quarter[dq]),
          .empty_o        (dq_empty[dq]),
          .replay_empty_o (dq_replay_empty[dq])
      );
    end else begin : gen_none
      assign dq_head_valid[dq] = 1'b0;
      assign dq_head_entry[dq] = '0;
      assign dq_tail[dq] = '0;
      assign dq_second_tail[dq] = '0;
      assign dq_replay[dq] = '0;
      assign dq_head[dq] = '0;
      assign dq_room[dq] = 2'b00;
      assign dq_half[dq] = 1'b0;
      assign dq_three_quarter[dq] = 1'b0;
      assign dq_empty[dq] = 1'b1;
      assign dq_replay_empty[dq] = 1'b1;

      logic unused_inputs;
      assign unused_inputs = ^{dq_append_valid[dq], dq_append_entry[dq], dq_replay_take[dq],
                               dq_retire_count[dq], dq_clear[dq]};
    end
  end

  logic split_replayed;

  // Room in the queue the ahead thread appends to. In the shadow cycle the
  // flags still show a queue that the flush is clearing, but W is idle then.
  assign dq_room_o = dq_room[current_q];
  assign dq_half_o = dq_half[current_q];
  assign dq_three_quarter_o = dq_three_quarter[current_q] || split_replayed;

  // ---------------------------------------------------------------------------
  // Replay of the oldest queue
  // ---------------------------------------------------------------------------

  dq_entry_t head;
  logic head_present;
  logic head_ready;
  logic scout_oldest;

  assign head = dq_head_entry[oldest_q];
  // Neither thread issues in the shadow cycle, and the head buffer may still
  // hold an entry that the flush is rewinding. The head feeds fail_o and the
  // replay outputs, so it is gated by our own copy of the flush rather than
  // by flush_i, which would leave too little of the port budgets.
  assign head_present = open_q[oldest_q] && dq_head_valid[oldest_q] && !flush_q;
  assign head_ready = head_present && !(head.mshr_wait && mshr_pending_i[head.mshr_index]);
  assign scout_oldest = scout_q && open_q[oldest_q] && !committable_q[oldest_q];

  // The scout fail waits for the head's fill through a registered copy of the
  // MSHR state, so that mshr_pending_i does not reach fail_o and the redirect
  // in its own cycle. The fail comes one cycle later than it could.
  logic [MaxMshrs-1:0] mshr_pending_q;
  logic scout_head_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_pending_q <= '0;
    end else begin
      mshr_pending_q <= mshr_pending_i;
    end
  end

  assign scout_head_ready = head_present && !(head.mshr_wait && mshr_pending_q[head.mshr_index]);

  assign replay_valid_o = head_ready && !head.poisoned && !scout_oldest;
  assign replay_entry_o = head;
  assign replay_tag_o = '{dq: oldest_q, entry: dq_index_t'(dq_replay[oldest_q][IndexWidth-1:0])};

  for (genvar dq = 0; dq < NumEpochs; dq++) begin : gen_replay
    assign dq_replay_take[dq] = replay_take_i && oldest_q == epoch_t'(dq);
    assign dq_retire_count[dq] = (oldest_q == epoch_t'(dq)) ?
        2'(behind_retire_i[0]) + 2'(behind_retire_i[1]) : 2'b00;
  end

  // Exclusive policy: the ahead thread stops from the start of replay until
  // thread sync or a fail
  assign ahead_stop_o = !(Cfg.has_simultaneous && policy_i == PolicySimultaneous) &&
      (replaying_q || replay_valid_o);

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  logic commit_ready;
  logic commit_pending_q;
  logic commit_pending_d;
  logic oldest_append;
  logic commit;
  logic thread_sync;

  assign oldest_append = |dq_append_valid[oldest_q];
  assign commit_ready = open_q[oldest_q] && committable_q[oldest_q] && dq_empty[oldest_q] &&
      !behind_div_pending_i;

  // The commit is decided one cycle ahead and enabled from this flop, so the
  // copies and the store-queue commit never wait on W or issue. A queue that
  // was empty with nothing appended stays empty, and W squashes anything
  // that would defer into the epoch in the commit cycle itself. The fails of
  // the deciding cycle are left out; they block the commit from their flops.
  assign commit_pending_d = commit_ready && !oldest_append && !take_arf_i && !take_cpf_i &&
      !scout_i && !commit;

  // In-flight NA readers are read from the stage registers, which include
  // the pair that issued in the cycle the commit was decided. A registered
  // fail of either epoch holds the commit back, so the ARF copy never meets a
  // restore. A memory-system request that arrives in the commit cycle does
  // not, and it moves on to the younger epoch below.
  assign commit = commit_pending_q && !fail_q && !lsu_fail_q.valid && !irq_q &&
      !behind_div_pending_i && !(oldest_q == current_q && inflight_na_i);
  assign thread_sync = commit && !two_open;
  assign commit_copy_o = commit && two_open;

  // Simultaneous policy: an epoch that the ahead thread keeps appending to
  // while it is replayed never drains, so it never commits, and its read bits
  // pile up until a fill has to evict one of its lines. Once replay has
  // started we ask W for the second checkpoint, as at three-quarters full.
  // An epoch whose queue is already empty is about to commit and is left
  // alone, because a take may not meet the commit.
  assign split_replayed = Cfg.has_simultaneous && (policy_i == PolicySimultaneous) &&
      replaying_q && !dq_empty[oldest_q] && !commit_pending_q;

  // ---------------------------------------------------------------------------
  // Fail
  // ---------------------------------------------------------------------------

  logic branch_young_only;
  logic fail_all;
  logic fail_young;
  fail_cause_e fail_cause;
  epoch_mask_t fail_mask;
  epoch_t lsu_fail_epoch;

  // First replayed branch that resolved mispredicted since the last flush.
  // Replays reach W in order and a branch fail flushes everything younger, so
  // the next branch fail at W is this branch. Whether the younger checkpoint
  // follows it is therefore known from E1, and the W decision does not wait
  // for a compare of sequence numbers.
  logic resolved_q;
  logic resolved_young_q;
  seq_t resolved_seq_q;
  logic resolve_young;

  assign resolve_young = two_open && start_q[younger].after_branch &&
      start_q[younger].branch_seq == branch_resolve_i.seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q       <= 1'b0;
      resolved_young_q <= 1'b0;
      resolved_seq_q   <= '0;
    end else if (fail_o || squash_i) begin
      resolved_q       <= 1'b0;
      resolved_young_q <= 1'b0;
    end else if (branch_resolve_i.valid && !resolved_q) begin
      resolved_q       <= 1'b1;
      resolved_young_q <= resolve_young;
      resolved_seq_q   <= branch_resolve_i.seq;
    end
  end

  assign branch_young_only = branch_fail_i.valid && two_open && resolved_young_q;

  // A branch that will fail every epoch restarts at the committed PC, so it
  // does not have to wait at W behind an older replayed load that missed
  // again. We fail at once from the resolved flag, to keep its redirect
  // inside the limit. A branch that the younger checkpoint follows must
  // still retire first, because that checkpoint restarts behind it. The W
  // state comes through a flop, like every other fail found outside W.
  logic remiss_q;
  logic branch_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remiss_q <= 1'b0;
    end else begin
      remiss_q <= replay_remiss_i;
    end
  end

  assign branch_early   = resolved_q && !resolved_young_q && remiss_q;

  assign lsu_fail_epoch = lsu_fail_q.epoch;

  // Fails found outside W come first, because a fail at W is decided from
  // the slots that these stop
  logic external_all;
  logic external_young;
  logic lsu_fail_taken;
  fail_cause_e external_cause;

  always_comb begin
    external_all   = 1'b0;
    external_young = 1'b0;
    external_cause = FailNone;
    lsu_fail_taken = 1'b0;
    if (speculative) begin
      if (head_present && head.poisoned) begin
        external_all   = 1'b1;
        external_cause = FailPoison;
      end else if (lsu_fail_q.valid && open_q[lsu_fail_epoch]) begin
        external_young = two_open && lsu_fail_epoch == younger;
        external_all   = !external_young;
        external_cause = lsu_fail_q.cause;
        lsu_fail_taken = 1'b1;
      end else if (irq_q) begin
        external_all   = 1'b1;
        external_cause = FailInterrupt;
      end else if (scout_oldest && (dq_replay_empty[oldest_q] || scout_head_ready)) begin
        external_all   = 1'b1;
        external_cause = FailScout;
      end else if (branch_early) begin
        external_all   = 1'b1;
        external_cause = FailMispredictAll;
      end
    end
  end

  assign fail_external_o = external_all || external_young;

  always_comb begin
    fail_young = 1'b0;
    fail_all   = 1'b0;
    fail_cause = external_cause;
    if (speculative) begin
      if (replay_fault_i) begin
        fail_all   = 1'b1;
        fail_cause = FailPoison;
      end else if (external_all) begin
        fail_all = 1'b1;
      end else if (branch_fail_i.valid) begin
        fail_young = branch_young_only;
        fail_all   = !branch_young_only;
        fail_cause = branch_young_only ? FailMispredictYoung : FailMispredictAll;
      end else begin
        fail_young = external_young;
      end
    end
  end

  assign fail_o = fail_all || fail_young;

  always_comb begin
    fail_mask = '0;
    if (fail_all) begin
      fail_mask = open_q;
    end else if (fail_young) begin
      fail_mask[younger] = 1'b1;
    end
  end

  // Restart point
  epoch_start_t restart;

  always_comb begin
    restart = fail_young ? start_q[younger] : start_q[oldest_q];
    if (fail_young && branch_fail_i.valid) begin
      restart.pc          = branch_fail_i.target;
      restart.history     = branch_fail_i.history;
      restart.ras_pointer = branch_fail_i.ras_pointer;
    end
  end

  always_comb begin
    fail_redirect_o = '0;
    fail_redirect_o.valid = fail_o;
    fail_redirect_o.pc = restart.pc;
    fail_redirect_o.cause = RedirectFail;
    fail_redirect_o.repair = 1'b1;
    fail_redirect_o.history = restart.history;
    fail_redirect_o.ras_pointer = restart.ras_pointer;
  end

  assign restart_seq_o = restart.seq;

  logic unused_restart;
  assign unused_restart = ^{restart.after_branch, restart.branch_seq};

  // ---------------------------------------------------------------------------
  // Registered flush
  // ---------------------------------------------------------------------------

  // The issue stage registers our fail with its own flushes and hands us a
  // copy on flush_i in the next (shadow) cycle. The fail itself is registered
  // here, and in the shadow cycle the failed DQs clear, every other DQ rewinds
  // to its oldest unretired entry and the register state is restored, so no
  // W decision reaches a RAM address or a copy in its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q      <= 1'b0;
      fail_all_q   <= 1'b0;
      fail_young_q <= 1'b0;
      fail_mask_q  <= '0;
    end else begin
      flush_q      <= fail_o || squash_i;
      fail_all_q   <= fail_all;
      fail_young_q <= fail_young;
      fail_mask_q  <= fail_mask;
    end
  end

  assign restore_arf_o = fail_all_q;
  assign restore_cpf_o = fail_young_q;

  // Replays killed in flight issue again
  assign dq_rewind = flush_i;

  for (genvar dq = 0; dq < NumEpochs; dq++) begin : gen_clear
    assign dq_clear[dq] = fail_mask_q[dq];
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  logic block_release;

  always_comb begin
    block_release = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      block_release = block_release || (record_valid_i[slot] && record_seq_i[slot] == block_seq_q);
    end
  end

  always_comb begin
    open_d = open_q;
    committable_d = committable_q;
    oldest_d = oldest_q;
    current_d = current_q;
    replaying_d = replaying_q || replay_valid_o;
    scout_d = scout_q;
    block_d = block_q && !block_release;
    block_seq_d = block_seq_q;

    if (take_arf_i || take_cpf_i) begin
      open_d[new_epoch] = 1'b1;
      committable_d[new_epoch] = 1'b1;
      current_d = new_epoch;
    end

    if (scout_i && !scout_q) begin
      scout_d = 1'b1;
      committable_d[current_d] = 1'b0;
    end

    if (commit) begin
      open_d[oldest_q] = 1'b0;
      oldest_d = two_open ? ~oldest_q : oldest_q;
      if (thread_sync) begin
        replaying_d = 1'b0;
      end
    end

    if (fail_all) begin
      open_d = '0;
      committable_d = '0;
      current_d = oldest_q;
      replaying_d = 1'b0;
      scout_d = 1'b0;
      block_d = 1'b1;
      if (replay_fault_i) begin
        block_seq_d = replay_fault_seq_i;
      end else if (external_all && external_cause == FailPoison) begin
        block_seq_d = head.seq;
      end else if (external_all && external_cause == FailMispredictAll) begin
        block_seq_d = resolved_seq_q;
      end else if (!external_all && branch_fail_i.valid) begin
        block_seq_d = branch_fail_i.seq;
      end else begin
        block_seq_d = restart.seq;
      end
    end else if (fail_young) begin
      committable_d[younger] = 1'b1;
      replaying_d = 1'b0;
      scout_d = 1'b0;
    end
  end

  // Instructions retired per epoch, added to minstret at commit
  mln_priv_pkg::instret_t instret_next[NumEpochs];
  mln_priv_pkg::instret_t commit_instret_q;

  for (genvar epoch = 0; epoch < NumEpochs; epoch++) begin : gen_instret
    always_comb begin
      instret_next[epoch] = instret_q[epoch];
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (ahead_retire_i[slot] && append_epoch[slot] == epoch_t'(epoch)) begin
          instret_next[epoch] = instret_next[epoch] + mln_priv_pkg::instret_t'(1);
        end
        if (behind_retire_i[slot] && oldest_q == epoch_t'(epoch)) begin
          instret_next[epoch] = instret_next[epoch] + mln_priv_pkg::instret_t'(1);
        end
      end
    end
  end

  // A fail request of the memory system waits here for one cycle; a second
  // request keeps the older epoch. The memory system clears its marks from
  // the registered fail, so in the shadow cycle it can still report an epoch
  // that has just failed, and we drop that request.
  spec_fail_req_t lsu_fail_d;
  spec_fail_req_t lsu_request;
  logic lsu_fail_stale;

  assign lsu_fail_stale = fail_mask_q[lsu_fail_i.epoch];

  // The memory system decides a cycle before it reports, so a request can
  // also name an epoch that committed in the last cycle. It then stands for
  // the epochs still open, or for none.
  always_comb begin
    lsu_request = lsu_fail_i;
    if (!open_q[lsu_fail_i.epoch]) begin
      lsu_request.valid = lsu_fail_i.valid && speculative;
      lsu_request.epoch = oldest_q;
    end
  end

  always_comb begin
    lsu_fail_d = lsu_fail_taken ? '0 : lsu_fail_q;
    if (lsu_request.valid && !lsu_fail_stale &&
        (!lsu_fail_d.valid || lsu_request.epoch == oldest_q)) begin
      lsu_fail_d = lsu_request;
    end
    if (commit && lsu_fail_d.epoch == oldest_q) begin
      lsu_fail_d.epoch = younger;
      lsu_fail_d.valid = lsu_fail_d.valid && two_open;
    end
    if (fail_all || (fail_young && lsu_fail_d.epoch == younger)) begin
      lsu_fail_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= '0;
      committable_q    <= '0;
      oldest_q         <= '0;
      current_q        <= '0;
      replaying_q      <= 1'b0;
      scout_q          <= 1'b0;
      block_q          <= 1'b0;
      block_seq_q      <= '0;
      lsu_fail_q       <= '0;
      irq_q            <= 1'b0;
      commit_pending_q <= 1'b0;
      commit_instret_q <= '0;
      for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
        start_q[epoch]   <= '0;
        instret_q[epoch] <= '0;
      end
    end else begin
      open_q           <= TwoEpochs ? open_d : {1'b0, open_d[0]};
      committable_q    <= committable_d;
      oldest_q         <= TwoEpochs ? oldest_d : '0;
      current_q        <= TwoEpochs ? current_d : '0;
      replaying_q      <= replaying_d && !fail_o;
      scout_q          <= scout_d;
      block_q          <= block_d;
      block_seq_q      <= block_seq_d;
      lsu_fail_q       <= lsu_fail_d;
      irq_q            <= irq_pending_i && speculative && !fail_o;
      commit_pending_q <= commit_pending_d;
      commit_instret_q <= commit ? instret_next[oldest_q] : '0;
      for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
        if ((take_arf_i || take_cpf_i) && new_epoch == epoch_t'(epoch)) begin
          start_q[epoch] <= start_i;
        end else if (fail_young && younger == epoch_t'(epoch)) begin
          // The epoch now starts on the branch's correct path
          start_q[epoch] <= restart;
        end
        if (fail_mask[epoch] || (commit && oldest_q == epoch_t'(epoch))) begin
          instret_q[epoch] <= '0;
        end else begin
          instret_q[epoch] <= instret_next[epoch];
        end
      end
    end
  end

  assign commit_instret_o = commit_instret_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  spec_mode_e mode;

  always_comb begin
    if (!speculative) begin
      mode = ModeNonSpeculative;
    end else if (scout_q) begin
      mode = ModeScout;
    end else if (replaying_q) begin
      mode = ModeReexecute;
    end else begin
      mode = ModeSpeculative;
    end
  end

  assign spec_allowed_o = policy_i != PolicyOff && !block_q && !speculative;
  assign cpf_free_o = TwoEpochs && speculative && !two_open && !scout_q;

  always_comb begin
    spec_ctl_o = '0;
    spec_ctl_o.mode = mode;
    spec_ctl_o.oldest_epoch = oldest_q;
    spec_ctl_o.current_epoch = current_q;
    spec_ctl_o.commit = commit;
    spec_ctl_o.commit_epoch = oldest_q;
    spec_ctl_o.fail = fail_q;
    spec_ctl_o.fail_epochs = fail_mask_q;
  end

  always_comb begin
    trace_event_o = '0;
    trace_event_o.commit = commit;
    trace_event_o.fail = fail_o;
    trace_event_o.epoch = fail_o ? (fail_young ? younger : oldest_q) : oldest_q;
    trace_event_o.fail_epochs = fail_mask;
    trace_event_o.fail_cause = fail_o ? fail_cause : FailNone;
  end

  // ---------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------

  // Redirect latency: from the cycle a replayed branch resolves mispredicted
  // in E1 to the cycle its fail redirects fetch, both included. The issue
  // stage reports the resolution from a flop, one cycle after E1, and the
  // redirect leaves from the registered flush, one cycle after the fail at
  // W, so the count of cycles in between falls three short. The registered
  // increment shows in the redirect cycle, and the sum saturates at the
  // largest increment.
  localparam int unsigned LatencyWidth = HpmIncrementWidth;
  typedef logic [LatencyWidth-1:0] latency_t;

  latency_t redirect_cycles_q;
  logic redirect_done;
  latency_t redirect_latency;

  assign redirect_done = resolved_q && fail_o && (branch_fail_i.valid || branch_early);
  assign redirect_latency = (redirect_cycles_q >= latency_t'('1) - latency_t'(2)) ? '1 :
      redirect_cycles_q + latency_t'(3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_cycles_q <= '0;
    end else if (fail_o || squash_i) begin
      redirect_cycles_q <= '0;
    end else if (branch_resolve_i.valid && !resolved_q) begin
      redirect_cycles_q <= latency_t'(1);
    end else if (resolved_q && redirect_cycles_q != '1) begin
      redirect_cycles_q <= redirect_cycles_q + latency_t'(1);
    end
  end

  // Increments leave from flops, one cycle after their events. Appends are
  // counted after the shadow-cycle gate, and the issue stage sends no other
  // slot event in that cycle.
  hpm_increments_t hpm_d;
  hpm_increments_t hpm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hpm_q <= '0;
    end else begin
      hpm_q <= hpm_d;
    end
  end

  assign hpm_o = hpm_q;

  always_comb begin
    hpm_d = '0;
    hpm_d[HpmCyclesNonSpec] = HpmIncrementWidth'(mode == ModeNonSpeculative);
    hpm_d[HpmCyclesSpec] = HpmIncrementWidth'(mode == ModeSpeculative);
    hpm_d[HpmCyclesReexecute] = HpmIncrementWidth'(mode == ModeReexecute);
    hpm_d[HpmCyclesScout] = HpmIncrementWidth'(mode == ModeScout);
    hpm_d[HpmCheckpointTake] = HpmIncrementWidth'(take_arf_i || take_cpf_i);
    hpm_d[HpmCommit] = HpmIncrementWidth'(commit);
    hpm_d[HpmFailMispredict] =
        HpmIncrementWidth'(fail_o && fail_cause inside {FailMispredictYoung, FailMispredictAll});
    hpm_d[HpmFailSnoop] = HpmIncrementWidth'(fail_o && fail_cause == FailSnoop);
    hpm_d[HpmFailAlias] = HpmIncrementWidth'(fail_o && fail_cause == FailAlias);
    hpm_d[HpmFailPoison] = HpmIncrementWidth'(fail_o && fail_cause == FailPoison);
    hpm_d[HpmFailInterrupt] = HpmIncrementWidth'(fail_o && fail_cause == FailInterrupt);
    hpm_d[HpmFailOther] = HpmIncrementWidth'(fail_o &&
        fail_cause inside {FailEviction, FailPartialOverlap, FailScout});
    hpm_d[HpmDeferred] = HpmIncrementWidth'(append_valid[0]) + HpmIncrementWidth'(append_valid[1]);
    hpm_d[HpmReplayed] = HpmIncrementWidth'(behind_retire_i[0]) +
        HpmIncrementWidth'(behind_retire_i[1]);
    hpm_d[HpmScoutEntry] = HpmIncrementWidth'(scout_i && !scout_q);
    hpm_d[HpmRedirectLatencyCkpt] = (redirect_done && resolved_young_q) ? redirect_latency : '0;
    hpm_d[HpmRedirectCountCkpt] = HpmIncrementWidth'(redirect_done && resolved_young_q);
    hpm_d[HpmRedirectLatencyCommitted] =
        (redirect_done && !resolved_young_q) ? redirect_latency : '0;
    hpm_d[HpmRedirectCountCommitted] = HpmIncrementWidth'(redirect_done && !resolved_young_q);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `MLN_ASSERT(take_arf_when_idle, take_arf_i |-> !speculative && spec_allowed_o, clk_i, rst_ni)
  `MLN_ASSERT(take_cpf_when_free, take_cpf_i |-> cpf_free_o, clk_i, rst_ni)
  `MLN_ASSERT(one_take, !(take_arf_i && take_cpf_i), clk_i, rst_ni)
  `MLN_ASSERT(commit_not_with_fail, !(commit && fail_o), clk_i, rst_ni)
  `MLN_ASSERT(commit_oldest_only, commit |-> open_q[oldest_q], clk_i, rst_ni)
  `MLN_ASSERT(append_needs_epoch, |append_valid_i |-> speculative || take_arf_i, clk_i, rst_ni)
  `MLN_ASSERT(replay_only_ready, replay_take_i |-> replay_valid_o, clk_i, rst_ni)

  // Tag of each append, against the tail of its DQ
  for (genvar slot = 0; slot < 2; slot++) begin : gen_tag_check
    index_t tail_position;

    assign tail_position = dq_tail[append_epoch[slot]][IndexWidth-1:0] +
        index_t'(slot == 1 && append_valid_i[0] && append_epoch[0] == append_epoch[1]);

    `MLN_ASSERT(tag_at_tail,
                append_valid_i[slot] |-> append_tag_o[slot].entry == dq_index_t'(tail_position),
                clk_i, rst_ni)
  end

  `MLN_ASSERT(current_open, speculative |-> open_q[current_q], clk_i, rst_ni)
  `MLN_ASSERT(oldest_open, speculative |-> open_q[oldest_q], clk_i, rst_ni)
  `MLN_ASSERT(closed_queue_empty, !open_q[0] && !fail_mask_q[0] |-> dq_empty[0], clk_i, rst_ni)
  `MLN_ASSERT(nonspec_no_scout, !speculative |-> !scout_q && !replaying_q, clk_i, rst_ni)
  `MLN_ASSERT(fail_mask_open, fail_o |-> (fail_mask & ~open_q) == '0, clk_i, rst_ni)
  `MLN_ASSERT(fail_young_keeps_oldest, fail_young |-> two_open, clk_i, rst_ni)
  `MLN_ASSERT(no_spec_while_blocked, block_q |-> !take_arf_i, clk_i, rst_ni)
  // A register is NA exactly while its producer waits unreplayed in a DQ: its
  // tag names a live entry of an open epoch, or a replayed divide that has
  // left its DQ and not yet written. Scout drops deferrable work with made-up
  // tags, so the check rests while scouting, and it rests in the shadow cycle
  // of a fail, whose restore lands at the end of that cycle.
  function automatic logic entry_live(na_tag_t tag, logic [NumEpochs-1:0] open,
                                      pointer_t heads[NumEpochs], pointer_t tails[NumEpochs]);
    logic [IndexWidth-1:0] offset;
    logic [IndexWidth-1:0] used;
    offset = IndexWidth'(tag.entry) - heads[tag.dq][IndexWidth-1:0];
    used   = IndexWidth'(tails[tag.dq] - heads[tag.dq]);
    return open[tag.dq] && ((tails[tag.dq] - heads[tag.dq]) == pointer_t'(Entries) || offset < used);
  endfunction

  for (genvar index = 0; index < 32; index++) begin : gen_na_check
    `MLN_ASSERT(wrf_na_has_producer,
                wrf_na_i[index] && !scout_q && !fail_q |-> entry_live(
                    wrf_tag_i[index], open_q, dq_head, dq_tail
                ) || (behind_div_pending_i && wrf_tag_i[index] == behind_div_tag_i),
                clk_i, rst_ni)
    `MLN_ASSERT(cpf_na_has_producer,
                cpf_na_i[index] && !scout_q && !fail_q |-> entry_live(
                    cpf_tag_i[index], open_q, dq_head, dq_tail
                ) || (behind_div_pending_i && cpf_tag_i[index] == behind_div_tag_i),
                clk_i, rst_ni)
    `MLN_ASSERT(no_na_when_idle, !speculative && !fail_q |-> !wrf_na_i[index] && !cpf_na_i[index],
                clk_i, rst_ni)
  end

  // After a fail of every epoch, the oldest instruction retires without
  // speculation within the recovery bound
  localparam int unsigned RecoveryBound = 2048;
  logic recovering_q;
  logic [11:0] recovery_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovering_q      <= 1'b0;
      recovery_cycles_q <= '0;
    end else if (fail_all) begin
      recovering_q      <= 1'b1;
      recovery_cycles_q <= '0;
    end else if (|record_valid_i) begin
      recovering_q      <= 1'b0;
      recovery_cycles_q <= '0;
    end else if (recovering_q) begin
      recovery_cycles_q <= recovery_cycles_q + 12'd1;
    end
  end

  `MLN_ASSERT(recovery_bounded, 32'(recovery_cycles_q) < RecoveryBound, clk_i, rst_ni)
  `MLN_ASSERT(commit_clears_queue, commit |-> dq_empty[oldest_q] && !oldest_append, clk_i, rst_ni)
  `MLN_ASSERT(commit_without_take, commit |-> !take_arf_i && !take_cpf_i, clk_i, rst_ni)
  `MLN_ASSERT(thread_sync_without_scout, thread_sync |-> !scout_i && !(|append_valid_i), clk_i,
              rst_ni)
  `MLN_ASSERT(fail_clears_queue, fail_all_q |=> dq_empty[0] && dq_empty[NumEpochs-1], clk_i, rst_ni)
  `MLN_ASSERT(thread_sync_idle, thread_sync |=> !speculative, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(fail_known, fail_o, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(commit_known, commit, clk_i, rst_ni)

  // Shadow cycle: the issue stage sends no slot event, we append nothing,
  // offer no replay and count no slot event
  `MLN_ASSERT(flush_after_fail, flush_q |-> flush_i, clk_i, rst_ni)
  `MLN_ASSERT(flush_copy_speculative, speculative && flush_i |-> flush_q, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_append, flush_i |-> append_valid_i == 2'b00, clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_replay, flush_i |-> !replay_valid_o && !replay_take_i, clk_i, rst_ni)
  `MLN_ASSERT(
      shadow_no_retire,
      flush_i |-> ahead_retire_i == 2'b00 && behind_retire_i == 2'b00 && record_valid_i == 2'b00,
      clk_i, rst_ni)
  `MLN_ASSERT(shadow_no_take, flush_i |-> !take_arf_i && !take_cpf_i && !scout_i, clk_i, rst_ni)
  `MLN_ASSERT(
      shadow_no_slot_fail,
      flush_i |-> !branch_fail_i.valid && !branch_resolve_i.valid && !replay_fault_i && !squash_i,
      clk_i, rst_ni)
  `MLN_ASSERT(
      shadow_no_hpm,
      flush_i |=> hpm_o[HpmDeferred] == '0 && hpm_o[HpmReplayed] == '0 && hpm_o[HpmCheckpointTake] == '0 && hpm_o[HpmScoutEntry] == '0,
      clk_i, rst_ni)

  // Commit and fail meeting, and a second fail in the shadow cycle, which can
  // only be a fail of every epoch after a fail of the younger one
  `MLN_ASSERT(commit_not_with_registered_fail, !(commit && fail_q), clk_i, rst_ni)
  `MLN_ASSERT(branch_fail_resolved,
              branch_fail_i.valid |-> resolved_q && branch_fail_i.seq == resolved_seq_q, clk_i,
              rst_ni)
  `MLN_ASSERT(second_fail_older, fail_q && fail_o |-> fail_young_q && fail_all, clk_i, rst_ni)

  // Second checkpoint taken with a refetch, seen in its shadow cycle
  logic take_cpf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_cpf_q <= 1'b0;
    end else begin
      take_cpf_q <= take_cpf_i && squash_i;
    end
  end

  `MLN_COVER(cover_commit_meets_fail, commit_pending_q && fail_q && fail_mask_q[oldest_q], clk_i,
             rst_ni)
  `MLN_COVER(cover_fail_older_after_younger, fail_young_q && fail_all, clk_i, rst_ni)
  `MLN_COVER(cover_mispredict_behind_remiss,
             fail_all && external_all && (external_cause == FailMispredictAll), clk_i, rst_ni)
  `MLN_COVER(cover_mispredict_young_behind_remiss, resolved_q && resolved_young_q && remiss_q,
             clk_i, rst_ni)
  `MLN_COVER(cover_fail_younger_after_older,
             fail_all_q && fail_mask_q == 2'b11 && lsu_fail_i.valid && lsu_fail_i.epoch != oldest_q,
             clk_i, rst_ni)
  `MLN_COVER(cover_shadow_lsu_fail, flush_i && lsu_fail_i.valid, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_snoop_fail, flush_i && lsu_fail_i.valid && lsu_fail_i.cause == FailSnoop,
             clk_i, rst_ni)
  `MLN_COVER(cover_shadow_interrupt_speculative, flush_i && speculative && $rose(irq_pending_i),
             clk_i, rst_ni)
  `MLN_COVER(cover_take_rewinds_replay,
             take_cpf_q && flush_i && dq_replay[oldest_q] != dq_head[oldest_q], clk_i, rst_ni)
  `MLN_COVER(cover_young_fail_head_buffered, fail_young_q && dq_head_valid[oldest_q], clk_i, rst_ni)
  `MLN_COVER(cover_commit_meets_request,
             commit && lsu_fail_i.valid && lsu_fail_i.epoch == oldest_q, clk_i, rst_ni)

  // A request that names an epoch committed in the cycle before
  logic commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit;
    end
  end

  `MLN_ASSERT(lsu_fail_names_open, lsu_fail_q.valid |-> open_q[lsu_fail_q.epoch], clk_i, rst_ni)
  `MLN_COVER(cover_commit_then_lsu_fail, commit_q && lsu_fail_i.valid && !open_q[lsu_fail_i.epoch],
             clk_i, rst_ni)
  `MLN_COVER(cover_commit_with_younger, commit && two_open, clk_i, rst_ni)
  `MLN_COVER(cover_fail_young, fail_young, clk_i, rst_ni)
  `MLN_COVER(cover_scout_fail, fail_o && fail_cause == FailScout, clk_i, rst_ni)

endmodule
