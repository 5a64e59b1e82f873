// Instruction fetch and branch prediction

`include "mln_assert.svh"

// F1 presents the PC of one 16-byte block to the I-cache and the predictor,
// and F2 predecodes the block, checks the BTB hits against it, picks the first
// predicted-taken control-flow instruction and writes the block into the fetch
// queue. A taken prediction restarts F1 at the target (one bubble). A 32-bit
// taken branch that straddles the block end takes the next block first and
// restarts from there. A branch that mispredicts in E1 moves only the fetch PC
// in its own cycle; its update reaches the return stack and the history from
// a register in the next cycle, and fetch takes no other E1 redirect then.
module mln_fetch #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    input mln_pkg::pc_t          boot_pc_i,
    input mln_pkg::trigger_cfg_t trigger_cfg_i,

    // Decode
    output mln_pkg::fetch_insn_t [1:0] fetch_insn_o,
    input  logic                 [1:0] fetch_pop_i,

    // Pipeline
    input mln_pkg::redirect_t  redirect_i,
    input mln_pkg::redirect_t  e1_redirect_i,
    input mln_pkg::bp_update_t bp_update_i,

    // I-cache
    input  logic                   ic_ready_i,
    output logic                   ic_req_o,
    output mln_pkg::pc_t           ic_req_pc_o,
    output logic                   ic_squash_o,
    output logic                   ic_flush_o,
    input  mln_fetch_pkg::ic_rsp_t ic_rsp_i,
    output logic                   fetch_idle_o,

    output mln_pkg::hpm_increments_t hpm_o
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  // Fetch state
  logic                         started_q;
  pc_t                          fetch_pc_q;
  logic                         f2_valid_q;
  pc_t                          f2_pc_q;
  ghist_t                       f2_history_q;
  ghist_t                       history_q;
  logic                         carry_q;
  logic                         pending_q;
  pc_t                          pending_target_q;
  logic                         stopped_q;

  logic                         init_done;
  logic                         bp_ready;
  logic                         want;
  logic                         go;
  logic   [QueueCountWidth-1:0] queue_count;

  // F1
  assign want = started_q && init_done && !stopped_q && ic_ready_i &&
      ((32'(queue_count) + 32'(f2_valid_q)) < QueueDepth);
  assign go = want && bp_ready;

  // Branch resolution, one cycle late
  // The flush redirect is the registered flush of the core. A shadow cycle,
  // and the cycle after an E1 redirect, take no E1 redirect and register no
  // branch update. An update registered in a decision cycle still trains the
  // predictor, but its return-stack and history repair is dropped, because the
  // flush redirect of the next cycle restarts fetch elsewhere.
  logic       e1_kill_q;
  logic       e1_redirect;
  logic       any_redirect;
  pc_t        redirect_pc;
  bp_update_t bp_update_q;
  logic       resolve;
  logic       mispredict;
  ghist_t     resolved_history;
  ghist_t     current_history;

  assign e1_redirect  = e1_redirect_i.valid && !redirect_i.valid && !e1_kill_q;
  assign any_redirect = redirect_i.valid || e1_redirect;
  assign redirect_pc  = redirect_i.valid ? redirect_i.pc : e1_redirect_i.pc;

  bp_update_t bp_update_d;

  always_comb begin
    bp_update_d = bp_update_i;
    bp_update_d.valid = bp_update_i.valid && !redirect_i.valid && !e1_kill_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_kill_q   <= 1'b0;
      bp_update_q <= '0;
    end else begin
      e1_kill_q   <= e1_redirect;
      bp_update_q <= bp_update_d;
    end
  end

  assign resolve = bp_update_q.valid && !redirect_i.valid;
  assign mispredict = resolve && bp_update_q.mispredict;

  // F1 looks up the mispredicted branch's target with the repaired history in
  // the cycle the history register takes it
  assign resolved_history = bp_update_q.taken ? history_push(
      bp_update_q.pred.history, bp_update_q.pc[HistoryPcHigh:1], bp_update_q.target[HistoryPcHigh:1]
  ) : bp_update_q.pred.history;
  assign current_history = mispredict ? resolved_history : history_q;

  bp_lookup_t lookup;

  mln_branch_predictor u_predictor (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done),
      .lookup_want_i   (want),
      .lookup_ready_o  (bp_ready),
      .lookup_i        (go),
      .lookup_pc_i     (fetch_pc_q),
      .lookup_history_i(current_history),
      .lookup_o        (lookup),
      .bp_update_i     (bp_update_q)
  );

  // Halfwords that begin an instruction, from the fetch offset on
  // A halfword is the second half of a 32-bit instruction when the halfword
  // below it starts one. Each halfword maps that "open" bit to the next one,
  // either inverting it or forcing it to zero, so we compose those steps in a
  // prefix of three levels instead of a chain through all eight halfwords,
  // which sits on the F2 path from the I-cache data to the squash.
  typedef struct packed {
    logic forced;
    logic value;
    logic invert;
  } open_step_t;

  function automatic open_step_t open_step_then(open_step_t earlier, open_step_t later);
    open_step_t combined;
    combined.forced = earlier.forced || later.forced;
    combined.value  = later.forced ? later.value : (earlier.value ^ later.invert);
    combined.invert = earlier.invert ^ later.invert;
    return combined;
  endfunction

  function automatic halfword_mask_t instruction_starts(halfword_index_t first, logic carry,
                                                        halfword_mask_t wide_halfwords);
    open_step_t     [BlockHalfwords-1:0] prefix;
    open_step_t     [BlockHalfwords-1:0] next_prefix;
    halfword_mask_t                      opens;
    halfword_mask_t                      starts;

    // Step of every halfword, then the steps of all halfwords below each one
    for (int position = 0; position < BlockHalfwords; position++) begin
      prefix[position].forced = !((32'(position) >= 32'(first)) && wide_halfwords[position]);
      prefix[position].value  = 1'b0;
      prefix[position].invert = 1'b1;
    end
    for (int distance = 1; distance < BlockHalfwords; distance *= 2) begin
      next_prefix = prefix;
      for (int position = distance; position < BlockHalfwords; position++) begin
        next_prefix[position] = open_step_then(prefix[position-distance], prefix[position]);
      end
      prefix = next_prefix;
    end

    opens[0] = carry;
    for (int position = 1; position < BlockHalfwords; position++) begin
      opens[position] = prefix[position-1].forced ? prefix[position-1].value :
          (carry ^ prefix[position-1].invert);
    end
    for (int position = 0; position < BlockHalfwords; position++) begin
      starts[position] = (32'(position) >= 32'(first)) && !opens[position];
    end
    return starts;
  endfunction

  // F2 predecode
  halfword_index_t                            offset;
  logic            [BlockHalfwords-1:0][15:0] halfwords;
  flow_e           [BlockHalfwords-1:0]       flow;
  logic            [BlockHalfwords-1:0]       wide;
  logic            [BlockHalfwords-1:0]       start;

  assign offset = f2_pc_q[BlockOffsetWidth-1:1];
  assign halfwords = ic_rsp_i.data;

  always_comb begin
    for (int position = 0; position < BlockHalfwords; position++) begin
      flow[position] = predecode_flow(halfwords[position]);
      wide[position] = halfwords[position][1:0] == 2'b11;
    end

    start = instruction_starts(offset, carry_q, wide);
  end

  // F2 prediction: BTB hits that land on a matching control-flow instruction
  logic            [       BtbWays-1:0] candidate;
  logic            [       BtbWays-1:0] way_taken;
  logic            [       BtbWays-1:0] first_taken;
  logic                                 taken;
  halfword_index_t                      taken_position;
  btb_kind_e                            taken_kind;
  pc_t                                  btb_target;
  logic                                 taken_wide;
  logic                                 taken_straddles;
  pc_t                                  ras_top;
  ras_pointer_t                         ras_pointer;
  pc_t                                  taken_target;
  halfword_index_t                      last;
  halfword_mask_t                       btb_hit;
  btb_kind_e       [BlockHalfwords-1:0] hit_kind;

  always_comb begin
    for (int way = 0; way < BtbWays; way++) begin
      halfword_index_t position;
      position = lookup.position[way];
      candidate[way] = lookup.hit[way] && (position >= offset) && start[position] &&
          kind_fits_flow(lookup.kind[way], flow[position]) && !ic_rsp_i.fault[position];
      way_taken[way] = candidate[way] && ((lookup.kind[way] != BtbBranch) ||
          lookup.direction_taken[position[HalfwordIndexWidth-1:1]]);
    end

    // Earliest taken position wins
    for (int way = 0; way < BtbWays; way++) begin
      first_taken[way] = way_taken[way];
      for (int other = 0; other < BtbWays; other++) begin
        if (other != way && way_taken[other] &&
            ((lookup.position[other] < lookup.position[way]) ||
             ((lookup.position[other] == lookup.position[way]) && (other < way)))) begin
          first_taken[way] = 1'b0;
        end
      end
    end

    taken = |way_taken;
    taken_position = '0;
    taken_kind = BtbBranch;
    btb_target = '0;
    for (int way = 0; way < BtbWays; way++) begin
      if (first_taken[way]) begin
        taken_position = lookup.position[way];
        taken_kind = lookup.kind[way];
        btb_target = code_addr_unpack(lookup.target[way]);
      end
    end
    taken_wide = wide[taken_position];
    taken_straddles = taken && taken_wide && (taken_position == halfword_index_t'(BlockHalfwords - 1));
    taken_target = kind_pops(taken_kind) ? ras_top : btb_target;

    last = halfword_index_t'(BlockHalfwords - 1);
    if (taken && !taken_straddles) begin
      last = taken_position + halfword_index_t'(taken_wide);
    end

    // Verified hits for the prediction records
    btb_hit  = '0;
    hit_kind = '0;
    for (int way = 0; way < BtbWays; way++) begin
      if (candidate[way]) begin
        btb_hit[lookup.position[way]]  = 1'b1;
        hit_kind[lookup.position[way]] = lookup.kind[way];
      end
    end
  end

  // F2 execute triggers, one lane per halfword of the block
  logic           [BlockHalfwords-1:0][BlockOffsetWidth-1:0] trigger_offset;
  halfword_mask_t                                            trigger_hit;
  halfword_mask_t                                            trigger_debug;
  logic           [BlockHalfwords-1:0][NumTriggers-1:0]      unused_trigger_match;

  for (genvar position = 0; position < BlockHalfwords; position++) begin : gen_trigger_offset
    assign trigger_offset[position] = {halfword_index_t'(position), 1'b0};
  end

  mln_trigger_match #(
      .Lanes   (BlockHalfwords),
      .LowWidth(BlockOffsetWidth)
  ) u_trigger_match (
      .cfg_i          (trigger_cfg_i),
      .execute_i      (1'b1),
      .load_i         (1'b0),
      .store_i        (1'b0),
      .high_i         (f2_pc_q[XLen-1:BlockOffsetWidth]),
      .low_i          (trigger_offset),
      .address_match_o(unused_trigger_match),
      .hit_o          (trigger_hit),
      .enter_debug_o  (trigger_debug)
  );

  // F2 block outcome
  logic            f2_replay;
  logic            f2_block;
  logic            f2_done;
  halfword_index_t block_last;
  logic            block_fault;
  logic            fault_from_offset;
  logic            restart;
  pc_t             restart_pc;
  logic            next_carry;
  fetch_block_t    block;

  always_comb begin
    f2_replay = f2_valid_q && ic_rsp_i.replay;
    f2_block = f2_valid_q && ic_rsp_i.valid;
    f2_done = f2_block && !any_redirect;

    block_last = pending_q ? '0 : last;

    block_fault = 1'b0;
    fault_from_offset = 1'b0;
    for (int position = 0; position < BlockHalfwords; position++) begin
      if ((32'(position) >= 32'(offset)) && (32'(position) <= 32'(block_last))) begin
        block_fault = block_fault || ic_rsp_i.fault[position];
      end
      if (32'(position) >= 32'(offset)) begin
        fault_from_offset = fault_from_offset || ic_rsp_i.fault[position];
      end
    end

    // Restart F1 from F2 on a fault, a taken prediction or the end of a
    // straddling taken instruction. Unless a taken prediction ends the block
    // early, the block runs to its last halfword, so the fault check need not
    // wait for the prediction. A redirect wins over the restart wherever both
    // are used, so the restart leaves it out.
    restart = f2_block && (fault_from_offset || pending_q || (taken && !taken_straddles));
    restart_pc = pending_q ? pending_target_q : taken_target;

    next_carry = !pending_q && (block_last == halfword_index_t'(BlockHalfwords - 1)) &&
        start[BlockHalfwords-1] && wide[BlockHalfwords-1];

    block.pc = f2_pc_q[XLen-1:BlockOffsetWidth];
    block.data = ic_rsp_i.data;
    block.first = offset;
    block.last = block_last;
    block.fault = ic_rsp_i.fault;
    block.cause = ic_rsp_i.cause;
    block.trigger = trigger_hit;
    block.trigger_debug = trigger_debug;
    block.pred.taken = !pending_q && taken;
    block.pred.taken_position = taken_position;
    block.pred.target = taken_target;
    block.pred.btb_hit = pending_q ? '0 : btb_hit;
    block.pred.kind = hit_kind;
    block.pred.choice_taken = lookup.choice_taken;
    block.pred.direction_taken = lookup.direction_taken;
    block.pred.weak_counter = lookup.weak_counter;
    block.pred.history = f2_history_q;
    block.pred.ras_pointer = ras_pointer;
  end

  // Return stack
  logic ras_push;
  logic ras_pop;
  pc_t  ras_push_addr;
  logic repair;

  assign ras_push = f2_done && !pending_q && taken && kind_pushes(taken_kind);
  assign ras_pop = f2_done && !pending_q && taken && kind_pops(taken_kind);
  assign ras_push_addr = {block.pc, BlockOffsetWidth'(0)} +
      pc_t'({taken_position, 1'b0}) + (taken_wide ? pc_t'(4) : pc_t'(2));
  assign repair = redirect_i.valid && redirect_i.repair;

  mln_ras u_ras (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_i             (ras_push),
      .pop_i              (ras_pop),
      .push_addr_i        (ras_push_addr),
      .top_addr_o         (ras_top),
      .pointer_o          (ras_pointer),
      .resolve_i          (resolve),
      .resolve_pointer_i  (bp_update_q.pred.ras_pointer),
      .resolve_push_i     (kind_pushes(bp_update_q.kind)),
      .resolve_pop_i      (kind_pops(bp_update_q.kind)),
      .resolve_push_addr_i(bp_update_q.pc + (bp_update_q.compressed ? pc_t'(2) : pc_t'(4))),
      .mispredict_i       (mispredict),
      .redirect_i         (any_redirect),
      .repair_i           (repair),
      .repair_pointer_i   (redirect_i.ras_pointer)
  );

  // Fetch PC and F2 registers
  // The lookup that F1 makes while F2 replays or restarts is on the wrong
  // path. The squash reaches the I-cache from a register, when that lookup
  // is in F2, which keeps the F2 decision off the I-cache's inputs.
  pc_t  sequential_pc;
  logic ic_squash_q;

  assign sequential_pc = {fetch_pc_q[XLen-1:BlockOffsetWidth] + 1'b1, BlockOffsetWidth'(0)};
  assign ic_squash_o   = ic_squash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q        <= 1'b0;
      fetch_pc_q       <= '0;
      f2_valid_q       <= 1'b0;
      f2_pc_q          <= '0;
      f2_history_q     <= '0;
      carry_q          <= 1'b0;
      pending_q        <= 1'b0;
      pending_target_q <= '0;
      stopped_q        <= 1'b0;
      ic_squash_q      <= 1'b0;
    end else begin
      ic_squash_q <= f2_replay || restart;

      if (!started_q) begin
        started_q  <= 1'b1;
        fetch_pc_q <= boot_pc_i;
      end

      if (go) begin
        f2_pc_q      <= fetch_pc_q;
        f2_history_q <= current_history;
      end

      if (any_redirect) begin
        started_q  <= 1'b1;
        fetch_pc_q <= redirect_pc;
        f2_valid_q <= 1'b0;
        carry_q    <= 1'b0;
        pending_q  <= 1'b0;
        stopped_q  <= 1'b0;
      end else if (f2_replay) begin
        fetch_pc_q <= f2_pc_q;
        f2_valid_q <= 1'b0;
      end else begin
        f2_valid_q <= go && !restart;
        if (restart) begin
          fetch_pc_q <= restart_pc;
        end else if (go) begin
          fetch_pc_q <= sequential_pc;
        end

        if (f2_done) begin
          carry_q   <= next_carry;
          pending_q <= !pending_q && taken_straddles;
          if (!pending_q && taken_straddles) begin
            pending_target_q <= taken_target;
          end
          if (block_fault) begin
            stopped_q <= 1'b1;
          end
        end
      end
    end
  end

  // Global history
  // A repairing redirect wins over a mispredict in the same cycle, because
  // fetch restarts at the redirect's PC.
  logic history_taken;

  assign history_taken = f2_done && !pending_q && taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (repair) begin
      history_q <= redirect_i.history;
    end else if (mispredict) begin
      history_q <= resolved_history;
    end else if (history_taken) begin
      history_q <= history_push(
          history_q,
          {
            f2_pc_q[HistoryPcHigh:BlockOffsetWidth], taken_position
          },
          taken_target[HistoryPcHigh:1]
      );
    end
  end

  // Fetch queue
  mln_fetch_queue #(
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (any_redirect),
      .write_i      (f2_done),
      .write_block_i(block),
      .count_o      (queue_count),
      .fetch_insn_o (fetch_insn_o),
      .fetch_pop_i  (fetch_pop_i)
  );

  // I-cache request
  assign ic_req_o = go;
  assign ic_req_pc_o = fetch_pc_q;
  assign ic_flush_o = any_redirect;
  // Decode has everything it can take: the queue is empty, or holds only the
  // first half of an instruction whose second half is the block being fetched
  assign fetch_idle_o = !f2_valid_q && ((queue_count == '0) ||
                                        ((queue_count == QueueCountWidth'(1)) && !fetch_insn_o[0].valid));

  // Fetch has no event of its own; the I-cache and the pipeline count them
  assign hpm_o = '0;

  // Nothing in fetch depends on the build, but the cache it feeds must exist
  if (Cfg.l1i_sets == 0) begin : gen_cfg_check
    $error("mln_fetch: the build has no I-cache sets");
  end

  // The restart cause only matters to the pipeline's own bookkeeping, and an
  // E1 redirect never repairs
  logic unused_redirect_fields;

  assign unused_redirect_fields = ^{
    redirect_i.cause,
    e1_redirect_i.cause,
    e1_redirect_i.repair,
    e1_redirect_i.history,
    e1_redirect_i.ras_pointer
  };

  // Invariants
  `MLN_ASSERT(rsp_for_every_f2, f2_valid_q |-> (ic_rsp_i.valid != ic_rsp_i.replay), clk_i, rst_ni)
  `MLN_ASSERT(no_rsp_without_f2, !f2_valid_q |-> !ic_rsp_i.valid && !ic_rsp_i.replay, clk_i, rst_ni)
  `MLN_ASSERT(go_when_ready, go |-> ic_ready_i, clk_i, rst_ni)
  `MLN_ASSERT(carry_only_sequential, f2_valid_q && carry_q |-> (offset == '0), clk_i, rst_ni)
  `MLN_ASSERT(pending_needs_carry, pending_q |-> carry_q, clk_i, rst_ni)
  `MLN_ASSERT(no_fetch_when_stopped, stopped_q |-> !go, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(fetch_pc_known, fetch_pc_q, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(insn_valid_known, {fetch_insn_o[1].valid, fetch_insn_o[0].valid}, clk_i, rst_ni)

  // Shadow and kill cycles
  `MLN_ASSERT(shadow_takes_flush_pc, redirect_i.valid |=> fetch_pc_q == $past(redirect_i.pc),
              clk_i, rst_ni)
  `MLN_ASSERT(no_e1_redirect_in_shadow, redirect_i.valid |-> !e1_redirect, clk_i, rst_ni)
  `MLN_ASSERT(no_second_e1_redirect, e1_kill_q |-> !e1_redirect, clk_i, rst_ni)
  `MLN_ASSERT(no_update_from_shadow, redirect_i.valid || e1_kill_q |=> !bp_update_q.valid, clk_i,
              rst_ni)
  `MLN_ASSERT(no_repair_in_shadow, redirect_i.valid |-> !resolve && !mispredict, clk_i, rst_ni)
  `MLN_ASSERT(e1_outcome_registered, e1_redirect |-> !mispredict, clk_i, rst_ni)
  `MLN_COVER(cover_shadow_e1_mispredict,
             redirect_i.valid && e1_redirect_i.valid && bp_update_i.valid && bp_update_i.mispredict,
             clk_i, rst_ni)
  `MLN_COVER(cover_kill_e1_mispredict, e1_kill_q && e1_redirect_i.valid, clk_i, rst_ni)
  `MLN_COVER(cover_decision_e1_mispredict, e1_redirect ##1 redirect_i.valid, clk_i, rst_ni)

  // The flush wins over the kill of the same cycle
  `MLN_ASSERT(flush_repair_wins, redirect_i.valid && redirect_i.repair |=>
              history_q == $past(redirect_i.history) && ras_pointer == $past(redirect_i.ras_pointer),
              clk_i, rst_ni)
  `MLN_COVER(cover_kill_and_flush, e1_kill_q && redirect_i.valid && bp_update_q.valid, clk_i, rst_ni)

endmodule
