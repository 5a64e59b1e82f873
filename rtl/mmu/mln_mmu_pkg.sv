// MMU types and Sv39 helpers

package mln_mmu_pkg;

  import mln_pkg::*;

  // Sizes
  localparam int unsigned DtlbEntries = 32;
  localparam int unsigned DtlbIndexWidth = 5;
  localparam int unsigned L2TlbSets = 256;
  localparam int unsigned L2TlbSetWidth = 8;
  localparam int unsigned L2TlbWays = 4;
  localparam int unsigned L2TlbWayWidth = 2;
  localparam int unsigned WalkCacheEntries = 8;
  localparam int unsigned WalkCacheIndexWidth = 3;

  // Sv39 page-table format
  localparam int unsigned VpnPartWidth = 9;
  localparam int unsigned PtePpnWidth = 44;
  localparam int unsigned PteReservedWidth = 10;
  localparam int unsigned PteBytesLog2 = 3;

  typedef logic [L2TlbSetWidth-1:0] l2_set_t;
  typedef logic [L2TlbWayWidth-1:0] l2_way_t;
  typedef logic [PtePpnWidth-1:0] pte_ppn_t;
  typedef logic [VpnWidth-VpnPartWidth-1:0] vpn_prefix_t;

  typedef struct packed {
    logic [PteReservedWidth-1:0] reserved;
    pte_ppn_t                    ppn;
    logic [1:0]                  software;
    logic                        dirty;
    logic                        accessed;
    logic                        global_page;
    logic                        user;
    logic                        execute;
    logic                        write;
    logic                        read;
    logic                        valid;
  } pte_t;

  // Level of the page table being read; a leaf at level N has page size N
  typedef enum logic [1:0] {
    Level0 = 2'd0,
    Level1 = 2'd1,
    Level2 = 2'd2
  } pt_level_e;

  typedef enum logic {
    SourceData,
    SourceInstr
  } walk_source_e;

  // Translation job handed to the walker, with the context it was made in
  typedef struct packed {
    walk_source_e    source;
    vpn_t            vpn;
    access_e access;
    logic            ad_allowed;
    priv_e           priv;
    logic            sum;
    logic            mxr;
  } walk_job_t;

  // Outcome of a data-side job, back to the DTLB
  typedef struct packed {
    logic       discarded;
    logic       page_fault;
    logic       access_fault;
    tlb_entry_t entry;
  } walk_result_t;

  // Non-leaf entry: the table for the next level down, reached through vpn_prefix
  typedef struct packed {
    pt_level_e   next_level;
    vpn_prefix_t vpn_prefix;
    asid_t       asid;
    logic        global_page;
    ppn_t        ppn;
  } walk_cache_entry_t;

  typedef enum logic [3:0] {
    WalkIdle,
    WalkProbe,
    WalkStart,
    WalkPteCheck,
    WalkPteRequest,
    WalkPteWait,
    WalkCasRequest,
    WalkCasWait,
    WalkFinish
  } walk_state_e;

  function automatic logic [VpnPartWidth-1:0] vpn_part(vpn_t vpn, pt_level_e level);
    unique case (level)
      Level2:  return vpn[3*VpnPartWidth-1:2*VpnPartWidth];
      Level1:  return vpn[2*VpnPartWidth-1:VpnPartWidth];
      default: return vpn[VpnPartWidth-1:0];
    endcase
  endfunction

  // A page of the given size contains the VPN
  function automatic logic vpn_in_page(vpn_t page_vpn, vpn_t vpn, page_size_e size);
    logic high_equal;
    logic middle_equal;
    logic low_equal;
    high_equal = page_vpn[3*VpnPartWidth-1:2*VpnPartWidth] == vpn[3*VpnPartWidth-1:2*VpnPartWidth];
    middle_equal = page_vpn[2*VpnPartWidth-1:VpnPartWidth] == vpn[2*VpnPartWidth-1:VpnPartWidth];
    low_equal = page_vpn[VpnPartWidth-1:0] == vpn[VpnPartWidth-1:0];
    unique case (size)
      Page1G:  return high_equal;
      Page2M:  return high_equal && middle_equal;
      default: return high_equal && middle_equal && low_equal;
    endcase
  endfunction

  // Two pages of possibly different sizes share an address
  function automatic logic pages_overlap(vpn_t vpn_a, page_size_e size_a, vpn_t vpn_b,
                                         page_size_e size_b);
    return vpn_in_page(vpn_a, vpn_b, (size_a > size_b) ? size_a : size_b);
  endfunction

  // Each page size has its own set index, with the next VPN bits folded in
  // so that strided pages spread over the sets
  function automatic l2_set_t l2_index(vpn_t vpn, page_size_e size);
    unique case (size)
      Page1G:
      return vpn[2*VpnPartWidth+L2TlbSetWidth-1:2*VpnPartWidth] ^ l2_set_t'(vpn[VpnWidth-1]);
      Page2M:
      return vpn[VpnPartWidth+L2TlbSetWidth-1:VpnPartWidth] ^
          vpn[VpnPartWidth+2*L2TlbSetWidth-1:VpnPartWidth+L2TlbSetWidth];
      default: return vpn[L2TlbSetWidth-1:0] ^ vpn[2*L2TlbSetWidth-1:L2TlbSetWidth];
    endcase
  endfunction

  // R, W, X with MXR, and the U bit against the privilege with SUM
  function automatic logic page_permitted(logic user, logic execute, logic write, logic read,
                                          access_e access, priv_e priv, logic sum, logic mxr);
    logic rights;
    unique case (access)
      AccessRead: rights = read || (mxr && execute);
      AccessWrite: rights = write;
      default: rights = execute;
    endcase
    if (priv == PrivU) begin
      return rights && user;
    end
    if (user) begin
      return rights && sum && (access != AccessExecute);
    end
    return rights;
  endfunction

  function automatic logic ad_update_needed(logic accessed, logic dirty, access_e access);
    return !accessed || ((access == AccessWrite) && !dirty);
  endfunction

  function automatic paddr_t page_paddr(ppn_t ppn, page_size_e size, paddr_t offset);
    paddr_t base;
    paddr_t offset_mask;
    base = {ppn, {PageOffsetWidth{1'b0}}};
    unique case (size)
      Page1G:  offset_mask = paddr_t'({(PageOffsetWidth + 2 * VpnPartWidth) {1'b1}});
      Page2M:  offset_mask = paddr_t'({(PageOffsetWidth + VpnPartWidth) {1'b1}});
      default: offset_mask = paddr_t'({PageOffsetWidth{1'b1}});
    endcase
    return (base & ~offset_mask) | (offset & offset_mask);
  endfunction

endpackage
