// LSU pipeline front: E1 address and E2 translation and array read

`include "mln_assert.svh"

// E1 adds base and offset and sends the DTLB lookup; a misaligned access or
// one with an NA base skips translation. E2 holds the DTLB answer until E3
// repeats a lookup of its own, and asks the L1D arrays for loads and stores.
// Both stages move only when the pipeline advances. The registered flush
// drops both, and the registered kill of an E1 mispredict drops the stage it
// names; a dropped op asks for nothing in that cycle.
module mln_lsu_front #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline
    input logic              advance_i,
    input logic              stall_i,
    input logic              kill_e1_i,
    input logic              kill_e2_i,
    input logic              flush_i,
    input mln_pkg::lsu_req_t lsu_req_i,

    // DTLB request of E1 and the answer; E3 takes the port with its own
    input  logic               tlb_request_e3_i,
    output logic               e1_tlb_request_o,
    output mln_pkg::xlen_t     e1_vaddr_o,
    output mln_pkg::access_e   e1_access_o,
    input  mln_pkg::dtlb_rsp_t dtlb_rsp_i,

    // E1 and E2 as E3 sees them
    output logic                 e1_valid_o,
    output logic                 e2_valid_o,
    output mln_lsu_pkg::lsu_op_t e2_o,
    output mln_pkg::xlen_t       e2_vaddr_o,
    output logic                 e2_misaligned_o,
    output mln_pkg::dtlb_rsp_t   e2_tlb_o,
    output logic                 e2_kill_o,

    // L1D array read
    output logic                      e2_req_o,
    output mln_lsu_pkg::word_access_t e2_access_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned SetWidth = $clog2(Cfg.l1d_sets);
  localparam int unsigned SetTopBit = LineOffsetWidth + SetWidth - 1;

  // E1 address
  logic     e1_valid_q;
  lsu_req_t e1_q;
  xlen_t    e1_vaddr;
  logic     e1_has_address;
  logic     e1_misaligned;
  logic     e1_translate;
  lsu_op_t  e1_op;
  logic     e1_kill;
  logic     e2_kill;

  assign e1_vaddr = e1_q.base + {{(XLen - 32) {e1_q.offset[31]}}, e1_q.offset};
  assign e1_has_address = has_address(e1_q.op) && !e1_q.base_na;
  assign e1_misaligned = e1_has_address && is_misaligned(e1_q.size, e1_vaddr[2:0]);
  assign e1_translate = e1_has_address && !e1_misaligned;

  assign e1_op = '{
          op: e1_q.op,
          amo_op: e1_q.amo_op,
          size: e1_q.size,
          mem_unsigned: e1_q.mem_unsigned,
          store_data: e1_q.store_data,
          epoch: e1_q.epoch,
          behind: e1_q.behind,
          scout: e1_q.scout,
          base_na: e1_q.base_na,
          data_na: e1_q.data_na,
          sq_index: e1_q.sq_index,
          sq_age: e1_q.sq_age
      };

  // Every fail comes with the flush, so a fail needs no kill of its own
  assign e1_kill = flush_i || kill_e1_i;
  assign e2_kill = flush_i || kill_e2_i;

  // Every AMO, LR and SC is performed alone and in order, which covers aq and rl.
  // Speculation is read from the mode in E3 rather than from the request.
  logic unused_request;

  assign unused_request = ^{e1_q.valid, e1_q.aq, e1_q.rl, e1_q.rs1_zero, e1_q.rs2_zero, e1_q.seq,
                            e1_q.speculative};

  assign e1_tlb_request_o = e1_valid_q && e1_translate && advance_i && !e1_kill;
  assign e1_vaddr_o = e1_vaddr;
  assign e1_access_o = access_of(e1_q.op);
  assign e1_valid_o = e1_valid_q;

  // E2 translation and array read
  logic      e2_valid_q;
  lsu_op_t   e2_q;
  xlen_t     e2_vaddr_q;
  logic      e2_misaligned_q;
  logic      e2_tlb_live_q;
  dtlb_rsp_t e2_tlb_saved_q;
  dtlb_rsp_t e2_tlb;

  // The DTLB answer belongs to E2 until E3 repeats a lookup
  assign e2_tlb = e2_tlb_live_q ? dtlb_rsp_i : e2_tlb_saved_q;
  assign e2_kill_o = e2_kill;

  // Stores read too, so that a miss starts its write-allocate fill from E3.
  // A stalled E2 does not ask, which would starve the drain below it.
  assign e2_req_o = e2_valid_q && ((e2_q.op == LsuLoad) || (e2_q.op == LsuStore)) &&
      !e2_q.base_na && !e2_misaligned_q && !stall_i;

  always_comb begin
    e2_access_o = '0;
    e2_access_o.read = 1'b1;
    e2_access_o.set = set_t'(e2_vaddr_q[SetTopBit:LineOffsetWidth]);
    e2_access_o.tag = e2_tlb.paddr[PaWidth-1:PageOffsetWidth];
    e2_access_o.word = e2_vaddr_q[LineOffsetWidth-1:WordOffsetWidth];
  end

  assign e2_valid_o = e2_valid_q;
  assign e2_o = e2_q;
  assign e2_vaddr_o = e2_vaddr_q;
  assign e2_misaligned_o = e2_misaligned_q;
  assign e2_tlb_o = e2_tlb;

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_q <= '0;
      e2_valid_q <= 1'b0;
      e2_q <= '0;
      e2_vaddr_q <= '0;
      e2_misaligned_q <= 1'b0;
      e2_tlb_live_q <= 1'b0;
      e2_tlb_saved_q <= '0;
    end else begin
      if (flush_i) begin
        e1_valid_q <= 1'b0;
      end else if (advance_i) begin
        e1_valid_q <= lsu_req_i.valid;
        e1_q <= lsu_req_i;
      end else if (kill_e1_i) begin
        e1_valid_q <= 1'b0;
      end

      e2_tlb_saved_q <= e2_tlb;
      if (tlb_request_e3_i) begin
        e2_tlb_live_q <= 1'b0;
      end
      if (flush_i) begin
        e2_valid_q <= 1'b0;
      end else if (advance_i) begin
        e2_valid_q <= e1_valid_q && !kill_e1_i;
        e2_q <= e1_op;
        e2_vaddr_q <= e1_vaddr;
        e2_misaligned_q <= e1_misaligned;
        e2_tlb_live_q <= e1_tlb_request_o;
      end else if (kill_e2_i) begin
        e2_valid_q <= 1'b0;
      end
    end
  end

  // Assertions
  `MLN_ASSERT(request_only_when_moving, lsu_req_i.valid |-> advance_i, clk_i, rst_ni)
  `MLN_ASSERT(e2_request_has_address, e2_req_o |-> has_address(e2_q.op), clk_i, rst_ni)
  `MLN_ASSERT(no_request_in_shadow, flush_i |-> !(e1_tlb_request_o || lsu_req_i.valid), clk_i,
              rst_ni)
  `MLN_ASSERT(no_request_when_killed, (kill_e1_i || kill_e2_i) |-> !lsu_req_i.valid, clk_i, rst_ni)

endmodule
