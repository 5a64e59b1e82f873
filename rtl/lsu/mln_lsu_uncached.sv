// Uncached access engine

`include "mln_assert.svh"

// One I/O access at a time: the request is held until the bus interface takes
// it, and the response is registered and handed to E3 in the next cycle. An
// access already offered runs to its response even if a flush has dropped the
// op, so the bus never sees a request without a taker.
module mln_lsu_uncached (
    input logic clk_i,
    input logic rst_ni,

    // E3
    input  logic                   start_i,
    input  mln_pkg::uncached_req_t start_req_i,
    input  logic                   flush_i,
    output logic                   idle_o,
    output logic                   done_o,
    output mln_pkg::uncached_rsp_t rsp_o,

    // Bus interface
    output logic                   req_valid_o,
    input  logic                   req_ready_i,
    output mln_pkg::uncached_req_t req_o,
    input  logic                   rsp_valid_i,
    input  mln_pkg::uncached_rsp_t rsp_i
);

  import mln_lsu_pkg::*;

  uncached_state_e        state_q;
  logic                   owned_q;
  logic                   offered_q;
  mln_pkg::uncached_req_t req_q;
  mln_pkg::uncached_rsp_t rsp_q;

  // The response comes from flops, so the bus never reaches the pipeline's
  // outputs in the cycle it answers
  assign idle_o = state_q == UncachedIdle;
  assign done_o = (state_q == UncachedDone) && owned_q;
  assign rsp_o = rsp_q;
  // A flush decided in the cycle the access started arrives before the
  // request is offered, and takes the request back
  assign req_valid_o = (state_q == UncachedRequest) && !flush_i;
  assign req_o = req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= UncachedIdle;
      owned_q   <= 1'b0;
      offered_q <= 1'b0;
      req_q     <= '0;
      rsp_q     <= '0;
    end else begin
      unique case (state_q)
        UncachedIdle: begin
          if (start_i) begin
            state_q <= UncachedRequest;
            owned_q <= 1'b1;
            req_q   <= start_req_i;
          end
        end
        UncachedRequest: begin
          if (flush_i) begin
            state_q <= UncachedIdle;
          end else if (req_ready_i) begin
            state_q <= UncachedResponse;
          end
        end
        UncachedResponse: begin
          if (rsp_valid_i) begin
            state_q <= UncachedDone;
            rsp_q   <= rsp_i;
          end
        end
        default: begin
          state_q <= UncachedIdle;
          owned_q <= 1'b0;
        end
      endcase
      offered_q <= req_valid_o && !req_ready_i;
      if (flush_i) begin
        owned_q <= 1'b0;
      end
    end
  end

  `MLN_ASSERT(start_when_idle, start_i |-> idle_o, clk_i, rst_ni)
  `MLN_ASSERT(start_not_with_flush, !(start_i && flush_i), clk_i, rst_ni)
  `MLN_ASSERT(flush_before_offer, flush_i |-> !offered_q, clk_i, rst_ni)
  `MLN_ASSERT(response_expected, rsp_valid_i |-> (state_q == UncachedResponse), clk_i, rst_ni)
  `MLN_ASSERT(no_flush_at_response, (state_q == UncachedDone) && owned_q |-> !flush_i, clk_i,
              rst_ni)
  `MLN_ASSERT_HANDSHAKE(request, req_valid_o, req_ready_i, req_o, clk_i, rst_ni)

endmodule
