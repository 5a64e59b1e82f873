// L1D line sequencer: fill allocation, synonym probes and snoops

`include "mln_assert.svh"

// Every operation that moves whole lines runs here, one at a time, holding the
// arrays locked from its tag read to its last write. A fill reads the tag row,
// picks a victim, reads the victim out if it is dirty, writes the four banks
// twice and rewrites the row with only the victim's tag replaced. A probe
// looks for one line in one set and evicts it. A snoop probes both candidate
// sets and acknowledges once any dirty data has left through write-back.
// Victim choice passes over lines that an epoch has read speculatively. When
// every way of the set is marked, a prefetch fill is dropped and a demand
// fill evicts one anyway; that, and any snoop or probe that takes a marked
// line away, fails the oldest epoch that read it.
module mln_lsu_seq #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge,
    parameter int unsigned NumGuards = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Array port
    output logic                       high_req_o,
    output logic                       low_req_o,
    output logic                       lock_o,
    output mln_lsu_pkg::array_cmd_t    cmd_o,
    output mln_lsu_pkg::state_update_t update_o,
    input  logic                       grant_i,
    output mln_lsu_pkg::set_t          set_o,
    input  mln_lsu_pkg::tag_row_t      tag_row_i,
    input  mln_lsu_pkg::data_rows_t    data_rows_i,
    input  mln_lsu_pkg::way_mask_t     valid_i,
    input  mln_lsu_pkg::way_mask_t     dirty_i,
    input  mln_lsu_pkg::plru_t         plru_i,

    // MSHRs
    input  logic                    probe_valid_i,
    input  mln_pkg::mshr_index_t    probe_index_i,
    input  mln_pkg::line_addr_t     probe_line_i,
    input  mln_lsu_pkg::set_t       probe_set_i,
    output logic                    probe_done_o,
    output mln_pkg::mshr_index_t    probe_done_index_o,
    input  logic                    full_valid_i,
    input  mln_pkg::mshr_index_t    full_index_i,
    input  mln_pkg::line_addr_t     full_line_i,
    input  mln_lsu_pkg::set_t       full_set_i,
    input  logic                    full_prefetch_i,
    output logic                    alloc_done_o,
    output mln_pkg::mshr_index_t    alloc_done_index_o,
    output logic                    buffer_read_o,
    output mln_pkg::mshr_index_t    buffer_index_o,
    output logic                    buffer_half_o,
    input  mln_lsu_pkg::half_line_t buffer_data_i,
    output mln_pkg::line_addr_t     snoop_query_line_o,
    input  logic                    snoop_no_data_i,
    input  logic                    snoop_busy_i,

    // Speculative marks of the set in hand
    input  mln_lsu_pkg::set_marks_t marks_i,
    input  mln_pkg::epoch_t         oldest_epoch_i,
    output mln_pkg::spec_fail_req_t fail_o,

    // Lines that must stay
    input  mln_lsu_pkg::line_guard_t [NumGuards-1:0] guards_i,
    input  logic                           reservation_hold_i,
    input  mln_pkg::line_addr_t            reservation_line_i,
    output logic                           line_removed_o,
    output mln_pkg::line_addr_t            line_removed_line_o,

    // Write-back
    output logic                    writeback_valid_o,
    input  logic                    writeback_ready_i,
    output mln_pkg::writeback_req_t writeback_o,
    output logic                    evict_valid_o,
    output mln_pkg::line_addr_t     evict_line_o,

    // Snoop port
    input  logic                snoop_valid_i,
    output logic                snoop_ready_o,
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_done_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned SetWidth = $clog2(Cfg.l1d_sets);
  localparam bit HasSynonyms = SetWidth > PhysicalSetWidth;

  // A line address splits into the tag and the physical part of the set
  function automatic set_t physical_set(logic [PhysicalSetWidth-1:0] index);
    return set_t'(index);
  endfunction

  function automatic set_t other_set(set_t set);
    set_t result;
    result = set;
    result[PhysicalSetWidth] = !set[PhysicalSetWidth];
    return result;
  endfunction

  logic                         alive_q;
  logic                         prefetch_q;
  seq_kind_e                    kind_q;
  seq_step_e                    step_q;
  set_t                         set_q;
  line_addr_t                   line_q;
  mshr_index_t                  mshr_q;
  way_t                         way_q;
  logic                         dirty_q;
  tag_row_t                     tag_row_q;
  logic                         second_set_q;
  logic                         evict_valid_q;
  line_addr_t                   evict_line_q;
  logic         [LineWidth-1:0] evict_data_q;
  snoop_state_e                 snoop_state_q;
  line_addr_t                   snoop_line_q;

  // Lines held by a waiting access or by LR
  function automatic logic line_blocked(line_addr_t line, line_guard_t [NumGuards-1:0] guards,
                                        logic hold, line_addr_t reserved);
    logic result;
    result = hold && (reserved == line);
    for (int g = 0; g < NumGuards; g++) begin
      result = result || (guards[g].valid && (guards[g].line == line));
    end
    return result;
  endfunction

  // Candidates to start
  logic idle;
  logic fill_ready;
  logic snoop_ready_to_run;
  logic probe_ready;
  logic start;
  seq_kind_e start_kind;

  assign idle = step_q == StepIdle;
  assign fill_ready = full_valid_i && !evict_valid_q;
  assign snoop_ready_to_run = (snoop_state_q == SnoopCheck) && !snoop_no_data_i && !snoop_busy_i &&
      !line_blocked(
      snoop_line_q, guards_i, reservation_hold_i, reservation_line_i
  ) && !evict_valid_q;
  assign probe_ready = HasSynonyms && probe_valid_i && !evict_valid_q && !line_blocked(
      probe_line_i, guards_i, reservation_hold_i, reservation_line_i
  );

  assign high_req_o = idle ? fill_ready : 1'b1;
  assign low_req_o = idle && (snoop_ready_to_run || probe_ready);
  assign start = idle && grant_i;

  always_comb begin
    if (fill_ready) begin
      start_kind = SeqFill;
    end else if (snoop_ready_to_run) begin
      start_kind = SeqSnoop;
    end else begin
      start_kind = SeqProbe;
    end
  end

  assign set_o = set_q;

  // Decision on the tag row read in the previous cycle
  way_mask_t hits;
  way_mask_t blocked_ways;
  way_mask_t marked_ways;
  way_mask_t unmarked_candidates;
  way_mask_t candidates;
  way_mask_t invalid_candidates;
  way_t      hit_way;
  way_t      victim;
  logic      victim_found;
  logic      prefetch_drop;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      hits[w] = valid_i[w] && (tag_row_i[w] == line_q[LineAddrWidth-1:PhysicalSetWidth]);
      blocked_ways[w] = valid_i[w] && line_blocked(
        {tag_row_i[w], set_q[PhysicalSetWidth-1:0]},
        guards_i,
        reservation_hold_i,
        reservation_line_i
      );
      marked_ways[w] = valid_i[w] && (marks_i[w].read != '0);
    end
    unmarked_candidates = ~blocked_ways & ~marked_ways;
    candidates = (|unmarked_candidates) ? unmarked_candidates : ~blocked_ways;
    invalid_candidates = candidates & ~valid_i;
    hit_way = way_encode(hits);
    prefetch_drop = prefetch_q && !(|unmarked_candidates);
    victim_found = |candidates;
    if (|invalid_candidates) begin
      victim = way_encode(invalid_candidates);
    end else if (candidates[plru_victim(plru_i)]) begin
      victim = plru_victim(plru_i);
    end else begin
      victim = way_encode(candidates);
    end
  end

  // Oldest epoch that read a line
  function automatic epoch_t oldest_reader(epoch_mask_t read, epoch_t oldest);
    return read[oldest] ? oldest : epoch_t'(!oldest);
  endfunction

  // Sequence control
  seq_kind_e   kind_d;
  seq_step_e   step_d;
  set_t        set_d;
  line_addr_t  line_d;
  mshr_index_t mshr_d;
  way_t        way_d;
  logic        dirty_d;
  logic        second_set_d;
  logic        capture_low;
  logic        capture_high;
  logic        finish_snoop;
  logic        abort_snoop;
  spec_fail_req_t fail_d;

  always_comb begin
    kind_d = kind_q;
    step_d = step_q;
    set_d = set_q;
    line_d = line_q;
    mshr_d = mshr_q;
    way_d = way_q;
    dirty_d = dirty_q;
    second_set_d = second_set_q;
    cmd_o = '0;
    update_o = '0;
    probe_done_o = 1'b0;
    alloc_done_o = 1'b0;
    buffer_read_o = 1'b0;
    buffer_half_o = 1'b0;
    capture_low = 1'b0;
    capture_high = 1'b0;
    finish_snoop = 1'b0;
    abort_snoop = 1'b0;
    line_removed_o = 1'b0;
    line_removed_line_o = '0;
    fail_d = '0;
    fail_d.cause = (kind_q == SeqSnoop) ? FailSnoop : FailEviction;
    fail_d.epoch = oldest_reader(marks_i[hit_way].read, oldest_epoch_i);

    unique case (step_q)
      StepIdle: begin
        if (start) begin
          kind_d = start_kind;
          step_d = StepDecide;
          second_set_d = 1'b0;
          unique case (start_kind)
            SeqFill: begin
              set_d  = full_set_i;
              line_d = full_line_i;
              mshr_d = full_index_i;
            end
            SeqSnoop: begin
              set_d  = physical_set(snoop_line_q[PhysicalSetWidth-1:0]);
              line_d = snoop_line_q;
            end
            default: begin
              set_d  = other_set(probe_set_i);
              line_d = probe_line_i;
              mshr_d = probe_index_i;
            end
          endcase
          cmd_o.tag_req = 1'b1;
          cmd_o.set = set_d;
        end
      end

      StepDecide: begin
        if (kind_q == SeqFill) begin
          if (prefetch_drop) begin
            alloc_done_o = 1'b1;
            step_d = StepIdle;
          end else if (!victim_found) begin
            step_d = StepIdle;
          end else begin
            if (marked_ways[victim]) begin
              fail_d.valid = 1'b1;
              fail_d.cause = FailEviction;
              fail_d.epoch = oldest_reader(marks_i[victim].read, oldest_epoch_i);
            end
            way_d = victim;
            dirty_d = valid_i[victim] && dirty_i[victim];
            line_removed_o = valid_i[victim];
            line_removed_line_o = {tag_row_i[victim], set_q[PhysicalSetWidth-1:0]};
            step_d = StepRead;
            if (dirty_d) begin
              cmd_o.set = set_q;
              cmd_o.data_half = 1'b0;
              cmd_o.data_req[victim] = '1;
            end
          end
        end else if (|hits) begin
          line_removed_o = 1'b1;
          line_removed_line_o = line_q;
          way_d = hit_way;
          dirty_d = dirty_i[hit_way];
          // An LR can reserve the line in the cycle we start, so we back off
          // and try again once the reservation lets go.
          if (blocked_ways[hit_way]) begin
            step_d = StepIdle;
            abort_snoop = kind_q == SeqSnoop;
            line_removed_o = 1'b0;
          end else if (dirty_i[hit_way]) begin
            step_d = StepRead;
            fail_d.valid = marked_ways[hit_way];
            cmd_o.set = set_q;
            cmd_o.data_half = 1'b0;
            cmd_o.data_req[hit_way] = '1;
          end else begin
            fail_d.valid = marked_ways[hit_way];
            update_o.clear_valid = 1'b1;
            update_o.set = set_q;
            update_o.way = hit_way;
            step_d = StepIdle;
            probe_done_o = kind_q == SeqProbe;
            finish_snoop = kind_q == SeqSnoop;
          end
        end else if (HasSynonyms && (kind_q == SeqSnoop) && !second_set_q) begin
          second_set_d = 1'b1;
          set_d = other_set(set_q);
          cmd_o.tag_req = 1'b1;
          cmd_o.set = set_d;
        end else begin
          step_d = StepIdle;
          probe_done_o = kind_q == SeqProbe;
          finish_snoop = kind_q == SeqSnoop;
        end
      end

      StepRead: begin
        capture_low = dirty_q;
        if (dirty_q) begin
          cmd_o.set = set_q;
          cmd_o.data_half = 1'b1;
          cmd_o.data_req[way_q] = '1;
        end
        if (kind_q == SeqFill) begin
          buffer_read_o = 1'b1;
          buffer_half_o = 1'b0;
          step_d = StepWrite0;
        end else begin
          step_d = StepCapture;
        end
      end

      StepCapture: begin
        capture_high = 1'b1;
        update_o.clear_valid = 1'b1;
        update_o.set = set_q;
        update_o.way = way_q;
        step_d = StepIdle;
        probe_done_o = kind_q == SeqProbe;
        finish_snoop = kind_q == SeqSnoop;
      end

      StepWrite0: begin
        capture_high = dirty_q;
        cmd_o.set = set_q;
        cmd_o.data_half = 1'b0;
        cmd_o.data_req[way_q] = '1;
        cmd_o.data_write = 1'b1;
        cmd_o.data_wdata = buffer_data_i;
        buffer_read_o = 1'b1;
        buffer_half_o = 1'b1;
        step_d = StepWrite1;
      end

      StepWrite1: begin
        cmd_o.set = set_q;
        cmd_o.data_half = 1'b1;
        cmd_o.data_req[way_q] = '1;
        cmd_o.data_write = 1'b1;
        cmd_o.data_wdata = buffer_data_i;
        cmd_o.tag_req = 1'b1;
        cmd_o.tag_write = 1'b1;
        cmd_o.tag_wdata = tag_row_q;
        cmd_o.tag_wdata[way_q] = line_q[LineAddrWidth-1:PhysicalSetWidth];
        update_o.set_valid = 1'b1;
        update_o.plru_touch = 1'b1;
        update_o.set = set_q;
        update_o.way = way_q;
        alloc_done_o = 1'b1;
        step_d = StepIdle;
      end

      default: begin
        step_d = StepIdle;
      end
    endcase
  end

  assign lock_o = step_d != StepIdle;
  assign fail_o = fail_d;
  assign probe_done_index_o = mshr_q;
  assign alloc_done_index_o = mshr_q;
  assign buffer_index_o = mshr_q;
  assign snoop_query_line_o = snoop_line_q;

  // Write-back port
  assign writeback_valid_o = evict_valid_q;
  assign writeback_o.line = evict_line_q;
  assign writeback_o.data = evict_data_q;
  assign evict_valid_o = evict_valid_q;
  assign evict_line_o = evict_line_q;

  // Snoop port
  assign snoop_ready_o = alive_q && (snoop_state_q == SnoopIdle);
  assign snoop_done_o = (snoop_state_q == SnoopHandoff) && !evict_valid_q;

  snoop_state_e snoop_state_d;

  always_comb begin
    snoop_state_d = snoop_state_q;
    unique case (snoop_state_q)
      SnoopIdle: begin
        if (snoop_valid_i && snoop_ready_o) begin
          snoop_state_d = SnoopCheck;
        end
      end
      SnoopCheck: begin
        if (snoop_no_data_i) begin
          snoop_state_d = SnoopHandoff;
        end else if (start && (start_kind == SeqSnoop)) begin
          snoop_state_d = SnoopRun;
        end
      end
      SnoopRun: begin
        if (finish_snoop) begin
          snoop_state_d = SnoopHandoff;
        end else if (abort_snoop) begin
          snoop_state_d = SnoopCheck;
        end
      end
      default: begin
        if (snoop_done_o) begin
          snoop_state_d = SnoopIdle;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      prefetch_q <= 1'b0;
      kind_q <= SeqFill;
      step_q <= StepIdle;
      set_q <= '0;
      line_q <= '0;
      mshr_q <= '0;
      way_q <= '0;
      dirty_q <= 1'b0;
      tag_row_q <= '0;
      second_set_q <= 1'b0;
      evict_valid_q <= 1'b0;
      evict_line_q <= '0;
      snoop_state_q <= SnoopIdle;
      snoop_line_q <= '0;
    end else begin
      alive_q <= 1'b1;
      if (start) begin
        prefetch_q <= full_prefetch_i && (start_kind == SeqFill);
      end
      kind_q <= kind_d;
      step_q <= step_d;
      set_q <= set_d;
      line_q <= line_d;
      mshr_q <= mshr_d;
      way_q <= way_d;
      dirty_q <= dirty_d;
      second_set_q <= second_set_d;
      if (step_q == StepDecide) begin
        tag_row_q <= tag_row_i;
      end

      if (writeback_valid_o && writeback_ready_i) begin
        evict_valid_q <= 1'b0;
      end
      if (capture_high) begin
        evict_valid_q <= 1'b1;
        evict_line_q <= (kind_q == SeqFill) ? {tag_row_q[way_q], set_q[PhysicalSetWidth-1:0]} :
            line_q;
      end

      snoop_state_q <= snoop_state_d;
      if (snoop_valid_i && snoop_ready_o) begin
        snoop_line_q <= snoop_line_i;
      end
    end
  end

  // Eviction data is not control state
  always_ff @(posedge clk_i) begin
    if (capture_low) begin
      evict_data_q[LineWidth/2-1:0] <= data_rows_i[way_q];
    end
    if (capture_high) begin
      evict_data_q[LineWidth-1:LineWidth/2] <= data_rows_i[way_q];
    end
  end

  // Assertions
  `MLN_ASSERT_HANDSHAKE(writeback, writeback_valid_o, writeback_ready_i, writeback_o, clk_i, rst_ni)
  `MLN_ASSERT(locked_steps_granted, (step_q != StepIdle) |-> grant_i, clk_i, rst_ni)
  `MLN_ASSERT(fill_finds_victim, ((step_q == StepDecide) && (kind_q == SeqFill)) |-> victim_found,
              clk_i, rst_ni)
  `MLN_ASSERT(demand_fill_never_dropped,
              ((step_q == StepDecide) && (kind_q == SeqFill) && alloc_done_o) |-> prefetch_q, clk_i,
              rst_ni)
  `MLN_ASSERT(marked_victim_fails,
              ((step_q == StepDecide) && (kind_q == SeqFill) && !prefetch_drop && marked_ways[victim])
              |-> fail_o.valid, clk_i, rst_ni)
  `MLN_ASSERT(fill_line_absent, ((step_q == StepDecide) && (kind_q == SeqFill)) |-> (hits == '0),
              clk_i, rst_ni)
  `MLN_ASSERT(eviction_buffer_free, capture_high |-> !evict_valid_q, clk_i, rst_ni)
  `MLN_ASSERT(snoop_done_once, snoop_done_o |=> !snoop_done_o, clk_i, rst_ni)

endmodule
