// Speculation control testbench classes

package mln_spec_tb_pkg;

  import mln_pkg::*;
  import mln_spec_pkg::*;

  // Cycles W sits behind issue for a replayed instruction
  localparam int unsigned ReplayDepth = 4;
  // A fail must follow its cause within this many cycles
  localparam int unsigned FailWindow = 4;
  // A commit must follow once its conditions hold this long; after a flush
  // the unit may wait for the pipeline to drain
  localparam int unsigned CommitWindow = 8;
  // A poisoned head or a scout epoch at the head fails within this many cycles
  localparam int unsigned HeadFailWindow = 8;
  // After a flush decided at W, the rewound head is read in the second cycle
  // and offered in the third at the earliest
  localparam int unsigned RewindGap = 2;

  typedef enum int {
    ExpectAll,
    ExpectFromEpoch,
    ExpectYoung
  } expect_kind_e;

  // A fail the reference allows, with the epochs it will name
  typedef struct {
    fail_cause_e  cause;
    expect_kind_e kind;
    int           epoch;
    longint       since;
    longint       deadline;
    bit           redirect_target;
    pc_t          target;
    ghist_t       history;
    logic [RasPointerWidth-1:0] ras_pointer;
    longint       resolve_cycle;
    // Speculation stays off until this instruction retires (-1: the restart instruction)
    int           cause_seq;
    bit           from_head;
  } fail_expect_t;

  function automatic fail_expect_t empty_candidate();
    fail_expect_t candidate;
    candidate.cause = FailNone;
    candidate.kind = ExpectAll;
    candidate.epoch = 0;
    candidate.since = 0;
    candidate.deadline = 0;
    candidate.redirect_target = 0;
    candidate.target = '0;
    candidate.history = '0;
    candidate.ras_pointer = '0;
    candidate.resolve_cycle = -1;
    candidate.cause_seq = -1;
    candidate.from_head = 0;
    return candidate;
  endfunction

  typedef struct {
    dq_entry_t entry;
    na_tag_t   tag;
    int        epoch;
  } dq_record_t;

  // One cycle of every port, as the monitor saw it after the inputs settled
  class spec_sample;
    longint cycle;

    spec_policy_e policy;
    logic         take_arf;
    logic         take_cpf;
    epoch_start_t start;
    logic [1:0]   append_valid;
    logic [1:0]   append_new;
    dq_entry_t    append_entry[2];
    logic         scout;
    logic [1:0]   ahead_retire;
    logic [1:0]   behind_retire;
    logic [1:0]   record_valid;
    seq_t         record_seq[2];
    logic         inflight_na;
    logic         replay_take;
    logic [MaxMshrs-1:0] mshr_pending;
    branch_fail_t    branch_fail;
    branch_resolve_t branch_resolve;
    logic            replay_fault;
    seq_t            replay_fault_seq;
    logic            squash;
    logic            flush;
    spec_fail_req_t  lsu_fail;
    logic            irq_pending;

    spec_ctl_t    spec_ctl;
    logic         spec_allowed;
    logic         ahead_stop;
    logic         cpf_free;
    logic [1:0]   dq_room;
    logic         dq_half;
    logic         dq_three_quarter;
    na_tag_t      append_tag[2];
    logic         replay_valid;
    dq_entry_t    replay_entry;
    na_tag_t      replay_tag;
    logic         restore_arf;
    logic         restore_cpf;
    logic         commit_copy;
    logic         fail_external;
    logic         fail;
    epoch_t       new_epoch;
    redirect_t    fail_redirect;
    seq_t         restart_seq;
    mln_priv_pkg::instret_t commit_instret;
    trace_event_t trace_event;
    hpm_increments_t hpm;
  endclass

  // W-side requests of one cycle
  class spec_item;
    logic         take_arf;
    logic         take_cpf;
    epoch_start_t start;
    logic [1:0]   append_valid;
    logic [1:0]   append_new;
    dq_entry_t    append_entry[2];
    logic         scout;
    logic [1:0]   ahead_retire;
    logic [1:0]   behind_retire;
    logic [1:0]   record_valid;
    seq_t         record_seq[2];
    logic         replay_take;
    branch_fail_t    branch_fail;
    branch_resolve_t branch_resolve;
    logic            replay_fault;
    seq_t            replay_fault_seq;
    logic            squash;

    function new();
      take_arf = 1'b0;
      take_cpf = 1'b0;
      start = '0;
      append_valid = '0;
      append_new = '0;
      append_entry[0] = '0;
      append_entry[1] = '0;
      scout = 1'b0;
      ahead_retire = '0;
      behind_retire = '0;
      record_valid = '0;
      record_seq[0] = '0;
      record_seq[1] = '0;
      replay_take = 1'b0;
      branch_fail = '0;
      branch_resolve = '0;
      replay_fault = 1'b0;
      replay_fault_seq = '0;
      squash = 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model of the epochs and deferred queues
  // ---------------------------------------------------------------------------

  class spec_model;
    cfg_t cfg;
    bit   large_build;

    bit   open[2];
    int   oldest;
    bit   scout;
    int   scout_epoch;
    dq_record_t queue[2][$];
    dq_record_t inflight[$];
    int   instret[2];
    epoch_start_t start[2];

    // Speculation is held off after a fail until the instruction that caused it retires
    bit   blocked;
    seq_t block_seq;

    seq_t block_restart;
    fail_cause_e block_cause;
    bit   block_from_head;

    fail_expect_t expects[$];

    function new(cfg_t cfg);
      this.cfg = cfg;
      large_build = cfg.num_checkpoints > 1;
      reset();
    endfunction

    function void reset();
      open[0] = 0;
      open[1] = 0;
      oldest = 0;
      scout = 0;
      scout_epoch = 0;
      queue[0].delete();
      queue[1].delete();
      inflight.delete();
      instret[0] = 0;
      instret[1] = 0;
      start[0] = '0;
      start[1] = '0;
      blocked = 0;
      block_seq = '0;
      block_restart = '0;
      block_cause = FailNone;
      expects.delete();
    endfunction

    function int open_count();
      return int'(open[0]) + int'(open[1]);
    endfunction

    function bit speculative();
      return open[0] || open[1];
    endfunction

    function int current();
      return (open[0] && open[1]) ? 1 - oldest : oldest;
    endfunction

    function int younger();
      return 1 - oldest;
    endfunction

    function int occupancy(int epoch);
      int count = queue[epoch].size();
      if (epoch == oldest) count += inflight.size();
      return count;
    endfunction

    function int room(int epoch);
      return int'(cfg.dq_entries) - occupancy(epoch);
    endfunction

    // Next entry the behind thread would replay
    function bit head_present();
      return speculative() && queue[oldest].size() != 0;
    endfunction

    function bit head_ready(logic [MaxMshrs-1:0] pending);
      dq_entry_t head;
      if (!head_present()) return 0;
      head = queue[oldest][0].entry;
      return !(head.mshr_wait && pending[head.mshr_index]);
    endfunction

    function spec_mode_e mode();
      if (!speculative()) return ModeNonSpeculative;
      if (scout) return ModeScout;
      if (inflight.size() != 0) return ModeReexecute;
      return ModeSpeculative;
    endfunction

    function epoch_mask_t open_mask();
      return {open[1], open[0]};
    endfunction

    function epoch_mask_t expect_mask(fail_expect_t candidate);
      case (candidate.kind)
        ExpectAll: return open_mask();
        ExpectYoung: return epoch_mask_t'(1) << candidate.epoch;
        default: begin
          if (candidate.epoch == oldest) return open_mask();
          return epoch_mask_t'(1) << candidate.epoch;
        end
      endcase
    endfunction

    function void add_expect(fail_expect_t candidate);
      expects.push_back(candidate);
    endfunction

    function bit has_expect(fail_cause_e cause);
      foreach (expects[index]) begin
        if (expects[index].cause == cause) return 1;
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Driver and monitor
  // ---------------------------------------------------------------------------

  class spec_driver;
    virtual mln_spec_tb_if vif;

    function new(virtual mln_spec_tb_if vif);
      this.vif = vif;
    endfunction

    function void clear_w();
      vif.take_arf = 1'b0;
      vif.take_cpf = 1'b0;
      vif.start = '0;
      vif.append_valid = '0;
      vif.append_new = '0;
      vif.append_entry = '0;
      vif.scout = 1'b0;
      vif.ahead_retire = '0;
      vif.behind_retire = '0;
      vif.record_valid = '0;
      vif.record_seq = '0;
      vif.replay_take = 1'b0;
      vif.branch_fail = '0;
      vif.branch_resolve = '0;
      vif.replay_fault = 1'b0;
      vif.replay_fault_seq = '0;
      vif.squash = 1'b0;
    endfunction

    function void drive_w(spec_item item);
      vif.take_arf = item.take_arf;
      vif.take_cpf = item.take_cpf;
      vif.start = item.start;
      vif.append_valid = item.append_valid;
      vif.append_new = item.append_new;
      vif.append_entry[0] = item.append_entry[0];
      vif.append_entry[1] = item.append_entry[1];
      vif.scout = item.scout;
      vif.ahead_retire = item.ahead_retire;
      vif.behind_retire = item.behind_retire;
      vif.record_valid = item.record_valid;
      vif.record_seq[0] = item.record_seq[0];
      vif.record_seq[1] = item.record_seq[1];
      vif.replay_take = item.replay_take;
      vif.branch_fail = item.branch_fail;
      vif.branch_resolve = item.branch_resolve;
      vif.replay_fault = item.replay_fault;
      vif.replay_fault_seq = item.replay_fault_seq;
      vif.squash = item.squash;
    endfunction
  endclass

  class spec_monitor;
    virtual mln_spec_tb_if vif;

    function new(virtual mln_spec_tb_if vif);
      this.vif = vif;
    endfunction

    function spec_sample sample(longint cycle);
      spec_sample s = new();
      s.cycle = cycle;
      s.policy = vif.policy;
      s.take_arf = vif.take_arf;
      s.take_cpf = vif.take_cpf;
      s.start = vif.start;
      s.append_valid = vif.append_valid;
      s.append_new = vif.append_new;
      s.append_entry[0] = vif.append_entry[0];
      s.append_entry[1] = vif.append_entry[1];
      s.scout = vif.scout;
      s.ahead_retire = vif.ahead_retire;
      s.behind_retire = vif.behind_retire;
      s.record_valid = vif.record_valid;
      s.record_seq[0] = vif.record_seq[0];
      s.record_seq[1] = vif.record_seq[1];
      s.inflight_na = vif.inflight_na;
      s.replay_take = vif.replay_take;
      s.mshr_pending = vif.mshr_pending;
      s.branch_fail = vif.branch_fail;
      s.branch_resolve = vif.branch_resolve;
      s.replay_fault = vif.replay_fault;
      s.replay_fault_seq = vif.replay_fault_seq;
      s.squash = vif.squash;
      s.flush = vif.flush;
      s.lsu_fail = vif.lsu_fail;
      s.irq_pending = vif.irq_pending;
      s.spec_ctl = vif.spec_ctl;
      s.spec_allowed = vif.spec_allowed;
      s.ahead_stop = vif.ahead_stop;
      s.cpf_free = vif.cpf_free;
      s.dq_room = vif.dq_room;
      s.dq_half = vif.dq_half;
      s.dq_three_quarter = vif.dq_three_quarter;
      s.append_tag[0] = vif.append_tag[0];
      s.append_tag[1] = vif.append_tag[1];
      s.replay_valid = vif.replay_valid;
      s.replay_entry = vif.replay_entry;
      s.replay_tag = vif.replay_tag;
      s.restore_arf = vif.restore_arf;
      s.restore_cpf = vif.restore_cpf;
      s.commit_copy = vif.commit_copy;
      s.fail_external = vif.fail_external;
      s.fail = vif.fail;
      s.new_epoch = vif.new_epoch;
      s.fail_redirect = vif.fail_redirect;
      s.restart_seq = vif.restart_seq;
      s.commit_instret = vif.commit_instret;
      s.trace_event = vif.trace_event;
      s.hpm = vif.hpm;
      return s;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Generator: the issue stage, W and the memory system around the unit
  // ---------------------------------------------------------------------------

  typedef struct {
    dq_record_t record;
    longint     due;
    bit         mispredict;
    bit         fault;
    pc_t        target;
  } replay_op_t;

  class spec_generator;
    spec_model model;
    virtual mln_spec_tb_if vif;
    bit   large_build;
    int   num_mshrs;

    // Knobs, in percent
    int   miss_rate;
    int   defer_rate;
    int   take_rate;
    int   mispredict_rate;
    int   poison_rate;
    int   external_fail_rate;
    int   fill_max;
    int   squash_rate;
    int   shadow_event_rate;
    int   meeting_rate;
    longint last_commit_cycle;
    int   last_commit_epoch;
    bit   avoid_squash_after_resolve;

    // Set in the cycle W decides a flush: the next cycle is its shadow, in
    // which W and issue are idle while the memory system and the interrupt
    // sources keep going
    bit   shadow;
    bit   shadow_request;

    longint cycle;
    seq_t   next_seq;
    replay_op_t replays[$];
    int     mshr_timer[MaxMshrs];
    int     na_reader_timer;
    int     irq_timer;
    int     policy_timer;
    spec_policy_e policy;

    // What the last cycle produced, for coverage
    int     takes_arf;
    int     takes_cpf;

    function new(spec_model model, virtual mln_spec_tb_if vif);
      this.model = model;
      this.vif = vif;
      large_build = model.large_build;
      num_mshrs = int'(model.cfg.num_mshrs);
      miss_rate = 20;
      defer_rate = 30;
      take_rate = 70;
      mispredict_rate = 20;
      poison_rate = 2;
      external_fail_rate = 1;
      fill_max = 40;
      squash_rate = 2;
      shadow_event_rate = 30;
      meeting_rate = 20;
      last_commit_cycle = -10;
      last_commit_epoch = 0;
      avoid_squash_after_resolve = 0;
      shadow = 0;
      shadow_request = 0;
      cycle = 0;
      next_seq = '0;
      na_reader_timer = 0;
      irq_timer = 0;
      policy_timer = 0;
      policy = PolicyExclusive;
      takes_arf = 0;
      takes_cpf = 0;
      foreach (mshr_timer[index]) mshr_timer[index] = 0;
    endfunction

    function bit chance(int percent);
      return $urandom_range(99) < percent;
    endfunction

    function pc_t pc_of(seq_t seq);
      return 64'h8000_0000 + (pc_t'(seq) << 2);
    endfunction

    function logic [MaxMshrs-1:0] pending();
      logic [MaxMshrs-1:0] bits = '0;
      for (int index = 0; index < num_mshrs; index++) bits[index] = mshr_timer[index] != 0;
      return bits;
    endfunction

    // A missing load takes a free MSHR, or shares a busy one when none is free
    function int miss_mshr();
      int free[$];
      for (int index = 0; index < num_mshrs; index++) begin
        if (mshr_timer[index] == 0) free.push_back(index);
      end
      if (free.size() != 0) begin
        int index = free[$urandom_range(free.size() - 1)];
        mshr_timer[index] = $urandom_range(fill_max, 3);
        return index;
      end
      return $urandom_range(num_mshrs - 1);
    endfunction

    function dq_entry_t make_entry(seq_t seq, bit load, bit branch, bit poisoned);
      dq_entry_t entry = '0;
      entry.uop.valid = 1'b1;
      entry.uop.pc = pc_of(seq);
      entry.uop.insn = $urandom;
      entry.uop.unit = load ? UnitLsu : (branch ? UnitBranch : UnitAlu);
      entry.uop.exec_class = ClassDeferrable;
      entry.uop.rd = reg_index_t'($urandom_range(31, 1));
      entry.uop.rd_write = !branch;
      entry.uop.rs1 = reg_index_t'($urandom);
      entry.uop.rs2 = reg_index_t'($urandom);
      entry.uop.rs1_read = 1'b1;
      entry.uop.rs2_read = $urandom_range(1);
      entry.uop.imm = $urandom;
      entry.uop.branch_op = branch ? BrNe : BrEq;
      entry.uop.lsu_op = LsuLoad;
      entry.uop.pred.taken = $urandom_range(1);
      entry.uop.pred.target = pc_of(seq + 16'd5);
      entry.uop.pred.low_confidence = $urandom_range(1);
      entry.uop.pred.history = ghist_t'($urandom);
      entry.rs1_value = {$urandom, $urandom};
      entry.rs2_value = {$urandom, $urandom};
      entry.rs1_na = !load;
      entry.rs2_na = $urandom_range(1);
      entry.sq_index = sq_index_t'($urandom);
      entry.sq_age = sq_pointer_t'($urandom);
      entry.poisoned = poisoned;
      entry.poison_cause = poisoned ? ExcLoadPageFault : ExcInstrMisaligned;
      entry.seq = seq;
      if (load && !poisoned) begin
        entry.mshr_wait = 1'b1;
        entry.mshr_index = mshr_index_t'(miss_mshr());
      end
      return entry;
    endfunction

    function epoch_start_t make_start(seq_t seq, bit after_branch, seq_t branch_seq);
      epoch_start_t start;
      start.pc = pc_of(seq);
      start.seq = seq;
      start.history = ghist_t'($urandom);
      start.ras_pointer = $urandom;
      start.after_branch = after_branch;
      start.branch_seq = after_branch ? branch_seq : '0;
      return start;
    endfunction

    // Inputs that do not depend on this cycle's W decisions
    function void drive_background();
      for (int index = 0; index < num_mshrs; index++) begin
        if (mshr_timer[index] > 0) mshr_timer[index]--;
      end
      vif.mshr_pending = pending();
      vif.lsu_fail = '0;
      vif.inflight_na = shadow ? 1'b0 : na_reader_timer > 0;
      vif.flush = shadow;
      shadow_request = 0;

      // Policy changes only without speculation, because the CSR write serializes
      if (!model.speculative() && policy_timer == 0 && chance(2)) begin
        int pick = $urandom_range(large_build ? 9 : 5);
        policy = pick == 0 ? PolicyOff : (pick <= 5 ? PolicyExclusive : PolicySimultaneous);
        policy_timer = 200;
      end else if (policy_timer > 0) begin
        policy_timer--;
      end
      vif.policy = policy;

      // Interrupt: held until it has failed speculation and been taken
      if (irq_timer > 0) begin
        irq_timer--;
      end else if ((chance(external_fail_rate) || (shadow && chance(shadow_event_rate))) &&
                   !model.has_expect(FailInterrupt) && chance(30)) begin
        irq_timer = model.speculative() ? 6 : 3;
      end
      vif.irq_pending = irq_timer > 0;
      if (irq_timer > 0 && model.speculative() && !model.has_expect(FailInterrupt)) begin
        fail_expect_t candidate = empty_candidate();
        candidate.cause = FailInterrupt;
        candidate.kind = ExpectAll;
        candidate.since = cycle;
        candidate.deadline = cycle + FailWindow;
        model.add_expect(candidate);
      end

      // A fail found by the memory system, while the oldest DQ still holds work
      if (model.speculative() && !model.scout && model.queue[model.oldest].size() != 0 &&
          model.expects.size() == 0 && irq_timer == 0 && chance(external_fail_rate)) begin
        fail_expect_t candidate = empty_candidate();
        spec_fail_req_t request = random_request(1, (model.open_count() == 1 || $urandom_range(1)) ?
                                                 model.oldest : model.younger());
        vif.lsu_fail = request;
        candidate.cause = request.cause;
        candidate.kind = request.cause == FailPartialOverlap ? ExpectAll : ExpectFromEpoch;
        candidate.epoch = int'(request.epoch);
        candidate.since = cycle;
        candidate.deadline = cycle + FailWindow;
        model.add_expect(candidate);
      end else if (shadow && model.speculative() && chance(shadow_event_rate)) begin
        // The memory system may still report an epoch that the flush has just
        // failed; the scoreboard decides once the registered fail shows
        vif.lsu_fail = random_request(1, model.open_count() == 1 ? model.oldest : $urandom_range(1));
        shadow_request = 1;
      end
    endfunction

    // A memory-system request with a random cause. A partial overlap, allowed
    // or not, always names the oldest epoch.
    function spec_fail_req_t random_request(bit overlap_allowed, int epoch);
      spec_fail_req_t request;
      int pick = $urandom_range(overlap_allowed ? 3 : 2);
      request.valid = 1'b1;
      request.cause = pick == 0 ? FailSnoop : pick == 1 ? FailEviction : pick == 2 ? FailAlias :
          FailPartialOverlap;
      request.epoch = epoch_t'(request.cause == FailPartialOverlap ? model.oldest : epoch);
      return request;
    endfunction

    // A memory-system request naming one epoch, sent in a cycle whose W
    // decision or commit is already known, with the fail it asks for: from
    // the epoch named by expect_epoch, or none when that is negative
    function void send_request(int epoch, int expect_epoch);
      fail_expect_t candidate = empty_candidate();
      spec_fail_req_t request = random_request(0, epoch);
      vif.lsu_fail = request;
      if (expect_epoch < 0) return;
      candidate.cause = request.cause;
      candidate.kind = ExpectFromEpoch;
      candidate.epoch = expect_epoch;
      candidate.since = cycle;
      candidate.deadline = cycle + FailWindow;
      model.add_expect(candidate);
    endfunction

    function void retire_ahead(spec_item item, int slot, bit speculative, bit is_new);
      item.record_valid[slot] = 1'b1;
      item.record_seq[slot] = next_seq;
      item.ahead_retire[slot] = speculative;
      item.append_new[slot] = is_new;
      next_seq++;
    endfunction

    function void defer_ahead(spec_item item, int slot, bit load, bit branch, bit is_new);
      bit poisoned = chance(poison_rate);
      item.append_valid[slot] = 1'b1;
      item.append_new[slot] = is_new;
      item.append_entry[slot] = make_entry(next_seq, load, branch, poisoned);
      next_seq++;
    endfunction

    // A replayed mispredict that has resolved in E1 and not yet reached W
    function bit resolved_in_flight();
      foreach (replays[index]) begin
        if (replays[index].mispredict && replays[index].due - longint'(ReplayDepth) + 1 < cycle) return 1;
      end
      return 0;
    endfunction

    // W and issue for one cycle, from the unit's outputs before W is driven
    function spec_item next(spec_sample status);
      spec_item item = new();
      bit behind_w = 0;
      int cur = model.current();

      cycle = status.cycle;

      // W and issue are idle in the shadow cycle of a flush
      if (shadow) begin
        shadow = 0;
        na_reader_timer = 0;
        return item;
      end

      // A request for the epoch that commits in this cycle
      if (status.spec_ctl.commit && !status.lsu_fail.valid && chance(meeting_rate)) begin
        send_request(int'(status.spec_ctl.commit_epoch), int'(status.spec_ctl.commit_epoch));
      end

      // A request for the epoch that committed in the cycle before, which
      // stands for the epochs still open
      if (cycle == last_commit_cycle + 1 && !status.lsu_fail.valid && !status.spec_ctl.commit &&
          chance(meeting_rate)) begin
        send_request(last_commit_epoch, model.speculative() ? model.oldest : -1);
      end

      // Nothing leaves W in a cycle a fail from outside W kills it. Issue is
      // not held in the decision cycle of a flush, so a replay may still go.
      if (status.fail_external) begin
        if (na_reader_timer > 0) na_reader_timer--;
        if (status.replay_valid && chance(take_rate)) item.replay_take = 1'b1;
        return item;
      end

      // A pipeline squash kills the replays in flight, which then replay again
      // from the oldest entry that has not retired. It is raised only in a cycle
      // with no replay at W, and it also kills the branch in E1 of that cycle.
      if (replays.size() != 0 && replays[0].due > cycle && model.speculative() && chance(squash_rate) &&
          !(avoid_squash_after_resolve && resolved_in_flight())) begin
        item.squash = 1'b1;
        na_reader_timer = 0;
        if (status.replay_valid && chance(take_rate)) item.replay_take = 1'b1;
        return item;
      end

      // Branch resolution of a replayed mispredict, reported from a flop in
      // the cycle after E1. Two replays can share a cycle here, and the older
      // one is the one that resolved.
      foreach (replays[index]) begin
        if (replays[index].mispredict && replays[index].due - longint'(ReplayDepth) + 2 == cycle &&
            !item.branch_resolve.valid) begin
          item.branch_resolve.valid = 1'b1;
          item.branch_resolve.seq = replays[index].record.entry.seq;
        end
      end

      // Replays reaching W, in order, up to two, or a fault or mispredict in slot 0
      if (replays.size() != 0 && replays[0].due <= cycle && !(na_reader_timer == 1)) begin
        behind_w = 1;
        if (replays[0].fault) begin
          item.replay_fault = 1'b1;
          item.replay_fault_seq = replays[0].record.entry.seq;
        end else begin
          item.behind_retire[0] = 1'b1;
          item.record_valid[0] = 1'b1;
          item.record_seq[0] = replays[0].record.entry.seq;
          if (replays[0].mispredict) begin
            item.branch_fail.valid = 1'b1;
            item.branch_fail.seq = replays[0].record.entry.seq;
            item.branch_fail.target = replays[0].target;
            item.branch_fail.history = ghist_t'($urandom);
            item.branch_fail.ras_pointer = $urandom;
          end else if (replays.size() > 1 && replays[1].due <= cycle && !replays[1].fault &&
                       !replays[1].mispredict) begin
            item.behind_retire[1] = 1'b1;
            item.record_valid[1] = 1'b1;
            item.record_seq[1] = replays[1].record.entry.seq;
          end
        end
      end

      // A request for the older epoch in the cycle a replayed branch fails
      if (item.branch_fail.valid && model.open_count() == 2 && !status.lsu_fail.valid &&
          chance(meeting_rate)) begin
        send_request(model.oldest, model.oldest);
      end

      // Replay issue
      if (status.replay_valid && chance(take_rate)) begin
        item.replay_take = 1'b1;
      end

      if (behind_w) return item;

      // Ahead thread at W
      if (!model.speculative()) begin
        bit may_speculate = status.spec_allowed && policy != PolicyOff && irq_timer == 0 &&
            model.expects.size() == 0;
        if (may_speculate && chance(miss_rate)) begin
          // A missing load takes the committed checkpoint, in either slot
          int load_slot = $urandom_range(1);
          if (load_slot == 1) retire_ahead(item, 0, 0, 0);
          item.take_arf = 1'b1;
          item.start = make_start(next_seq, 0, '0);
          defer_ahead(item, load_slot, 1, 0, 1);
          if (load_slot == 0) begin
            case ($urandom_range(2))
              0: ;
              1: retire_ahead(item, 1, 1, 1);
              default: defer_ahead(item, 1, 0, 0, 1);
            endcase
          end
          takes_arf++;
        end else begin
          int count = $urandom_range(2);
          for (int slot = 0; slot < count; slot++) retire_ahead(item, slot, 0, 0);
        end
        return item;
      end

      if (model.scout || status.ahead_stop) begin
        if (na_reader_timer > 0) na_reader_timer--;
        return item;
      end

      // Thread sync in this cycle: W holds back anything that would defer into
      // the closing epoch, and no NA reader can issue
      if (status.spec_ctl.commit && status.spec_ctl.commit_epoch == status.spec_ctl.current_epoch) begin
        int count = $urandom_range(2);
        for (int slot = 0; slot < count; slot++) retire_ahead(item, slot, 1, 0);
        return item;
      end

      // An NA reader reaching W defers into the current epoch
      if (na_reader_timer == 1) begin
        na_reader_timer = 0;
        if (model.room(cur) >= 1) begin
          defer_ahead(item, 0, 0, 0, 0);
        end
        return item;
      end
      if (na_reader_timer > 1) begin
        na_reader_timer--;
      end else if (chance(10)) begin
        na_reader_timer = $urandom_range(4, 2);
      end

      // Second checkpoint after a deferred branch, or when the DQ fills up
      if (large_build && model.open_count() == 1 && model.expects.size() == 0 && model.room(cur) >= 1 &&
          (chance(8) || (status.dq_three_quarter && chance(50)))) begin
        bit after_branch = chance(70);
        seq_t branch_seq = next_seq;
        defer_ahead(item, 0, 0, after_branch, 0);
        item.take_cpf = 1'b1;
        item.start = make_start(next_seq, after_branch, branch_seq);
        case ($urandom_range(2))
          0: ;
          1: retire_ahead(item, 1, 1, 1);
          default: defer_ahead(item, 1, chance(50), 0, 1);
        endcase
        // The take refetches everything behind it, which kills the replays in
        // flight as a squash does
        if (chance(50) && !(avoid_squash_after_resolve && resolved_in_flight())) item.squash = 1'b1;
        takes_cpf++;
        return item;
      end

      // Plain slots: retire or defer, and become a scout when the DQ is full
      begin
        int count = $urandom_range(2);
        int room = model.room(cur);
        for (int slot = 0; slot < count; slot++) begin
          if (chance(defer_rate)) begin
            // A full store queue can also turn the thread into a scout
            if (room == 0 || chance(1)) begin
              item.scout = 1'b1;
              na_reader_timer = 0;
              break;
            end
            defer_ahead(item, slot, chance(50), chance(20), 0);
            room--;
          end else begin
            retire_ahead(item, slot, 1, 0);
          end
        end
        if (item.scout) begin
          item.append_valid = '0;
          item.ahead_retire = '0;
          item.record_valid = '0;
        end
      end
      return item;
    endfunction

    // What the generator keeps after the cycle has been applied
    function void after_cycle(spec_sample sample, dq_record_t taken, bit took);
      if (took) begin
        replay_op_t op;
        op.record = taken;
        op.due = cycle + ReplayDepth + (chance(20) ? $urandom_range(3) : 0);
        if (replays.size() != 0 && op.due < replays[$].due) op.due = replays[$].due;
        op.mispredict = taken.entry.uop.unit == UnitBranch && chance(mispredict_rate);
        op.fault = !op.mispredict && chance(poison_rate);
        op.target = pc_of(taken.entry.seq + 16'd9);
        replays.push_back(op);
      end
      if (sample.squash) replays.delete();
      if (sample.replay_fault) replays.pop_front();
      else if (sample.behind_retire[1]) begin
        replays.pop_front();
        replays.pop_front();
      end else if (sample.behind_retire[0]) begin
        replays.pop_front();
      end
    endfunction

    // After a fail: drop killed work and restart the ahead thread
    function void fail_applied(seq_t restart);
      replays.delete();
      next_seq = restart;
      na_reader_timer = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard: checks every cycle against the reference and advances it
  // ---------------------------------------------------------------------------

  class spec_scoreboard;
    spec_model model;
    spec_generator generator;
    int   errors;
    int   max_errors;

    bit   verbose;

    // Counts for the end-of-run report
    int   commits;
    int   commits_two_open;
    int   fails_by_cause[16];
    int   young_fails;
    int   scout_entries;
    int   replays;
    int   appends;
    int   double_appends;
    int   double_retires;
    int   commit_wait;
    int   simultaneous_appends;
    int   squashes;

    longint resolve_cycle[seq_t];

    // The cycle before, whose decisions the registered outputs show now
    spec_sample previous;
    int   previous_appends;
    bit   previous_scout_entry;
    int   flush_age;
    int   kept_requests;
    int   shadow_requests_dropped;
    int   shadow_requests_taken;
    int   requests_moved;
    int   expected_instret;
    int   latency_checkpoint;
    int   latency_committed;

    function new(spec_model model, spec_generator generator);
      this.model = model;
      this.generator = generator;
      errors = 0;
      max_errors = 20;
      verbose = 0;
      commits = 0;
      commits_two_open = 0;
      foreach (fails_by_cause[index]) fails_by_cause[index] = 0;
      young_fails = 0;
      scout_entries = 0;
      replays = 0;
      appends = 0;
      double_appends = 0;
      double_retires = 0;
      commit_wait = 0;
      simultaneous_appends = 0;
      squashes = 0;
      expected_instret = 0;
      latency_checkpoint = 0;
      latency_committed = 0;
      previous = null;
      previous_appends = 0;
      previous_scout_entry = 0;
      flush_age = RewindGap + 1;
      kept_requests = 0;
      shadow_requests_dropped = 0;
      shadow_requests_taken = 0;
      requests_moved = 0;
    endfunction

    function void error(longint cycle, string message);
      errors++;
      $display("[%0d] ERROR %s", cycle, message);
      if (errors >= max_errors) $fatal(1, "too many errors");
    endfunction

    function int hpm_fail_event(fail_cause_e cause);
      case (cause)
        FailMispredictYoung, FailMispredictAll: return int'(HpmFailMispredict);
        FailSnoop: return int'(HpmFailSnoop);
        FailAlias: return int'(HpmFailAlias);
        FailPoison: return int'(HpmFailPoison);
        FailInterrupt: return int'(HpmFailInterrupt);
        default: return int'(HpmFailOther);
      endcase
    endfunction

    function bit commit_ready(spec_sample s, int epoch, bit appended_to[2]);
      if (!model.open[epoch] || epoch != model.oldest) return 0;
      if (model.scout && model.scout_epoch == epoch) return 0;
      if (model.queue[epoch].size() != 0 || model.inflight.size() != 0) return 0;
      if (appended_to[epoch]) return 0;
      if (epoch == model.current() && s.inflight_na) return 0;
      return 1;
    endfunction


    // A fail decided at W in the cycle of `decided` acts from flops in the
    // cycle of `s`, where its epochs, cause, restore and redirect show
    function void apply_fail(spec_sample decided, spec_sample s);
      longint cycle = s.cycle;
      int match = -1;
      epoch_mask_t mask = decided.trace_event.fail_epochs;
      fail_cause_e cause = decided.trace_event.fail_cause;
      int oldest_failed;
      bit all;
      foreach (model.expects[index]) begin
        if (match < 0 && model.expects[index].cause == cause &&
            model.expect_mask(model.expects[index]) == mask) begin
          match = index;
        end
      end
      if (s.spec_ctl.fail_epochs != mask) error(cycle, "registered fail epochs differ from the fail record");
      if (!decided.branch_fail.valid && !decided.replay_fault && !decided.fail_external) begin
        error(cycle, $sformatf("fail %s from outside W without fail_external", cause.name()));
      end
      if (match < 0) begin
        string allowed = "";
        foreach (model.expects[index]) begin
          allowed = {allowed, $sformatf(" %s/%b", model.expects[index].cause.name(),
                                        model.expect_mask(model.expects[index]))};
        end
        error(cycle, $sformatf("fail %s epochs %b not expected (allowed:%s)", cause.name(),
                               mask, allowed));
      end
      all = mask == model.open_mask();
      oldest_failed = all ? model.oldest : model.younger();
      if (int'(decided.trace_event.epoch) != oldest_failed) begin
        error(cycle, $sformatf("trace fail epoch %0d, expected %0d", decided.trace_event.epoch, oldest_failed));
      end
      if (s.restore_arf != all || s.restore_cpf != !all) begin
        error(cycle, $sformatf("restore ARF %0d CPF %0d for fail epochs %b", s.restore_arf, s.restore_cpf, mask));
      end
      if (decided.restart_seq != model.start[oldest_failed].seq) begin
        error(cycle, $sformatf("restart seq %0h, expected %0h", decided.restart_seq, model.start[oldest_failed].seq));
      end
      if (!decided.fail_redirect.valid) begin
        error(cycle, "no fail redirect in the fail cycle");
      end else begin
        pc_t pc = model.start[oldest_failed].pc;
        if (match >= 0 && model.expects[match].redirect_target) pc = model.expects[match].target;
        if (decided.fail_redirect.pc != pc) begin
          error(cycle, $sformatf("fail redirect to %h, expected %h", decided.fail_redirect.pc, pc));
        end
        if (!decided.fail_redirect.repair) error(cycle, "fail redirect does not repair history");
      end

      // Redirect latency of a replayed mispredict, counted from its E1 cycle,
      // the one before its resolution was reported: the whole figure is added
      // in the cycle the redirect is sent
      if (match >= 0 && model.expects[match].resolve_cycle >= 0) begin
        longint latency = cycle - (model.expects[match].resolve_cycle - 1) + 1;
        int count_event = all ? int'(HpmRedirectCountCommitted) : int'(HpmRedirectCountCkpt);
        int latency_event = all ? int'(HpmRedirectLatencyCommitted) : int'(HpmRedirectLatencyCkpt);
        int latency_sum = all ? latency_committed : latency_checkpoint;
        int latency_now = int'(s.hpm[latency_event]);
        if (s.hpm[count_event] != 1 || longint'(latency_now) != latency || latency_sum != latency_now) begin
          error(cycle, $sformatf("redirect latency %0d in the redirect cycle (%0d since resolution), count %0d, expected %0d and 1",
                                 latency_now, latency_sum, s.hpm[count_event], latency));
        end
      end
      latency_checkpoint = 0;
      latency_committed = 0;

      fails_by_cause[int'(cause)]++;
      if (!all) young_fails++;

      // Apply: failed DQs cleared, replays of failed epochs killed
      // A fail of the younger epoch alone keeps it open: the CPF still holds the
      // state just after the branch, and the correct path continues in it
      for (int epoch = 0; epoch < 2; epoch++) begin
        if (mask[epoch]) begin
          model.queue[epoch].delete();
          model.open[epoch] = !all;
          model.instret[epoch] = 0;
        end
      end
      if (all) begin
        model.inflight.delete();
        model.scout = 0;
        model.blocked = 1;
        model.block_seq = model.start[oldest_failed].seq;
        model.block_restart = model.start[oldest_failed].seq;
        model.block_cause = cause;
        model.block_from_head = match >= 0 && model.expects[match].from_head;
        if (match >= 0 && model.expects[match].cause_seq >= 0) begin
          model.block_seq = seq_t'(model.expects[match].cause_seq);
        end
      end else begin
        // After a mispredict the younger epoch starts again on the correct path,
        // so a later fail of it goes back to the branch target
        if (match >= 0 && model.expects[match].redirect_target) begin
          model.start[oldest_failed].pc = model.expects[match].target;
          model.start[oldest_failed].history = model.expects[match].history;
          model.start[oldest_failed].ras_pointer = model.expects[match].ras_pointer;
          model.start[oldest_failed].after_branch = 1'b0;
        end

        // The flush also kills the older epoch's replays behind the branch, so
        // replay starts again from the oldest entry that has not retired
        while (model.inflight.size() != 0) model.queue[model.oldest].push_front(model.inflight.pop_back());
        if (model.scout && model.scout_epoch == oldest_failed) model.scout = 0;
      end
      keep_requests(decided.cycle, mask);
      generator.fail_applied(model.start[oldest_failed].seq);
    endfunction

    // Expectations that outlive a fail: memory-system requests that arrived in
    // the fail cycle or later and name an epoch that is still open. The unit
    // drops the others, and interrupts are asked for again.
    function void keep_requests(longint fail_cycle, epoch_mask_t mask);
      fail_expect_t kept[$];
      foreach (model.expects[index]) begin
        fail_expect_t candidate = model.expects[index];
        if (candidate.cause inside {FailSnoop, FailEviction, FailAlias, FailPartialOverlap} &&
            candidate.since >= fail_cycle && !mask[candidate.epoch] && model.open[candidate.epoch]) begin
          kept.push_back(candidate);
          kept_requests++;
        end
      end
      model.expects = kept;
    endfunction

    // A request the memory system raised in the shadow cycle counts once the
    // registered fail has shown which epochs it failed
    function void shadow_request(spec_sample s);
      fail_expect_t candidate = empty_candidate();
      int epoch = int'(s.lsu_fail.epoch);
      if (previous.fail && s.spec_ctl.fail_epochs[epoch]) begin
        shadow_requests_dropped++;
        return;
      end
      if (!model.open[epoch]) return;
      candidate.cause = s.lsu_fail.cause;
      candidate.kind = s.lsu_fail.cause == FailPartialOverlap ? ExpectAll : ExpectFromEpoch;
      candidate.epoch = epoch;
      candidate.since = s.cycle;
      candidate.deadline = s.cycle + FailWindow;
      model.add_expect(candidate);
      shadow_requests_taken++;
    endfunction

    // Outputs that leave from flops show the decisions of the cycle before
    function void check_registered(spec_sample s);
      longint cycle = s.cycle;
      bit failed = previous != null && previous.fail;
      if (s.spec_ctl.fail != failed) error(cycle, $sformatf("registered fail %0d a cycle after fail_o %0d",
                                                              s.spec_ctl.fail, failed));
      if (s.trace_event.commit != s.spec_ctl.commit || s.trace_event.fail != s.fail) begin
        error(cycle, "trace event differs from spec_ctl and fail_o");
      end
      if (s.fail_redirect.valid != s.fail) error(cycle, "fail redirect differs from fail_o");
      if (s.spec_ctl.commit && s.spec_ctl.fail) error(cycle, "commit in the cycle of a registered fail");
      if (!s.spec_ctl.fail) begin
        if (s.restore_arf || s.restore_cpf) error(cycle, "restore without a fail");
        if (s.spec_ctl.fail_epochs != '0) error(cycle, "fail epochs without a fail");
      end

      latency_checkpoint += int'(s.hpm[HpmRedirectLatencyCkpt]);
      latency_committed += int'(s.hpm[HpmRedirectLatencyCommitted]);
      if (!s.spec_ctl.fail && (s.hpm[HpmRedirectCountCkpt] != 0 || s.hpm[HpmRedirectCountCommitted] != 0)) begin
        error(cycle, "redirect count without a fail");
      end
      if (previous == null) return;

      // hpm increments of the cycle before
      if (int'(s.hpm[HpmCheckpointTake]) != int'(previous.take_arf) + int'(previous.take_cpf)) begin
        error(cycle, $sformatf("hpm checkpoint takes %0d, expected %0d", s.hpm[HpmCheckpointTake],
                               int'(previous.take_arf) + int'(previous.take_cpf)));
      end
      if (int'(s.hpm[HpmCommit]) != int'(previous.spec_ctl.commit)) error(cycle, "hpm commit count differs");
      if (int'(s.hpm[HpmDeferred]) != previous_appends) begin
        error(cycle, $sformatf("hpm deferred %0d, expected %0d", s.hpm[HpmDeferred], previous_appends));
      end
      if (int'(s.hpm[HpmReplayed]) != int'(previous.behind_retire[0]) + int'(previous.behind_retire[1])) begin
        error(cycle, $sformatf("hpm replayed %0d", s.hpm[HpmReplayed]));
      end
      if (int'(s.hpm[HpmScoutEntry]) != int'(previous_scout_entry)) begin
        error(cycle, $sformatf("hpm scout entries %0d", s.hpm[HpmScoutEntry]));
      end
      for (int event_index = int'(HpmFailMispredict); event_index <= int'(HpmFailOther); event_index++) begin
        int expected = failed && hpm_fail_event(previous.trace_event.fail_cause) == event_index;
        if (int'(s.hpm[event_index]) != expected) begin
          error(cycle, $sformatf("hpm fail event %0d is %0d, expected %0d", event_index, s.hpm[event_index],
                                 expected));
        end
      end
      // Every cycle counts in the mode it ends in, which is the mode shown during it
      for (int event_index = 1; event_index <= 4; event_index++) begin
        int expected = event_index == 1 + int'(previous.spec_ctl.mode);
        if (int'(s.hpm[event_index]) != expected) begin
          error(cycle, $sformatf("hpm mode event %0d is %0d in mode %s", event_index, s.hpm[event_index],
                                 previous.spec_ctl.mode.name()));
        end
      end
    endfunction

    function void check(spec_sample s);
      longint cycle = s.cycle;
      int cur = model.current();
      bit appended_to[2] = '{0, 0};
      int takes = int'(s.take_arf) + int'(s.take_cpf);
      int append_count = 0;
      int behind_count = int'(s.behind_retire[0]) + int'(s.behind_retire[1]);
      dq_record_t taken;
      seq_t fault_seq = '0;
      bit took = 0;
      bit commit_ok;
      int new_epoch_number = -1;
      logic [MaxMshrs-1:0] pending = s.mshr_pending;

      if (verbose && (s.squash || s.branch_resolve.valid || s.branch_fail.valid || s.scout || s.take_arf || s.take_cpf || s.append_valid != 0 || s.ahead_retire != 0 ||
                      s.behind_retire != 0 || s.spec_ctl.commit || s.spec_ctl.fail || s.record_valid != 0 ||
                      s.hpm[HpmRedirectLatencyCkpt] != 0 || s.hpm[HpmRedirectLatencyCommitted] != 0)) begin
        $display("[%0d] sq %0d res %0d/%h bf %0d/%h scout %0d mode %0d arf %0d cpf %0d app %b new %b ahead %b behind %b rec %b commit %0d/%0d fail %0d/%b lat %0d/%0d instret %0d/%0d open %0d%0d",
                 cycle, s.squash, s.branch_resolve.valid, s.branch_resolve.seq, s.branch_fail.valid, s.branch_fail.seq,
                 s.scout, s.spec_ctl.mode, s.take_arf, s.take_cpf, s.append_valid, s.append_new, s.ahead_retire, s.behind_retire,
                 s.record_valid, s.spec_ctl.commit, s.spec_ctl.commit_epoch, s.spec_ctl.fail,
                 s.spec_ctl.fail_epochs, s.hpm[HpmRedirectLatencyCkpt], s.hpm[HpmRedirectLatencyCommitted],
                 model.instret[0], model.instret[1], model.open[0], model.open[1]);
      end

      // The decisions of the cycle before, as the registered outputs show them
      check_registered(s);
      if (previous != null && previous.fail) apply_fail(previous, s);
      if (generator.shadow_request) shadow_request(s);
      if (flush_age < RewindGap + 1) flush_age++;

      // The epoch's instructions go to minstret in the cycle after its commit
      if (int'(s.commit_instret) != expected_instret) begin
        error(cycle, $sformatf("commit instret %0d, expected %0d", s.commit_instret, expected_instret));
      end
      expected_instret = 0;

      // -----------------------------------------------------------------
      // State outputs against the reference
      // -----------------------------------------------------------------
      // Replay may be shown from the head being ready, and a scout may share cycles with a replay
      if (s.spec_ctl.mode != model.mode() &&
          !(model.mode() == ModeSpeculative && s.spec_ctl.mode == ModeReexecute) &&
          !(model.mode() == ModeScout && s.spec_ctl.mode == ModeReexecute && model.inflight.size() != 0)) begin
        error(cycle, $sformatf("mode %s, expected %s", s.spec_ctl.mode.name(), model.mode().name()));
      end
      if (model.speculative()) begin
        if (int'(s.spec_ctl.oldest_epoch) != model.oldest) begin
          error(cycle, $sformatf("oldest epoch %0d, expected %0d", s.spec_ctl.oldest_epoch, model.oldest));
        end
        if (int'(s.spec_ctl.current_epoch) != cur) begin
          error(cycle, $sformatf("current epoch %0d, expected %0d", s.spec_ctl.current_epoch, cur));
        end
      end
      if (!model.large_build && (s.spec_ctl.oldest_epoch != 0 || s.spec_ctl.current_epoch != 0)) begin
        error(cycle, "small build names an epoch other than 0");
      end
      // Free means a second checkpoint can be taken now: one epoch open and no scout
      if (s.cpf_free != (model.large_build && model.open_count() == 1 && !model.scout)) begin
        error(cycle, $sformatf("cpf_free %0d with %0d epochs open (mode %s, scout %0d, queue %0d, in flight %0d, fail %0d, ahead stop %0d)",
                               s.cpf_free, model.open_count(), s.spec_ctl.mode.name(), model.scout,
                               model.queue[model.oldest].size(), model.inflight.size(), s.fail, s.ahead_stop));
      end
      // The room flags of a queue that a fail clears show it cleared a cycle
      // after the registered fail, when W is still idle
      if (previous == null || !previous.fail) begin
        int occupancy = model.occupancy(cur);
        int entries = int'(model.cfg.dq_entries);
        int room = entries - occupancy;
        if (s.dq_half != (occupancy * 2 >= entries)) begin
          error(cycle, $sformatf("dq_half %0d with %0d of %0d entries", s.dq_half, occupancy, entries));
        end
        // Under the simultaneous policy a replayed epoch also asks for the
        // second checkpoint
        if (s.dq_three_quarter != (occupancy * 4 >= entries * 3) &&
            !(s.dq_three_quarter && s.policy == PolicySimultaneous &&
              s.spec_ctl.mode inside {ModeReexecute, ModeScout})) begin
          error(cycle, $sformatf("dq_three_quarter %0d with %0d of %0d entries (mode %s, policy %s)",
                                 s.dq_three_quarter, occupancy, entries, s.spec_ctl.mode.name(),
                                 s.policy.name()));
        end
        // Bit k: room for k + 1 appends
        if (s.dq_room != {room >= 2, room >= 1}) begin
          error(cycle, $sformatf("dq_room %0d with %0d free entries", s.dq_room, room));
        end
      end
      if (s.policy == PolicyOff && s.spec_allowed) error(cycle, "speculation allowed with the policy off");
      if (model.blocked && s.spec_allowed &&
          !(s.record_valid[0] && s.record_seq[0] == model.block_seq) &&
          !(s.record_valid[1] && s.record_seq[1] == model.block_seq)) begin
        error(cycle, $sformatf("speculation allowed before seq %0h retired after a fail by %s%s (restart seq %0h)",
                               model.block_seq, model.block_cause.name(),
                               model.block_from_head ? " at the replay head" : " of a replay at W",
                               model.block_restart));
      end
      if (s.policy == PolicyExclusive && model.inflight.size() != 0 && !s.ahead_stop) begin
        error(cycle, "exclusive policy: ahead thread not stopped while replaying");
      end
      if (s.policy == PolicySimultaneous && model.inflight.size() != 0 && !model.scout && s.ahead_stop) begin
        error(cycle, "simultaneous policy: ahead thread stopped while replaying");
      end
      if (s.policy == PolicySimultaneous && model.inflight.size() != 0 && s.append_valid != 0) begin
        simultaneous_appends++;
      end

      // Replay head. After a flush the head buffer is empty until the rewound
      // entry has been read again.
      if (s.replay_valid && flush_age <= RewindGap) begin
        error(cycle, $sformatf("replay offered %0d cycles after a flush", flush_age));
      end
      if (s.replay_valid) begin
        if (!model.head_ready(pending)) begin
          error(cycle, "replay offered with no ready entry at the head of the oldest DQ");
        end else begin
          dq_record_t head = model.queue[model.oldest][0];
          if (head.entry.poisoned) error(cycle, "poisoned entry offered for replay");
          if (s.replay_entry != head.entry) begin
            error(cycle, $sformatf("replay entry seq %0h, expected seq %0h", s.replay_entry.seq,
                                   head.entry.seq));
          end
          if (s.replay_tag != head.tag) begin
            error(cycle, $sformatf("replay tag %0d/%0d, expected %0d/%0d", s.replay_tag.dq,
                                   s.replay_tag.entry, head.tag.dq, head.tag.entry));
          end
          if (model.scout && model.scout_epoch == model.oldest) begin
            error(cycle, "replay offered from the scout epoch");
          end
        end
      end

      // -----------------------------------------------------------------
      // Events of the cycle
      // -----------------------------------------------------------------
      if (s.spec_ctl.commit && s.fail) error(cycle, "commit and fail in one cycle");

      // A fail found outside W must be flagged so that issue kills the W slots of the cycle
      if (s.fail_external && !s.fail) error(cycle, "fail_external without a fail");

      // New epoch number of a take
      if (s.take_arf) begin
        if (model.speculative()) error(cycle, "test bug: ARF take while speculative");
        new_epoch_number = int'(s.new_epoch);
        if (!model.large_build && new_epoch_number != 0) error(cycle, "small build opens an epoch other than 0");
      end
      if (s.take_cpf) begin
        new_epoch_number = model.younger();
        if (int'(s.new_epoch) != new_epoch_number) begin
          error(cycle, $sformatf("CPF take opens epoch %0d, expected %0d", s.new_epoch, new_epoch_number));
        end
      end

      // Appends, with their tags
      for (int slot = 0; slot < 2; slot++) begin
        if (s.append_valid[slot]) begin
          int epoch = s.append_new[slot] ? new_epoch_number : cur;
          dq_record_t record;
          if (epoch < 0) begin
            error(cycle, "test bug: append to a new epoch without a take");
            continue;
          end
          record.entry = s.append_entry[slot];
          record.tag = s.append_tag[slot];
          record.epoch = epoch;
          if (int'(s.append_tag[slot].dq) != epoch) begin
            error(cycle, $sformatf("append tag names DQ %0d, expected %0d", s.append_tag[slot].dq, epoch));
          end
          if (int'(s.append_tag[slot].entry) >= int'(model.cfg.dq_entries)) begin
            error(cycle, $sformatf("append tag entry %0d past the DQ", s.append_tag[slot].entry));
          end
          foreach (model.queue[epoch][index]) begin
            if (model.queue[epoch][index].tag == record.tag) begin
              error(cycle, $sformatf("append tag %0d/%0d already held by seq %0h", record.tag.dq,
                                     record.tag.entry, model.queue[epoch][index].entry.seq));
            end
          end
          if (epoch == model.oldest) begin
            foreach (model.inflight[index]) begin
              if (model.inflight[index].tag == record.tag) error(cycle, "append tag held by a replay in flight");
            end
          end
          if (slot == 1 && s.append_valid[0] &&
              int'(s.append_new[0]) == int'(s.append_new[1]) &&
              s.append_tag[1].entry != s.append_tag[0].entry + dq_index_t'(1) &&
              !(s.append_tag[0].entry == dq_index_t'(model.cfg.dq_entries - 1) &&
                s.append_tag[1].entry == '0)) begin
            error(cycle, "two appends in one cycle do not take neighbouring entries");
          end
          appended_to[epoch] = 1;
          append_count++;
        end
      end
      if (s.append_valid == 2'b11) double_appends++;
      if (s.behind_retire == 2'b11) double_retires++;

      previous_appends = append_count;
      previous_scout_entry = s.scout && !model.scout;

      // Replay take
      if (s.replay_take) begin
        if (!s.replay_valid) error(cycle, "test bug: replay take without a valid head");
        else if (model.head_ready(pending)) begin
          taken = model.queue[model.oldest].pop_front();
          model.inflight.push_back(taken);
          took = 1;
          replays++;
        end
      end

      // Behind-thread retires and instruction counts
      for (int slot = 0; slot < 2; slot++) begin
        if (s.behind_retire[slot]) begin
          if (model.inflight.size() == 0) begin
            error(cycle, "test bug: behind retire with nothing in flight");
          end else begin
            dq_record_t done = model.inflight.pop_front();
            model.instret[done.epoch]++;
          end
        end
      end
      if (s.replay_fault) begin
        dq_record_t faulted = model.inflight.pop_front();
        fault_seq = faulted.entry.seq;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (s.ahead_retire[slot]) begin
          int epoch = s.append_new[slot] ? new_epoch_number : cur;
          if (epoch >= 0) model.instret[epoch]++;
        end
      end

      if (s.squash) begin
        while (model.inflight.size() != 0) model.queue[model.oldest].push_front(model.inflight.pop_back());
        squashes++;
      end

      // -----------------------------------------------------------------
      // Commit
      // -----------------------------------------------------------------
      commit_ok = commit_ready(s, model.oldest, appended_to) && takes == 0;
      if (s.spec_ctl.commit) begin
        int epoch = int'(s.spec_ctl.commit_epoch);
        if (!commit_ok || epoch != model.oldest) begin
          error(cycle, $sformatf("commit of epoch %0d not allowed (oldest %0d, queue %0d, in flight %0d, NA reader %0d, scout %0d)",
                                 epoch, model.oldest, model.queue[model.oldest].size(), model.inflight.size(),
                                 s.inflight_na, model.scout));
        end
        if (s.trace_event.epoch != s.spec_ctl.commit_epoch) error(cycle, "trace commit epoch differs");
        if (s.commit_copy != (model.open_count() == 2)) begin
          error(cycle, $sformatf("commit copy %0d with %0d epochs open", s.commit_copy, model.open_count()));
        end
        expected_instret = model.instret[epoch];
        generator.last_commit_cycle = cycle;
        generator.last_commit_epoch = epoch;
        commits++;
        if (model.open_count() == 2) commits_two_open++;
        model.open[epoch] = 0;
        model.instret[epoch] = 0;
        if (model.open_count() != 0) begin
          // A memory-system request that arrived with the commit moves on to
          // the epoch that is left
          foreach (model.expects[index]) begin
            if (model.expects[index].cause inside {FailSnoop, FailEviction, FailAlias, FailPartialOverlap} &&
                model.expects[index].epoch == epoch) begin
              model.expects[index].epoch = 1 - epoch;
              requests_moved++;
            end
          end
          model.oldest = 1 - epoch;
        end else begin
          model.expects.delete();
        end
        commit_wait = 0;
      end else if (s.commit_copy) begin
        error(cycle, "commit copy without a commit");
      end else if (commit_ok && !s.inflight_na) begin
        commit_wait++;
        if (commit_wait > CommitWindow) begin
          error(cycle, $sformatf("epoch %0d ready to commit for %0d cycles", model.oldest, commit_wait));
          commit_wait = 0;
        end
      end else begin
        commit_wait = 0;
      end

      // -----------------------------------------------------------------
      // Fail
      // -----------------------------------------------------------------
      if (s.branch_fail.valid) begin
        fail_expect_t candidate = empty_candidate();
        int young = model.younger();
        bit after = model.open_count() == 2 && model.start[young].after_branch &&
            model.start[young].branch_seq == s.branch_fail.seq;
        candidate.cause = after ? FailMispredictYoung : FailMispredictAll;
        candidate.kind = after ? ExpectYoung : ExpectAll;
        candidate.epoch = young;
        candidate.since = cycle;
        candidate.deadline = cycle + FailWindow;
        candidate.redirect_target = after;
        candidate.target = s.branch_fail.target;
        candidate.history = s.branch_fail.history;
        candidate.ras_pointer = s.branch_fail.ras_pointer;
        candidate.resolve_cycle = resolve_cycle.exists(s.branch_fail.seq) ? resolve_cycle[s.branch_fail.seq] : -1;
        candidate.cause_seq = int'(s.branch_fail.seq);
        model.add_expect(candidate);
      end
      if (s.branch_resolve.valid) resolve_cycle[s.branch_resolve.seq] = cycle;
      if (s.replay_fault) begin
        fail_expect_t candidate = empty_candidate();
        candidate.cause_seq = int'(fault_seq);
        candidate.cause = FailPoison;
        candidate.kind = ExpectAll;
        candidate.since = cycle;
        candidate.deadline = cycle + FailWindow;
        model.add_expect(candidate);
      end

      // A poisoned entry at the replay point, and a scout epoch that has become the oldest
      if (model.head_present() && model.queue[model.oldest][0].entry.poisoned) begin
        if (!model.has_expect(FailPoison)) begin
          fail_expect_t candidate = empty_candidate();
          candidate.cause_seq = int'(model.queue[model.oldest][0].entry.seq);
          candidate.from_head = 1;
          candidate.cause = FailPoison;
          candidate.kind = ExpectAll;
          candidate.since = cycle;
          candidate.deadline = cycle + HeadFailWindow + 2 * ReplayDepth;
          model.add_expect(candidate);
        end
      end
      if (model.scout && model.scout_epoch == model.oldest) begin
        bit due = model.queue[model.oldest].size() == 0 || model.head_ready(pending);
        if (!model.has_expect(FailScout)) begin
          fail_expect_t candidate = empty_candidate();
          candidate.cause = FailScout;
          candidate.kind = ExpectAll;
          candidate.since = cycle;
          candidate.deadline = cycle + 100000;
          model.add_expect(candidate);
        end
        foreach (model.expects[index]) begin
          if (model.expects[index].cause == FailScout && due &&
              model.expects[index].deadline > cycle + HeadFailWindow) begin
            model.expects[index].deadline = cycle + HeadFailWindow;
          end
        end
      end

      if (!s.fail) begin
        foreach (model.expects[index]) begin
          if (cycle > model.expects[index].deadline) begin
            error(cycle, $sformatf("expected fail %s since cycle %0d did not come", model.expects[index].cause.name(),
                                   model.expects[index].since));
            model.expects.delete(index);
            break;
          end
        end
      end
      if (s.fail || s.squash) begin
        generator.shadow = 1;
        flush_age = 0;
      end

      // -----------------------------------------------------------------
      // Takes, scout and records
      // -----------------------------------------------------------------
      if (s.take_arf) begin
        model.open[new_epoch_number] = 1;
        model.oldest = new_epoch_number;
        model.start[new_epoch_number] = s.start;
      end
      if (s.take_cpf) begin
        model.open[new_epoch_number] = 1;
        model.start[new_epoch_number] = s.start;
      end
      begin
        for (int slot = 0; slot < 2; slot++) begin
          if (s.append_valid[slot]) begin
            int epoch = s.append_new[slot] ? new_epoch_number : cur;
            dq_record_t record;
            record.entry = s.append_entry[slot];
            record.tag = s.append_tag[slot];
            record.epoch = epoch;
            if (epoch >= 0 && model.open[epoch]) model.queue[epoch].push_back(record);
            appends++;
          end
        end
      end
      if (s.scout && !model.scout) begin
        model.scout = 1;
        model.scout_epoch = model.current();
        scout_entries++;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (s.record_valid[slot] && model.blocked && s.record_seq[slot] == model.block_seq) model.blocked = 0;
      end

      generator.after_cycle(s, taken, took);
      previous = s;
    endfunction

    function void report();
      $display("commits %0d (%0d with two epochs open), young-only fails %0d, scout entries %0d",
               commits, commits_two_open, young_fails, scout_entries);
      $display("ahead-thread appends while replaying under the simultaneous policy %0d, squashes of replays %0d",
               simultaneous_appends, squashes);
      $display("appends %0d (%0d double), replays %0d (%0d double retires), ARF takes %0d, CPF takes %0d",
               appends, double_appends, replays, double_retires, generator.takes_arf, generator.takes_cpf);
      $display("memory-system requests kept over a fail %0d, shadow-cycle requests dropped %0d and taken %0d, moved by a commit %0d",
               kept_requests, shadow_requests_dropped, shadow_requests_taken, requests_moved);
      for (int cause = 1; cause <= int'(FailScout); cause++) begin
        $display("fails %-20s %0d", fail_cause_e'(cause), fails_by_cause[cause]);
      end
    endfunction
  endclass

endpackage
