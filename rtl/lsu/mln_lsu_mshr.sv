// Miss status holding registers and fill buffer

`include "mln_assert.svh"

// Each MSHR tracks one line from the miss to its allocation. In the large
// build the line may sit in the other candidate set, so a new MSHR first has
// the sequencer probe that set, then sends its fill, collects the four beats
// into the fill buffer and asks the sequencer to allocate. A fill that saw an
// error beat completes without allocating. A fill asked for by scout, or by
// an epoch that has since failed, is a prefetch: it allocates only where a
// victim without speculative-read bits is free, and is dropped otherwise.
module mln_lsu_mshr #(
    parameter mln_pkg::cfg_t Cfg = mln_pkg::CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // Miss of the lookup owner
    input  mln_lsu_pkg::mshr_alloc_t alloc_i,
    output logic                     free_available_o,
    output mln_pkg::mshr_index_t     alloc_index_o,

    // Line of the current lookup, and a demand access that joins an MSHR
    input  mln_pkg::line_addr_t  lookup_line_i,
    output logic                 lookup_match_o,
    output mln_pkg::mshr_index_t lookup_match_index_o,
    input  logic                 join_i,
    input  mln_pkg::mshr_index_t join_index_i,
    input  logic                 join_speculative_i,

    // Commit and fail
    input mln_pkg::spec_ctl_t spec_ctl_i,
    output logic [mln_pkg::MaxMshrs-1:0] pending_o,

    // Line of the pending snoop
    input  mln_pkg::line_addr_t snoop_line_i,
    output logic                snoop_no_data_o,
    output logic                snoop_busy_o,

    // Bus interface
    output logic                fill_req_valid_o,
    input  logic                fill_req_ready_i,
    output mln_pkg::fill_req_t  fill_req_o,
    input  logic                fill_beat_valid_i,
    input  mln_pkg::fill_beat_t fill_beat_i,

    // Line waiting in the eviction buffer
    input logic                evict_valid_i,
    input mln_pkg::line_addr_t evict_line_i,

    // Sequencer
    output logic                    probe_valid_o,
    output mln_pkg::mshr_index_t    probe_index_o,
    output mln_pkg::line_addr_t     probe_line_o,
    output mln_lsu_pkg::set_t       probe_set_o,
    input  logic                    probe_done_i,
    input  mln_pkg::mshr_index_t    probe_done_index_i,
    output logic                    full_valid_o,
    output mln_pkg::mshr_index_t    full_index_o,
    output mln_pkg::line_addr_t     full_line_o,
    output mln_lsu_pkg::set_t       full_set_o,
    output logic                    full_prefetch_o,
    input  logic                    alloc_done_i,
    input  mln_pkg::mshr_index_t    alloc_done_index_i,
    input  logic                    buffer_read_i,
    input  mln_pkg::mshr_index_t    buffer_index_i,
    input  logic                    buffer_half_i,
    output mln_lsu_pkg::half_line_t buffer_data_o,

    // Completion, to every waiter
    output mln_lsu_pkg::mshr_done_t done_o,

    // Events
    output logic [mln_pkg::MshrIndexWidth:0] busy_count_o,
    output logic                             miss_o
);

  import mln_pkg::*;
  import mln_lsu_pkg::*;

  localparam int unsigned NumMshrs = Cfg.num_mshrs;
  localparam int unsigned SetWidth = $clog2(Cfg.l1d_sets);
  localparam bit HasSynonyms = SetWidth > PhysicalSetWidth;
  localparam int unsigned BufferDepth = NumMshrs * FillRowBeats;
  localparam int unsigned BufferAddrWidth = $clog2(BufferDepth);
  localparam int unsigned SlotWidth = $clog2(NumMshrs);

  mshr_state_e [NumMshrs-1:0] state_q;
  line_addr_t  [NumMshrs-1:0] line_q;
  set_t        [NumMshrs-1:0] set_q;
  logic        [NumMshrs-1:0] data_seen_q;
  logic        [NumMshrs-1:0] error_q;
  logic        [NumMshrs-1:0] prefetch_q;
  logic        [NumMshrs-1:0] speculative_q;
  epoch_t      [NumMshrs-1:0] epoch_q;

  logic unused_spec_ctl;

  assign unused_spec_ctl = ^{spec_ctl_i.mode, spec_ctl_i.oldest_epoch, spec_ctl_i.current_epoch};

  // Still waiting for the fill data
  always_comb begin
    pending_o = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      pending_o[i] = (state_q[i] == MshrProbe) || (state_q[i] == MshrSend) ||
          (state_q[i] == MshrWait);
    end
  end

  // Free entry for a new miss
  logic        [NumMshrs-1:0] free;

  always_comb begin
    alloc_index_o = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      free[i] = state_q[i] == MshrFree;
      if (free[i]) begin
        alloc_index_o = mshr_index_t'(i);
      end
    end
  end

  assign free_available_o = |free;

  // Line matches
  logic [NumMshrs-1:0] lookup_match;
  logic [NumMshrs-1:0] snoop_match;

  always_comb begin
    lookup_match_index_o = '0;
    snoop_no_data_o = 1'b0;
    snoop_busy_o = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      lookup_match[i] = (state_q[i] != MshrFree) && (line_q[i] == lookup_line_i);
      snoop_match[i]  = (state_q[i] != MshrFree) && (line_q[i] == snoop_line_i);
      if (lookup_match[i]) begin
        lookup_match_index_o = mshr_index_t'(i);
      end
      if (snoop_match[i] && !data_seen_q[i] &&
          ((state_q[i] == MshrSend) || (state_q[i] == MshrWait))) begin
        snoop_no_data_o = 1'b1;
      end
      if (snoop_match[i] && (data_seen_q[i] || (state_q[i] == MshrFull))) begin
        snoop_busy_o = 1'b1;
      end
    end
  end

  assign lookup_match_o = |lookup_match;

  // Sequencer work: lowest probe and lowest full entry
  logic        [NumMshrs-1:0] probing;
  logic        [NumMshrs-1:0] full_clean;
  logic        [NumMshrs-1:0] full_error;
  mshr_index_t                error_index;

  always_comb begin
    probe_index_o = '0;
    full_index_o  = '0;
    error_index   = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      probing[i] = state_q[i] == MshrProbe;
      full_clean[i] = (state_q[i] == MshrFull) && !error_q[i];
      full_error[i] = (state_q[i] == MshrFull) && error_q[i];
      if (probing[i]) begin
        probe_index_o = mshr_index_t'(i);
      end
      if (full_clean[i]) begin
        full_index_o = mshr_index_t'(i);
      end
      if (full_error[i]) begin
        error_index = mshr_index_t'(i);
      end
    end
  end

  assign probe_valid_o = |probing;
  assign probe_line_o = line_q[SlotWidth'(probe_index_o)];
  assign probe_set_o = set_q[SlotWidth'(probe_index_o)];
  assign full_valid_o = |full_clean;
  assign full_line_o = line_q[SlotWidth'(full_index_o)];
  assign full_set_o = set_q[SlotWidth'(full_index_o)];
  assign full_prefetch_o = prefetch_q[SlotWidth'(full_index_o)];

  // Completion: allocations first, failed fills when the port is free
  logic error_complete;

  assign error_complete = (|full_error) && !alloc_done_i;

  always_comb begin
    done_o = '0;
    if (alloc_done_i) begin
      done_o.valid = 1'b1;
      done_o.index = alloc_done_index_i;
    end else if (error_complete) begin
      done_o.valid = 1'b1;
      done_o.index = error_index;
      done_o.error = 1'b1;
    end
  end

  // Fill request, held stable until accepted
  logic        [NumMshrs-1:0] sendable;
  logic                       send_found;
  mshr_index_t                send_pick;
  logic                       request_held_q;
  mshr_index_t                request_index_q;
  logic                       request_prefetch_q;
  mshr_index_t                request_index;

  always_comb begin
    send_pick = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      // A line still in the eviction buffer must reach the bus interface
      // before its refill, which then orders the read behind the write.
      sendable[i] = (state_q[i] == MshrSend) && !(evict_valid_i && (evict_line_i == line_q[i]));
      if (sendable[i]) begin
        send_pick = mshr_index_t'(i);
      end
    end
  end

  assign send_found = |sendable;
  assign request_index = request_held_q ? request_index_q : send_pick;
  assign fill_req_valid_o = request_held_q || send_found;

  always_comb begin
    fill_req_o = '0;
    fill_req_o.line = line_q[SlotWidth'(request_index)];
    fill_req_o.tag = FillTagWidth'(request_index);
    fill_req_o.unique_copy = 1'b1;
    fill_req_o.prefetch = request_held_q ? request_prefetch_q : prefetch_q[SlotWidth'(send_pick)];
  end

  // Fill buffer: even beats hold banks 0 and 1, odd beats banks 2 and 3
  mshr_index_t beat_index;
  logic [BufferAddrWidth-1:0] buffer_write_addr;
  logic [BufferAddrWidth-1:0] buffer_read_addr;
  logic [AxiDataWidth-1:0] buffer_even_data;
  logic [AxiDataWidth-1:0] buffer_odd_data;

  assign beat_index = mshr_index_t'(fill_beat_i.tag);
  assign buffer_write_addr = BufferAddrWidth'({beat_index, fill_beat_i.beat[1]});
  assign buffer_read_addr = BufferAddrWidth'({buffer_index_i, buffer_half_i});

  mln_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(AxiDataWidth)
  ) u_buffer_even (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (buffer_read_i),
      .read_addr_i (buffer_read_addr),
      .rdata_o     (buffer_even_data),
      .write_i     (fill_beat_valid_i && !fill_beat_i.beat[0]),
      .write_addr_i(buffer_write_addr),
      .wdata_i     (fill_beat_i.data)
  );

  mln_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(AxiDataWidth)
  ) u_buffer_odd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (buffer_read_i),
      .read_addr_i (buffer_read_addr),
      .rdata_o     (buffer_odd_data),
      .write_i     (fill_beat_valid_i && fill_beat_i.beat[0]),
      .write_addr_i(buffer_write_addr),
      .wdata_i     (fill_beat_i.data)
  );

  assign buffer_data_o = {buffer_odd_data, buffer_even_data};

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      line_q <= '0;
      set_q <= '0;
      data_seen_q <= '0;
      error_q <= '0;
      prefetch_q <= '0;
      speculative_q <= '0;
      epoch_q <= '0;
      request_held_q <= 1'b0;
      request_index_q <= '0;
      request_prefetch_q <= 1'b0;
    end else begin
      if (alloc_i.valid) begin
        state_q[SlotWidth'(alloc_index_o)] <= HasSynonyms ? MshrProbe : MshrSend;
        line_q[SlotWidth'(alloc_index_o)] <= alloc_i.line;
        set_q[SlotWidth'(alloc_index_o)] <= alloc_i.set;
        data_seen_q[SlotWidth'(alloc_index_o)] <= 1'b0;
        error_q[SlotWidth'(alloc_index_o)] <= 1'b0;
        prefetch_q[SlotWidth'(alloc_index_o)] <= alloc_i.prefetch;
        speculative_q[SlotWidth'(alloc_index_o)] <= alloc_i.speculative;
        epoch_q[SlotWidth'(alloc_index_o)] <= alloc_i.epoch;
      end

      // A demand access that waits on the fill makes it a demand fill again
      if (join_i) begin
        prefetch_q[SlotWidth'(join_index_i)] <= 1'b0;
        if (!join_speculative_i) begin
          speculative_q[SlotWidth'(join_index_i)] <= 1'b0;
        end
      end

      // Fills of a committed epoch are plain fills, those of a failed one
      // complete as prefetches
      for (int i = 0; i < NumMshrs; i++) begin
        if (spec_ctl_i.commit && speculative_q[i] && (epoch_q[i] == spec_ctl_i.commit_epoch)) begin
          speculative_q[i] <= 1'b0;
        end
        if (spec_ctl_i.fail && speculative_q[i] && spec_ctl_i.fail_epochs[epoch_q[i]] &&
            !(join_i && (join_index_i == mshr_index_t'(i)))) begin
          prefetch_q[i] <= 1'b1;
          speculative_q[i] <= 1'b0;
        end
      end

      for (int i = 0; i < NumMshrs; i++) begin
        if (probe_done_i && (probe_done_index_i == mshr_index_t'(i))) begin
          state_q[i] <= MshrSend;
        end
      end

      request_held_q <= fill_req_valid_o && !fill_req_ready_i;
      if (fill_req_valid_o) begin
        request_index_q <= request_index;
        request_prefetch_q <= fill_req_o.prefetch;
      end
      if (fill_req_valid_o && fill_req_ready_i) begin
        state_q[SlotWidth'(request_index)] <= MshrWait;
      end

      if (fill_beat_valid_i) begin
        data_seen_q[SlotWidth'(beat_index)] <= 1'b1;
        if (fill_beat_i.error) begin
          error_q[SlotWidth'(beat_index)] <= 1'b1;
        end
        if (fill_beat_i.last) begin
          state_q[SlotWidth'(beat_index)] <= MshrFull;
        end
      end

      if (done_o.valid) begin
        state_q[SlotWidth'(done_o.index)] <= MshrFree;
      end
    end
  end

  // Events
  always_comb begin
    busy_count_o = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      busy_count_o = busy_count_o + (MshrIndexWidth + 1)'(state_q[i] != MshrFree);
    end
  end

  assign miss_o = alloc_i.valid;

  // Assertions
  `MLN_ASSERT(alloc_needs_free, alloc_i.valid |-> free_available_o, clk_i, rst_ni)
  `MLN_ASSERT(alloc_unique_line,
              alloc_i.valid |-> (!lookup_match_o && (lookup_line_i == alloc_i.line)), clk_i, rst_ni)
  `MLN_ASSERT_ONEHOT0(one_mshr_per_line, lookup_match, clk_i, rst_ni)
  `MLN_ASSERT_HANDSHAKE(fill_request, fill_req_valid_o, fill_req_ready_i, fill_req_o, clk_i, rst_ni)
  `MLN_ASSERT(
      beat_for_waiting_mshr,
      fill_beat_valid_i |-> ((32'(beat_index) < NumMshrs) && (state_q[SlotWidth'(beat_index)] == MshrWait)),
      clk_i, rst_ni)
  `MLN_ASSERT(probe_done_matches,
              probe_done_i |-> (state_q[SlotWidth'(probe_done_index_i)] == MshrProbe), clk_i,
              rst_ni)
  `MLN_ASSERT(
      alloc_done_matches,
      alloc_done_i |-> ((state_q[SlotWidth'(alloc_done_index_i)] == MshrFull) && !error_q[SlotWidth'(alloc_done_index_i)]),
      clk_i, rst_ni)
  `MLN_ASSERT(join_busy_entry, join_i |-> (state_q[SlotWidth'(join_index_i)] != MshrFree), clk_i,
              rst_ni)
  `MLN_ASSERT(no_alloc_on_completion,
              !(alloc_i.valid && done_o.valid && (alloc_index_o == done_o.index)), clk_i, rst_ni)

endmodule
