// L1 instruction cache

`include "mln_assert.svh"

// Virtually indexed and physically tagged, four ways of 64-byte lines. F1 reads
// the tag row, the four data ways and the ITLB, and checks PMP on the
// translated block; F2 compares the tags and either delivers the block or
// tells fetch to replay it once ready rises again, after a walk, a fill or a
// PMP scan. With 8 KiB ways bit 12 of the index is virtual, so a line may sit
// in two sets and every invalidation looks at both.
module mln_icache #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Fetch
    output logic                   fetch_ready_o,
    input  logic                   fetch_req_i,
    input  mln_pkg::pc_t           fetch_pc_i,
    input  logic                   fetch_squash_i,
    input  logic                   fetch_flush_i,
    output mln_fetch_pkg::ic_rsp_t fetch_rsp_o,
    input  logic                   fetch_idle_i,

    input mln_pkg::csr_ctx_t   csr_ctx_i,
    input logic                pipeline_empty_i,
    input logic                flush_all_i,
    input logic                tlb_flush_valid_i,
    input mln_pkg::tlb_flush_t tlb_flush_i,

    // MMU
    output logic               walk_req_valid_o,
    input  logic               walk_req_ready_i,
    output mln_pkg::walk_req_t walk_req_o,
    input  logic               walk_rsp_valid_i,
    input  mln_pkg::walk_rsp_t walk_rsp_i,

    // Bus interface
    output logic                fill_req_valid_o,
    input  logic                fill_req_ready_i,
    output mln_pkg::fill_req_t  fill_req_o,
    input  logic                fill_beat_valid_i,
    input  mln_pkg::fill_beat_t fill_beat_i,
    input  logic                snoop_valid_i,
    output logic                snoop_ready_o,
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_done_o,

    output mln_pkg::hpm_increments_t hpm_o
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  localparam int unsigned Sets = Cfg.l1i_sets;
  localparam int unsigned SetIndexWidth = $clog2(Sets);
  localparam int unsigned DataAddrWidth = SetIndexWidth + BeatIndexWidth;
  localparam int unsigned PageSetBits = PageOffsetWidth - LineOffsetWidth;
  localparam int unsigned WordsPerBlock = FetchBytes / 4;

  typedef logic [SetIndexWidth-1:0] set_index_t;
  typedef logic [IcacheMshrs-1:0] mshr_mask_t;
  typedef logic [$clog2(IcacheMshrs+1)-1:0] mshr_count_t;

  localparam int unsigned SetHigh = LineOffsetWidth + SetIndexWidth - 1;

  // Out of reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------

  logic            mshr_tag_read_request;
  set_index_t      mshr_tag_read_set;
  logic            mshr_tag_write;
  set_index_t      mshr_tag_write_set;
  icache_tag_row_t mshr_tag_write_row;
  logic            snoop_wants_read;
  set_index_t      snoop_read_set;
  logic            probe_wants_read;
  set_index_t      probe_set_q;

  logic            fill_tag_read;
  logic            snoop_read;
  logic            probe_read;
  logic            tag_port_busy;
  icache_wait_e    wait_q;
  logic            lookup;

  assign fill_tag_read = !mshr_tag_write && mshr_tag_read_request;
  assign snoop_read = !mshr_tag_write && !fill_tag_read && snoop_wants_read;
  assign probe_read = !mshr_tag_write && !fill_tag_read && !snoop_read && probe_wants_read;
  assign tag_port_busy = mshr_tag_write || fill_tag_read || snoop_read || probe_read;

  // A fill beat takes the data RAMs for its cycle
  assign fetch_ready_o = running_q && (wait_q == WaitNone) && !tag_port_busy && !fill_beat_valid_i;
  assign lookup = fetch_req_i;

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------

  logic            tag_req;
  set_index_t      tag_addr;
  icache_tag_row_t tag_rdata;

  always_comb begin
    tag_req  = tag_port_busy || lookup;
    tag_addr = fetch_pc_i[SetHigh:LineOffsetWidth];
    if (mshr_tag_write) begin
      tag_addr = mshr_tag_write_set;
    end else if (fill_tag_read) begin
      tag_addr = mshr_tag_read_set;
    end else if (snoop_read) begin
      tag_addr = snoop_read_set;
    end else if (probe_read) begin
      tag_addr = probe_set_q;
    end
  end

  mln_ram_1p #(
      .Depth(Sets),
      .Width($bits(icache_tag_row_t))
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (tag_req),
      .write_i(mshr_tag_write),
      .addr_i (tag_addr),
      .wdata_i(mshr_tag_write_row),
      .rdata_o(tag_rdata)
  );

  logic                            data_write;
  icache_way_t                     data_write_way;
  logic        [DataAddrWidth-1:0] data_write_addr;
  block_data_t [   IcacheWays-1:0] data_rdata;

  for (genvar way = 0; way < IcacheWays; way++) begin : gen_data
    logic                     way_write;
    logic [DataAddrWidth-1:0] way_addr;

    assign way_write = data_write && (data_write_way == icache_way_t'(way));
    assign way_addr  = way_write ? data_write_addr : fetch_pc_i[SetHigh:BlockOffsetWidth];

    mln_ram_1p #(
        .Depth(Sets * BlocksPerLine),
        .Width(FetchWidth)
    ) u_data (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (lookup || way_write),
        .write_i(way_write),
        .addr_i (way_addr),
        .wdata_i(fill_beat_i.data),
        .rdata_o(data_rdata[way])
    );
  end

  // Valid bits
  logic [Sets-1:0][IcacheWays-1:0] valid_q;

  // ---------------------------------------------------------------------------
  // F1: translation and PMP
  // ---------------------------------------------------------------------------

  logic itlb_miss;
  logic itlb_walk_needed;
  logic itlb_page_fault;
  logic itlb_access_fault;
  ppn_t itlb_ppn;
  ppn_t lookup_ppn;
  logic walk_start;
  logic walk_idle;
  logic walk_issued;

  mln_itlb u_itlb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_ctx_i        (csr_ctx_i),
      .lookup_i         (lookup),
      .lookup_vaddr_i   (fetch_pc_i),
      .miss_o           (itlb_miss),
      .walk_needed_o    (itlb_walk_needed),
      .page_fault_o     (itlb_page_fault),
      .access_fault_o   (itlb_access_fault),
      .ppn_o            (itlb_ppn),
      .lookup_ppn_o     (lookup_ppn),
      .walk_start_i     (walk_start),
      .walk_idle_o      (walk_idle),
      .cancel_i         (fetch_flush_i),
      .ad_allowed_i     (pipeline_empty_i && fetch_idle_i),
      .tlb_flush_valid_i(tlb_flush_valid_i),
      .tlb_flush_i      (tlb_flush_i),
      .walk_req_valid_o (walk_req_valid_o),
      .walk_req_ready_i (walk_req_ready_i),
      .walk_req_o       (walk_req_o),
      .walk_rsp_valid_i (walk_rsp_valid_i),
      .walk_rsp_i       (walk_rsp_i),
      .walk_issued_o    (walk_issued)
  );

  // The checker takes the PMP state and privilege of the cycle before, so the
  // range decode of every entry starts from flops rather than from the CSR
  // inputs. A lookup made in the cycle the state changes is checked against
  // the old state, and F2 sends it back to be fetched again.
  pmp_state_t pmp_state_q;
  priv_e      pmp_priv_q;
  logic       pmp_debug_mode_q;
  logic       pmp_changed;

  assign pmp_changed = (csr_ctx_i.pmp != pmp_state_q) || (csr_ctx_i.priv != pmp_priv_q) ||
      (csr_ctx_i.debug_mode != pmp_debug_mode_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_state_q      <= '0;
      pmp_priv_q       <= PrivM;
      pmp_debug_mode_q <= 1'b0;
    end else begin
      pmp_state_q      <= csr_ctx_i.pmp;
      pmp_priv_q       <= csr_ctx_i.priv;
      pmp_debug_mode_q <= csr_ctx_i.debug_mode;
    end
  end

  // A denied block is scanned word by word through the same checker, which
  // is free because fetch waits meanwhile
  logic                                scan_active_q;
  logic   [ $clog2(WordsPerBlock)-1:0] scan_word_q;
  logic   [PaWidth-1:BlockOffsetWidth] scan_block_q;
  logic   [         WordsPerBlock-2:0] scan_allow_q;
  paddr_t                              pmp_addr;
  logic                                pmp_match_allow;
  logic                                pmp_allow;

  assign pmp_addr = scan_active_q ? {scan_block_q, scan_word_q, 2'b00} :
      {lookup_ppn, fetch_pc_i[PageOffsetWidth-1:BlockOffsetWidth], BlockOffsetWidth'(0)};

  mln_pmp u_pmp (
      .pmp_i       (pmp_state_q),
      .addr_i      (pmp_addr),
      .size_bytes_i(scan_active_q ? 5'd4 : 5'(FetchBytes)),
      .access_i    (AccessExecute),
      .priv_i      (pmp_priv_q),
      .allow_o     (pmp_match_allow)
  );

  // PMP does not apply in debug mode
  assign pmp_allow = pmp_match_allow || pmp_debug_mode_q;

  // Page offset and set index bits of the F2 block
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
      f2_valid_q <= lookup && !fetch_squash_i && !fetch_flush_i;
      if (lookup) begin
        f2_vaddr_q     <= fetch_pc_i[SetHigh:BlockOffsetWidth];
        f2_pmp_allow_q <= pmp_allow;
        f2_pmp_stale_q <= pmp_changed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // F2: hit and outcome
  // ---------------------------------------------------------------------------

  set_index_t                   f2_set;
  paddr_t                       f2_block;
  line_addr_t                   f2_line;
  logic        [IcacheWays-1:0] hit_way;
  block_data_t                  hit_data;

  assign f2_set = f2_vaddr_q[SetHigh:LineOffsetWidth];
  assign f2_block = {
    itlb_ppn, f2_vaddr_q[PageOffsetWidth-1:BlockOffsetWidth], BlockOffsetWidth'(0)
  };
  assign f2_line = f2_block[PaWidth-1:LineOffsetWidth];

  // Only debug mode fetches from I/O, and only from the debug module's range
  logic f2_fetch_denied;

  assign f2_fetch_denied = pma_is_io(f2_block) &&
      !(csr_ctx_i.debug_mode && in_debug_region(f2_block));

  always_comb begin
    hit_data = '0;
    for (int way = 0; way < IcacheWays; way++) begin
      hit_way[way] = valid_q[f2_set][way] && (tag_rdata[way] == itlb_ppn);
      if (hit_way[way]) begin
        hit_data = hit_data | data_rdata[way];
      end
    end
  end

  // Miss registers
  mshr_mask_t                           mshr_busy;
  mshr_mask_t                           mshr_has_data;
  line_addr_t         [IcacheMshrs-1:0] mshr_line;
  set_index_t         [IcacheMshrs-1:0] mshr_set;
  icache_way_t        [IcacheMshrs-1:0] mshr_way;
  icache_mshr_index_t                   mshr_free_index;
  mshr_mask_t                           mshr_done;
  mshr_mask_t                           mshr_failed;
  mshr_count_t                          mshr_free_count;

  always_comb begin
    mshr_free_count = '0;
    for (int index = 0; index < IcacheMshrs; index++) begin
      mshr_free_count = mshr_free_count + mshr_count_t'(!mshr_busy[index]);
    end
  end

  // Victim: a free way, else the rotating pointer, never a way that another
  // fill already holds
  icache_way_t rotate_q;

  function automatic icache_way_t pick_victim(logic [IcacheWays-1:0] valid,
                                              logic [IcacheWays-1:0] reserved, icache_way_t rotate);
    icache_way_t victim;
    logic        found;
    victim = rotate;
    found  = 1'b0;
    for (int step = 0; step < IcacheWays; step++) begin
      icache_way_t way;
      way = rotate + icache_way_t'(step);
      if (!found && !reserved[way]) begin
        victim = way;
        found  = 1'b1;
      end
    end
    for (int way = IcacheWays - 1; way >= 0; way--) begin
      if (!valid[way] && !reserved[way]) begin
        victim = icache_way_t'(way);
      end
    end
    return victim;
  endfunction

  function automatic logic [IcacheWays-1:0] reserved_ways(set_index_t set, mshr_mask_t busy,
                                                          set_index_t [IcacheMshrs-1:0] mshr_sets,
                                                          icache_way_t [IcacheMshrs-1:0] mshr_ways);
    logic [IcacheWays-1:0] reserved;
    reserved = '0;
    for (int index = 0; index < IcacheMshrs; index++) begin
      if (busy[index] && (mshr_sets[index] == set)) begin
        reserved[mshr_ways[index]] = 1'b1;
      end
    end
    return reserved;
  endfunction

  // One-shot results handed to the replay of the waiting fetch
  logic                                    replay_pmp_valid_q;
  logic               [ WordsPerBlock-1:0] replay_pmp_allow_q;
  logic                                    replay_fault_q;
  logic                                    bypass_valid_q;
  logic                                    bypass_captured_q;
  block_data_t                             bypass_data_q;
  icache_mshr_index_t                      wait_mshr_q;
  logic               [BeatIndexWidth-1:0] wait_beat_q;

  logic                                    f2_live;
  logic               [ WordsPerBlock-1:0] allow_words;
  halfword_mask_t                          denied;
  mshr_mask_t                              line_in_flight;
  logic                                    demand_alloc;
  icache_way_t                             demand_way;
  logic                                    scan_start;
  logic                                    demand_miss;
  icache_wait_e                            wait_next;
  icache_mshr_index_t                      wait_mshr_next;

  always_comb begin
    f2_live = f2_valid_q && !fetch_flush_i;

    allow_words = replay_pmp_valid_q ? replay_pmp_allow_q : {WordsPerBlock{f2_pmp_allow_q}};
    for (int position = 0; position < BlockHalfwords; position++) begin
      denied[position] = !allow_words[position/2];
    end

    for (int index = 0; index < IcacheMshrs; index++) begin
      line_in_flight[index] = mshr_busy[index] && (mshr_line[index] == f2_line) &&
          (mshr_set[index] == f2_set);
    end

    demand_way = pick_victim(valid_q[f2_set], reserved_ways(f2_set, mshr_busy, mshr_set, mshr_way),
                             rotate_q);

    fetch_rsp_o = '0;
    fetch_rsp_o.cause = ExcInstrAccessFault;
    walk_start = 1'b0;
    scan_start = 1'b0;
    demand_alloc = 1'b0;
    demand_miss = 1'b0;
    wait_next = WaitNone;
    wait_mshr_next = wait_mshr_q;

    if (f2_valid_q) begin
      if (itlb_miss) begin
        fetch_rsp_o.replay = 1'b1;
        walk_start = itlb_walk_needed && walk_idle;
        wait_next = itlb_walk_needed ? WaitWalker : WaitNone;
      end else if (itlb_page_fault) begin
        fetch_rsp_o.valid = 1'b1;
        fetch_rsp_o.fault = '1;
        fetch_rsp_o.cause = ExcInstrPageFault;
      end else if (itlb_access_fault || f2_fetch_denied) begin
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
        end else if (mshr_free_count != '0) begin
          demand_miss = 1'b1;
          demand_alloc = 1'b1;
          wait_next = WaitMshr;
          wait_mshr_next = mshr_free_index;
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

  // Waiting for the replay
  logic wait_over;

  always_comb begin
    unique case (wait_q)
      WaitWalker: wait_over = walk_idle;
      WaitMshr: wait_over = !mshr_busy[wait_mshr_q];
      WaitAnyMshr: wait_over = mshr_free_count != '0;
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
      if (f2_valid_q) begin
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
        if (mshr_done[wait_mshr_q]) begin
          bypass_valid_q <= bypass_captured_q;
        end
        if (mshr_failed[wait_mshr_q]) begin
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
          scan_allow_q[scan_word_q] <= pmp_allow;
        end
        if (scan_word_q == '1) begin
          scan_active_q      <= 1'b0;
          replay_pmp_valid_q <= 1'b1;
          replay_pmp_allow_q <= {pmp_allow, scan_allow_q};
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

  // ---------------------------------------------------------------------------
  // Next-line prefetch
  // ---------------------------------------------------------------------------

  logic        probe_pending_q;
  logic        probe_compare_q;
  line_addr_t  probe_line_q;
  icache_tag_t probe_tag_q;
  logic        probe_present;
  mshr_mask_t  probe_in_flight;
  logic        prefetch_alloc;
  icache_way_t prefetch_way;

  always_comb begin
    probe_present = 1'b0;
    for (int way = 0; way < IcacheWays; way++) begin
      probe_present = probe_present ||
          (valid_q[probe_set_q][way] && (tag_rdata[way] == probe_tag_q));
    end
    for (int index = 0; index < IcacheMshrs; index++) begin
      probe_in_flight[index] = mshr_busy[index] && (mshr_line[index] == probe_line_q) &&
          (mshr_set[index] == probe_set_q);
    end
    prefetch_way = pick_victim(valid_q[probe_set_q],
                               reserved_ways(probe_set_q, mshr_busy, mshr_set, mshr_way), rotate_q);

    // A prefetch leaves a miss register free for the next demand miss
    prefetch_alloc = probe_compare_q && !probe_present && !(|probe_in_flight) &&
        (mshr_free_count >= mshr_count_t'(2)) && !demand_alloc && !flush_all_i;
  end

  assign probe_wants_read = probe_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_pending_q <= 1'b0;
      probe_compare_q <= 1'b0;
      probe_line_q    <= '0;
      probe_set_q     <= '0;
      probe_tag_q     <= '0;
    end else begin
      probe_compare_q <= probe_read;
      if (probe_read) begin
        probe_pending_q <= 1'b0;
      end

      // The next line of the same page only
      if (demand_alloc &&
          (f2_vaddr_q[PageOffsetWidth-1:LineOffsetWidth] != {PageSetBits{1'b1}})) begin
        probe_pending_q <= 1'b1;
        probe_line_q    <= f2_line + 1'b1;
        probe_set_q     <= f2_set + 1'b1;
        probe_tag_q     <= itlb_ppn;
      end

      if (flush_all_i) begin
        probe_pending_q <= 1'b0;
        probe_compare_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else if (demand_alloc || prefetch_alloc) begin
      rotate_q <= rotate_q + 1'b1;
    end
  end

  logic mshr_valid_clear;
  set_index_t mshr_valid_clear_set;
  icache_way_t mshr_valid_clear_way;
  logic mshr_valid_set;
  icache_way_t mshr_valid_set_way;

  mln_icache_mshr #(
      .Sets(Sets)
  ) u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_all_i       (flush_all_i),
      .alloc_i           (demand_alloc || prefetch_alloc),
      .alloc_line_i      (demand_alloc ? f2_line : probe_line_q),
      .alloc_set_i       (demand_alloc ? f2_set : probe_set_q),
      .alloc_way_i       (demand_alloc ? demand_way : prefetch_way),
      .alloc_prefetch_i  (!demand_alloc),
      .free_index_o      (mshr_free_index),
      .busy_o            (mshr_busy),
      .has_data_o        (mshr_has_data),
      .line_o            (mshr_line),
      .set_o             (mshr_set),
      .way_o             (mshr_way),
      .fill_req_valid_o  (fill_req_valid_o),
      .fill_req_ready_i  (fill_req_ready_i),
      .fill_req_o        (fill_req_o),
      .fill_beat_valid_i (fill_beat_valid_i),
      .fill_beat_i       (fill_beat_i),
      .data_write_o      (data_write),
      .data_write_way_o  (data_write_way),
      .data_write_addr_o (data_write_addr),
      .valid_clear_o     (mshr_valid_clear),
      .valid_clear_set_o (mshr_valid_clear_set),
      .valid_clear_way_o (mshr_valid_clear_way),
      .tag_read_request_o(mshr_tag_read_request),
      .tag_read_set_o    (mshr_tag_read_set),
      .tag_read_grant_i  (fill_tag_read),
      .tag_write_o       (mshr_tag_write),
      .tag_write_set_o   (mshr_tag_write_set),
      .tag_write_row_o   (mshr_tag_write_row),
      .tag_rdata_i       (tag_rdata),
      .valid_set_o       (mshr_valid_set),
      .valid_set_way_o   (mshr_valid_set_way),
      .done_o            (mshr_done),
      .failed_o          (mshr_failed)
  );

  // ---------------------------------------------------------------------------
  // Snoop
  // ---------------------------------------------------------------------------

  logic                        snoop_clear;
  set_index_t                  snoop_clear_set;
  logic       [IcacheWays-1:0] snoop_clear_ways;

  mln_icache_snoop #(
      .Sets(Sets)
  ) u_snoop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .running_i      (running_q),
      .snoop_valid_i  (snoop_valid_i),
      .snoop_ready_o  (snoop_ready_o),
      .snoop_line_i   (snoop_line_i),
      .snoop_done_o   (snoop_done_o),
      .mshr_busy_i    (mshr_busy),
      .mshr_has_data_i(mshr_has_data),
      .mshr_line_i    (mshr_line),
      .read_request_o (snoop_wants_read),
      .read_set_o     (snoop_read_set),
      .read_grant_i   (snoop_read),
      .tag_rdata_i    (tag_rdata),
      .clear_o        (snoop_clear),
      .clear_set_o    (snoop_clear_set),
      .clear_ways_o   (snoop_clear_ways)
  );

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_all_i) begin
      valid_q <= '0;
    end else begin
      if (mshr_valid_clear) begin
        valid_q[mshr_valid_clear_set][mshr_valid_clear_way] <= 1'b0;
      end
      if (mshr_valid_set) begin
        valid_q[mshr_tag_write_set][mshr_valid_set_way] <= 1'b1;
      end
      if (snoop_clear) begin
        for (int way = 0; way < IcacheWays; way++) begin
          if (snoop_clear_ways[way]) begin
            valid_q[snoop_clear_set][way] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_comb begin
    hpm_o = '0;
    hpm_o[HpmL1iMiss] = HpmIncrementWidth'(demand_miss);
    hpm_o[HpmItlbMiss] = HpmIncrementWidth'(walk_issued);
  end

  // Invariants
  `MLN_ASSERT(lookup_when_ready, lookup |-> fetch_ready_o, clk_i, rst_ni)
  `MLN_ASSERT_ONEHOT0(single_hit, f2_valid_q ? hit_way : '0, clk_i, rst_ni)
  `MLN_ASSERT(no_wait_while_waiting, f2_valid_q |-> (wait_q == WaitNone), clk_i, rst_ni)
  `MLN_ASSERT(one_alloc, !(demand_alloc && prefetch_alloc), clk_i, rst_ni)
  `MLN_ASSERT(demand_alloc_free, demand_alloc |-> (mshr_free_count != '0), clk_i, rst_ni)
  `MLN_ASSERT(no_duplicate_fill, demand_alloc |-> !(|line_in_flight), clk_i, rst_ni)
  `MLN_ASSERT(no_lookup_in_reset, !running_q |-> !fetch_ready_o, clk_i, 1'b1)

endmodule
