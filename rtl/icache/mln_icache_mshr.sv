// I-cache miss registers and line fill

`include "mln_assert.svh"

// Each register holds one line fill: its request on the bus, the beats written
// straight into the victim way, and a read-modify-write of the shared tag row
// once the last beat is in. The victim is invalid from its first beat until
// the tag write, so a lookup never sees half a line. An error beat or a
// flush of the cache leaves the line unallocated.
module mln_icache_mshr #(
    parameter int unsigned Sets = 128,
    localparam int unsigned SetIndexWidth = $clog2(Sets),
    localparam int unsigned Entries = mln_fetch_pkg::IcacheMshrs
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_all_i,

    // Allocation by a demand miss or a prefetch
    input logic alloc_i,
    input mln_pkg::line_addr_t alloc_line_i,
    input logic [SetIndexWidth-1:0] alloc_set_i,
    input mln_fetch_pkg::icache_way_t alloc_way_i,
    input logic alloc_prefetch_i,
    output mln_fetch_pkg::icache_mshr_index_t free_index_o,
    output logic [Entries-1:0] busy_o,
    output logic [Entries-1:0] has_data_o,
    output mln_pkg::line_addr_t [Entries-1:0] line_o,
    output logic [Entries-1:0][SetIndexWidth-1:0] set_o,
    output mln_fetch_pkg::icache_way_t [Entries-1:0] way_o,

    // Bus interface
    output logic                fill_req_valid_o,
    input  logic                fill_req_ready_i,
    output mln_pkg::fill_req_t  fill_req_o,
    input  logic                fill_beat_valid_i,
    input  mln_pkg::fill_beat_t fill_beat_i,

    // Beat into the data RAM of the victim way
    output logic data_write_o,
    output mln_fetch_pkg::icache_way_t data_write_way_o,
    output logic [SetIndexWidth+mln_fetch_pkg::BeatIndexWidth-1:0] data_write_addr_o,
    output logic valid_clear_o,
    output logic [SetIndexWidth-1:0] valid_clear_set_o,
    output mln_fetch_pkg::icache_way_t valid_clear_way_o,

    // Tag row read-modify-write
    output logic                                               tag_read_request_o,
    output logic                           [SetIndexWidth-1:0] tag_read_set_o,
    input  logic                                               tag_read_grant_i,
    output logic                                               tag_write_o,
    output logic                           [SetIndexWidth-1:0] tag_write_set_o,
    output mln_fetch_pkg::icache_tag_row_t                     tag_write_row_o,
    input  mln_fetch_pkg::icache_tag_row_t                     tag_rdata_i,
    output logic                                               valid_set_o,
    output mln_fetch_pkg::icache_way_t                         valid_set_way_o,

    // Line allocated, or fill ended with an error
    output logic [Entries-1:0] done_o,
    output logic [Entries-1:0] failed_o
);

  import mln_pkg::*;
  import mln_fetch_pkg::*;

  typedef logic [SetIndexWidth-1:0] set_index_t;

  mshr_state_e [Entries-1:0] state_q;
  line_addr_t  [Entries-1:0] line_q;
  set_index_t  [Entries-1:0] set_q;
  icache_way_t [Entries-1:0] way_q;
  logic        [Entries-1:0] prefetch_q;
  logic        [Entries-1:0] no_alloc_q;
  logic        [Entries-1:0] error_q;
  logic        [Entries-1:0] has_data_q;

  // Free entry
  always_comb begin
    free_index_o = '0;
    for (int index = Entries - 1; index >= 0; index--) begin
      if (state_q[index] == MshrFree) begin
        free_index_o = icache_mshr_index_t'(index);
      end
    end
    for (int index = 0; index < Entries; index++) begin
      busy_o[index] = state_q[index] != MshrFree;
    end
  end

  assign line_o = line_q;
  assign has_data_o = has_data_q;
  assign set_o = set_q;
  assign way_o = way_q;

  // Request presented to the bus, demand misses first
  logic               present_q;
  icache_mshr_index_t present_index_q;
  logic               accepted;
  logic               pick_valid;
  icache_mshr_index_t pick_index;

  assign accepted = present_q && fill_req_ready_i;

  always_comb begin
    pick_valid = 1'b0;
    pick_index = '0;
    for (int pass = 1; pass >= 0; pass--) begin
      for (int index = Entries - 1; index >= 0; index--) begin
        if ((state_q[index] == MshrRequest) && (prefetch_q[index] == pass[0]) &&
            !(present_q && (present_index_q == icache_mshr_index_t'(index)))) begin
          pick_valid = 1'b1;
          pick_index = icache_mshr_index_t'(index);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q       <= 1'b0;
      present_index_q <= '0;
    end else if (!present_q || accepted) begin
      present_q       <= pick_valid;
      present_index_q <= pick_index;
    end
  end

  assign fill_req_valid_o = present_q;
  assign fill_req_o.line = line_q[present_index_q];
  assign fill_req_o.tag = FillTagWidth'(present_index_q);
  assign fill_req_o.unique_copy = 1'b0;
  assign fill_req_o.prefetch = prefetch_q[present_index_q];

  // Beats
  icache_mshr_index_t beat_index;
  logic               beat_error;

  assign beat_index = fill_beat_i.tag[IcacheMshrIndexWidth-1:0];
  assign beat_error = error_q[beat_index] || fill_beat_i.error;
  assign data_write_o = fill_beat_valid_i;
  assign data_write_way_o = way_q[beat_index];
  assign data_write_addr_o = {set_q[beat_index], fill_beat_i.beat};
  assign valid_clear_o = fill_beat_valid_i;
  assign valid_clear_set_o = set_q[beat_index];
  assign valid_clear_way_o = way_q[beat_index];

  // Tag read-modify-write, one line at a time
  logic               rmw_write_q;
  icache_mshr_index_t rmw_index_q;
  logic               rmw_pick_valid;
  icache_mshr_index_t rmw_pick;

  always_comb begin
    rmw_pick_valid = 1'b0;
    rmw_pick = '0;
    for (int index = Entries - 1; index >= 0; index--) begin
      if (state_q[index] == MshrTagRead) begin
        rmw_pick_valid = 1'b1;
        rmw_pick = icache_mshr_index_t'(index);
      end
    end
  end

  assign tag_read_request_o = rmw_pick_valid && !rmw_write_q;
  assign tag_read_set_o = set_q[rmw_pick];
  assign tag_write_o = rmw_write_q;
  assign tag_write_set_o = set_q[rmw_index_q];
  assign valid_set_o = rmw_write_q && !no_alloc_q[rmw_index_q] && !flush_all_i;
  assign valid_set_way_o = way_q[rmw_index_q];

  always_comb begin
    tag_write_row_o = tag_rdata_i;
    tag_write_row_o[way_q[rmw_index_q]] = line_q[rmw_index_q][LineAddrWidth-1:LineAddrWidth-IcacheTagWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_write_q <= 1'b0;
      rmw_index_q <= '0;
    end else begin
      rmw_write_q <= tag_read_grant_i;
      if (tag_read_grant_i) begin
        rmw_index_q <= rmw_pick;
      end
    end
  end

  // Entry states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= '{default: MshrFree};
      line_q     <= '0;
      set_q      <= '0;
      way_q      <= '0;
      prefetch_q <= '0;
      no_alloc_q <= '0;
      error_q    <= '0;
      has_data_q <= '0;
    end else begin
      if (accepted) begin
        state_q[present_index_q] <= MshrFill;
      end

      if (fill_beat_valid_i) begin
        error_q[beat_index] <= beat_error;
        has_data_q[beat_index] <= 1'b1;
        if (fill_beat_i.last) begin
          state_q[beat_index] <= (beat_error || no_alloc_q[beat_index]) ? MshrFree : MshrTagRead;
        end
      end

      if (tag_read_grant_i) begin
        state_q[rmw_pick] <= MshrTagWrite;
      end
      if (rmw_write_q) begin
        state_q[rmw_index_q] <= MshrFree;
      end

      if (flush_all_i) begin
        for (int index = 0; index < Entries; index++) begin
          if (state_q[index] != MshrFree) begin
            no_alloc_q[index] <= 1'b1;
          end
        end
      end

      if (alloc_i) begin
        state_q[free_index_o]    <= MshrRequest;
        line_q[free_index_o]     <= alloc_line_i;
        set_q[free_index_o]      <= alloc_set_i;
        way_q[free_index_o]      <= alloc_way_i;
        prefetch_q[free_index_o] <= alloc_prefetch_i;
        no_alloc_q[free_index_o] <= 1'b0;
        error_q[free_index_o]    <= 1'b0;
        has_data_q[free_index_o] <= 1'b0;
      end
    end
  end

  // Completion: a fill dropped by a flush ends without either pulse
  always_comb begin
    done_o   = '0;
    failed_o = '0;
    if (fill_beat_valid_i && fill_beat_i.last && beat_error) begin
      failed_o[beat_index] = 1'b1;
    end
    if (valid_set_o) begin
      done_o[rmw_index_q] = 1'b1;
    end
  end

  // Beat data goes straight to the data RAMs
  logic unused_beat_data;

  assign unused_beat_data = ^fill_beat_i.data;

  // Invariants
  `MLN_ASSERT_HANDSHAKE(fill_req, fill_req_valid_o, fill_req_ready_i, fill_req_o, clk_i, rst_ni)
  `MLN_ASSERT(alloc_free_entry, alloc_i |-> (state_q[free_index_o] == MshrFree), clk_i, rst_ni)
  `MLN_ASSERT(
      beat_for_fill,
      fill_beat_valid_i |-> (32'(fill_beat_i.tag) < Entries) && (state_q[beat_index] == MshrFill),
      clk_i, rst_ni)
  `MLN_ASSERT(presented_requests, present_q |-> (state_q[present_index_q] == MshrRequest), clk_i,
              rst_ni)
  `MLN_ASSERT(rmw_in_write, rmw_write_q |-> (state_q[rmw_index_q] == MshrTagWrite), clk_i, rst_ni)
  `MLN_ASSERT(grant_requested, tag_read_grant_i |-> tag_read_request_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // One fill per line, except a fill that a flush has told not to allocate
  logic duplicate_line;

  always_comb begin
    duplicate_line = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      for (int second = first + 1; second < Entries; second++) begin
        duplicate_line |= (state_q[first] != MshrFree) && (state_q[second] != MshrFree)
            && !no_alloc_q[first] && !no_alloc_q[second] && (line_q[first] == line_q[second]);
      end
    end
  end

  `MLN_ASSERT(one_fill_per_line, !duplicate_line, clk_i, rst_ni)
`endif

endmodule
