// Pipeline registers E1 to W of the issue stage

`include "mln_assert.svh"

// Holds the four stage registers of both slots and moves them on when neither
// the LSU nor the registered hold stops the pipeline. A slot is dead in the
// cycle after a registered flush, and an ahead-thread slot behind a branch
// that mispredicted is dead in the cycle after the mispredict, so every
// decision made from these registers sees it invalid and it is cleared as it
// moves on. Operands that arrive late are picked up from the E3 and W
// registers while their consumer is in E1 or E2, each with its NA flag.
module mln_issue_stages (
    input logic clk_i,
    input logic rst_ni,

    // Control
    input  logic lsu_stall_i,
    input  logic flush_i,
    input  logic shadow_i,
    input  logic kill_i,
    input  logic kill_slot_i,
    input  logic take_cpf_i,
    output logic advance_o,
    output logic hold_o,

    // Entries entering E1
    input mln_pipe_pkg::pipe_entry_t issued_i[mln_pipe_pkg::NumSlots],

    // Execution unit results
    input mln_pkg::xlen_t exu_e1_operand_a_i [mln_pipe_pkg::NumSlots],
    input mln_pkg::xlen_t exu_e1_operand_b_i [mln_pipe_pkg::NumSlots],
    input mln_pkg::xlen_t exu_e1_result_i    [mln_pipe_pkg::NumSlots],
    input logic           exu_e1_mispredict_i[mln_pipe_pkg::NumSlots],
    input mln_pkg::pc_t   exu_e1_next_pc_i   [mln_pipe_pkg::NumSlots],
    input mln_pkg::xlen_t exu_late_result_i,
    input mln_pkg::xlen_t exu_mul_result_i,

    // Load-store unit
    input mln_pkg::lsu_rsp_t  lsu_rsp_i,
    input mln_pkg::lsu_park_t park_i,
    input logic               lsu_irrevocable_i,
    input logic               ptw_swap_i,

    // W slots that stay, and parked loads that finish
    input logic [mln_pipe_pkg::NumSlots-1:0] w_keep_i,
    input logic [mln_pipe_pkg::NumSlots-1:0] w_park_done_i,

    // Live stage registers
    output mln_pipe_pkg::pipe_entry_t e1_o[mln_pipe_pkg::NumSlots],
    output mln_pipe_pkg::pipe_entry_t e2_o[mln_pipe_pkg::NumSlots],
    output mln_pipe_pkg::pipe_entry_t e3_o[mln_pipe_pkg::NumSlots],
    output mln_pipe_pkg::pipe_entry_t w_o [mln_pipe_pkg::NumSlots],
    output logic                      e1_killed_o[mln_pipe_pkg::NumSlots],
    output logic                      e2_killed_o[mln_pipe_pkg::NumSlots],
    output logic [mln_pipe_pkg::NumSlots-1:0] w_dead_o,

    // Next W results, for the copies in the execution unit
    output mln_pkg::xlen_t w_result_next_o[mln_pipe_pkg::NumSlots],

    // Next W slot with an FP destination, for the FP forward
    output mln_pipe_pkg::fp_writer_t w_fp_writer_next_o,

    // NA flags after the operand pickup
    output logic           e1_na_o             [mln_pipe_pkg::NumSlots],
    output logic           e2_na_o             [mln_pipe_pkg::NumSlots],
    output logic           e3_na_o             [mln_pipe_pkg::NumSlots],
    output logic           w_na_o              [mln_pipe_pkg::NumSlots],
    output logic           e1_behind_mismatch_o[mln_pipe_pkg::NumSlots]
);

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  typedef mln_pipe_pkg::pipe_entry_t entry_t;

  entry_t e1_q[NumSlots];
  entry_t e2_q[NumSlots];
  entry_t e3_q[NumSlots];
  entry_t w_q[NumSlots];
  entry_t e1_d[NumSlots];
  entry_t e2_d[NumSlots];
  entry_t e3_d[NumSlots];
  entry_t w_d[NumSlots];

  logic advance;
  logic hold_q;
  logic hold_d;

  assign advance = !lsu_stall_i && !hold_q;
  assign advance_o = advance;
  assign hold_o = hold_q;

  // ---------------------------------------------------------------------------
  // Operand pickup in E1 and E2, with NA flags
  // ---------------------------------------------------------------------------

  function automatic mln_pkg::xlen_t pick_in_e2(mln_pipe_pkg::operand_src_e source,
                                                mln_pkg::xlen_t operand, mln_pkg::xlen_t cascade,
                                                mln_pkg::xlen_t e3_slot0, mln_pkg::xlen_t e3_slot1,
                                                mln_pkg::xlen_t w_slot0, mln_pkg::xlen_t w_slot1);
    mln_pkg::xlen_t value;
    unique case (source)
      mln_pipe_pkg::OperandE2Cascade: value = cascade;
      mln_pipe_pkg::OperandE2FromE3Slot0: value = e3_slot0;
      mln_pipe_pkg::OperandE2FromE3Slot1: value = e3_slot1;
      mln_pipe_pkg::OperandE2FromW0: value = w_slot0;
      mln_pipe_pkg::OperandE2FromW1: value = w_slot1;
      default: value = operand;
    endcase
    return value;
  endfunction

  function automatic logic pick_na_in_e2(mln_pipe_pkg::operand_src_e source, logic na,
                                         logic cascade, logic e3_slot0, logic e3_slot1,
                                         logic w_slot0, logic w_slot1);
    logic value;
    unique case (source)
      mln_pipe_pkg::OperandE2Cascade: value = cascade;
      mln_pipe_pkg::OperandE2FromE3Slot0: value = e3_slot0;
      mln_pipe_pkg::OperandE2FromE3Slot1: value = e3_slot1;
      mln_pipe_pkg::OperandE2FromW0: value = w_slot0;
      mln_pipe_pkg::OperandE2FromW1: value = w_slot1;
      default: value = na;
    endcase
    return value;
  endfunction

  mln_pkg::xlen_t e2_operand_a[NumSlots];
  mln_pkg::xlen_t e2_operand_b[NumSlots];
  logic e1_na_a[NumSlots];
  logic e1_na_b[NumSlots];
  logic e2_na_a[NumSlots];
  logic e2_na_b[NumSlots];
  logic w_na[NumSlots];
  logic e3_na[NumSlots];
  logic cascade_na;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_result_na
    assign w_na[slot] = mln_pipe_pkg::result_na(
        w_q[slot].na_a, w_q[slot].na_b, w_q[slot].na_c, w_q[slot].deferred
    );
    assign e3_na[slot] = mln_pipe_pkg::result_na(
        e3_q[slot].na_a, e3_q[slot].na_b, e3_q[slot].na_c, e3_q[slot].deferred
    );
  end

  assign cascade_na = mln_pipe_pkg::result_na(
      e2_q[0].na_a, e2_q[0].na_b, e2_q[0].na_c, e2_q[0].deferred
  );

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_pickup
    assign e2_operand_a[slot] = pick_in_e2(
        e2_q[slot].src_a,
        e2_q[slot].operand_a,
        e2_q[0].result,
        e3_q[0].result,
        e3_q[1].result,
        w_q[0].result,
        w_q[1].result
    );
    assign e2_operand_b[slot] = pick_in_e2(
        e2_q[slot].src_b,
        e2_q[slot].operand_b,
        e2_q[0].result,
        e3_q[0].result,
        e3_q[1].result,
        w_q[0].result,
        w_q[1].result
    );
    assign e1_na_a[slot] = mln_pipe_pkg::pick_na_in_e1(
        e1_q[slot].src_a, e1_q[slot].na_a, w_na[0], w_na[1]
    );
    assign e1_na_b[slot] = mln_pipe_pkg::pick_na_in_e1(
        e1_q[slot].src_b, e1_q[slot].na_b, w_na[0], w_na[1]
    );
    assign e2_na_a[slot] = pick_na_in_e2(
        e2_q[slot].src_a, e2_q[slot].na_a, cascade_na, e3_na[0], e3_na[1], w_na[0], w_na[1]
    );
    assign e2_na_b[slot] = pick_na_in_e2(
        e2_q[slot].src_b, e2_q[slot].na_b, cascade_na, e3_na[0], e3_na[1], w_na[0], w_na[1]
    );
    assign e1_na_o[slot] = e1_na_a[slot] || e1_na_b[slot] || e1_q[slot].na_c;
    assign e2_na_o[slot] = e2_na_a[slot] || e2_na_b[slot] || e2_q[slot].na_c;
    assign e3_na_o[slot] = e3_na[slot];
    assign w_na_o[slot] = w_na[slot];

    // A replayed branch that mispredicts fails speculation from W
    assign e1_behind_mismatch_o[slot] = e1_q[slot].valid && e1_q[slot].behind &&
        e1_q[slot].uop.unit == mln_pkg::UnitBranch && exu_e1_mispredict_i[slot];
  end

  // ---------------------------------------------------------------------------
  // Registered hold
  // ---------------------------------------------------------------------------

  function automatic logic is_wfi(mln_pkg::unit_e unit, mln_pkg::sys_op_e sys_op, logic exception);
    return unit == mln_pkg::UnitSys && sys_op == mln_pkg::SysWfi && !exception;
  endfunction

  // W only ever waits on a parked load or a wfi in slot 0. We hold in the next
  // cycle whenever the pair that W will then see may contain one, so the
  // hold comes from a flop and W still decides exactly which slot stays. A
  // guess that W turns out not to need costs one bubble.
  logic [NumSlots-1:0] e3_may_park;
  logic [NumSlots-1:0] w_may_park;
  logic e3_may_wait;
  logic w_may_wait;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_may_park
    assign e3_may_park[slot] = e3_q[slot].valid && mln_pipe_pkg::is_memory(
        e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid
    ) && lsu_rsp_i.deferred && !e3_q[slot].na_a && !lsu_rsp_i.poisoned &&
        !lsu_rsp_i.exception.valid;
    assign w_may_park[slot] = w_keep_i[slot] && mln_pipe_pkg::is_memory(
        w_q[slot].uop.unit, w_q[slot].uop.exception.valid
    ) && w_q[slot].deferred && !w_park_done_i[slot] && !w_q[slot].na_a && !w_q[slot].poisoned &&
        !w_q[slot].mem_exception.valid;
  end

  assign e3_may_wait = (|e3_may_park) || (e3_q[0].valid && is_wfi(
      e3_q[0].uop.unit, e3_q[0].uop.sys_op, e3_q[0].uop.exception.valid
  ));
  assign w_may_wait = (|w_may_park) || (w_keep_i[0] && is_wfi(
      w_q[0].uop.unit, w_q[0].uop.sys_op, w_q[0].uop.exception.valid
  ));
  assign hold_d = !flush_i && (advance ? e3_may_wait : w_may_wait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  // Irrevocable LSU access or walker swap
  logic irrevocable;

  assign irrevocable = lsu_irrevocable_i || ptw_swap_i;

  // A flush decided now takes effect from its register, so these stages move
  // on as usual in the deciding cycle. Under the registered hold W may still
  // wait on a load, so a held consumer picks its W operand only when the
  // pipeline moves on or the LSU alone stalls, and W is then final.
  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      // E1, whose operand values live in the execution unit
      e1_d[slot] = e1_q[slot];
      if (advance) begin
        e1_d[slot] = issued_i[slot];
      end else if (!hold_q) begin
        e1_d[slot].na_a = e1_na_a[slot];
        e1_d[slot].na_b = e1_na_b[slot];
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_a)) begin
          e1_d[slot].src_a = mln_pipe_pkg::OperandReady;
        end
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_b)) begin
          e1_d[slot].src_b = mln_pipe_pkg::OperandReady;
        end
      end

      // E2
      e2_d[slot] = e2_q[slot];
      if (advance) begin
        e2_d[slot] = e1_q[slot];
        e2_d[slot].operand_a = exu_e1_operand_a_i[slot];
        e2_d[slot].operand_b = exu_e1_operand_b_i[slot];
        e2_d[slot].na_a = e1_na_a[slot];
        e2_d[slot].na_b = e1_na_b[slot];
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_a)) begin
          e2_d[slot].src_a = mln_pipe_pkg::OperandReady;
        end
        if (mln_pipe_pkg::operand_in_e1(e1_q[slot].src_b)) begin
          e2_d[slot].src_b = mln_pipe_pkg::OperandReady;
        end
        e2_d[slot].result  = exu_e1_result_i[slot];
        e2_d[slot].next_pc = exu_e1_next_pc_i[slot];
        e2_d[slot].mispredicted = e1_behind_mismatch_o[slot];
      end else if (!hold_q) begin
        e2_d[slot].operand_a = e2_operand_a[slot];
        e2_d[slot].operand_b = e2_operand_b[slot];
        e2_d[slot].na_a      = e2_na_a[slot];
        e2_d[slot].na_b      = e2_na_b[slot];
        e2_d[slot].src_a     = mln_pipe_pkg::OperandReady;
        e2_d[slot].src_b     = mln_pipe_pkg::OperandReady;
      end

      // E3
      e3_d[slot] = e3_q[slot];
      if (advance) begin
        e3_d[slot] = e2_q[slot];
        e3_d[slot].operand_a = e2_operand_a[slot];
        e3_d[slot].operand_b = e2_operand_b[slot];
        e3_d[slot].na_a = e2_na_a[slot];
        e3_d[slot].na_b = e2_na_b[slot];
        e3_d[slot].src_a = mln_pipe_pkg::OperandReady;
        e3_d[slot].src_b = mln_pipe_pkg::OperandReady;
        e3_d[slot].performed = 1'b0;
        if (e2_q[slot].late) begin
          e3_d[slot].result = exu_late_result_i;
        end
      end else if (mln_pipe_pkg::is_memory(
              e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid
          )) begin
        e3_d[slot].performed = e3_q[slot].performed || irrevocable;
      end

      // W: a slot that has to wait stays, a slot that finished is cleared
      // but keeps its payload for operands still to be picked up from it
      w_d[slot] = w_q[slot];
      if (!advance) begin
        w_d[slot].valid = w_keep_i[slot];
        if (w_park_done_i[slot]) begin
          w_d[slot].result = park_i.data;
          w_d[slot].mem_exception = park_i.exception;
          w_d[slot].deferred = 1'b0;
        end
      end else begin
        w_d[slot] = e3_q[slot];
        if (mln_pipe_pkg::is_memory(e3_q[slot].uop.unit, e3_q[slot].uop.exception.valid)) begin
          w_d[slot].result = lsu_rsp_i.data;
          w_d[slot].mem_exception = lsu_rsp_i.exception;
          w_d[slot].mem_write = lsu_rsp_i.mem_write;
          w_d[slot].mem_vaddr = lsu_rsp_i.vaddr;
          w_d[slot].mem_paddr = lsu_rsp_i.paddr;
          w_d[slot].mem_wdata = lsu_rsp_i.mem_wdata;
          w_d[slot].performed     = e3_q[slot].performed || irrevocable ||
              e3_q[slot].uop.lsu_op inside {mln_pkg::LsuAmo, mln_pkg::LsuLr, mln_pkg::LsuSc};
          w_d[slot].deferred = lsu_rsp_i.deferred;
          w_d[slot].mshr_wait = lsu_rsp_i.mshr_wait;
          w_d[slot].mshr_index = lsu_rsp_i.mshr_index;
          w_d[slot].poisoned = lsu_rsp_i.poisoned;
          w_d[slot].sq_full = lsu_rsp_i.sq_full;
          w_d[slot].sq_index = lsu_rsp_i.sq_index;
          w_d[slot].sq_age = lsu_rsp_i.sq_age;
        end else if (e3_q[slot].uop.unit == mln_pkg::UnitMul) begin
          w_d[slot].result = exu_mul_result_i;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers, valid bits reset
  // ---------------------------------------------------------------------------

  entry_t e1_payload_q[NumSlots];
  entry_t e2_payload_q[NumSlots];
  entry_t e3_payload_q[NumSlots];
  entry_t w_payload_q[NumSlots];
  logic [NumSlots-1:0] e1_valid_q;
  logic [NumSlots-1:0] e2_valid_q;
  logic [NumSlots-1:0] e3_valid_q;
  logic [NumSlots-1:0] w_valid_q;
  logic [NumSlots-1:0] e1_kill;
  logic [NumSlots-1:0] e2_kill;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        e1_valid_q[slot] <= 1'b0;
        e2_valid_q[slot] <= 1'b0;
        e3_valid_q[slot] <= 1'b0;
        w_valid_q[slot]  <= 1'b0;
      end else begin
        e1_valid_q[slot] <= e1_d[slot].valid;
        e2_valid_q[slot] <= e2_d[slot].valid;
        e3_valid_q[slot] <= e3_d[slot].valid;
        w_valid_q[slot]  <= w_d[slot].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      e1_payload_q[slot] <= e1_d[slot];
      e2_payload_q[slot] <= e2_d[slot];
      e3_payload_q[slot] <= e3_d[slot];
      w_payload_q[slot]  <= w_d[slot];
    end

    // Dead slots. A mispredict needs E1 to move on, so the younger slot of
    // its pair is in E2 now, and E1 holds what issued in the resolving cycle.
    assign e1_kill[slot] = kill_i && !e1_payload_q[slot].behind;
    assign e2_kill[slot] = kill_i && slot == 1 && !kill_slot_i;
    assign e1_killed_o[slot] = e1_valid_q[slot] && !shadow_i && e1_kill[slot];
    assign e2_killed_o[slot] = e2_valid_q[slot] && !shadow_i && e2_kill[slot];
    assign w_dead_o[slot] = w_valid_q[slot] && shadow_i;

    always_comb begin
      e1_q[slot]       = e1_payload_q[slot];
      e1_q[slot].valid = e1_valid_q[slot] && !shadow_i && !e1_kill[slot];
      e2_q[slot]       = e2_payload_q[slot];
      e2_q[slot].valid = e2_valid_q[slot] && !shadow_i && !e2_kill[slot];
      e3_q[slot]       = e3_payload_q[slot];
      e3_q[slot].valid = e3_valid_q[slot] && !shadow_i;
      w_q[slot]        = w_payload_q[slot];
      w_q[slot].valid  = w_valid_q[slot] && !shadow_i;
    end

    assign e1_o[slot] = e1_q[slot];
    assign e2_o[slot] = e2_q[slot];
    assign e3_o[slot] = e3_q[slot];
    assign w_o[slot]  = w_q[slot];
    assign w_result_next_o[slot] = w_d[slot].result;
  end

  mln_pipe_pkg::fp_writer_t w_fp_writer_next[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_fp_writer
    assign w_fp_writer_next[slot] = mln_pipe_pkg::fp_writer(
        w_d[slot].valid,
        w_d[slot].uop.unit,
        w_d[slot].uop.fpu_op,
        w_d[slot].uop.exception.valid,
        w_d[slot].uop.rd_fp,
        w_d[slot].uop.rd_write,
        w_d[slot].uop.rd,
        w_d[slot].behind,
        1'(slot)
    );
  end

  assign w_fp_writer_next_o = (w_d[0].valid && w_d[0].uop.rd_fp) ? w_fp_writer_next[0] :
      w_fp_writer_next[1];

  logic unused_fields;
  assign unused_fields = ^{lsu_rsp_i.valid, park_i};

  // Hazards the issue rules must exclude
  `MLN_ASSERT(slot1_behind_slot0_e1, e1_valid_q[1] |-> e1_valid_q[0], clk_i, rst_ni)
  `MLN_ASSERT(slot1_behind_slot0_e2, e2_valid_q[1] |-> e2_valid_q[0], clk_i, rst_ni)
  `MLN_ASSERT(slot1_behind_slot0_e3, e3_valid_q[1] |-> e3_valid_q[0], clk_i, rst_ni)
  `MLN_ASSERT(one_late_op, !(e2_q[0].valid && e2_q[0].late && e2_q[1].valid && e2_q[1].late),
              clk_i, rst_ni)
  `MLN_ASSERT(one_thread_per_stage, e1_valid_q[1] |-> e1_q[0].behind == e1_q[1].behind, clk_i,
              rst_ni)
  `MLN_ASSERT(kill_follows_advance, kill_i && !shadow_i |-> $past(advance), clk_i, rst_ni)
  `MLN_ASSERT(kill_spares_replays, kill_i && !shadow_i && e2_valid_q[1] && !kill_slot_i |->
              !e2_payload_q[1].behind, clk_i, rst_ni)

  // Coincidences of the cycle after a mispredict
  `MLN_COVER(cover_kill_younger_store, kill_i && !shadow_i && e2_killed_o[1] &&
             e2_payload_q[1].uop.unit == mln_pkg::UnitLsu &&
             e2_payload_q[1].uop.lsu_op == mln_pkg::LsuStore, clk_i, rst_ni)
  `MLN_COVER(cover_kill_branch_e1, kill_i && !shadow_i && ((e1_killed_o[0] &&
             e1_payload_q[0].uop.unit == mln_pkg::UnitBranch) || (e1_killed_o[1] &&
             e1_payload_q[1].uop.unit == mln_pkg::UnitBranch)), clk_i, rst_ni)
  `MLN_COVER(cover_kill_stalled, kill_i && !shadow_i && !advance && (e1_killed_o[0] ||
             e2_killed_o[1]), clk_i, rst_ni)

  // Shadow cycle of a second checkpoint take with a replayed store in flight.
  // In W the store has filled in its store-queue entry in the deciding cycle
  // and is replayed again after the rewind.
  logic take_shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_shadow_q <= 1'b0;
    end else begin
      take_shadow_q <= take_cpf_i;
    end
  end

  logic [NumSlots-1:0] store_e1;
  logic [NumSlots-1:0] store_e2;
  logic [NumSlots-1:0] store_e3;
  logic [NumSlots-1:0] store_w;
  logic                take_lands;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_replayed_store
    assign store_e1[slot] = mln_pipe_pkg::is_replayed_store(
        e1_valid_q[slot], e1_payload_q[slot].behind, e1_payload_q[slot].uop.unit,
        e1_payload_q[slot].uop.lsu_op
    );
    assign store_e2[slot] = mln_pipe_pkg::is_replayed_store(
        e2_valid_q[slot], e2_payload_q[slot].behind, e2_payload_q[slot].uop.unit,
        e2_payload_q[slot].uop.lsu_op
    );
    assign store_e3[slot] = mln_pipe_pkg::is_replayed_store(
        e3_valid_q[slot], e3_payload_q[slot].behind, e3_payload_q[slot].uop.unit,
        e3_payload_q[slot].uop.lsu_op
    );
    assign store_w[slot] = mln_pipe_pkg::is_replayed_store(
        w_valid_q[slot], w_payload_q[slot].behind, w_payload_q[slot].uop.unit,
        w_payload_q[slot].uop.lsu_op
    );
  end

  assign take_lands = shadow_i && take_shadow_q;

  `MLN_COVER(cover_take_replay_store_e1, take_lands && (|store_e1), clk_i, rst_ni)
  `MLN_COVER(cover_take_replay_store_e2, take_lands && (|store_e2), clk_i, rst_ni)
  `MLN_COVER(cover_take_replay_store_e3, take_lands && (|store_e3), clk_i, rst_ni)
  `MLN_COVER(cover_take_replay_store_w, take_lands && (|store_w), clk_i, rst_ni)

endmodule
