// Shared L2 TLB, 256 sets of 4 ways

`include "mln_assert.svh"

// Each way is a one-port RAM of whole TLB entries, with valid bits in flops so
// that flushes take one cycle. Every page size has its own set index, and the
// walker probes one size at a time. Probes and fills are registered before
// they reach the RAMs, so a probe returns its hit two cycles later. A fill
// overwrites the entry the walker names (an entry whose A or D bit it has just
// set), else it takes a free way or the round-robin way.
module mln_mmu_l2tlb (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 probe_valid_i,
    input  mln_pkg::vpn_t        probe_vpn_i,
    input  mln_pkg::page_size_e  probe_size_i,
    input  mln_pkg::asid_t       probe_asid_i,
    output logic                 hit_o,
    output mln_mmu_pkg::l2_set_t hit_set_o,
    output mln_mmu_pkg::l2_way_t hit_way_o,
    output mln_pkg::tlb_entry_t  hit_entry_o,
    input  logic                 fill_valid_i,
    input  mln_pkg::tlb_entry_t  fill_entry_i,
    input  logic                 replace_valid_i,
    input  mln_mmu_pkg::l2_set_t replace_set_i,
    input  mln_mmu_pkg::l2_way_t replace_way_i,
    input  logic                 flush_valid_i,
    input  logic                 flush_all_addresses_i,
    input  logic                 flush_all_asids_i,
    input  mln_pkg::vpn_t        flush_vpn_i
);

  import mln_pkg::*;
  import mln_mmu_pkg::*;

  localparam int unsigned EntryWidth = $bits(tlb_entry_t);

  typedef logic [L2TlbWays-1:0] way_mask_t;

  // Fill way
  l2_set_t   probe_set;
  l2_set_t   fill_set;
  way_mask_t fill_row_valid;
  l2_way_t   fill_way;
  l2_way_t   round_robin_q;
  way_mask_t valid_q        [L2TlbSets];

  assign probe_set = l2_index(probe_vpn_i, probe_size_i);
  assign fill_set = l2_index(fill_entry_i.vpn, fill_entry_i.page_size);
  assign fill_row_valid = valid_q[fill_set];

  always_comb begin
    fill_way = round_robin_q;
    for (int way = L2TlbWays - 1; way >= 0; way--) begin
      if (!fill_row_valid[way]) begin
        fill_way = l2_way_t'(way);
      end
    end
    if (replace_valid_i && (replace_set_i == fill_set)) begin
      fill_way = replace_way_i;
    end
  end

  // RAM request register
  // The walker's state and the flush input reach the request in the cycle they
  // change, so the RAM address, enables and write data come from flops.
  way_mask_t  request_q;
  logic       request_write_q;
  l2_set_t    request_set_q;
  tlb_entry_t request_entry_q;
  logic       probe_q;
  vpn_t       probe_vpn_q;
  page_size_e probe_size_q;
  asid_t      probe_asid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      request_write_q <= 1'b0;
      request_set_q <= '0;
      probe_q <= 1'b0;
      probe_vpn_q <= '0;
      probe_size_q <= Page4K;
      probe_asid_q <= '0;
    end else begin
      probe_q <= probe_valid_i;
      request_write_q <= fill_valid_i;
      for (int way = 0; way < L2TlbWays; way++) begin
        request_q[way] <= probe_valid_i || (fill_valid_i && (fill_way == l2_way_t'(way)));
      end
      if (probe_valid_i || fill_valid_i) begin
        request_set_q <= fill_valid_i ? fill_set : probe_set;
      end
      if (probe_valid_i) begin
        probe_vpn_q  <= probe_vpn_i;
        probe_size_q <= probe_size_i;
        probe_asid_q <= probe_asid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      request_entry_q <= fill_entry_i;
    end
  end

  // Way RAMs
  tlb_entry_t [L2TlbWays-1:0] way_entry;

  for (genvar way = 0; way < L2TlbWays; way++) begin : gen_way
    logic [EntryWidth-1:0] rdata;

    mln_ram_1p #(
        .Depth(L2TlbSets),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (request_q[way]),
        .write_i(request_write_q),
        .addr_i (request_set_q),
        .wdata_i(request_entry_q),
        .rdata_o(rdata)
    );

    assign way_entry[way] = tlb_entry_t'(rdata);
  end

  // Compare
  logic       compare_q;
  l2_set_t    compare_set_q;
  vpn_t       compare_vpn_q;
  page_size_e compare_size_q;
  asid_t      compare_asid_q;
  way_mask_t  way_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q <= 1'b0;
      compare_set_q <= '0;
      compare_vpn_q <= '0;
      compare_size_q <= Page4K;
      compare_asid_q <= '0;
    end else begin
      compare_q <= probe_q;
      if (probe_q) begin
        compare_set_q  <= request_set_q;
        compare_vpn_q  <= probe_vpn_q;
        compare_size_q <= probe_size_q;
        compare_asid_q <= probe_asid_q;
      end
    end
  end

  // Stale duplicates can only come from page tables changed without
  // sfence.vma, so the lowest hitting way wins.
  always_comb begin
    hit_way_o   = '0;
    hit_entry_o = '0;
    for (int way = L2TlbWays - 1; way >= 0; way--) begin
      way_hit[way] = valid_q[compare_set_q][way] &&
          (way_entry[way].page_size == compare_size_q) &&
          vpn_in_page(way_entry[way].vpn, compare_vpn_q, compare_size_q) &&
          (way_entry[way].perm.global_page || (way_entry[way].asid == compare_asid_q));
      if (way_hit[way]) begin
        hit_way_o   = l2_way_t'(way);
        hit_entry_o = way_entry[way];
      end
    end
  end

  assign hit_o = compare_q && (|way_hit);
  assign hit_set_o = compare_set_q;

  // Valid bits
  l2_set_t flush_set_4k;
  l2_set_t flush_set_2m;
  l2_set_t flush_set_1g;

  assign flush_set_4k = l2_index(flush_vpn_i, Page4K);
  assign flush_set_2m = l2_index(flush_vpn_i, Page2M);
  assign flush_set_1g = l2_index(flush_vpn_i, Page1G);

  // An address flush clears every way of the three sets the page could sit in,
  // whatever the ASID, and any other flush clears everything. Both do more than
  // needed, which saves reading the tags and keeping global bits in flops.
  logic unused_flush_asids;

  assign unused_flush_asids = flush_all_asids_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < L2TlbSets; set++) begin
        valid_q[set] <= '0;
      end
      round_robin_q <= '0;
    end else if (flush_valid_i) begin
      for (int set = 0; set < L2TlbSets; set++) begin
        if (flush_all_addresses_i || (l2_set_t'(set) == flush_set_4k) ||
            (l2_set_t'(set) == flush_set_2m) || (l2_set_t'(set) == flush_set_1g)) begin
          valid_q[set] <= '0;
        end
      end
    end else begin
      // The entry turns valid as the RAM takes it, so no compare pairs the
      // new valid bit with the old entry.
      if (request_write_q) begin
        valid_q[request_set_q] <= valid_q[request_set_q] | request_q;
      end
      if (fill_valid_i) begin
        round_robin_q <= round_robin_q + l2_way_t'(1);
      end
    end
  end

  `MLN_ASSERT(probe_not_on_fill, !(probe_valid_i && fill_valid_i), clk_i, rst_ni)
  `MLN_ASSERT(request_single_write, request_write_q |-> $onehot(request_q), clk_i, rst_ni)
  `MLN_ASSERT(fill_not_on_flush, !(fill_valid_i && flush_valid_i), clk_i, rst_ni)
  `MLN_ASSERT(fill_page_size_legal, fill_valid_i |-> (fill_entry_i.page_size != 2'd3), clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(hit_known, hit_o, clk_i, rst_ni)

endmodule
