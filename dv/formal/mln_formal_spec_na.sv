// NA bookkeeping of speculation control and the register state together, with four-entry DQs

`include "mln_assert.svh"

module mln_formal_spec_na (
    input logic clk_i,
    input logic rst_ni,

    // Free choices, made legal below
    input logic            simultaneous_i,
    input logic [1:0]      write_req_i,
    input logic [1:0][1:0] write_addr_i,
    input logic [1:0]      write_defer_i,
    input logic [1:0]      write_branch_i,
    input logic [1:0][1:0] write_data_i,
    input logic            take_req_i,
    input logic            take_after_first_i,
    input logic            replay_req_i,
    input logic [1:0]      retire_req_i,
    input logic [1:0][1:0] merge_data_i,
    input logic            mispredict_req_i,
    input logic            lsu_fail_req_i,
    input logic            lsu_fail_oldest_i,
    input logic [1:0][1:0] read_addr_i
);

  import mln_pkg::*;

  localparam cfg_t Cfg = '{
      has_simultaneous: 1'b1,
      num_checkpoints: 2,
      dq_entries: 4,
      sq_entries: 4,
      num_mshrs: 2,
      l1d_sets: 128,
      l1i_sets: 128
  };

  localparam int unsigned Width = 2;
  localparam int unsigned Registers = 4;
  localparam int unsigned Tags = 8;
  localparam int unsigned InFlight = 2;

  typedef logic [Width-1:0] value_t;
  typedef logic [2:0] tag_index_t;

  function automatic tag_index_t tag_index(na_tag_t tag);
    return {tag.dq, tag.entry[1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Speculation control and register state under test
  // ---------------------------------------------------------------------------

  spec_ctl_t                   spec_ctl;
  logic                        spec_allowed;
  logic                        ahead_stop;
  logic                        cpf_free;
  logic [1:0]                  dq_room;
  logic                        dq_half;
  logic                        dq_three_quarter;
  logic                        take_arf;
  logic                        take_cpf;
  mln_spec_pkg::epoch_start_t  start;
  logic [1:0]                  append_valid;
  logic [1:0]                  append_new;
  dq_entry_t [1:0]             append_entry;
  na_tag_t [1:0]               append_tag;
  logic [1:0]                  ahead_retire;
  logic [1:0]                  behind_retire;
  logic [1:0]                  record_valid;
  seq_t [1:0]                  record_seq;
  logic                        replay_valid;
  dq_entry_t                   replay_entry;
  na_tag_t                     replay_tag;
  logic                        replay_take;
  mln_spec_pkg::branch_fail_t  branch_fail;
  mln_spec_pkg::branch_resolve_t branch_resolve;
  spec_fail_req_t              lsu_fail;
  logic                        restore_arf;
  logic                        restore_cpf;
  logic                        commit_copy;
  logic                        fail_external;
  logic                        fail;
  epoch_t                      new_epoch;
  redirect_t                   fail_redirect;
  seq_t                        restart_seq;
  mln_priv_pkg::instret_t      commit_instret;
  trace_event_t                trace_event;
  hpm_increments_t             hpm;

  logic [1:0][Width-1:0] read_data;
  logic [1:0]            read_na;
  logic [31:0]           wrf_na;
  na_tag_t [31:0]        wrf_tag;
  logic [31:0]           cpf_na;
  na_tag_t [31:0]        cpf_tag;

  logic                  policy_simultaneous_q;
  spec_policy_e          policy;

  // The issue stage's registered copy of the flush: every fail here
  logic                  flush_q;
  // A merge in the decision cycle of a fail, whose restore comes a cycle later
  logic                  merge_q;

  assign policy = policy_simultaneous_q ? PolicySimultaneous : PolicyExclusive;

  mln_spec #(
      .Cfg(Cfg)
  ) u_spec (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .policy_i          (policy),
      .spec_ctl_o        (spec_ctl),
      .spec_allowed_o    (spec_allowed),
      .ahead_stop_o      (ahead_stop),
      .cpf_free_o        (cpf_free),
      .dq_room_o         (dq_room),
      .dq_half_o         (dq_half),
      .dq_three_quarter_o(dq_three_quarter),
      .take_arf_i        (take_arf),
      .take_cpf_i        (take_cpf),
      .start_i           (start),
      .append_valid_i    (append_valid),
      .append_new_i      (append_new),
      .append_entry_i    (append_entry),
      .append_tag_o      (append_tag),
      .scout_i           (1'b0),
      .ahead_retire_i    (ahead_retire),
      .behind_retire_i   (behind_retire),
      .record_valid_i    (record_valid),
      .record_seq_i      (record_seq),
      .inflight_na_i     (1'b0),
      .behind_div_pending_i(1'b0),
      .behind_div_tag_i  ('0),
      .replay_valid_o    (replay_valid),
      .replay_entry_o    (replay_entry),
      .replay_tag_o      (replay_tag),
      .replay_take_i     (replay_take),
      .mshr_pending_i    ('0),
      .branch_fail_i     (branch_fail),
      .branch_resolve_i  (branch_resolve),
      .replay_remiss_i   (1'b0),
      .replay_fault_i    (1'b0),
      .replay_fault_seq_i('0),
      .squash_i          (1'b0),
      .flush_i           (flush_q),
      .lsu_fail_i        (lsu_fail),
      .irq_pending_i     (1'b0),
      .wrf_na_i          (wrf_na),
      .wrf_tag_i         (wrf_tag),
      .cpf_na_i          (cpf_na),
      .cpf_tag_i         (cpf_tag),
      .restore_arf_o     (restore_arf),
      .restore_cpf_o     (restore_cpf),
      .commit_copy_o     (commit_copy),
      .fail_external_o   (fail_external),
      .fail_o            (fail),
      .new_epoch_o       (new_epoch),
      .fail_redirect_o   (fail_redirect),
      .restart_seq_o     (restart_seq),
      .commit_instret_o  (commit_instret),
      .trace_event_o     (trace_event),
      .hpm_o             (hpm)
  );

  // ---------------------------------------------------------------------------
  // W and the behind thread
  // ---------------------------------------------------------------------------

  // Replays in flight from issue to W, oldest first
  logic      [InFlight-1:0] flight_valid_q;
  na_tag_t   [InFlight-1:0] flight_tag_q;
  dq_entry_t [InFlight-1:0] flight_entry_q;
  // A replayed branch decides at issue whether it mispredicts, and reports it
  // then as it would from E1
  logic      [InFlight-1:0] flight_mispredict_q;

  logic       speculating;
  logic [1:0] retire;
  logic       merge_fails;
  logic [1:0] defer;
  logic [1:0] write_valid;
  logic [1:0] write_na;
  logic [1:0] port_new;
  na_tag_t [1:0] write_tag;
  seq_t       seq_q;
  seq_t       branch_seq;

  assign speculating = spec_ctl.mode != ModeNonSpeculative;

  // Behind-thread W: the oldest replays in flight retire in order
  always_comb begin
    retire = '0;
    retire[0] = retire_req_i[0] && flight_valid_q[0] && !fail_external && !flush_q;
    retire[1] = retire[0] && retire_req_i[1] && flight_valid_q[1] && !flight_mispredict_q[0];
  end

  // The last replay retiring may be a branch that mispredicts
  assign merge_fails = retire[1] ? flight_mispredict_q[1] : retire[0] && flight_mispredict_q[0];
  always_comb begin
    branch_fail = '0;
    branch_fail.valid = merge_fails;
    branch_fail.seq = retire[1] ? flight_entry_q[1].seq : flight_entry_q[0].seq;
  end
  assign behind_retire = retire;

  // After a fail of every epoch, fetch brings the restart instruction to W
  // within a few cycles, so W waits at most RecoveryStallLimit cycles in a row
  localparam int unsigned RecoveryStallLimit = 2;

  logic       recovering_q;
  logic [1:0] recovery_stall_q;
  logic [1:0] write_req;

  assign write_req = write_req_i | {1'b0, recovering_q && recovery_stall_q == 2'(RecoveryStallLimit)};

  // Ahead-thread W, only when the behind thread does not own it
  logic ahead_w;
  logic room_one;
  logic room_two;
  // In a thread-sync cycle W holds back anything that would defer into the
  // closing epoch, as issue does
  logic sync_now;
  assign sync_now = spec_ctl.commit && spec_ctl.commit_epoch == spec_ctl.current_epoch;
  assign ahead_w = !(|retire) && !fail_external && !flush_q;
  assign room_one = dq_room[0];
  assign room_two = dq_room[1];

  assign take_arf = ahead_w && take_req_i && !speculating && spec_allowed && write_req[0] &&
      write_defer_i[0] && write_addr_i[0] != '0 && !write_branch_i[0];
  assign take_cpf = ahead_w && take_req_i && speculating && cpf_free && !ahead_stop &&
      take_after_first_i && write_req[0] && write_defer_i[0] &&
      (write_addr_i[0] != '0 || write_branch_i[0]) && room_one && !sync_now;

  always_comb begin
    port_new = '0;
    if (take_arf) port_new = 2'b11;
    if (take_cpf) port_new = 2'b10;
  end

  // A deferred branch has no destination: it enters the DQ but writes no register
  logic [1:0] slot_valid;
  always_comb begin
    slot_valid = '0;
    defer = '0;
    if (ahead_w && (!speculating || !ahead_stop || take_arf)) begin
      // W slot 1 only ever holds an instruction behind one in slot 0
      slot_valid = {write_req[1] && write_req[0], write_req[0]};
      for (int port = 0; port < 2; port++) begin
        if (slot_valid[port] && write_defer_i[port] && (write_addr_i[port] != '0 || write_branch_i[port]) &&
            (speculating || port_new[port])) begin
          defer[port] = 1'b1;
        end
      end
      if (sync_now) begin
        if (defer[0]) begin
          slot_valid = '0;
          defer = '0;
        end else if (defer[1]) begin
          slot_valid[1] = 1'b0;
          defer[1] = 1'b0;
        end
      end
      // Deferrals to the current epoch need room in its DQ; a take opens an empty one
      if (!take_arf && !take_cpf) begin
        if (defer == 2'b11 && !room_two) begin
          slot_valid[1] = 1'b0;
          defer[1] = 1'b0;
        end
        if (defer != 2'b00 && !room_one) begin
          slot_valid = '0;
          defer = '0;
        end
      end
    end
    write_valid = slot_valid & ~(defer & write_branch_i);
    write_na = defer & ~write_branch_i;
  end

  assign append_valid = defer;
  assign append_new = port_new;
  always_comb begin
    append_entry = '0;
    for (int port = 0; port < 2; port++) begin
      append_entry[port].uop.valid = 1'b1;
      append_entry[port].uop.rd = reg_index_t'(write_addr_i[port]);
      append_entry[port].uop.rd_write = !write_branch_i[port];
      append_entry[port].uop.unit = write_branch_i[port] ? UnitBranch : UnitAlu;
      append_entry[port].seq = seq_q + seq_t'(port);
    end
  end
  assign write_tag = append_tag;

  assign ahead_retire = slot_valid & ~defer & {2{speculating}};
  assign record_valid = (slot_valid & ~defer) | retire;
  assign record_seq[0] = retire[0] ? flight_entry_q[0].seq : seq_q;
  assign record_seq[1] = retire[1] ? flight_entry_q[1].seq : seq_q + seq_t'(1);

  // Checkpoint start: just after the deferred branch in slot 0
  assign branch_seq = seq_q;
  always_comb begin
    start = '0;
    start.seq = take_arf ? seq_q : seq_q + seq_t'(1);
    start.after_branch = take_cpf && write_branch_i[0];
    start.branch_seq = take_cpf ? branch_seq : '0;
  end

  // Behind-thread issue
  logic take_mispredicts;

  assign replay_take = replay_req_i && replay_valid && !fail_external && !fail &&
      !(flight_valid_q[1] && !retire[0]);
  assign take_mispredicts = replay_take && mispredict_req_i && replay_entry.uop.unit == UnitBranch;

  always_comb begin
    branch_resolve = '0;
    branch_resolve.valid = take_mispredicts;
    branch_resolve.seq = replay_entry.seq;
  end

  // A fail found by the memory system names the oldest or the younger epoch
  always_comb begin
    lsu_fail = '0;
    lsu_fail.valid = lsu_fail_req_i && speculating;
    lsu_fail.cause = FailSnoop;
    lsu_fail.epoch = (lsu_fail_oldest_i || spec_ctl.current_epoch == spec_ctl.oldest_epoch) ?
        spec_ctl.oldest_epoch : spec_ctl.current_epoch;
  end

  // Merges of the retiring replays
  logic [1:0]            merge_valid;
  reg_index_t [1:0]      merge_addr;
  na_tag_t [1:0]         merge_tag;
  for (genvar port = 0; port < 2; port++) begin : gen_merge
    assign merge_valid[port] = retire[port] && flight_entry_q[port].uop.rd_write;
    assign merge_addr[port] = flight_entry_q[port].uop.rd;
    assign merge_tag[port] = flight_tag_q[port];
  end

  reg_index_t [1:0] write_addr;
  reg_index_t [1:0] read_addr;
  for (genvar port = 0; port < 2; port++) begin : gen_index
    assign write_addr[port] = reg_index_t'(write_addr_i[port]);
    assign read_addr[port] = reg_index_t'(read_addr_i[port]);
  end

  mln_regstate #(
      .NumCheckpoints(2),
      .HasZero       (1'b1),
      .NumReadPorts  (2),
      .NumWritePorts (2),
      .Width         (Width)
  ) u_regstate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_behind_i (1'b0),
      .read_addr_i   (read_addr),
      .read_data_o   (read_data),
      .read_na_o     (read_na),
      .write_valid_i (write_valid),
      .write_addr_i  (write_addr),
      .write_data_i  (write_data_i),
      .write_na_i    (write_na),
      .write_tag_i   (write_tag),
      .merge_valid_i (merge_valid),
      .merge_addr_i  (merge_addr),
      .merge_data_i  (merge_data_i),
      .merge_tag_i   (merge_tag),
      .take_arf_i    (take_arf),
      .take_cpf_i    (take_cpf),
      .take_include_i(~port_new),
      .commit_i      (commit_copy),
      .restore_arf_i (restore_arf),
      .restore_cpf_i (restore_cpf),
      .wrf_na_o      (wrf_na),
      .wrf_tag_o     (wrf_tag),
      .cpf_na_o      (cpf_na),
      .cpf_tag_o     (cpf_tag)
  );

  // ---------------------------------------------------------------------------
  // Reference: youngest writer of each register, and which producers wait
  // ---------------------------------------------------------------------------

  logic    [Registers-1:0] writer_deferred_q;
  na_tag_t [Registers-1:0] writer_tag_q;
  logic    [Registers-1:0] cpf_writer_deferred_q;
  na_tag_t [Registers-1:0] cpf_writer_tag_q;
  logic    [Tags-1:0]      waiting_q;
  logic    [Tags-1:0]      appended_now;
  logic    [Tags-1:0]      merged_now;
  logic    [Tags-1:0]      cleared_now;

  logic    [Registers-1:0] writer_deferred_next;
  na_tag_t [Registers-1:0] writer_tag_next;
  logic    [Registers-1:0] taken_deferred;
  na_tag_t [Registers-1:0] taken_tag;

  always_comb begin
    appended_now = '0;
    merged_now = '0;
    cleared_now = '0;
    for (int port = 0; port < 2; port++) begin
      if (defer[port]) appended_now[tag_index(write_tag[port])] = 1'b1;
      if (retire[port]) merged_now[tag_index(flight_tag_q[port])] = 1'b1;
    end
    for (int tag = 0; tag < Tags; tag++) begin
      if (spec_ctl.fail && spec_ctl.fail_epochs[tag / 4]) cleared_now[tag] = 1'b1;
    end
  end

  // A producer that merges or is cleared no longer makes its register NA; its
  // tag can then be given to a new deferral
  logic [Registers-1:0] cpf_writer_deferred_next;
  always_comb begin
    writer_deferred_next = writer_deferred_q;
    writer_tag_next = writer_tag_q;
    cpf_writer_deferred_next = cpf_writer_deferred_q;
    for (int index = 0; index < Registers; index++) begin
      if (merged_now[tag_index(writer_tag_q[index])] || cleared_now[tag_index(writer_tag_q[index])]) begin
        writer_deferred_next[index] = 1'b0;
      end
      if (merged_now[tag_index(cpf_writer_tag_q[index])]) cpf_writer_deferred_next[index] = 1'b0;
    end
    taken_deferred = writer_deferred_next;
    taken_tag = writer_tag_q;
    for (int port = 0; port < 2; port++) begin
      if (write_valid[port] && write_addr_i[port] != '0) begin
        writer_deferred_next[write_addr_i[port]] = write_na[port];
        writer_tag_next[write_addr_i[port]] = write_tag[port];
        if (!port_new[port]) begin
          taken_deferred[write_addr_i[port]] = write_na[port];
          taken_tag[write_addr_i[port]] = write_tag[port];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_simultaneous_q <= 1'b0;
      flush_q <= 1'b0;
      merge_q <= 1'b0;
      flight_valid_q <= '0;
      flight_tag_q <= '0;
      flight_entry_q <= '0;
      flight_mispredict_q <= '0;
      seq_q <= '0;
      writer_deferred_q <= '0;
      writer_tag_q <= '0;
      cpf_writer_deferred_q <= '0;
      cpf_writer_tag_q <= '0;
      waiting_q <= '0;
    end else begin
      if (!speculating) policy_simultaneous_q <= simultaneous_i;
      flush_q <= fail;
      merge_q <= merge_valid[0];

      // Replays in flight: retire from the front, take at the back, all killed by a fail
      begin
        automatic logic [InFlight-1:0] valid = flight_valid_q;
        automatic na_tag_t [InFlight-1:0] tags = flight_tag_q;
        automatic dq_entry_t [InFlight-1:0] entries = flight_entry_q;
        automatic logic [InFlight-1:0] mispredicts = flight_mispredict_q;
        if (retire[1]) begin
          valid = '0;
        end else if (retire[0]) begin
          valid = {1'b0, valid[1]};
          tags[0] = tags[1];
          entries[0] = entries[1];
          mispredicts[0] = mispredicts[1];
        end
        if (replay_take) begin
          if (!valid[0]) begin
            valid[0] = 1'b1;
            tags[0] = replay_tag;
            entries[0] = replay_entry;
            mispredicts[0] = take_mispredicts;
          end else begin
            valid[1] = 1'b1;
            tags[1] = replay_tag;
            entries[1] = replay_entry;
            mispredicts[1] = take_mispredicts;
          end
        end
        if (fail) valid = '0;
        flight_valid_q <= valid;
        flight_tag_q <= tags;
        flight_entry_q <= entries;
        flight_mispredict_q <= mispredicts & valid;
      end

      // After a fail the ahead thread starts again where the failed work began
      if (fail) begin
        seq_q <= restart_seq;
      end else begin
        seq_q <= seq_q + seq_t'(slot_valid[0]) + seq_t'(slot_valid[1]);
      end

      // Youngest writers, with the copy rules of the checkpoints
      writer_deferred_q <= writer_deferred_next;
      writer_tag_q <= writer_tag_next;
      cpf_writer_deferred_q <= cpf_writer_deferred_next;
      if (take_cpf) begin
        cpf_writer_deferred_q <= taken_deferred;
        cpf_writer_tag_q <= taken_tag;
      end
      if (restore_arf) begin
        writer_deferred_q <= '0;
      end else if (restore_cpf) begin
        writer_deferred_q <= cpf_writer_deferred_next;
        writer_tag_q <= cpf_writer_tag_q;
      end

      waiting_q <= (waiting_q | appended_now) & ~merged_now & ~cleared_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Recovery after a fail of every epoch, and the sequences the covers look for
  // ---------------------------------------------------------------------------

  // Counted from the shadow cycle, in which restore_arf_o is asserted
  localparam int unsigned RecoveryBound = 3;

  seq_t       restart_seq_q;
  logic [1:0] recovery_cycles_q;
  logic       recovery_retire;

  assign recovery_retire = recovering_q && |record_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seq_q <= '0;
      recovering_q <= 1'b0;
      recovery_cycles_q <= '0;
      recovery_stall_q <= '0;
    end else begin
      if (fail) begin
        restart_seq_q <= restart_seq;
      end
      if (restore_arf) begin
        recovering_q <= 1'b1;
        recovery_cycles_q <= '0;
        recovery_stall_q <= '0;
      end else if (recovery_retire) begin
        recovering_q <= 1'b0;
      end else if (recovering_q) begin
        recovery_cycles_q <= recovery_cycles_q + 2'd1;
        recovery_stall_q <= recovery_stall_q + 2'd1;
      end
    end
  end

  // One epoch from its checkpoint through a replay at W to its end
  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseTaken,
    PhaseReplayed
  } phase_e;

  phase_e phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
    end else if (spec_ctl.commit || fail) begin
      phase_q <= PhaseIdle;
    end else if (take_arf && defer[0]) begin
      phase_q <= PhaseTaken;
    end else if (phase_q == PhaseTaken && |retire) begin
      phase_q <= PhaseReplayed;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [Registers-1:0] wrf_na_exact;
  logic [Registers-1:0] wrf_tag_exact;
  logic [1:0]           tag_fresh;
  logic                 sync_clean;
  logic                 zero_never_na;

  always_comb begin
    for (int index = 0; index < Registers; index++) begin
      wrf_na_exact[index] = wrf_na[index] ==
          (writer_deferred_q[index] && waiting_q[tag_index(writer_tag_q[index])]);
      wrf_tag_exact[index] = !wrf_na[index] || wrf_tag[index] == writer_tag_q[index];
    end
    for (int port = 0; port < 2; port++) begin
      tag_fresh[port] = !defer[port] || (!waiting_q[tag_index(write_tag[port])] &&
                                            write_tag[port].entry < dq_index_t'(Cfg.dq_entries));
    end
  end

  // A fail's restore lands at the end of its shadow cycle
  assign sync_clean = speculating || spec_ctl.fail || wrf_na[Registers-1:0] == '0;
  assign zero_never_na = !wrf_na[0] && !cpf_na[0];

  // The first instruction to retire after a fail of every epoch is the
  // restart instruction, without speculation, and it retires in time
  logic recovery_in_order;
  logic recovery_in_time;

  assign recovery_in_order = !recovery_retire || (record_valid[0] && !retire[0] &&
      record_seq[0] == restart_seq_q && !speculating && !take_arf);
  assign recovery_in_time = !recovering_q || recovery_cycles_q < 2'(RecoveryBound);

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni && started_q) begin
      p_na_while_producer_waits: assert (&wrf_na_exact);
      p_tag: assert (&wrf_tag_exact);
      p_tag_fresh: assert (&tag_fresh);
      p_sync_clean: assert (sync_clean);
      p_zero: assert (zero_never_na);
      p_recovery_in_order: assert (recovery_in_order);
      p_recovery_in_time: assert (recovery_in_time);
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      c_speculate_replay_commit: cover (phase_q == PhaseReplayed && spec_ctl.commit);
      c_speculate_replay_fail: cover (phase_q == PhaseReplayed && fail);
      c_recovery: cover (recovery_retire);
      c_young_fail_with_merge: cover (restore_cpf && merge_q);
      c_commit_copy: cover (commit_copy);
      c_sync: cover (spec_ctl.commit && !commit_copy);
    end
  end
`else
  `MLN_ASSERT(a_na_while_producer_waits, &wrf_na_exact, clk_i, rst_ni)
  `MLN_ASSERT(a_tag, &wrf_tag_exact, clk_i, rst_ni)
  `MLN_ASSERT(a_tag_fresh, |defer |-> &tag_fresh, clk_i, rst_ni)
  `MLN_ASSERT(a_sync_clean, spec_ctl.commit && !commit_copy |=> wrf_na[Registers-1:0] == '0 || speculating,
              clk_i, rst_ni)
  `MLN_ASSERT(a_sync_idle, !speculating && !spec_ctl.fail |-> wrf_na[Registers-1:0] == '0, clk_i, rst_ni)
  `MLN_ASSERT(a_zero, !wrf_na[0] && !cpf_na[0], clk_i, rst_ni)
  `MLN_ASSERT(a_recovery_in_order, recovery_retire |-> recovery_in_order, clk_i, rst_ni)
  `MLN_ASSERT(a_recovery_in_time, restore_arf ##1 !(|record_valid) [*RecoveryBound] |=> 1'b0, clk_i,
              rst_ni)
  `MLN_COVER(c_speculate_replay_commit, phase_q == PhaseReplayed && spec_ctl.commit, clk_i, rst_ni)
  `MLN_COVER(c_speculate_replay_fail, phase_q == PhaseReplayed && fail, clk_i, rst_ni)
`endif

endmodule
