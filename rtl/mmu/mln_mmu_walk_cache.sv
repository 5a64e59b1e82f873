// Walk cache of non-leaf page-table entries

`include "mln_assert.svh"

// Eight flop entries, each naming the table one or two levels below the root
// that a VPN prefix leads to. A lookup returns the deepest hit, so a walk can
// start at level 0 or level 1 instead of the root. The answer comes from
// flops in the cycle after the lookup, because the walker and the walk cache
// are laid out apart, and the walker holds its lookup steady through its
// probes anyway.
module mln_mmu_walk_cache (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  mln_mmu_pkg::vpn_prefix_t       lookup_prefix_i,
    input  mln_pkg::asid_t                 lookup_asid_i,
    output logic                           hit_o,
    output mln_mmu_pkg::pt_level_e         hit_level_o,
    output mln_pkg::ppn_t                  hit_ppn_o,
    output logic                           hit_global_o,
    input  logic                           insert_valid_i,
    input  mln_mmu_pkg::walk_cache_entry_t insert_entry_i,
    input  logic                           flush_valid_i,
    input  logic                           flush_all_addresses_i,
    input  logic                           flush_all_asids_i,
    input  mln_mmu_pkg::vpn_prefix_t       flush_prefix_i,
    input  mln_pkg::asid_t                 flush_asid_i
);

  import mln_pkg::*;
  import mln_mmu_pkg::*;

  typedef logic [WalkCacheIndexWidth-1:0] index_t;

  logic              [WalkCacheEntries-1:0] valid_q;
  walk_cache_entry_t [WalkCacheEntries-1:0] entry_q;
  index_t                                   round_robin_q;

  // The prefix covers VPN[2] for a pointer to a level-1 table, VPN[2:1] below
  function automatic logic prefix_match(vpn_prefix_t entry_prefix, pt_level_e next_level,
                                        vpn_prefix_t prefix);
    logic high_equal;
    logic middle_equal;
    high_equal = entry_prefix[2*VpnPartWidth-1:VpnPartWidth] ==
        prefix[2*VpnPartWidth-1:VpnPartWidth];
    middle_equal = entry_prefix[VpnPartWidth-1:0] == prefix[VpnPartWidth-1:0];
    return high_equal && ((next_level == Level1) || middle_equal);
  endfunction

  // Lookup
  logic [WalkCacheEntries-1:0] deep_hit;
  logic [WalkCacheEntries-1:0] shallow_hit;

  always_comb begin
    for (int i = 0; i < WalkCacheEntries; i++) begin
      logic usable;
      usable = valid_q[i] &&
          prefix_match(entry_q[i].vpn_prefix, entry_q[i].next_level, lookup_prefix_i) &&
          (entry_q[i].global_page || (entry_q[i].asid == lookup_asid_i));
      deep_hit[i] = usable && (entry_q[i].next_level == Level0);
      shallow_hit[i] = usable && (entry_q[i].next_level == Level1);
    end
  end

  ppn_t hit_ppn;
  logic hit_global;

  always_comb begin
    logic [WalkCacheEntries-1:0] candidates;
    candidates = (|deep_hit) ? deep_hit : shallow_hit;
    hit_ppn = '0;
    hit_global = 1'b0;
    for (int i = WalkCacheEntries - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        hit_ppn = entry_q[i].ppn;
        hit_global = entry_q[i].global_page;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o        <= 1'b0;
      hit_level_o  <= Level1;
      hit_ppn_o    <= '0;
      hit_global_o <= 1'b0;
    end else begin
      hit_o        <= |{deep_hit, shallow_hit};
      hit_level_o  <= (|deep_hit) ? Level0 : Level1;
      hit_ppn_o    <= hit_ppn;
      hit_global_o <= hit_global;
    end
  end

  // Insert
  index_t insert_index;

  always_comb begin
    insert_index = round_robin_q;
    for (int i = WalkCacheEntries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        insert_index = index_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      round_robin_q <= '0;
    end else if (flush_valid_i) begin
      for (int i = 0; i < WalkCacheEntries; i++) begin
        if ((flush_all_addresses_i || prefix_match(
                entry_q[i].vpn_prefix, entry_q[i].next_level, flush_prefix_i
            )) && (flush_all_asids_i ||
                   (!entry_q[i].global_page && (entry_q[i].asid == flush_asid_i)))) begin
          valid_q[i] <= 1'b0;
        end
      end
    end else if (insert_valid_i) begin
      valid_q[insert_index] <= 1'b1;
      if (&valid_q) begin
        round_robin_q <= round_robin_q + index_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_valid_i && !flush_valid_i) begin
      entry_q[insert_index] <= insert_entry_i;
    end
  end

  `MLN_ASSERT(insert_not_on_flush, !(insert_valid_i && flush_valid_i), clk_i, rst_ni)
  `MLN_ASSERT(insert_level_legal, insert_valid_i |-> (insert_entry_i.next_level != Level2), clk_i,
              rst_ni)
  `MLN_ASSERT_KNOWN(hit_known, hit_o, clk_i, rst_ni)

endmodule
