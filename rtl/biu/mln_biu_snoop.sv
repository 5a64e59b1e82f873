// Snoop port control

`include "mln_assert.svh"

// Snoops are handled one at a time in arrival order. A snoop is sent to both
// L1 caches, which invalidate the line in both candidate sets and hand any
// dirty data to the write-back buffer before they report done. The acknowledge
// then waits until no write-back of the line is outstanding, so the L2 sees
// the data before it lets another agent use the line.
module mln_biu_snoop #(
    parameter int unsigned NumWriteback = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Port from the L2
    input  logic                snoop_valid_i,
    output logic                snoop_ready_o,
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_ack_o,

    // I-cache
    output logic                ic_snoop_valid_o,
    input  logic                ic_snoop_ready_i,
    output mln_pkg::line_addr_t ic_snoop_line_o,
    input  logic                ic_snoop_done_i,

    // L1D
    output logic                dc_snoop_valid_o,
    input  logic                dc_snoop_ready_i,
    output mln_pkg::line_addr_t dc_snoop_line_o,
    input  logic                dc_snoop_done_i,

    // Lines not yet written back
    input logic                [NumWriteback-1:0] wb_pending_i,
    input mln_pkg::line_addr_t [NumWriteback-1:0] wb_line_i
);

  import mln_pkg::*;

  typedef enum logic [1:0] {
    SnoopIdle,
    SnoopProbe,
    SnoopDrain,
    SnoopAck
  } snoop_state_e;

  snoop_state_e state_q;
  line_addr_t line_q;
  logic ic_sent_q;
  logic dc_sent_q;
  logic ic_done_q;
  logic dc_done_q;
  logic ready_q;

  logic ic_done;
  logic dc_done;
  logic line_in_writeback;

  assign ic_done = ic_done_q || ic_snoop_done_i;
  assign dc_done = dc_done_q || dc_snoop_done_i;

  always_comb begin
    line_in_writeback = 1'b0;
    for (int i = 0; i < NumWriteback; i++) begin
      line_in_writeback |= wb_pending_i[i] && (wb_line_i[i] == line_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SnoopIdle;
      line_q <= '0;
      ic_sent_q <= 1'b0;
      dc_sent_q <= 1'b0;
      ic_done_q <= 1'b0;
      dc_done_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      unique case (state_q)
        SnoopIdle: begin
          ready_q <= 1'b1;
          if (snoop_valid_i && ready_q) begin
            state_q <= SnoopProbe;
            line_q <= snoop_line_i;
            ic_sent_q <= 1'b0;
            dc_sent_q <= 1'b0;
            ic_done_q <= 1'b0;
            dc_done_q <= 1'b0;
          end
        end
        SnoopProbe: begin
          if (ic_snoop_valid_o && ic_snoop_ready_i) begin
            ic_sent_q <= 1'b1;
          end
          if (dc_snoop_valid_o && dc_snoop_ready_i) begin
            dc_sent_q <= 1'b1;
          end
          ic_done_q <= ic_done;
          dc_done_q <= dc_done;
          if (ic_done && dc_done) begin
            state_q <= SnoopDrain;
          end
        end
        SnoopDrain: begin
          if (!line_in_writeback) begin
            state_q <= SnoopAck;
          end
        end
        default: begin
          state_q <= SnoopIdle;
        end
      endcase
    end
  end

  assign snoop_ready_o = (state_q == SnoopIdle) && ready_q;
  assign snoop_ack_o = (state_q == SnoopAck);
  assign ic_snoop_valid_o = (state_q == SnoopProbe) && !ic_sent_q;
  assign dc_snoop_valid_o = (state_q == SnoopProbe) && !dc_sent_q;
  assign ic_snoop_line_o = line_q;
  assign dc_snoop_line_o = line_q;

  `MLN_ASSERT_HANDSHAKE(ic_snoop_stable, ic_snoop_valid_o, ic_snoop_ready_i, ic_snoop_line_o,
                        clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(dc_snoop_stable, dc_snoop_valid_o, dc_snoop_ready_i, dc_snoop_line_o,
                        clk_i, rst_ni)
  `MLN_ASSERT(
      ic_done_after_send,
      ic_snoop_done_i |-> (state_q == SnoopProbe) && (ic_sent_q || ic_snoop_ready_i) && !ic_done_q,
      clk_i, rst_ni)
  `MLN_ASSERT(
      dc_done_after_send,
      dc_snoop_done_i |-> (state_q == SnoopProbe) && (dc_sent_q || dc_snoop_ready_i) && !dc_done_q,
      clk_i, rst_ni)
  `MLN_ASSERT(ack_is_pulse, snoop_ack_o |=> !snoop_ack_o, clk_i, rst_ni)

endmodule
