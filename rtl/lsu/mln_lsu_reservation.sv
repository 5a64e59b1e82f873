// LR reservation and the hold of snoops to the reserved line

`include "mln_assert.svh"

// An LR reserves its line and holds snoops to it for up to
// ReservationHoldCycles counted cycles, so that a constrained LR/SC loop
// keeps the line until its SC. The reservation ends with the SC, a flush, or
// the line leaving the L1D.
module mln_lsu_reservation (
    input logic clk_i,
    input logic rst_ni,

    // E3
    input  logic                set_i,
    input  logic                clear_i,
    input  mln_pkg::line_addr_t line_i,
    input  logic                e3_leave_i,
    input  logic                e3_other_access_i,
    input  logic                flush_i,
    output logic                valid_o,

    // Cycles that count towards the hold
    input logic stalled_i,
    input logic idle_i,

    // Line leaving the L1D
    input logic                line_removed_i,
    input mln_pkg::line_addr_t line_removed_line_i,

    // Snoop hold
    output logic                hold_o,
    output mln_pkg::line_addr_t line_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  logic               valid_q;
  logic               open_q;
  line_addr_t         line_q;
  reservation_count_t count_q;

  // The hold runs down while an access waits on the memory system, and while
  // no memory op is in E1 to E3 at all. We cannot tell a fetch stall from the
  // other instructions of the loop, so both count; a constrained loop has at
  // most 16 of those, far below the hold. Cycles in which memory ops move do
  // not count, unless a load or store other than the SC has followed the LR:
  // the sequence is not a constrained loop then, and may never reach an SC at
  // all (a spin on the lock word).
  logic counting;

  assign counting = stalled_i || idle_i || open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      open_q  <= 1'b0;
      line_q  <= '0;
      count_q <= '0;
    end else begin
      if ((count_q != '0) && counting) begin
        count_q <= count_q - 1'b1;
      end
      if (valid_q && e3_leave_i && e3_other_access_i) begin
        open_q <= 1'b1;
      end
      if (set_i) begin
        valid_q <= 1'b1;
        open_q  <= 1'b0;
        line_q  <= line_i;
        count_q <= ReservationCountWidth'(ReservationHoldCycles);
      end
      if (clear_i || flush_i || (line_removed_i && (line_removed_line_i == line_q))) begin
        valid_q <= 1'b0;
        open_q  <= 1'b0;
        count_q <= '0;
      end
    end
  end

  assign valid_o = valid_q;
  assign hold_o = valid_q && (count_q != '0);
  assign line_o = line_q;

  // Assertions
  `MLN_ASSERT(set_or_clear, !(set_i && clear_i), clk_i, rst_ni)
  `MLN_ASSERT(hold_only_when_reserved, hold_o |-> valid_q, clk_i, rst_ni)

endmodule
