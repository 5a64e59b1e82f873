// E3 decode: addresses, speculation and the route of the op

`include "mln_assert.svh"

// Everything here comes from the E3 registers and the mode, never from this
// cycle's lookup, so the stall it gives is ready early. The route names what
// the op needs after translation. An I/O access or an A/D update of an
// uncommitted op is not performed; it is poisoned instead.
module mln_lsu_e3_route #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // E3 registers
    input logic                   e3_valid_i,
    input mln_lsu_pkg::lsu_op_t   e3_i,
    input mln_pkg::xlen_t         e3_vaddr_i,
    input logic                   e3_misaligned_i,
    input logic                   e3_trigger_i,
    input logic                   e3_trigger_debug_i,
    input mln_pkg::dtlb_rsp_t     e3_tlb_i,
    input logic                   e3_pmp_allow_i,
    input mln_lsu_pkg::e3_state_e e3_state_i,
    input logic                   spec_live_i,
    input logic                   sq_full_i,

    // Addresses
    output mln_pkg::paddr_t           paddr_o,
    output mln_pkg::line_addr_t       line_o,
    output mln_lsu_pkg::set_t         set_o,
    output mln_lsu_pkg::word_offset_t offset_o,
    output mln_lsu_pkg::byte_mask_t   mask_o,
    output mln_lsu_pkg::word_t        store_lanes_o,

    // Kind of op
    output logic                   speculative_o,
    output logic                   uncommitted_o,
    output logic                   new_entry_o,
    output logic                   store_blocked_o,
    output logic                   needs_order_o,
    output mln_lsu_pkg::e3_route_e route_o,
    output logic                   poison_o,
    output mln_pkg::exc_cause_e    route_cause_o,
    output mln_pkg::exc_cause_e    cause_access_o,

    // The op leaves this cycle unless the pipeline holds it
    output logic free_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned SetWidth = $clog2(Cfg.l1d_sets);
  localparam int unsigned SetTopBit = LineOffsetWidth + SetWidth - 1;

  // The set index takes bit 12 from the virtual address in the large build
  function automatic set_t set_of(logic [SetTopBit:LineOffsetWidth] index);
    return set_t'(index);
  endfunction

  // Addresses
  assign paddr_o = e3_tlb_i.paddr;
  assign line_o = paddr_o[PaWidth-1:LineOffsetWidth];
  assign set_o = set_of(e3_vaddr_i[SetTopBit:LineOffsetWidth]);
  assign offset_o = e3_vaddr_i[WordOffsetWidth-1:0];
  assign mask_o = size_mask(e3_i.size) << offset_o;
  assign store_lanes_o = e3_i.store_data << {offset_o, 3'b000};

  // Ops of an uncommitted epoch are never performed outside the L1D and SQ.
  // Whether an ahead op is speculative is read from the mode now, not from
  // its issue: an op issued just before a missing load took the checkpoint
  // belongs to the new epoch, and one still in flight at thread sync is
  // already committed.
  assign speculative_o = e3_i.behind || (spec_live_i && !e3_i.scout);
  assign uncommitted_o = speculative_o || e3_i.scout;

  // A store takes a new entry unless it is scout or a replay of its own entry.
  // One that finds the queue full waits, unless it is speculative and turns
  // the thread into a scout, which E3 decides a cycle later from the mode.
  assign new_entry_o = (e3_i.op == LsuStore) && !e3_i.scout && !e3_i.behind;
  assign store_blocked_o = new_entry_o && sq_full_i;

  // Serializing ops wait until they are oldest and every older store is in the L1D
  logic is_read;
  logic is_fence;
  logic io;

  assign is_read = (e3_i.op == LsuLoad) || (e3_i.op == LsuLr);
  assign is_fence = (e3_i.op == LsuFence) || (e3_i.op == LsuFenceI) || (e3_i.op == LsuSfenceVma);
  assign io = pma_is_io(paddr_o);
  assign needs_order_o = (e3_i.op == LsuLr) || (e3_i.op == LsuSc) || (e3_i.op == LsuAmo) ||
      is_fence;

  // Route, from registers only; the mode decides just the poison
  exc_cause_e cause_misaligned;
  exc_cause_e cause_page;

  assign cause_misaligned = is_read ? ExcLoadMisaligned : ExcStoreMisaligned;
  assign cause_page = is_read ? ExcLoadPageFault : ExcStorePageFault;
  assign cause_access_o = is_read ? ExcLoadAccessFault : ExcStoreAccessFault;

  always_comb begin
    route_cause_o = cause_access_o;
    if (e3_i.base_na) begin
      route_o = RouteUnknown;
    end else if (e3_trigger_i) begin
      route_o = RouteFault;
      route_cause_o = e3_trigger_debug_i ? ExcTriggerDebug : ExcBreakpoint;
    end else if (e3_misaligned_i) begin
      route_o = RouteFault;
      route_cause_o = cause_misaligned;
    end else if (is_fence) begin
      route_o = RouteFence;
    end else if (e3_tlb_i.page_fault) begin
      route_o = RouteFault;
      route_cause_o = cause_page;
    end else if (e3_tlb_i.access_fault) begin
      route_o = RouteFault;
    end else if (!e3_tlb_i.hit) begin
      route_o = RouteTlbMiss;
    end else if (e3_tlb_i.ad_needed) begin
      route_o = RouteUpdate;
    end else if (!e3_pmp_allow_i) begin
      route_o = RouteFault;
    end else if (io && (e3_i.op != LsuLoad) && (e3_i.op != LsuStore)) begin
      route_o = RouteFault;
    end else if (io) begin
      route_o = RouteIo;
    end else begin
      route_o = RouteCache;
    end
  end

  assign poison_o = ((route_o == RouteUpdate) || (route_o == RouteIo)) && uncommitted_o;

  // Free: finished this cycle or earlier. A load in the cache needs its
  // lookup, everything else that is not free stalls the pipeline. The mode
  // never decides the stall: a poisoned op, like a speculative store that
  // finds the queue full, stalls for the cycle in which E3 records it.
  logic deciding;
  logic store_free;

  assign deciding   = (e3_state_i == E3Check) || (e3_state_i == E3Lookup);
  assign store_free = (e3_i.op == LsuStore) && !store_blocked_o;

  always_comb begin
    free_o = 1'b0;
    if ((e3_state_i == E3Done) || (e3_state_i == E3Write)) begin
      free_o = 1'b1;
    end else if (deciding) begin
      unique case (route_o)
        RouteFault: free_o = 1'b1;
        RouteUnknown: free_o = (e3_i.op == LsuStore) ? store_free : 1'b1;
        RouteCache: begin
          if (e3_i.op == LsuStore) begin
            free_o = store_free;
          end else begin
            free_o = (e3_state_i == E3Lookup) && (e3_i.op == LsuLoad);
          end
        end
        default: free_o = 1'b0;
      endcase
    end
  end

  // The op and the answer come whole; the route reads a few fields
  logic unused_fields;

  assign unused_fields = ^{e3_i, e3_tlb_i, e3_vaddr_i};

  // Assertions
  `MLN_ASSERT(serializing_never_speculative, (e3_valid_i && needs_order_o) |-> !uncommitted_o,
              clk_i, rst_ni)

endmodule
