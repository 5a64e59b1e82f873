// I-cache F2 lookup and replay

`include "mln_assert.svh"

// F2 of the I-cache: the tag compare, the outcome for fetch and what a
// replayed lookup waits for. A lookup that cannot deliver tells fetch to replay
// it and records the walk, fill or PMP scan it waits on. Whatever that wait
// leaves behind (a scanned PMP mask, a fill error, the awaited block) is kept
// for exactly the next lookup, which is the replay. Fetch squashes a lookup
// from a register when the lookup is already in F2, so a squashed lookup
// gives no answer and has no effect there.
module mln_icache_lookup #(
    parameter int unsigned Sets = 128,
    localparam int unsigned SetIndexWidth = $clog2(Sets),
    localparam int unsigned SetHigh = mln_pkg::LineOffsetWidth + SetIndexWidth - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // F1
    input  logic                                           lookup_i,
    input  logic [SetHigh:mln_fetch_pkg::BlockOffsetWidth] lookup_vaddr_i,
    input  logic                                           pmp_allow_i,
    input  logic                                           pmp_stale_i,
    input  logic                                           fetch_squash_i,
    input  logic                                           fetch_flush_i,
    input  logic                                           flush_all_i,
    input  logic                                           tlb_flush_valid_i,
    input  logic                                           debug_mode_i,
    output logic                                           waiting_o,

    // F2 arrays and translation
    output logic                                                           f2_valid_o,
    output logic                           [            SetIndexWidth-1:0] f2_set_o,
    output mln_pkg::line_addr_t                                            f2_line_o,
    output logic                                                           f2_last_line_of_page_o,
    input  logic                           [mln_fetch_pkg::IcacheWays-1:0] f2_valid_ways_i,
    input  mln_fetch_pkg::icache_tag_row_t                                 tag_rdata_i,
    input  mln_fetch_pkg::block_data_t     [mln_fetch_pkg::IcacheWays-1:0] data_rdata_i,
    input  logic                                                           itlb_miss_i,
    input  logic                                                           itlb_walk_needed_i,
    input  logic                                                           itlb_page_fault_i,
    input  logic                                                           itlb_access_fault_i,
    input  mln_pkg::ppn_t                                                  itlb_ppn_i,
    input  logic                                                           walk_idle_i,
    output logic                                                           walk_start_o,

    // Miss registers
    input logic [mln_fetch_pkg::IcacheMshrs-1:0] mshr_busy_i,
    input mln_pkg::line_addr_t [mln_fetch_pkg::IcacheMshrs-1:0] mshr_line_i,
    input logic [mln_fetch_pkg::IcacheMshrs-1:0][SetIndexWidth-1:0] mshr_set_i,
    input logic mshr_any_free_i,
    input mln_fetch_pkg::icache_mshr_index_t mshr_free_index_i,
    input logic [mln_fetch_pkg::IcacheMshrs-1:0] mshr_done_i,
    input logic [mln_fetch_pkg::IcacheMshrs-1:0] mshr_failed_i,
    input logic fill_beat_valid_i,
    input mln_pkg::fill_beat_t fill_beat_i,
    output logic demand_alloc_o,
    output logic demand_miss_o,

    // PMP scan of a denied block
    output logic            scan_active_o,
    output mln_pkg::paddr_t scan_addr_o,

    output mln_fetch_pkg::ic_rsp_t fetch_rsp_o
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  localparam int unsigned WordsPerBlock = FetchBytes / 4;
  localparam int unsigned PageSetBits = PageOffsetWidth - LineOffsetWidth;

  typedef logic [SetIndexWidth-1:0] set_index_t;
  typedef logic [IcacheMshrs-1:0] mshr_mask_t;

  // F1 to F2
  logic                            f2_valid_q;
  logic [SetHigh:BlockOffsetWidth] f2_vaddr_q;
  logic                            f2_pmp_allow_q;
  logic                            f2_pmp_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q     <= 1'b0;
      f2_vaddr_q     <= '0;
      f2_pmp_allow_q <= 1'b0;
      f2_pmp_stale_q <= 1'b0;
    end else begin
      f2_valid_q <= lookup_i && !fetch_flush_i;
      if (lookup_i) begin
        f2_vaddr_q     <= lookup_vaddr_i;
        f2_pmp_allow_q <= pmp_allow_i;
        f2_pmp_stale_q <= pmp_stale_i;
      end
    end
  end

  // F2 block
  set_index_t                   f2_set;
  paddr_t                       f2_block;
  line_addr_t                   f2_line;
  logic        [IcacheWays-1:0] hit_way;
  block_data_t                  hit_data;

  assign f2_set = f2_vaddr_q[SetHigh:LineOffsetWidth];
  assign f2_block = {
    itlb_ppn_i, f2_vaddr_q[PageOffsetWidth-1:BlockOffsetWidth], BlockOffsetWidth'(0)
  };
  assign f2_line = f2_block[PaWidth-1:LineOffsetWidth];

  assign f2_valid_o = f2_valid_q;
  assign f2_set_o = f2_set;
  assign f2_line_o = f2_line;
  assign f2_last_line_of_page_o =
      f2_vaddr_q[PageOffsetWidth-1:LineOffsetWidth] == {PageSetBits{1'b1}};

  // Only debug mode fetches from I/O, and only from the debug module's range
  logic f2_fetch_denied;

  assign f2_fetch_denied = pma_is_io(f2_block) && !(debug_mode_i && in_debug_region(f2_block));

  always_comb begin
    hit_data = '0;
    for (int way = 0; way < IcacheWays; way++) begin
      hit_way[way] = f2_valid_ways_i[way] && (tag_rdata_i[way] == itlb_ppn_i);
      if (hit_way[way]) begin
        hit_data = hit_data | data_rdata_i[way];
      end
    end
  end

  // One-shot results handed to the replay of the waiting fetch
  icache_wait_e                                    wait_q;
  logic                                            replay_pmp_valid_q;
  logic               [         WordsPerBlock-1:0] replay_pmp_allow_q;
  logic                                            replay_fault_q;
  logic                                            bypass_valid_q;
  logic                                            bypass_captured_q;
  block_data_t                                     bypass_data_q;
  icache_mshr_index_t                              wait_mshr_q;
  logic               [        BeatIndexWidth-1:0] wait_beat_q;

  // PMP scan state
  logic                                            scan_active_q;
  logic               [ $clog2(WordsPerBlock)-1:0] scan_word_q;
  logic               [PaWidth-1:BlockOffsetWidth] scan_block_q;
  logic               [         WordsPerBlock-2:0] scan_allow_q;

  assign scan_active_o = scan_active_q;
  assign scan_addr_o = {scan_block_q, scan_word_q, 2'b00};
  assign waiting_o = wait_q != WaitNone;

  // F2 outcome
  logic                                   f2_shown;
  logic                                   f2_live;
  logic               [WordsPerBlock-1:0] allow_words;
  halfword_mask_t                         denied;
  mshr_mask_t                             line_in_flight;
  logic                                   walk_start;
  logic                                   scan_start;
  logic                                   demand_alloc;
  logic                                   demand_miss;
  icache_wait_e                           wait_next;
  icache_mshr_index_t                     wait_mshr_next;

  always_comb begin
    f2_shown = f2_valid_q && !fetch_squash_i;
    f2_live  = f2_shown && !fetch_flush_i;

    allow_words = replay_pmp_valid_q ? replay_pmp_allow_q : {WordsPerBlock{f2_pmp_allow_q}};
    for (int position = 0; position < BlockHalfwords; position++) begin
      denied[position] = !allow_words[position/2];
    end

    for (int index = 0; index < IcacheMshrs; index++) begin
      line_in_flight[index] = mshr_busy_i[index] && (mshr_line_i[index] == f2_line) &&
          (mshr_set_i[index] == f2_set);
    end

    fetch_rsp_o = '0;
    fetch_rsp_o.cause = ExcInstrAccessFault;
    walk_start = 1'b0;
    scan_start = 1'b0;
    demand_alloc = 1'b0;
    demand_miss = 1'b0;
    wait_next = WaitNone;
    wait_mshr_next = wait_mshr_q;

    if (f2_shown) begin
      if (itlb_miss_i) begin
        fetch_rsp_o.replay = 1'b1;
        walk_start = itlb_walk_needed_i && walk_idle_i;
        wait_next = itlb_walk_needed_i ? WaitWalker : WaitNone;
      end else if (itlb_page_fault_i) begin
        fetch_rsp_o.valid = 1'b1;
        fetch_rsp_o.fault = '1;
        fetch_rsp_o.cause = ExcInstrPageFault;
      end else if (itlb_access_fault_i || f2_fetch_denied) begin
        fetch_rsp_o.valid = 1'b1;
        fetch_rsp_o.fault = '1;
      end else if (f2_pmp_stale_q) begin
        fetch_rsp_o.replay = 1'b1;
      end else if (!replay_pmp_valid_q && !f2_pmp_allow_q) begin
        fetch_rsp_o.replay = 1'b1;
        scan_start = 1'b1;
        wait_next = WaitPmpScan;
      end else if ((allow_words == '0) || replay_fault_q) begin
        fetch_rsp_o.valid = 1'b1;
        fetch_rsp_o.fault = '1;
      end else if (bypass_valid_q || (|hit_way)) begin
        fetch_rsp_o.valid = 1'b1;
        fetch_rsp_o.data  = bypass_valid_q ? bypass_data_q : hit_data;
        fetch_rsp_o.fault = denied;
      end else begin
        fetch_rsp_o.replay = 1'b1;
        if (|line_in_flight) begin
          demand_miss = 1'b1;
          wait_next   = WaitMshr;
          for (int index = IcacheMshrs - 1; index >= 0; index--) begin
            if (line_in_flight[index]) begin
              wait_mshr_next = icache_mshr_index_t'(index);
            end
          end
        end else if (mshr_any_free_i) begin
          demand_miss = 1'b1;
          demand_alloc = 1'b1;
          wait_next = WaitMshr;
          wait_mshr_next = mshr_free_index_i;
        end else begin
          wait_next = WaitAnyMshr;
        end
      end
    end

    if (!f2_live) begin
      walk_start = 1'b0;
      scan_start = 1'b0;
      demand_alloc = 1'b0;
      demand_miss = 1'b0;
      wait_next = WaitNone;
    end
  end

  assign walk_start_o   = walk_start;
  assign demand_alloc_o = demand_alloc;
  assign demand_miss_o  = demand_miss;

  // Waiting for the replay
  logic wait_over;

  always_comb begin
    unique case (wait_q)
      WaitWalker: wait_over = walk_idle_i;
      WaitMshr: wait_over = !mshr_busy_i[wait_mshr_q];
      WaitAnyMshr: wait_over = mshr_any_free_i;
      WaitPmpScan: wait_over = scan_active_q && (scan_word_q == '1);
      default: wait_over = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q             <= WaitNone;
      wait_mshr_q        <= '0;
      wait_beat_q        <= '0;
      replay_pmp_valid_q <= 1'b0;
      replay_pmp_allow_q <= '0;
      replay_fault_q     <= 1'b0;
      bypass_valid_q     <= 1'b0;
      bypass_captured_q  <= 1'b0;
      bypass_data_q      <= '0;
      scan_active_q      <= 1'b0;
      scan_word_q        <= '0;
      scan_block_q       <= '0;
      scan_allow_q       <= '0;
    end else begin
      // A replay takes what was left for it
      if (f2_shown) begin
        replay_pmp_valid_q <= 1'b0;
        replay_fault_q     <= 1'b0;
        bypass_valid_q     <= 1'b0;
      end

      if (wait_q != WaitNone && wait_over) begin
        wait_q <= WaitNone;
      end
      if (f2_live && wait_next != WaitNone) begin
        wait_q            <= wait_next;
        wait_mshr_q       <= wait_mshr_next;
        wait_beat_q       <= f2_vaddr_q[LineOffsetWidth-1:BlockOffsetWidth];
        bypass_captured_q <= 1'b0;
      end

      // Keep the block of the awaited line for the replay
      if (fill_beat_valid_i && (wait_q == WaitMshr) &&
          (fill_beat_i.tag == FillTagWidth'(wait_mshr_q)) && (fill_beat_i.beat == wait_beat_q)) begin
        bypass_captured_q <= 1'b1;
        bypass_data_q     <= fill_beat_i.data;
      end
      if (wait_q == WaitMshr) begin
        if (mshr_done_i[wait_mshr_q]) begin
          bypass_valid_q <= bypass_captured_q;
        end
        if (mshr_failed_i[wait_mshr_q]) begin
          replay_fault_q <= 1'b1;
        end
      end

      // PMP scan
      if (scan_start) begin
        scan_active_q <= 1'b1;
        scan_word_q   <= '0;
        scan_block_q  <= f2_block[PaWidth-1:BlockOffsetWidth];
      end else if (scan_active_q) begin
        scan_word_q <= scan_word_q + 1'b1;
        if (scan_word_q != '1) begin
          scan_allow_q[scan_word_q] <= pmp_allow_i;
        end
        if (scan_word_q == '1) begin
          scan_active_q      <= 1'b0;
          replay_pmp_valid_q <= 1'b1;
          replay_pmp_allow_q <= {pmp_allow_i, scan_allow_q};
        end
      end

      // The fetch that waited is gone
      if (fetch_flush_i) begin
        wait_q             <= WaitNone;
        scan_active_q      <= 1'b0;
        replay_pmp_valid_q <= 1'b0;
        replay_fault_q     <= 1'b0;
        bypass_valid_q     <= 1'b0;
      end
      if (flush_all_i) begin
        bypass_valid_q    <= 1'b0;
        bypass_captured_q <= 1'b0;
      end
      if (tlb_flush_valid_i) begin
        replay_pmp_valid_q <= 1'b0;
      end
    end
  end

  // The miss registers track errors and the last beat
  logic unused_beat_fields;

  assign unused_beat_fields = ^{fill_beat_i.error, fill_beat_i.last};

  // Invariants
  `MLN_ASSERT_ONEHOT0(single_hit, f2_valid_q ? hit_way : '0, clk_i, rst_ni)
  `MLN_ASSERT(no_wait_while_waiting, f2_shown |-> (wait_q == WaitNone), clk_i, rst_ni)
  `MLN_ASSERT(demand_alloc_free, demand_alloc |-> mshr_any_free_i, clk_i, rst_ni)
  `MLN_ASSERT(no_duplicate_fill, demand_alloc |-> !(|line_in_flight), clk_i, rst_ni)
  `MLN_ASSERT(one_outcome, !(fetch_rsp_o.valid && fetch_rsp_o.replay), clk_i, rst_ni)

endmodule
