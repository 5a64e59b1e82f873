// Page-table accesses of the walker through the L1D

`include "mln_assert.svh"

// The walker reads one PTE at a time by physical address, or swaps one in
// for an A/D update. A swap waits for the store queue to drain, so older
// stores to the PTE land first, and holds the arrays from its read to its
// write. Misses go through the MSHRs like any other access.
module mln_lsu_ptw #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Walker port
    input  logic              ptw_req_valid_i,
    output logic              ptw_req_ready_o,
    input  mln_pkg::ptw_req_t ptw_req_i,
    output logic              ptw_rsp_valid_o,
    output mln_pkg::ptw_rsp_t ptw_rsp_o,

    // Store queue
    input  logic sq_empty_i,
    output logic sq_wanted_o,

    // L1D arrays
    output logic                      req_o,
    output logic                      lock_o,
    output mln_lsu_pkg::word_access_t access_o,
    input  logic                      grant_i,
    input  mln_lsu_pkg::lookup_t      lookup_i,
    output mln_pkg::line_addr_t       lookup_line_o,

    // MSHRs
    output mln_lsu_pkg::mshr_alloc_t mshr_alloc_o,
    input  logic                     mshr_free_i,
    input  mln_pkg::mshr_index_t     mshr_alloc_index_i,
    input  logic                     mshr_match_i,
    input  mln_pkg::mshr_index_t     mshr_match_index_i,
    input  mln_lsu_pkg::mshr_done_t  mshr_done_i,

    // Status
    output mln_lsu_pkg::line_guard_t guard_o,
    output logic                     irrevocable_o,
    output mln_pkg::trace_drain_t    drain_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned SetWidth = $clog2(Cfg.l1d_sets);
  localparam int unsigned SetTopBit = LineOffsetWidth + SetWidth - 1;

  logic        alive_q;
  ptw_state_e  state_q;
  ptw_state_e  state_d;
  ptw_req_t    req_q;
  mshr_index_t mshr_q;
  mshr_index_t mshr_d;
  logic        guard_q;
  logic        guard_set;
  logic        guard_clear;
  way_t        way_q;
  word_t       old_q;
  logic        capture;
  ptw_rsp_t    rsp_q;
  ptw_rsp_t    rsp_d;
  logic        rsp_load;

  line_addr_t  line;
  logic        lookup_mine;

  assign line = req_q.addr[PaWidth-1:LineOffsetWidth];
  assign lookup_mine = lookup_i.valid && (lookup_i.client == ClientPtw);
  assign lookup_line_o = line;
  assign ptw_req_ready_o = alive_q && (state_q == PtwIdle);
  assign sq_wanted_o = (state_q == PtwCheck) && req_q.compare_swap && !sq_empty_i;

  always_comb begin
    state_d = state_q;
    mshr_d = mshr_q;
    guard_set = 1'b0;
    guard_clear = 1'b0;
    capture = 1'b0;
    rsp_load = 1'b0;
    rsp_d = '0;
    req_o = 1'b0;
    lock_o = 1'b0;
    drain_o = '0;
    mshr_alloc_o = '0;
    mshr_alloc_o.line = line;
    mshr_alloc_o.set = set_t'(req_q.addr[SetTopBit:LineOffsetWidth]);
    access_o = '0;
    access_o.set = set_t'(req_q.addr[SetTopBit:LineOffsetWidth]);
    access_o.tag = req_q.addr[PaWidth-1:PageOffsetWidth];
    access_o.word = req_q.addr[LineOffsetWidth-1:WordOffsetWidth];
    access_o.way = way_q;
    access_o.wdata = req_q.swap_data;

    unique case (state_q)
      PtwIdle: begin
        if (ptw_req_valid_i && ptw_req_ready_o) begin
          state_d = PtwCheck;
        end
      end

      PtwCheck: begin
        if (pma_is_io(req_q.addr)) begin
          rsp_load = 1'b1;
          rsp_d.access_fault = 1'b1;
          state_d = PtwRespond;
        end else if (!req_q.compare_swap || sq_empty_i) begin
          req_o = 1'b1;
          lock_o = req_q.compare_swap;
          access_o.read = 1'b1;
          if (grant_i) begin
            state_d = PtwLookup;
          end
        end
      end

      // An update keeps the arrays locked through its lookup whether it hits
      // or not, so the grant does not wait for the tag and word compares. A
      // miss or a changed entry leaves the arrays idle for one cycle.
      PtwLookup: begin
        guard_clear = 1'b1;
        req_o = req_q.compare_swap;
        lock_o = req_q.compare_swap;
        if (lookup_i.hit) begin
          if (req_q.compare_swap && (lookup_i.word == req_q.expected)) begin
            capture = 1'b1;
            state_d = PtwWrite;
          end else begin
            rsp_load = 1'b1;
            rsp_d.data = lookup_i.word;
            state_d = PtwRespond;
          end
        end else if (mshr_match_i) begin
          if (mshr_done_i.valid && (mshr_done_i.index == mshr_match_index_i)) begin
            state_d = PtwCheck;
          end else begin
            mshr_d  = mshr_match_index_i;
            state_d = PtwWaitMshr;
          end
        end else if (mshr_free_i) begin
          mshr_alloc_o.valid = 1'b1;
          mshr_d = mshr_alloc_index_i;
          state_d = PtwWaitMshr;
        end else begin
          state_d = PtwWaitFree;
        end
      end

      PtwWrite: begin
        req_o = 1'b1;
        access_o.write = 1'b1;
        rsp_load = 1'b1;
        rsp_d.data = old_q;
        drain_o.valid = 1'b1;
        drain_o.paddr = {req_q.addr[PaWidth-1:WordOffsetWidth], 3'b000};
        drain_o.byte_mask = '1;
        drain_o.data = req_q.swap_data;
        state_d = PtwRespond;
      end

      PtwWaitMshr: begin
        if (mshr_done_i.valid && (mshr_done_i.index == mshr_q)) begin
          if (mshr_done_i.error) begin
            rsp_load = 1'b1;
            rsp_d.access_fault = 1'b1;
            state_d = PtwRespond;
          end else begin
            guard_set = 1'b1;
            state_d   = PtwCheck;
          end
        end
      end

      PtwWaitFree: begin
        if (mshr_done_i.valid) begin
          state_d = PtwCheck;
        end
      end

      default: begin
        state_d = PtwIdle;
      end
    endcase
  end

  assign ptw_rsp_valid_o = state_q == PtwRespond;
  assign ptw_rsp_o = rsp_q;
  assign guard_o.valid = guard_q;
  assign guard_o.line = line;
  // A swap is irrevocable from the cycle after we take it until its answer.
  // Before that W reads the walker's compare_swap itself.
  assign irrevocable_o = req_q.compare_swap && (state_q != PtwIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      state_q <= PtwIdle;
      req_q   <= '0;
      mshr_q  <= '0;
      guard_q <= 1'b0;
      way_q   <= '0;
      old_q   <= '0;
      rsp_q   <= '0;
    end else begin
      alive_q <= 1'b1;
      state_q <= state_d;
      mshr_q  <= mshr_d;
      if (ptw_req_valid_i && ptw_req_ready_o) begin
        req_q <= ptw_req_i;
      end
      if (guard_set) begin
        guard_q <= 1'b1;
      end else if (guard_clear || (state_d == PtwRespond)) begin
        guard_q <= 1'b0;
      end
      if (capture) begin
        way_q <= lookup_i.way;
        old_q <= lookup_i.word;
      end
      if (rsp_load) begin
        rsp_q <= rsp_d;
      end
    end
  end

  // Assertions
  `MLN_ASSERT(pte_aligned, (state_q != PtwIdle) |-> (req_q.addr[WordOffsetWidth-1:0] == '0), clk_i,
              rst_ni)
  `MLN_ASSERT(lookup_follows_read, (state_q == PtwLookup) |-> lookup_mine, clk_i, rst_ni)
  `MLN_ASSERT(swap_write_granted, (state_q == PtwWrite) |-> grant_i, clk_i, rst_ni)
  `MLN_ASSERT(response_one_cycle, ptw_rsp_valid_o |=> !ptw_rsp_valid_o, clk_i, rst_ni)

  // A swap taken stays irrevocable until its answer
  `MLN_ASSERT(swap_irrevocable_from_take,
              ptw_req_valid_i && ptw_req_ready_o && ptw_req_i.compare_swap |=> irrevocable_o,
              clk_i, rst_ni)
  `MLN_ASSERT(swap_irrevocable_until_answer, irrevocable_o && !ptw_rsp_valid_o |=> irrevocable_o,
              clk_i, rst_ni)

endmodule
