// E3 side of the store queue, and the speculative checks of a leaving op

`include "mln_assert.svh"

// A store leaving E3 takes the queue's tail entry, and a replayed store
// fills in the entry it booked. Loads search the queue from E3 for their own
// lookups and from E2 otherwise. A load that read the L1D sets its line's
// read bit, and a replayed store that resolves its address fails the epochs
// whose loads may have read past it.
module mln_lsu_e3_queue (
    // E3 op and what the pipeline decided about it
    input logic                      e3_live_i,
    input logic                      e3_move_i,
    input logic                      e3_leave_i,
    input logic                      e3_store_leave_i,
    input logic                      e3_update_leave_i,
    input mln_lsu_pkg::lsu_op_t      e3_i,
    input mln_pkg::paddr_t           e3_paddr_i,
    input mln_lsu_pkg::byte_mask_t   e3_mask_i,
    input mln_lsu_pkg::word_t        e3_store_lanes_i,
    input logic                      e3_virtual_bit_i,
    input mln_lsu_pkg::set_t         e3_set_i,
    input mln_pkg::line_addr_t       e3_line_i,
    input logic                      e3_search_i,
    input mln_lsu_pkg::sq_forward_t  e3_forward_i,
    input logic                      e3_speculative_i,
    input logic                      load_mark_i,
    input mln_lsu_pkg::way_t         lookup_way_i,
    input logic                      partial_fail_i,
    input mln_pkg::spec_ctl_t        spec_ctl_i,

    // E2 op
    input logic                 e2_valid_i,
    input mln_lsu_pkg::lsu_op_t e2_i,
    input mln_pkg::xlen_t       e2_vaddr_i,
    input mln_pkg::dtlb_rsp_t   e2_tlb_i,

    // Store queue
    output logic                          sq_write_o,
    output mln_pkg::sq_entry_t            sq_write_entry_o,
    output logic                          sq_write_virtual_bit_o,
    input  mln_pkg::sq_pointer_t          sq_tail_i,
    output logic                          sq_update_o,
    output mln_pkg::sq_index_t            sq_update_index_o,
    output mln_lsu_pkg::sq_update_t       sq_update_data_o,
    input  logic                          sq_update_addr_known_i,
    output mln_lsu_pkg::word_addr_t       sq_search_word_o,
    output mln_lsu_pkg::byte_mask_t       sq_search_mask_o,
    output mln_pkg::sq_pointer_t          sq_search_limit_o,
    output logic                          sq_bypass_valid_o,
    output mln_pkg::sq_index_t            sq_forward_index_o,

    // Marks, alias probe and fails
    output mln_lsu_pkg::mark_req_t  mark_o,
    output mln_lsu_pkg::mark_req_t  mark_candidate_o,
    output mln_lsu_pkg::set_t       alias_probe_set_o,
    output mln_pkg::epoch_mask_t    alias_probe_epochs_o,
    input  logic                    alias_probe_i,
    input  logic                    park_probe_valid_i,
    input  mln_pkg::line_addr_t     park_probe_line_i,
    output mln_pkg::spec_fail_req_t fail_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  logic spec_live;

  assign spec_live = spec_ctl_i.mode != ModeNonSpeculative;

  // Queue writes
  assign sq_write_o = e3_leave_i && e3_store_leave_i;

  always_comb begin
    sq_write_entry_o = '0;
    sq_write_entry_o.state = SqSpeculative;
    sq_write_entry_o.epoch = e3_i.epoch;
    sq_write_entry_o.addr_known = !e3_i.base_na;
    sq_write_entry_o.data_known = !e3_i.data_na;
    sq_write_entry_o.io = 1'b0;
    sq_write_entry_o.paddr = e3_paddr_i;
    sq_write_entry_o.byte_mask = e3_mask_i;
    sq_write_entry_o.data = e3_store_lanes_i;
  end

  assign sq_write_virtual_bit_o = e3_virtual_bit_i;

  // A replayed store fills in its own entry
  assign sq_update_o = e3_leave_i && e3_update_leave_i;
  assign sq_update_index_o = e3_i.sq_index;
  assign sq_update_data_o = '{
          paddr: e3_paddr_i,
          byte_mask: e3_mask_i,
          data: e3_store_lanes_i,
          virtual_bit: e3_virtual_bit_i
      };

  // E3 searches for its own lookups, E2 otherwise. A replayed load sees only
  // the entries older than its age mark, and never the store leaving E3.
  always_comb begin
    if (e3_search_i) begin
      sq_search_word_o  = e3_paddr_i[PaWidth-1:WordOffsetWidth];
      sq_search_mask_o  = e3_mask_i;
      sq_search_limit_o = e3_i.behind ? e3_i.sq_age : sq_tail_i;
    end else begin
      sq_search_word_o  = e2_tlb_i.paddr[PaWidth-1:WordOffsetWidth];
      sq_search_mask_o  = size_mask(e2_i.size) << e2_vaddr_i[WordOffsetWidth-1:0];
      sq_search_limit_o = e2_i.behind ? e2_i.sq_age : sq_tail_i;
    end
  end

  // The bypass ignores the flush, which drops the E2 load that would use it
  assign sq_bypass_valid_o = e3_move_i && e3_store_leave_i && !e3_search_i && !e2_i.behind;
  assign sq_forward_index_o = e3_forward_i.index;

  // Read marks
  always_comb begin
    mark_o = '0;
    mark_o.valid = load_mark_i && e3_speculative_i && !e3_i.scout && spec_live;
    mark_o.set = e3_set_i;
    mark_o.way = lookup_way_i;
    // An ahead load marks the epoch it was issued in and the current one,
    // which differ when a checkpoint was taken while it was in flight
    mark_o.epochs[e3_i.epoch] = 1'b1;
    if (!e3_i.behind) begin
      mark_o.epochs[spec_ctl_i.current_epoch] = 1'b1;
    end
    mark_o.aliased = e3_forward_i.unknown_older && !e3_i.behind;
  end

  // Every ahead load that read the L1D, whatever the mode, in case a
  // checkpoint is taken while it is still between E3 and W
  always_comb begin
    mark_candidate_o = mark_o;
    mark_candidate_o.valid = load_mark_i && !e3_i.scout && !e3_i.behind;
  end

  // A replayed store that resolves its address checks the alias bits of its
  // epoch and the younger one, and every ahead-thread load that has searched
  // the queue but not yet set its bit (E2 and the parked load's lookup). The
  // check runs in every cycle the store waits in E3, not only when it leaves,
  // so the stall stays off the fail. A load that aliases while the store
  // waits has read stale data all the same.
  epoch_mask_t store_epochs;
  logic        e2_ahead_load_match;
  logic        alias_fail;

  always_comb begin
    store_epochs = '0;
    store_epochs[e3_i.epoch] = 1'b1;
    if (e3_i.epoch == spec_ctl_i.oldest_epoch) begin
      store_epochs = '1;
    end
  end

  assign alias_probe_set_o = e3_set_i;
  assign alias_probe_epochs_o = store_epochs;
  // The E2 load is compared by the line's offset within the page, which its
  // virtual address gives from a flop, so the DTLB's answer stays off the
  // fail. Like the bits, this can fail too often but never too rarely.
  assign e2_ahead_load_match = e2_valid_i && (e2_i.op == LsuLoad) && !e2_i.behind &&
      !e2_i.base_na && (e2_vaddr_i[PageOffsetWidth-1:LineOffsetWidth] ==
      e3_line_i[PageOffsetWidth-LineOffsetWidth-1:0]);
  assign alias_fail = e3_live_i && e3_update_leave_i && !sq_update_addr_known_i &&
      (alias_probe_i || e2_ahead_load_match ||
       (park_probe_valid_i && (park_probe_line_i == e3_line_i)));

  always_comb begin
    fail_o = '0;
    if (alias_fail) begin
      fail_o.valid = 1'b1;
      fail_o.cause = FailAlias;
      fail_o.epoch = e3_i.epoch;
    end else if (partial_fail_i) begin
      fail_o.valid = 1'b1;
      fail_o.cause = FailPartialOverlap;
      fail_o.epoch = spec_ctl_i.oldest_epoch;
    end
  end

  // The ops and answers come whole; each check reads a few fields
  logic unused_fields;

  assign unused_fields = ^{spec_ctl_i, e3_i, e3_forward_i, e2_i, e2_vaddr_i, e2_tlb_i};

endmodule
