// Cover points of the W decision for the corner cases and review rows

`include "mln_assert.svh"

module mln_tb_cover_retire (
    input logic clk_i,
    input logic rst_ni,

    input mln_pipe_pkg::pipe_entry_t w_i[mln_pipe_pkg::NumSlots],
    input mln_pkg::exception_t       exception[mln_pipe_pkg::NumSlots],
    input mln_pkg::spec_ctl_t        spec_ctl_i,

    input logic [mln_pipe_pkg::NumSlots-1:0] valid,
    input logic [mln_pipe_pkg::NumSlots-1:0] behind,
    input logic [mln_pipe_pkg::NumSlots-1:0] memory,
    input logic [mln_pipe_pkg::NumSlots-1:0] is_store,
    input logic [mln_pipe_pkg::NumSlots-1:0] act_defer,
    input logic [mln_pipe_pkg::NumSlots-1:0] act_drop,
    input logic [mln_pipe_pkg::NumSlots-1:0] act_trap,
    input logic [mln_pipe_pkg::NumSlots-1:0] act_retire,
    input logic [mln_pipe_pkg::NumSlots-1:0] writes_rd,
    input logic                              scout_now,
    input logic                              take_arf,
    input logic                              take_cpf,
    input logic                              take_after,
    input mln_pkg::sq_retire_t               sq_retire_o
);

  import mln_pkg::*;

  localparam int unsigned NumSlots = mln_pipe_pkg::NumSlots;

  function automatic logic page_fault(exception_t cause);
    return cause.valid && cause.cause inside {ExcInstrPageFault, ExcLoadPageFault, ExcStorePageFault};
  endfunction

  function automatic logic load_fault(exception_t cause);
    return cause.valid && cause.cause inside {ExcLoadAccessFault, ExcLoadPageFault,
                                              ExcLoadMisaligned};
  endfunction

  // Scout entered because the DQ had no room, kept until scout ends
  logic scout;
  logic sq_full_store;
  logic overflow_entry;
  logic overflow_scout_q;

  assign scout = spec_ctl_i.mode == ModeScout;
  assign sq_full_store = |(valid & is_store & act_drop & {w_i[1].sq_full, w_i[0].sq_full});
  assign overflow_entry = scout_now && !scout && !sq_full_store;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_scout_q <= 1'b0;
    end else if (overflow_entry) begin
      overflow_scout_q <= 1'b1;
    end else if (!scout && !scout_now) begin
      overflow_scout_q <= 1'b0;
    end
  end

  logic [NumSlots-1:0] scout_load_dropped;
  logic [NumSlots-1:0] ahead_page_fault;
  logic [NumSlots-1:0] fma_here;
  logic [NumSlots-1:0] link_taken;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    assign scout_load_dropped[slot] = valid[slot] && !behind[slot] && memory[slot] &&
        !is_store[slot] && load_fault(exception[slot]) && act_drop[slot] && !act_trap[slot];
    assign ahead_page_fault[slot] = valid[slot] && !behind[slot] && act_defer[slot] &&
        page_fault(exception[slot]);
    assign fma_here[slot] = valid[slot] && w_i[slot].uop.unit == UnitFpu &&
        w_i[slot].uop.fpu_op inside {FpuMadd, FpuMsub, FpuNmsub, FpuNmadd} &&
        (act_retire[slot] || act_defer[slot]);
    assign link_taken[slot] = act_defer[slot] && writes_rd[slot] &&
        w_i[slot].uop.unit == UnitBranch && w_i[slot].uop.branch_op == BrJalr;
  end

  // DQ overflow into scout, where a load faults and is dropped without a trap
  `MLN_COVER(cover_overflow_scout_load_fault, overflow_scout_q && scout && |scout_load_dropped,
             clk_i, rst_ni)

  // Sv39 page fault found by the ahead thread, deferred poisoned
  `MLN_COVER(cover_ahead_page_fault_deferred, |ahead_page_fault, clk_i, rst_ni)

  // Review O2: a deferred jalr whose link write the second checkpoint copies
  `MLN_COVER(cover_take_after_jalr_link, take_cpf && take_after && |link_taken, clk_i, rst_ni)

  // Review S1: a checkpoint taken beside a multiply-add at W
  `MLN_COVER(cover_take_after_fma, (take_arf || take_cpf) && |fma_here, clk_i, rst_ni)

  // Review S4: an ahead store of the committing epoch leaves W in the commit cycle
  `MLN_COVER(cover_commit_w_store, spec_ctl_i.commit && sq_retire_o.valid &&
             sq_retire_o.speculative && sq_retire_o.epoch == spec_ctl_i.commit_epoch, clk_i,
             rst_ni)

endmodule

bind mln_issue_retire mln_tb_cover_retire u_tb_cover_retire (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .w_i        (w_i),
    .exception  (exception),
    .spec_ctl_i (spec_ctl_i),
    .valid      (valid),
    .behind     (behind),
    .memory     (memory),
    .is_store   (is_store),
    .act_defer  (act_defer),
    .act_drop   (act_drop),
    .act_trap   (act_trap),
    .act_retire (act_retire),
    .writes_rd  (writes_rd),
    .scout_now  (scout_now),
    .take_arf   (take_arf),
    .take_cpf   (take_cpf),
    .take_after (take_after),
    .sq_retire_o(sq_retire_o)
);
