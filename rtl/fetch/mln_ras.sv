// Return address stack

`include "mln_assert.svh"

// Sixteen entries in flops with a wrapping top pointer. F2 pushes on a
// predicted call and pops on a predicted return. A resolved copy of the
// pointer follows every branch update, so that a redirect without a
// prediction record (trap, return, refetch) still lands on a sane top.
module mln_ras (
    input logic clk_i,
    input logic rst_ni,

    // Speculative use in F2
    input  logic                        push_i,
    input  logic                        pop_i,
    input  mln_pkg::pc_t                push_addr_i,
    output mln_pkg::pc_t                top_addr_o,
    output mln_fetch_pkg::ras_pointer_t pointer_o,

    // Resolution of a control-flow instruction
    input logic                        resolve_i,
    input mln_fetch_pkg::ras_pointer_t resolve_pointer_i,
    input logic                        resolve_push_i,
    input logic                        resolve_pop_i,
    input mln_pkg::pc_t                resolve_push_addr_i,

    // Restart after a mispredict takes the resolved state, a repairing
    // redirect its own pointer, any other redirect the resolved pointer
    input logic                        mispredict_i,
    input logic                        redirect_i,
    input logic                        repair_i,
    input mln_fetch_pkg::ras_pointer_t repair_pointer_i
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  code_addr_t   [RasEntries-1:0] entry_q;
  ras_pointer_t                  pointer_q;
  ras_pointer_t                  resolved_pointer_q;

  // Pointer after the resolved instruction's own push or pop
  ras_pointer_t                  resolved_pointer;

  always_comb begin
    resolved_pointer = resolve_pointer_i;
    if (resolve_push_i) begin
      resolved_pointer = resolve_pointer_i + 1'b1;
    end else if (resolve_pop_i) begin
      resolved_pointer = resolve_pointer_i - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q          <= '0;
      resolved_pointer_q <= '0;
    end else begin
      if (repair_i) begin
        resolved_pointer_q <= repair_pointer_i;
      end else if (resolve_i) begin
        resolved_pointer_q <= resolved_pointer;
      end

      if (repair_i) begin
        pointer_q <= repair_pointer_i;
      end else if (mispredict_i) begin
        pointer_q <= resolved_pointer;
      end else if (redirect_i) begin
        pointer_q <= resolve_i ? resolved_pointer : resolved_pointer_q;
      end else if (push_i) begin
        pointer_q <= pointer_q + 1'b1;
      end else if (pop_i) begin
        pointer_q <= pointer_q - 1'b1;
      end
    end
  end

  // Reset so that a return predicted before any call reads a known address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (mispredict_i && resolve_push_i && !repair_i) begin
      entry_q[resolved_pointer] <= code_addr_pack(resolve_push_addr_i[XLen-1:1]);
    end else if (!redirect_i && !mispredict_i && push_i) begin
      entry_q[pointer_q+1'b1] <= code_addr_pack(push_addr_i[XLen-1:1]);
    end
  end

  assign top_addr_o = code_addr_unpack(entry_q[pointer_q]);
  assign pointer_o  = pointer_q;

  // Return addresses are even
  logic unused_address_bits;

  assign unused_address_bits = push_addr_i[0] ^ resolve_push_addr_i[0];

  // Invariants
  `MLN_ASSERT(push_or_pop, !(push_i && pop_i), clk_i, rst_ni)
  `MLN_ASSERT(resolve_push_or_pop, !(resolve_push_i && resolve_pop_i), clk_i, rst_ni)
  `MLN_ASSERT(mispredict_resolves, mispredict_i |-> resolve_i, clk_i, rst_ni)
  `MLN_ASSERT(repair_redirects, repair_i |-> redirect_i, clk_i, rst_ni)

endmodule
