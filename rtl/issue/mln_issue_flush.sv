// Registered flush and E1 kill

`include "mln_assert.svh"

// Registers the flush that W or speculation control decides, with its
// redirect, and the kill that a mispredicted branch in E1 leaves behind. Each
// unit that acts on them gets its own flop, so the decision of one cycle
// reaches every consumer from a register in the next, the shadow cycle, and no
// flop drives more than one unit.
module mln_issue_flush (
    input logic clk_i,
    input logic rst_ni,

    // Decisions of this cycle
    input logic               retire_flush_i,
    input mln_pkg::redirect_t retire_redirect_i,
    input logic               fail_i,
    input mln_pkg::redirect_t fail_redirect_i,
    input logic               mispredict_i,
    input logic               mispredict_slot_i,
    input logic               e1_slot1_memory_i,
    input logic               issue_memory_i,
    input logic               issue_fpu_i,
    input logic               e1_slot1_fpu_i,

    // Registered copies for the issue stage
    output logic shadow_o,
    output logic kill_o,
    output logic kill_slot_o,

    // Registered copies for the other units
    output mln_pkg::redirect_t redirect_o,
    output logic               decode_flush_o,
    output logic               exu_flush_o,
    output logic               lsu_flush_o,
    output logic               lsu_kill_e1_o,
    output logic               lsu_kill_e2_o,
    output logic               fpu_flush_o,
    output logic               fpu_kill_e1_o,
    output logic               fpu_kill_e2_o,
    output logic               spec_flush_o,
    output logic               mmu_flush_o,
    output logic               priv_flush_o
);

  logic flush;
  mln_pkg::redirect_t redirect_d;

  assign flush = retire_flush_i || fail_i;

  always_comb begin
    redirect_d = '0;
    if (fail_i) begin
      redirect_d = fail_redirect_i;
    end else if (retire_flush_i) begin
      redirect_d = retire_redirect_i;
    end
  end

  // Copies of the flush, one per consuming unit
  typedef enum logic [2:0] {
    CopyIssue,
    CopyExu,
    CopyLsu,
    CopyFpu,
    CopySpec,
    CopyMmu,
    CopyPriv
  } flush_copy_e;
  localparam int unsigned NumFlushCopies = 7;

  logic flush_copy_q[NumFlushCopies];

  // Synthesis merges flops that have the same input, and keep on the variable
  // does not stop it, so each copy is a process of its own marked keep.
  for (genvar copy = 0; copy < NumFlushCopies; copy++) begin : gen_flush_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flush_copy_q[copy] <= 1'b0;
      end else begin
        flush_copy_q[copy] <= flush;
      end
    end
  end

  // Kills and the redirect
  logic kill_q;
  logic kill_slot_q;
  mln_pkg::redirect_t redirect_q;
  logic decode_flush_q;
  logic lsu_kill_e1_q;
  logic lsu_kill_e2_q;
  logic fpu_kill_e1_q;
  logic fpu_kill_e2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q         <= 1'b0;
      kill_slot_q    <= 1'b0;
      redirect_q     <= '0;
      decode_flush_q <= 1'b0;
      lsu_kill_e1_q  <= 1'b0;
      lsu_kill_e2_q  <= 1'b0;
      fpu_kill_e1_q  <= 1'b0;
      fpu_kill_e2_q  <= 1'b0;
    end else begin
      kill_q         <= mispredict_i;
      kill_slot_q    <= mispredict_slot_i;
      redirect_q     <= redirect_d;
      decode_flush_q <= flush || mispredict_i;
      lsu_kill_e1_q  <= mispredict_i && issue_memory_i;
      lsu_kill_e2_q  <= mispredict_i && !mispredict_slot_i && e1_slot1_memory_i;
      fpu_kill_e1_q  <= mispredict_i && issue_fpu_i;
      fpu_kill_e2_q  <= mispredict_i && !mispredict_slot_i && e1_slot1_fpu_i;
    end
  end

  assign shadow_o       = flush_copy_q[CopyIssue];
  assign kill_o         = kill_q;
  assign kill_slot_o    = kill_slot_q;
  assign redirect_o     = redirect_q;
  assign decode_flush_o = decode_flush_q;
  assign exu_flush_o    = flush_copy_q[CopyExu];
  assign lsu_flush_o    = flush_copy_q[CopyLsu];
  assign lsu_kill_e1_o  = lsu_kill_e1_q;
  assign lsu_kill_e2_o  = lsu_kill_e2_q;
  assign fpu_flush_o    = flush_copy_q[CopyFpu];
  assign fpu_kill_e1_o  = fpu_kill_e1_q;
  assign fpu_kill_e2_o  = fpu_kill_e2_q;
  assign spec_flush_o   = flush_copy_q[CopySpec];
  assign mmu_flush_o    = flush_copy_q[CopyMmu];
  assign priv_flush_o   = flush_copy_q[CopyPriv];

  `MLN_ASSERT(redirect_with_flush, redirect_q.valid == flush_copy_q[CopyIssue], clk_i, rst_ni)
  `MLN_ASSERT(
      copies_agree,
      flush_copy_q[CopyIssue] == flush_copy_q[CopyExu] && flush_copy_q[CopyIssue] == flush_copy_q[CopyLsu] && flush_copy_q[CopyIssue] == flush_copy_q[CopyFpu] && flush_copy_q[CopyIssue] == flush_copy_q[CopySpec] && flush_copy_q[CopyIssue] == flush_copy_q[CopyMmu] && flush_copy_q[CopyIssue] == flush_copy_q[CopyPriv],
      clk_i, rst_ni)
  `MLN_ASSERT(retire_redirects, retire_flush_i |-> retire_redirect_i.valid, clk_i, rst_ni)
  `MLN_ASSERT_KNOWN(flush_known, flush, clk_i, rst_ni)

endmodule
