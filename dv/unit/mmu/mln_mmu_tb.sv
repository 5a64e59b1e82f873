// MMU smoke test: random lookups against the Sv39 model

module mln_mmu_tb;

  import mln_pkg::*;
  import mln_mmu_tb_pkg::*;

  localparam int unsigned NumDataOps = 24000;
  localparam int unsigned OpTimeout = 3000;
  localparam int unsigned MappingsPerSpace = 96;
  localparam int unsigned NumSpaces = 4;

  // Physical layout
  localparam longint unsigned TableRegion = 64'h00_8100_0000;
  localparam longint unsigned DeniedRegion = 64'h00_d000_0000;
  localparam longint unsigned DeniedSize = 64'h10_0000;
  localparam longint unsigned ErrorRegion = 64'h00_e000_0000;
  localparam longint unsigned ErrorSize = 64'h10_0000;

  localparam bit [63:0] PteValid = 64'h01;
  localparam bit [63:0] PteRead = 64'h02;
  localparam bit [63:0] PteWrite = 64'h04;
  localparam bit [63:0] PteExecute = 64'h08;
  localparam bit [63:0] PteUser = 64'h10;
  localparam bit [63:0] PteGlobal = 64'h20;
  localparam bit [63:0] PteAccessed = 64'h40;
  localparam bit [63:0] PteDirty = 64'h80;
  localparam bit [63:0] PteSoftware = 64'h100;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  csr_ctx_t        csr_ctx;
  logic            flush_valid = 1'b0;
  tlb_flush_t      flush;
  logic            shadow = 1'b0;
  logic            dtlb_req_valid = 1'b0;
  xlen_t           dtlb_req_vaddr;
  access_e         dtlb_req_access;
  logic            dtlb_req_ad_allowed;
  dtlb_rsp_t       dtlb_rsp;
  logic            dtlb_retry;
  logic            walk_req_valid = 1'b0;
  logic            walk_req_ready;
  walk_req_t       walk_req;
  logic            walk_rsp_valid;
  walk_rsp_t       walk_rsp;
  logic            ptw_req_valid;
  logic            ptw_req_ready = 1'b0;
  ptw_req_t        ptw_req;
  logic            ptw_rsp_valid = 1'b0;
  ptw_rsp_t        ptw_rsp;
  hpm_increments_t hpm;

  mln_mmu dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .flush_i              (shadow),
      .csr_ctx_i            (csr_ctx),
      .tlb_flush_valid_i    (flush_valid),
      .tlb_flush_i          (flush),
      .dtlb_req_valid_i     (dtlb_req_valid),
      .dtlb_req_vaddr_i     (dtlb_req_vaddr),
      .dtlb_req_access_i    (dtlb_req_access),
      .dtlb_req_ad_allowed_i(dtlb_req_ad_allowed),
      .dtlb_rsp_o           (dtlb_rsp),
      .dtlb_retry_o         (dtlb_retry),
      .walk_req_valid_i     (walk_req_valid),
      .walk_req_ready_o     (walk_req_ready),
      .walk_req_i           (walk_req),
      .walk_rsp_valid_o     (walk_rsp_valid),
      .walk_rsp_o           (walk_rsp),
      .ptw_req_valid_o      (ptw_req_valid),
      .ptw_req_ready_i      (ptw_req_ready),
      .ptw_req_o            (ptw_req),
      .ptw_rsp_valid_i      (ptw_rsp_valid),
      .ptw_rsp_i            (ptw_rsp),
      .hpm_o                (hpm)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned reason_count[NumReasons];
  int unsigned level_count[3];
  int unsigned itlb_reason_count[NumReasons];
  int unsigned flush_form_count[4];
  int unsigned flush_in_walk = 0;
  int unsigned cas_count = 0;
  int unsigned cas_interfered = 0;
  int unsigned ad_needed_count = 0;
  int unsigned stale_ad_count = 0;
  int unsigned miss_answers = 0;
  int unsigned shadow_kills = 0;
  int unsigned shadow_misses = 0;
  int unsigned shadow_counted = 0;
  int unsigned walks_cancelled = 0;
  int unsigned leaf_cancels = 0;
  int unsigned swaps_withdrawn = 0;
  int unsigned random_cancels = 0;
  int unsigned hold_checks = 0;
  int unsigned itlb_checks = 0;
  int unsigned itlb_accepted = 0;
  int unsigned data_checks = 0;
  int unsigned edits = 0;
  int unsigned pointer_edits = 0;
  int unsigned asid_switches = 0;
  longint unsigned hpm_dtlb_miss = 0;
  longint unsigned hpm_itlb_miss = 0;
  longint unsigned hpm_walk = 0;

  function automatic bit coin();
    return $urandom_range(0, 1) == 1;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) cycle++;

  page_memory memory;
  sv39_model  model;

  // ---------------------------------------------------------------------------
  // Page tables
  // ---------------------------------------------------------------------------

  typedef enum int {
    RegionNormal,
    RegionError,
    RegionDenied
  } region_e;

  typedef struct {
    longint unsigned pte_addr;
    int              space;
    bit              global_page;
    bit              leaf;
    longint unsigned vaddr;
    int              level;
  } slot_t;

  longint unsigned next_table    [          3];
  longint unsigned roots         [NumSpaces+1];
  longint unsigned global_table;
  slot_t           slots         [          $];
  slot_t           pointer_slots [          $];
  int              mapping_space;
  longint unsigned space_vaddrs  [NumSpaces+1] [$];

  function automatic longint unsigned new_table(region_e region);
    longint unsigned page = next_table[region];
    next_table[region] += 4096;
    return page;
  endfunction

  function automatic bit in_bad_region(longint unsigned addr);
    return (addr >= ErrorRegion && addr < ErrorRegion + ErrorSize) ||
        (addr >= DeniedRegion && addr < DeniedRegion + DeniedSize);
  endfunction

  function automatic longint unsigned vpn_index(longint unsigned vaddr, int level);
    return (vaddr >> (12 + 9 * level)) & 64'h1ff;
  endfunction

  function automatic longint unsigned make_vaddr(longint unsigned vpn2, longint unsigned vpn1,
                                                 longint unsigned vpn0, longint unsigned offset);
    longint unsigned vaddr;
    vaddr = (vpn2 << 30) | (vpn1 << 21) | (vpn0 << 12) | offset;
    if (vpn2[8]) vaddr |= ~((64'd1 << 39) - 1);
    return vaddr;
  endfunction

  function automatic bit [63:0] pointer_pte(longint unsigned table_addr);
    return ((table_addr >> 12) << 10) | PteValid;
  endfunction

  // Descends from a table at table_level to the table for level, making
  // pointers on the way. Returns 0 when the path is taken by something else.
  function automatic bit map_page(longint unsigned table_addr, int table_level,
                                  longint unsigned vaddr, int level, bit [63:0] leaf,
                                  region_e last_table_region, output longint unsigned leaf_addr);
    longint unsigned current = table_addr;
    for (int l = table_level; l > level; l--) begin
      longint unsigned addr = current + vpn_index(vaddr, l) * 8;
      bit [63:0] pte = memory.read(addr);
      bit created = 0;
      if (pte == 0) begin
        pte = pointer_pte(new_table((l == level + 1) ? last_table_region : RegionNormal));
        memory.write(addr, pte);
        created = 1;
        if (table_level == 2 && last_table_region == RegionNormal) begin
          pointer_slots.push_back('{pte_addr: addr, space: mapping_space, global_page: 0,
                                  leaf: 0, vaddr: vaddr, level: l});
        end
      end else if ((pte & 64'hffc0_0000_0000_00df) != PteValid) begin
        return 0;
      end
      current = longint'(pte[53:10]) << 12;
      if (!created && in_bad_region(current)) return 0;
    end
    leaf_addr = current + vpn_index(vaddr, level) * 8;
    if (memory.read(leaf_addr) != 0) return 0;
    memory.write(leaf_addr, leaf);
    return 1;
  endfunction

  function automatic bit [63:0] random_leaf(int level, bit global_page);
    bit [63:0] pte;
    longint unsigned ppn;
    case ($urandom_range(
        0, 5
    ))
      0: pte = PteRead;
      1: pte = PteRead | PteWrite;
      2: pte = PteRead | PteExecute;
      3: pte = PteExecute;
      4: pte = PteRead | PteWrite | PteExecute;
      default: pte = PteRead | PteWrite;
    endcase
    pte |= PteValid;
    if (coin()) pte |= PteUser;
    if (global_page) pte |= PteGlobal;
    if ($urandom_range(0, 4) != 0) pte |= PteAccessed;
    if ($urandom_range(0, 2) != 0) pte |= PteDirty;
    ppn = {$urandom, $urandom} & ((64'd1 << 28) - 1);
    ppn &= ~((64'd1 << (9 * level)) - 1);
    return pte | (ppn << 10);
  endfunction

  typedef enum int {
    KindLeaf,
    KindInvalid,
    KindWriteOnly,
    KindReservedBits,
    KindMisaligned,
    KindLeafTooWide,
    KindErrorTable,
    KindDeniedTable,
    KindPointerAsLeaf,
    KindPointerBits,
    KindPointerTooWide,
    NumKinds
  } kind_e;

  int unsigned fresh_path = 0;

  // Bad kinds are taken in turn, so that every one is built in every run
  int unsigned bad_edits = 0;

  function automatic longint unsigned random_space_vaddr(bit global_page, int level);
    longint unsigned vpn2;
    longint unsigned vpn1;
    longint unsigned vpn0;
    if (global_page) begin
      vpn2 = 64'h1ff;
    end else if (level == 2) begin
      // Root slots kept for gigapages
      vpn2 = 4 + longint'($urandom_range(0, 3)) + (coin() ? 64'h100 : 0);
    end else begin
      case ($urandom_range(
          0, 4
      ))
        0: vpn2 = 0;
        1: vpn2 = 1;
        2: vpn2 = 2;
        3: vpn2 = 64'h100;
        default: vpn2 = 64'h1fe;
      endcase
    end
    vpn1 = (coin() ? 64'h100 : 0) + longint'($urandom_range(0, 5));
    vpn0 = (coin() ? 64'h100 : 0) + longint'($urandom_range(0, 20));
    return make_vaddr(vpn2, vpn1, vpn0, 0);
  endfunction

  // A leaf or a broken entry, chosen so that every fault of the walk appears
  function automatic void add_mapping(int space, int level, bit global_page);
    bit [63:0] leaf;
    longint unsigned vaddr;
    longint unsigned leaf_addr;
    longint unsigned table_addr = global_page ? global_table : roots[space];
    int table_level = global_page ? 1 : 2;
    region_e region = RegionNormal;
    bit is_leaf = 1;
    kind_e kind = KindLeaf;

    if ($urandom_range(0, 9) < 3) begin
      kind = kind_e'(1 + bad_edits % (NumKinds - 1));
      bad_edits++;
    end
    if (global_page) kind = KindLeaf;
    if (kind == KindMisaligned && level == 0) level = 1;
    if (kind inside {KindPointerAsLeaf, KindPointerBits, KindPointerTooWide} && level == 0) begin
      level = $urandom_range(0, 3) == 0 ? 0 : 1;
    end
    if (kind inside {KindErrorTable, KindDeniedTable}) level = 0;
    if (level > table_level) return;

    vaddr = random_space_vaddr(global_page, level);
    leaf  = random_leaf(level, global_page);
    case (kind)
      KindInvalid: leaf &= ~PteValid;
      KindWriteOnly: leaf = (leaf & ~PteRead) | PteWrite;
      KindReservedBits: leaf |= 64'd1 << $urandom_range(54, 63);
      KindMisaligned: leaf |= 64'd1 << (10 + $urandom_range(0, 9 * level - 1));
      KindLeafTooWide: leaf |= 64'd1 << $urandom_range(38, 53);
      KindErrorTable, KindDeniedTable: begin
        // A new level-0 table, so the leaf sits in the bad region
        region = (kind == KindErrorTable) ? RegionError : RegionDenied;
        vaddr = make_vaddr(vpn_index(vaddr, 2), 64'h80 + (longint'(fresh_path) & 63), 0, 0) +
            (longint'($urandom_range(0, 20)) << 12);
        fresh_path++;
      end
      KindPointerAsLeaf: begin
        leaf = pointer_pte(new_table(RegionNormal));
        is_leaf = 0;
      end
      KindPointerBits: begin
        leaf = pointer_pte(new_table(RegionNormal));
        case ($urandom_range(
            0, 2
        ))
          0: leaf |= PteUser;
          1: leaf |= PteAccessed;
          default: leaf |= PteDirty;
        endcase
        is_leaf = 0;
      end
      KindPointerTooWide: begin
        leaf = pointer_pte(new_table(RegionNormal)) | (64'd1 << $urandom_range(38, 53));
        is_leaf = 0;
      end
      default: ;
    endcase

    // Fill the table below a broken pointer so that only the pointer faults
    if (!is_leaf) begin
      longint unsigned below = (longint'(leaf[37:10]) << 12) + vpn_index(vaddr, level - 1) * 8;
      if (level > 0) memory.write(below, random_leaf(level - 1, 0) | PteAccessed | PteDirty);
    end

    mapping_space = space;
    if (!map_page(table_addr, table_level, vaddr, level, leaf, region, leaf_addr)) return;
    if (is_leaf && region == RegionNormal) begin
      slots.push_back('{pte_addr: leaf_addr, space: global_page ? 0 : space,
                      global_page: global_page, leaf: 1, vaddr: vaddr, level: level});
    end
    space_vaddrs[global_page?0 : space].push_back(vaddr);
  endfunction

  function automatic void build_tables();
    next_table[RegionNormal] = TableRegion;
    next_table[RegionError] = ErrorRegion;
    next_table[RegionDenied] = DeniedRegion;
    global_table = new_table(RegionNormal);
    for (int space = 1; space <= NumSpaces; space++) begin
      roots[space] = new_table(RegionNormal);
      memory.write(roots[space] + 64'h1ff * 8, pointer_pte(global_table) | PteGlobal);
    end
    for (int space = 1; space <= NumSpaces; space++) begin
      for (int i = 0; i < MappingsPerSpace; i++) begin
        int level;
        case ($urandom_range(
            0, 9
        ))
          0, 1: level = 1;
          2: level = 2;
          default: level = 0;
        endcase
        add_mapping(space, level, 0);
      end
    end
    for (int i = 0; i < 24; i++) begin
      add_mapping(1, $urandom_range(0, 3) == 0 ? 1 : 0, 1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Context and PMP
  // ---------------------------------------------------------------------------

  int current_space;

  function automatic void set_pmp(bit deny_tables);
    csr_ctx.pmp = '0;
    csr_ctx.pmp.cfg[0] = '{
        lock: 1'b0,
        reserved: 2'b0,
        mode: PmpNapot,
        execute: 1'b0,
        write: 1'b0,
        read: !deny_tables
    };
    csr_ctx.pmp.addr[0] = (PaWidth - 2)'((DeniedRegion >> 2) | ((DeniedSize >> 3) - 1));
    csr_ctx.pmp.cfg[15] = '{
        lock: 1'b0,
        reserved: 2'b0,
        mode: PmpNapot,
        execute: 1'b1,
        write: 1'b1,
        read: 1'b1
    };
    csr_ctx.pmp.addr[15] = '1;
    model.pmp = csr_ctx.pmp;
  endfunction

  function automatic void set_context(int space, priv_e priv, priv_e data_priv, bit sum, bit mxr);
    current_space = space;
    csr_ctx.satp.mode = (space == 0) ? SatpBare : SatpSv39;
    csr_ctx.satp.asid = asid_t'(space == 0 ? 0 : space * 16'h1111);
    csr_ctx.satp.ppn = (space == 0) ? '0 : 44'(roots[space] >> 12);
    csr_ctx.priv = priv;
    csr_ctx.data_priv = data_priv;
    csr_ctx.sum = sum;
    csr_ctx.mxr = mxr;
  endfunction

  // ---------------------------------------------------------------------------
  // Page-table port: a memory with random latency and an error region
  // ---------------------------------------------------------------------------

  logic                   ptw_busy = 1'b0;
  bit                     ptw_early;
  bit              [63:0] ptw_early_data;
  int unsigned            ptw_reads = 0;
  int                     ptw_force_delay = 0;
  bit                     ptw_interfere = 1;
  longint unsigned        ptw_watch_addr = '1;
  bit                     ptw_watch_hit = 0;
  ptw_req_t               ptw_pending;
  int                     ptw_delay;

  // The DTLB's data job and its cancel, followed from the ports
  bit                     data_lookup_q = 0;
  bit                     data_walk_waiting = 0;
  bit                     data_walk_cancelled = 0;
  bit                     swap_offered = 0;
  bit                     swap_offer_cancelled = 0;

  // Data and instruction requesters, as seen by the checks
  typedef enum int {
    DataIdle,
    DataLookup,
    DataWaitRetry,
    DataHold,
    DataPause
  } data_state_e;

  typedef enum int {
    ShadowNone,
    ShadowRequest,
    ShadowLookup
  } shadow_e;

  bit directed_phase = 1;

  typedef struct {
    xlen_t           vaddr;
    access_e access;
    bit              ad_allowed;
    longint unsigned start;
    int              lookups;
    dtlb_rsp_t       first_rsp;
    int              wait_cycles;
    shadow_e         shadow;
  } data_op_t;

  data_state_e     data_state = DataIdle;
  data_op_t        data_op;
  bit              itlb_busy = 0;
  bit              directed_ad_allowed = 0;
  bit              itlb_accepted_flag = 0;
  walk_req_t       itlb_op;
  priv_e           itlb_priv;
  longint unsigned itlb_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      ptw_busy = 1'b0;
      data_lookup_q = 1'b0;
      data_walk_waiting = 1'b0;
      data_walk_cancelled = 1'b0;
      swap_offered = 1'b0;
      swap_offer_cancelled = 1'b0;
      if (ptw_req_valid || walk_req_ready || walk_rsp_valid || dtlb_retry) begin
        fail("a valid or ready output is high during reset");
      end
    end else begin
      automatic bit waiting = data_walk_waiting && !dtlb_retry;

      // A data job waits from its missed lookup until the cycle before its
      // retry, and a shadow cycle in that time cancels it until it ends. No
      // swap may be offered for it from then on, but one offered earlier is
      // held. While an instruction job is in the walker, a swap is its own.
      data_walk_cancelled = waiting && (data_walk_cancelled || shadow);
      if (ptw_req_valid && ptw_req.compare_swap && !swap_offered) begin
        swap_offer_cancelled = data_walk_cancelled && !itlb_accepted_flag;
      end
      swap_offered = ptw_req_valid && ptw_req.compare_swap && !ptw_req_ready;
      if (data_lookup_q && !shadow && !dtlb_rsp.hit && !waiting) begin
        waiting = 1'b1;
        data_walk_cancelled = 1'b0;
      end
      data_walk_waiting = waiting;
      data_lookup_q = dtlb_req_valid && !shadow;

      if (ptw_req_valid && ptw_req_ready) begin
        bit partial;
        if (ptw_busy) fail("second page-table request while one is outstanding");
        if (ptw_req.addr[2:0] != 0) fail("misaligned PTE address");
        if (!pmp_model_allow(
                csr_ctx.pmp, longint'(ptw_req.addr), 8, AccessRead, PrivS, partial
            )) begin
          fail($sformatf("PTE read at %h denied by PMP was sent", ptw_req.addr));
        end
        if (ptw_req.compare_swap) begin
          automatic bit [63:0] changed = ptw_req.expected ^ ptw_req.swap_data;
          if ((changed & ~(PteAccessed | PteDirty)) != 0 || changed == 0 ||
              !ptw_req.swap_data[6]) begin
            fail($sformatf("bad A/D update %h -> %h", ptw_req.expected, ptw_req.swap_data));
          end
          if (!((data_state != DataIdle && data_op.ad_allowed) ||
                (itlb_busy && itlb_op.ad_allowed) || directed_ad_allowed)) begin
            fail($sformatf(
                 "A/D update at %h while no requester allows it (data %s %h %b, instr %b %h %b)",
                 ptw_req.addr,
                 data_state.name(),
                 data_op.vaddr,
                 data_op.ad_allowed,
                 itlb_busy,
                 itlb_op.vpn,
                 itlb_op.ad_allowed
                 ));
          end
          if (swap_offer_cancelled) begin
            fail($sformatf("A/D update at %h for a data walk cancelled before the swap was offered",
                           ptw_req.addr));
          end
          cas_count++;
        end
        ptw_busy = 1'b1;
        ptw_pending = ptw_req;
        ptw_early = coin() || (ptw_force_delay != 0);
        ptw_early_data = memory.read(longint'(ptw_req.addr));
        if (longint'(ptw_req.addr) == ptw_watch_addr) ptw_watch_hit = 1'b1;
        if (!ptw_req.compare_swap) ptw_reads++;
        ptw_delay = $urandom_range(0, 2) == 0 ? $urandom_range(5, 30) : $urandom_range(0, 3);
        if (ptw_force_delay != 0) ptw_delay = ptw_force_delay;
      end else if (ptw_rsp_valid) begin
        ptw_busy = 1'b0;
      end
    end
  end

  task automatic ptw_negedge();
    ptw_rsp_valid = 1'b0;
    ptw_rsp = '0;
    if (rst_n && ptw_busy) begin
      if (ptw_delay == 0) begin
        longint unsigned addr = longint'(ptw_pending.addr);
        ptw_rsp_valid = 1'b1;
        if (memory.is_error(addr)) begin
          ptw_rsp.access_fault = 1'b1;
          ptw_rsp.data = {$urandom, $urandom};
        end else if (ptw_pending.compare_swap) begin
          bit [63:0] old;
          if ($urandom_range(0, 4) == 0 && ptw_interfere) begin
            memory.write(addr, memory.read(addr) ^ PteSoftware);
            cas_interfered++;
          end
          old = memory.read(addr);
          if (old == ptw_pending.expected) memory.write(addr, ptw_pending.swap_data);
          ptw_rsp.data = old;
        end else begin
          // Some reads return what memory held when they were accepted
          ptw_rsp.data = ptw_early ? ptw_early_data : memory.read(addr);
        end
      end else begin
        ptw_delay--;
      end
    end
    ptw_req_ready = ($urandom_range(0, 3) != 0);
  endtask

  // ---------------------------------------------------------------------------
  // Instruction-side walks
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      hpm_dtlb_miss += longint'(hpm[HpmDtlbMiss]);
      if (shadow && hpm[HpmDtlbMiss] != 0) shadow_counted++;
      hpm_itlb_miss += longint'(hpm[HpmItlbMiss]);
      hpm_walk += longint'(hpm[HpmWalk]);
      if (walk_req_valid && walk_req_ready) begin
        itlb_accepted_flag = 1'b1;
        itlb_accepted++;
      end
      if (walk_rsp_valid) begin
        if (!itlb_busy || !itlb_accepted_flag) fail("walk response without a request");
        check_itlb();
        itlb_busy = 1'b0;
        itlb_accepted_flag = 1'b0;
      end
    end
  end

  function automatic void check_itlb();
    model_result_t   expected;
    longint unsigned vaddr;
    longint unsigned mask;
    longint unsigned paddr;
    itlb_checks++;
    vaddr = make_vaddr(
        longint'(itlb_op.vpn) >> 18,
        (longint'(itlb_op.vpn) >> 9) & 64'h1ff,
        longint'(itlb_op.vpn) & 64'h1ff,
        0
    );
    if (csr_ctx.satp.mode != SatpSv39) begin
      if (!walk_rsp.access_fault || walk_rsp.page_fault) fail("walk without Sv39 not refused");
      return;
    end
    expected =
        model.translate(vaddr, AccessExecute, itlb_priv, csr_ctx.sum, csr_ctx.mxr, csr_ctx.satp);
    itlb_reason_count[expected.reason]++;
    if (walk_rsp.page_fault != expected.page_fault ||
        walk_rsp.access_fault != expected.access_fault) begin
      fail($sformatf(
           "itlb %h: faults %b%b, model %b%b (%s)",
           vaddr,
           walk_rsp.page_fault,
           walk_rsp.access_fault,
           expected.page_fault,
           expected.access_fault,
           expected.reason.name()
           ));
      return;
    end
    if (expected.page_fault || expected.access_fault) return;
    if (expected.ad_needed && !itlb_op.ad_allowed) begin
      if (!walk_rsp.ad_needed) fail($sformatf("itlb %h: A clear but no ad_needed", vaddr));
    end else if (walk_rsp.ad_needed) begin
      if (itlb_op.ad_allowed) fail($sformatf("itlb %h: ad_needed although allowed", vaddr));
      else stale_ad_count++;
    end else if (expected.ad_needed) begin
      fail($sformatf("itlb %h: translation with A clear in memory", vaddr));
    end
    mask  = (64'd1 << (12 + 9 * expected.level)) - 1;
    paddr = ((longint'(walk_rsp.entry.ppn) << 12) & ~mask) | (vaddr & mask);
    if (int'(walk_rsp.entry.page_size) != expected.level || paddr != expected.paddr ||
        walk_rsp.entry.perm.read != expected.pte[1] ||
        walk_rsp.entry.perm.write != expected.pte[2] ||
        walk_rsp.entry.perm.execute != expected.pte[3] ||
        walk_rsp.entry.perm.user != expected.pte[4] ||
        walk_rsp.entry.perm.global_page != expected.global_page ||
        (walk_rsp.entry.perm.accessed && !expected.pte[6]) ||
        (!expected.global_page && walk_rsp.entry.asid != csr_ctx.satp.asid) ||
        (((longint'(walk_rsp.entry.vpn) ^ (vaddr >> 12)) & ~(mask >> 12) & ((64'd1 << 27) - 1)) !=
         0)) begin
      fail($sformatf(
           "itlb %h: entry vpn %h asid %h ppn %h size %0d perm %b, model level %0d paddr %h pte %h",
           vaddr,
           walk_rsp.entry.vpn,
           walk_rsp.entry.asid,
           walk_rsp.entry.ppn,
           walk_rsp.entry.page_size,
           walk_rsp.entry.perm,
           expected.level,
           expected.paddr,
           expected.pte
           ));
    end
  endfunction

  function automatic longint unsigned pick_vaddr();
    longint unsigned vaddr;
    int space = (current_space == 0) ? $urandom_range(1, NumSpaces) : current_space;
    case ($urandom_range(
        0, 19
    ))
      0: vaddr = {$urandom, $urandom};
      1: vaddr = random_space_vaddr(coin(), 0);
      2, 3: vaddr = space_vaddrs[0][$urandom_range(0, space_vaddrs[0].size()-1)];
      default: vaddr = space_vaddrs[space][$urandom_range(0, space_vaddrs[space].size()-1)];
    endcase
    vaddr += longint'($urandom_range(0, 511)) << 3;
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2, 3: vaddr += longint'($urandom_range(0, 511)) << 12;
      4, 5: vaddr += longint'($urandom_range(0, 511)) << 21;
      6: vaddr ^= 64'd1 << 38;
      7: vaddr ^= 64'd1 << $urandom_range(39, 63);
      default: ;
    endcase
    return vaddr;
  endfunction

  task automatic itlb_negedge();
    if (itlb_accepted_flag) walk_req_valid = 1'b0;
    if (!itlb_busy && rst_n && csr_ctx.satp.mode == SatpSv39 && csr_ctx.priv != PrivM &&
        $urandom_range(
            0, 30
        ) == 0) begin
      longint unsigned vaddr = pick_vaddr();
      itlb_op.vpn = vpn_t'(vaddr >> 12);
      itlb_op.access = AccessExecute;
      itlb_op.ad_allowed = coin();
      itlb_priv = csr_ctx.priv;
      itlb_start = cycle;
      walk_req = itlb_op;
      walk_req_valid = 1'b1;
      itlb_busy = 1'b1;
    end
    if (itlb_busy && cycle - itlb_start > longint'(OpTimeout)) begin
      fail("instruction walk never answered");
      itlb_busy = 1'b0;
      walk_req_valid = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Data-side lookups
  // ---------------------------------------------------------------------------

  function automatic bit check_data(dtlb_rsp_t rsp);
    model_result_t expected;
    data_checks++;
    expected = model.translate(data_op.vaddr, data_op.access, csr_ctx.data_priv, csr_ctx.sum,
                               csr_ctx.mxr, csr_ctx.satp);
    reason_count[expected.reason]++;
    if (expected.page_fault || expected.access_fault) begin
      if (rsp.page_fault != expected.page_fault || rsp.access_fault != expected.access_fault ||
          rsp.ad_needed) begin
        fail($sformatf(
             "dtlb %h %s: faults %b%b%b, model %b%b (%s)",
             data_op.vaddr,
             data_op.access.name(),
             rsp.page_fault,
             rsp.access_fault,
             rsp.ad_needed,
             expected.page_fault,
             expected.access_fault,
             expected.reason.name()
             ));
      end
      return 0;
    end
    if (rsp.page_fault || rsp.access_fault) begin
      fail($sformatf(
           "dtlb %h %s: fault %b%b, model translates to %h (%s)",
           data_op.vaddr,
           data_op.access.name(),
           rsp.page_fault,
           rsp.access_fault,
           expected.paddr,
           expected.reason.name()
           ));
      return 0;
    end
    if (expected.ad_needed && !data_op.ad_allowed) begin
      if (!rsp.ad_needed) fail($sformatf("dtlb %h: A/D clear but no ad_needed", data_op.vaddr));
      ad_needed_count++;
      return 1;
    end
    if (rsp.ad_needed) begin
      if (data_op.ad_allowed) fail($sformatf("dtlb %h: ad_needed although allowed", data_op.vaddr));
      stale_ad_count++;
      return 1;
    end
    if (expected.ad_needed) begin
      fail($sformatf("dtlb %h: translation with A/D clear in memory", data_op.vaddr));
    end
    if (longint'(rsp.paddr) != expected.paddr) begin
      fail($sformatf("dtlb %h: paddr %h, model %h", data_op.vaddr, rsp.paddr, expected.paddr));
    end
    if (expected.reason == ReasonOk) level_count[expected.level]++;
    return 0;
  endfunction

  int unsigned data_ops_done = 0;

  // Now and then the cycle of the request (E1) or of the lookup (E2) is the
  // shadow cycle of a flush. The operation is then killed and presented again
  // later, as the pipeline would execute it again.
  task automatic present_data();
    dtlb_req_valid = 1'b1;
    dtlb_req_vaddr = data_op.vaddr;
    dtlb_req_access = data_op.access;
    dtlb_req_ad_allowed = data_op.ad_allowed;
    data_op.lookups++;
    data_op.shadow = ShadowNone;
    if (!directed_phase && $urandom_range(0, 15) == 0) begin
      data_op.shadow = coin() ? ShadowRequest : ShadowLookup;
    end
    shadow = data_op.shadow == ShadowRequest;
    data_state = DataLookup;
  endtask

  // Context changes wait for a cycle without a lookup, as CSR writes do
  bit lookup_in_flight = 0;

  task automatic data_negedge();
    data_state_e waited = data_state;
    lookup_in_flight = dtlb_req_valid;
    dtlb_req_valid   = 1'b0;
    dtlb_req_vaddr   = {$urandom, $urandom};
    shadow           = 1'b0;
    case (data_state)
      DataLookup: begin
        data_op.first_rsp   = dtlb_rsp;
        data_op.wait_cycles = $urandom_range(0, 3) == 0 ? $urandom_range(1, 6) : 0;
        if (data_op.shadow != ShadowNone) begin
          // Killed: an answer in the shadow cycle is not used
          shadow = data_op.shadow == ShadowLookup;
          if (shadow && !dtlb_rsp.hit) shadow_misses++;
          shadow_kills++;
          data_op.wait_cycles = $urandom_range(1, 4);
          data_state = DataPause;
        end else if (!dtlb_rsp.hit) begin
          miss_answers++;
          data_state = DataWaitRetry;
        end else if (check_data(dtlb_rsp)) begin
          // The operation becomes the oldest and asks again
          data_op.ad_allowed = 1'b1;
          data_state = DataPause;
        end else begin
          data_state = DataHold;
        end
      end
      DataHold, DataWaitRetry, DataPause: begin
        if (dtlb_rsp != data_op.first_rsp) fail("DTLB answer changed without a new request");
        hold_checks++;
      end
      default: ;
    endcase

    case (data_state)
      DataWaitRetry: begin
        if (dtlb_retry) begin
          present_data();
        end else if (waited == DataWaitRetry && !directed_phase &&
                     $urandom_range(0, 199) == 0) begin
          // A trap after the lookup cycle cancels the access, which runs
          // again after the retry
          shadow = 1'b1;
          random_cancels++;
        end
      end
      DataHold: begin
        if (data_op.wait_cycles == 0) begin
          data_state = DataIdle;
          data_ops_done++;
        end else begin
          data_op.wait_cycles--;
        end
      end
      DataPause: begin
        if (data_op.wait_cycles == 0) present_data();
        else data_op.wait_cycles--;
      end
      default: ;
    endcase

    if (data_state != DataIdle && cycle - data_op.start > longint'(OpTimeout)) begin
      fail($sformatf("data lookup %h never finished", data_op.vaddr));
      data_state = DataIdle;
    end
  endtask

  task automatic start_data(longint unsigned vaddr, access_e access, bit ad_allowed);
    data_op = '{
        vaddr: vaddr,
        access : access,
        ad_allowed: ad_allowed,
        start: cycle,
        lookups: 0,
        first_rsp: '0,
        wait_cycles: 0,
        shadow: ShadowNone
    };
    present_data();
  endtask

  // ---------------------------------------------------------------------------
  // Page-table edits with the sfence.vma that covers them
  // ---------------------------------------------------------------------------

  task automatic issue_flush(bit all_addresses, bit all_asids, longint unsigned vaddr, int space);
    flush.all_addresses = all_addresses;
    flush.all_asids = all_asids;
    flush.vpn = vpn_t'(vaddr >> 12);
    flush.asid = asid_t'(space * 16'h1111);
    flush_valid = 1'b1;
    flush_form_count[{all_addresses, all_asids}]++;
    if (ptw_busy || data_state == DataWaitRetry || itlb_busy) flush_in_walk++;
  endtask

  // A pointer of one address space turns invalid or valid again
  task automatic edit_pointer();
    slot_t slot = pointer_slots[$urandom_range(0, pointer_slots.size()-1)];
    memory.write(slot.pte_addr, memory.read(slot.pte_addr) ^ PteValid);
    edits++;
    pointer_edits++;
    issue_flush(1'b1, coin(), 0, slot.space);
  endtask

  task automatic edit_page_table();
    slot_t slot = slots[$urandom_range(0, slots.size()-1)];
    bit [63:0] pte = memory.read(slot.pte_addr);
    case ($urandom_range(
        0, 5
    ))
      0: pte ^= PteValid;
      1: pte ^= 64'd1 << $urandom_range(1, 4);
      2:
      pte = (pte & ~(64'hfff_ffff << 10)) |
          (((longint'({$urandom}) << (9 * slot.level)) & 64'hfff_ffff) << 10);
      3: pte &= ~(PteAccessed | PteDirty);
      4: pte ^= 64'd1 << 60;
      default: pte = (pte | PteValid) & ~(64'd1 << 60);
    endcase
    if (pte[0] && !pte[1] && !pte[3]) pte |= PteRead;
    memory.write(slot.pte_addr, pte);
    edits++;
    if (slot.global_page) begin
      issue_flush($urandom_range(0, 3) == 0, 1'b1, slot.vaddr, 0);
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: issue_flush(1'b0, 1'b0, slot.vaddr, slot.space);
        1: issue_flush(1'b0, 1'b1, slot.vaddr, slot.space);
        2: issue_flush(1'b1, 1'b0, slot.vaddr, slot.space);
        default: issue_flush(1'b1, 1'b1, slot.vaddr, slot.space);
      endcase
    end
  endtask

  // Switch address space, privilege or PMP while nothing is in flight
  task automatic switch_context();
    int space = ($urandom_range(0, 19) == 0) ? 0 : $urandom_range(1, NumSpaces);
    priv_e priv;
    priv_e data_priv;
    case ($urandom_range(
        0, 9
    ))
      0: priv = PrivM;
      1, 2, 3, 4: priv = PrivU;
      default: priv = PrivS;
    endcase
    data_priv = priv;
    if (priv == PrivM && coin()) data_priv = coin() ? PrivS : PrivU;
    if (space != current_space) asid_switches++;
    set_context(space, priv, data_priv, coin(), coin());
    // A satp write arrives as a full flush; ASIDs let the core skip it
    if ($urandom_range(0, 2) == 0) issue_flush(1'b1, 1'b1, 0, 0);
    if ($urandom_range(0, 40) == 0) begin
      set_pmp($urandom_range(0, 3) != 0);
      issue_flush(1'b1, 1'b1, 0, 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed checks of flush exactness in the DTLB and of the fault record
  // ---------------------------------------------------------------------------

  task automatic lookup_once(longint unsigned vaddr, access_e access, bit ad_allowed,
                             output dtlb_rsp_t rsp);
    directed_ad_allowed = ad_allowed;
    @(negedge clk);
    ptw_negedge();
    dtlb_req_valid = 1'b1;
    dtlb_req_vaddr = vaddr;
    dtlb_req_access = access;
    dtlb_req_ad_allowed = ad_allowed;
    @(negedge clk);
    ptw_negedge();
    dtlb_req_valid = 1'b0;
    rsp = dtlb_rsp;
    if (!rsp.hit) miss_answers++;
  endtask

  task automatic translate(longint unsigned vaddr, access_e access, bit ad_allowed,
                           output dtlb_rsp_t rsp);
    for (int attempt = 0; attempt < 8; attempt++) begin
      lookup_once(vaddr, access, ad_allowed, rsp);
      if (rsp.hit) return;
      for (int waited = 0; !dtlb_retry; waited++) begin
        if (waited > OpTimeout) begin
          fail($sformatf("directed lookup %h never retried", vaddr));
          return;
        end
        @(negedge clk);
        ptw_negedge();
      end
    end
    fail($sformatf("directed lookup %h kept missing", vaddr));
  endtask

  task automatic flush_now(bit all_addresses, bit all_asids, longint unsigned vaddr, int space);
    @(negedge clk);
    ptw_negedge();
    issue_flush(all_addresses, all_asids, vaddr, space);
    @(negedge clk);
    ptw_negedge();
    flush_valid = 1'b0;
  endtask

  task automatic directed();
    longint unsigned global_vaddr = make_vaddr(64'h1ff, 64'h1f0, 3, 0);
    longint unsigned local_vaddr = make_vaddr(3, 7, 9, 0);
    longint unsigned other_vaddr = make_vaddr(3, 7, 10, 0);
    longint unsigned fault_vaddr = make_vaddr(3, 7, 11, 0);
    longint unsigned clean_vaddr = make_vaddr(3, 7, 12, 0);
    longint unsigned leaf_addr;
    dtlb_rsp_t rsp;
    bit [63:0] pte;
    bit mapped;

    mapping_space = 1;
    mapped = map_page(
        global_table,
        1,
        global_vaddr,
        0,
        PteValid | PteRead | PteWrite | PteAccessed | PteDirty | (64'h91234 << 10),
        RegionNormal,
        leaf_addr
    );
    mapped &= map_page(
        roots[1],
        2,
        local_vaddr,
        0,
        PteValid | PteRead | PteWrite | PteAccessed | PteDirty | (64'h95678 << 10),
        RegionNormal,
        leaf_addr
    );
    mapped &= map_page(
        roots[1],
        2,
        other_vaddr,
        0,
        PteValid | PteRead | PteAccessed | (64'h95679 << 10),
        RegionNormal,
        leaf_addr
    );
    mapped &= map_page(
        roots[1], 2, fault_vaddr, 0, PteRead | (64'h9567a << 10), RegionNormal, leaf_addr
    );
    mapped &= map_page(
        roots[1],
        2,
        clean_vaddr,
        0,
        PteValid | PteRead | PteWrite | (64'h9567b << 10),
        RegionNormal,
        leaf_addr
    );
    if (!mapped) fail("directed pages could not be mapped");
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);

    // Warm up, then every page hits at once
    translate(global_vaddr, AccessRead, 0, rsp);
    translate(local_vaddr, AccessRead, 0, rsp);
    translate(other_vaddr, AccessRead, 0, rsp);
    lookup_once(global_vaddr, AccessRead, 0, rsp);
    if (!rsp.hit) fail("global page missed after its walk");

    // ASID flush keeps global entries
    flush_now(1'b1, 1'b0, 0, 1);
    lookup_once(global_vaddr, AccessRead, 0, rsp);
    if (!rsp.hit || rsp.paddr != 40'h91234000) fail("global entry lost by an ASID flush");
    lookup_once(local_vaddr, AccessRead, 0, rsp);
    if (rsp.hit) fail("entry of the flushed ASID survived");
    translate(local_vaddr, AccessRead, 0, rsp);
    translate(other_vaddr, AccessRead, 0, rsp);

    // Address flush removes one page only
    flush_now(1'b0, 1'b0, local_vaddr, 1);
    lookup_once(other_vaddr, AccessRead, 0, rsp);
    if (!rsp.hit) fail("address flush removed another page");
    lookup_once(local_vaddr, AccessRead, 0, rsp);
    if (rsp.hit) fail("address flush kept its page");
    translate(local_vaddr, AccessRead, 0, rsp);
    flush_now(1'b0, 1'b1, global_vaddr, 0);
    lookup_once(global_vaddr, AccessRead, 0, rsp);
    if (rsp.hit) fail("address flush for all ASIDs kept a global page");

    // A fault answers the repeated lookup once
    translate(fault_vaddr, AccessRead, 0, rsp);
    if (!rsp.page_fault) fail("invalid PTE gave no page fault");
    lookup_once(fault_vaddr, AccessRead, 0, rsp);
    if (rsp.hit) fail("fault was remembered past its repeated lookup");
    translate(fault_vaddr, AccessRead, 0, rsp);
    if (!rsp.page_fault) fail("invalid PTE gave no page fault the second time");

    // A and D: asked for, then set by compare-and-swap
    translate(clean_vaddr, AccessRead, 0, rsp);
    if (!rsp.ad_needed) fail("clear A bit gave no ad_needed");
    pte = memory.read(leaf_addr);
    if (pte[6]) fail("A set without permission to update");
    translate(clean_vaddr, AccessRead, 1, rsp);
    pte = memory.read(leaf_addr);
    if (rsp.ad_needed || !rsp.hit || !pte[6] || pte[7]) fail("read did not set A alone");
    translate(clean_vaddr, AccessWrite, 0, rsp);
    if (!rsp.ad_needed) fail("clear D bit gave no ad_needed for a write");
    translate(clean_vaddr, AccessWrite, 1, rsp);
    pte = memory.read(leaf_addr);
    if (rsp.ad_needed || rsp.paddr != 40'h9567b000 || !pte[7]) fail("write did not set D");

    walk_cache_directed();
    walk_cache_replacement_directed();
    flush_during_read_directed();
    cancel_during_read_directed();
    cancel_at_leaf_directed();
    replace_directed();
  endtask

  task automatic itlb_walk(longint unsigned vaddr, bit ad_allowed);
    @(negedge clk);
    ptw_negedge();
    itlb_op.vpn = vpn_t'(vaddr >> 12);
    itlb_op.access = AccessExecute;
    itlb_op.ad_allowed = ad_allowed;
    itlb_priv = csr_ctx.priv;
    itlb_start = cycle;
    walk_req = itlb_op;
    walk_req_valid = 1'b1;
    itlb_busy = 1'b1;
    for (int waited = 0; itlb_busy && waited < OpTimeout; waited++) begin
      @(negedge clk);
      ptw_negedge();
      if (itlb_accepted_flag) walk_req_valid = 1'b0;
    end
    if (itlb_busy) fail("directed instruction walk never answered");
    walk_req_valid = 1'b0;
    itlb_busy = 1'b0;
  endtask

  // After setting A, the walker overwrites the L2 entry it found with A clear,
  // so the next instruction-side lookup hits without a walk.
  task automatic replace_directed();
    longint unsigned vaddr = make_vaddr(3, 7, 13, 0);
    longint unsigned leaf_addr;
    int unsigned reads;
    dtlb_rsp_t rsp;

    mapping_space = 1;
    if (!map_page(
            roots[1],
            2,
            vaddr,
            0,
            PteValid | PteRead | PteWrite | PteExecute | (64'h9c001 << 10),
            RegionNormal,
            leaf_addr
        )) begin
      fail("replace page could not be mapped");
    end
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);
    flush_now(1'b1, 1'b1, 0, 0);
    translate(vaddr, AccessRead, 0, rsp);
    if (!rsp.ad_needed) fail("replace page: no ad_needed");
    translate(vaddr, AccessRead, 1, rsp);
    reads = ptw_reads;
    itlb_walk(vaddr, 1'b1);
    if (ptw_reads != reads)
      fail($sformatf("L2 kept the entry with A clear (%0d PTE reads)", ptw_reads - reads));
  endtask

  // A PTE changes while the walker's read of it is in flight: the read
  // returns the old value after the flush, and the walk must not use it.
  task automatic edit_during_read(longint unsigned vaddr, longint unsigned watch_addr,
                                  longint unsigned edit_addr, bit [63:0] edit_value,
                                  longint unsigned expected_paddr);
    dtlb_rsp_t rsp;
    flush_now(1'b1, 1'b1, 0, 0);
    ptw_force_delay = 12;
    ptw_watch_addr  = watch_addr;
    ptw_watch_hit   = 0;
    lookup_once(vaddr, AccessRead, 0, rsp);
    for (int waited = 0; !ptw_watch_hit && waited < 200; waited++) begin
      @(negedge clk);
      ptw_negedge();
    end
    if (!ptw_watch_hit) fail($sformatf("walk of %h never read %h", vaddr, watch_addr));
    @(negedge clk);
    ptw_negedge();
    memory.write(edit_addr, edit_value);
    issue_flush(1'b1, 1'b0, 0, 1);
    @(negedge clk);
    ptw_negedge();
    flush_valid = 1'b0;
    ptw_force_delay = 0;
    ptw_watch_addr = '1;
    for (int waited = 0; !dtlb_retry && waited < 400; waited++) begin
      @(negedge clk);
      ptw_negedge();
    end
    translate(vaddr, AccessRead, 0, rsp);
    if (longint'(rsp.paddr) != expected_paddr || rsp.page_fault || rsp.access_fault) begin
      fail($sformatf(
           "walk used a PTE read before its flush: %h -> %h, expected %h",
           vaddr,
           rsp.paddr,
           expected_paddr
           ));
    end
  endtask

  task automatic flush_during_read_directed();
    longint unsigned leaf_vaddr = make_vaddr(3, 10, 1, 0);
    longint unsigned pointer_vaddr = make_vaddr(3, 11, 1, 0);
    longint unsigned leaf_addr;
    longint unsigned pointer_addr;
    longint unsigned new_table_addr;
    bit [63:0] leaf = PteValid | PteRead | PteAccessed | PteDirty;
    bit mapped;

    mapping_space = 1;
    mapped =
        map_page(roots[1], 2, leaf_vaddr, 0, leaf | (64'h9b001 << 10), RegionNormal, leaf_addr);
    mapped &= map_page(
        roots[1], 2, pointer_vaddr, 0, leaf | (64'h9b002 << 10), RegionNormal, leaf_addr
    );
    if (!mapped) fail("flush-during-read pages could not be mapped");
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);

    // The leaf changes under the walk
    leaf_addr = (longint'(memory.read((longint'(memory.read(roots[1] + 3 * 8) >> 10) << 12) +
                                      10 * 8) >> 10) << 12) + 1 * 8;
    edit_during_read(leaf_vaddr, leaf_addr, leaf_addr, leaf | (64'h9b003 << 10), 64'h9b003000);

    // The level-1 pointer moves under the walk, so its old value must not be cached
    pointer_addr   = (longint'(memory.read(roots[1] + 3 * 8) >> 10) << 12) + 11 * 8;
    new_table_addr = new_table(RegionNormal);
    memory.write(new_table_addr + 1 * 8, leaf | (64'h9b004 << 10));
    edit_during_read(pointer_vaddr, pointer_addr, pointer_addr, pointer_pte(new_table_addr),
                     64'h9b004000);
  endtask

  // The access of a walk is killed by a flush while the walk waits for its
  // root PTE, and the context then becomes that of debug mode until the walk
  // has ended. A walk ending in debug mode must leave nothing that the same
  // access sees when it is made again.
  task automatic cancel_walk(longint unsigned vaddr, access_e access, bit ad_allowed,
                             bit pmp_off);
    dtlb_rsp_t rsp;
    csr_ctx_t saved = csr_ctx;
    flush_now(1'b1, 1'b1, 0, 0);
    ptw_force_delay = 12;
    ptw_watch_addr  = roots[1] + vpn_index(vaddr, 2) * 8;
    ptw_watch_hit   = 0;
    lookup_once(vaddr, access, ad_allowed, rsp);
    if (rsp.hit) fail($sformatf("cold lookup %h hit", vaddr));
    for (int waited = 0; !ptw_watch_hit && waited < 200; waited++) begin
      @(negedge clk);
      ptw_negedge();
    end
    if (!ptw_watch_hit) fail($sformatf("walk of %h never read its root PTE", vaddr));
    ptw_force_delay = 0;
    ptw_watch_addr = '1;

    // Shadow cycle of the halt, then debug mode
    @(negedge clk);
    ptw_negedge();
    shadow = 1'b1;
    walks_cancelled++;
    @(negedge clk);
    ptw_negedge();
    shadow = 1'b0;
    csr_ctx.priv = PrivM;
    csr_ctx.data_priv = PrivM;
    csr_ctx.debug_mode = 1'b1;
    if (pmp_off) csr_ctx.pmp.cfg = '0;
    for (int waited = 0; !dtlb_retry && waited < 400; waited++) begin
      @(negedge clk);
      ptw_negedge();
    end
    if (!dtlb_retry) fail($sformatf("cancelled walk of %h never ended", vaddr));
    repeat (3) begin
      @(negedge clk);
      ptw_negedge();
    end

    // dret
    csr_ctx = saved;
  endtask

  task automatic cancel_during_read_directed();
    longint unsigned load_vaddr = make_vaddr(20, 1, 1, 0);
    longint unsigned store_vaddr = make_vaddr(21, 1, 1, 0);
    longint unsigned load_leaf_addr;
    longint unsigned store_leaf_addr;
    bit [63:0] pte;
    dtlb_rsp_t rsp;
    bit mapped;

    mapping_space = 1;
    mapped = map_page(roots[1], 2, load_vaddr, 0,
                      PteValid | PteRead | PteAccessed | PteDirty | (64'h9e001 << 10),
                      RegionNormal, load_leaf_addr);
    mapped &= map_page(roots[1], 2, store_vaddr, 0,
                       PteValid | PteRead | PteWrite | (64'h9e002 << 10), RegionNormal,
                       store_leaf_addr);
    if (!mapped) fail("cancelled-walk pages could not be mapped");
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);

    // The next PTE read is judged while PMP reads as all entries off
    cancel_walk(load_vaddr, AccessRead, 1'b0, 1'b1);
    translate(load_vaddr, AccessRead, 1'b0, rsp);
    if (rsp.page_fault || rsp.access_fault || rsp.paddr != 40'h9e001000) begin
      fail($sformatf(
           "load after a cancelled walk: faults %b%b, paddr %h, expected 9e001000",
           rsp.page_fault,
           rsp.access_fault,
           rsp.paddr
           ));
    end

    // The store was the oldest, but it is gone before the leaf is read
    cancel_walk(store_vaddr, AccessWrite, 1'b1, 1'b0);
    pte = memory.read(store_leaf_addr);
    if (pte[6] || pte[7]) fail($sformatf("cancelled store walk updated its PTE to %h", pte));
    translate(store_vaddr, AccessWrite, 1'b1, rsp);
    pte = memory.read(store_leaf_addr);
    if (rsp.page_fault || rsp.access_fault || rsp.ad_needed || rsp.paddr != 40'h9e002000 ||
        !pte[6] || !pte[7]) begin
      fail($sformatf(
           "store after a cancelled walk: faults %b%b%b, paddr %h, PTE %h",
           rsp.page_fault,
           rsp.access_fault,
           rsp.ad_needed,
           rsp.paddr,
           pte
           ));
    end
  endtask

  // The oldest store walks to a leaf with D clear, and W takes an interrupt
  // (or a halt) in front of it. The shadow cycle of that trap comes in the
  // cycle of the leaf's answer (offset 0), in the next cycle, when the swap
  // has been decided but not yet offered (offset 1), or a cycle later, when
  // the swap has been offered and the port has not taken it (offset 2). Up
  // to the offer the swap must be dropped and the PTE left as it was, and an
  // offer once made must be held and taken.
  task automatic cancel_at_leaf(longint unsigned slot, bit accessed, int offset, bit halt);
    longint unsigned vaddr = make_vaddr(slot, 1, 1, 0);
    longint unsigned paddr = (64'h9f000 + slot) << 12;
    longint unsigned leaf_addr;
    dtlb_rsp_t rsp;
    csr_ctx_t saved;
    bit [63:0] original;
    bit [63:0] pte;
    int unsigned swaps;
    int unsigned reads;
    bit answered = 0;

    mapping_space = 1;
    if (!map_page(roots[1], 2, vaddr, 0,
                  PteValid | PteRead | PteWrite | (accessed ? PteAccessed : 0) | (paddr >> 2),
                  RegionNormal, leaf_addr)) begin
      fail($sformatf("leaf-cancel page %h could not be mapped", vaddr));
    end
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);
    saved = csr_ctx;

    // A swap that meets another writer would walk again, so none is raced here
    ptw_interfere = 0;
    flush_now(1'b1, 1'b1, 0, 0);
    original = memory.read(leaf_addr);
    swaps = cas_count;
    lookup_once(vaddr, AccessWrite, 1'b1, rsp);
    if (rsp.hit) fail($sformatf("cold store lookup %h hit", vaddr));
    for (int waited = 0; !answered && waited < 400; waited++) begin
      @(negedge clk);
      ptw_negedge();
      answered = ptw_rsp_valid && !ptw_pending.compare_swap &&
          longint'(ptw_pending.addr) == leaf_addr;
    end
    if (!answered) fail($sformatf("store walk of %h never read its leaf", vaddr));

    // Shadow cycle of the trap
    if (offset > 0) begin
      @(negedge clk);
      ptw_negedge();
      if (!(ptw_req_valid && ptw_req.compare_swap)) begin
        fail($sformatf("store walk of %h decided no swap at its leaf", vaddr));
      end
    end
    if (offset > 1) begin
      ptw_req_ready = 1'b0;
      @(negedge clk);
      ptw_negedge();
      if (!(ptw_req_valid && ptw_req.compare_swap)) begin
        fail($sformatf("offered swap of %h was not held", vaddr));
      end
    end
    shadow = 1'b1;
    leaf_cancels++;
    @(negedge clk);
    ptw_negedge();
    shadow = 1'b0;
    csr_ctx.priv = PrivM;
    csr_ctx.data_priv = PrivM;
    csr_ctx.debug_mode = halt;
    for (int waited = 0; !dtlb_retry && waited < 400; waited++) begin
      @(negedge clk);
      ptw_negedge();
    end
    if (!dtlb_retry) fail($sformatf("cancelled store walk of %h never ended", vaddr));
    repeat (3) begin
      @(negedge clk);
      ptw_negedge();
    end

    // What the handler reads
    pte = memory.read(leaf_addr);
    if (offset < 2) begin
      if (cas_count != swaps || pte != original) begin
        fail($sformatf(
             "store cancelled at leaf offset %0d: %0d swaps, PTE %h -> %h",
             offset,
             cas_count - swaps,
             original,
             pte
             ));
      end else if (offset == 1) begin
        swaps_withdrawn++;
      end
    end else if (cas_count != swaps + 1 || pte != (original | PteAccessed | PteDirty)) begin
      fail($sformatf(
           "store cancelled at leaf offset 2, after its offer: %0d swaps, PTE %h -> %h",
           cas_count - swaps,
           original,
           pte
           ));
    end

    // Return, and the store runs again
    csr_ctx = saved;
    reads = ptw_reads;
    swaps = cas_count;
    translate(vaddr, AccessWrite, 1'b1, rsp);
    pte = memory.read(leaf_addr);
    if (rsp.page_fault || rsp.access_fault || rsp.ad_needed || longint'(rsp.paddr) != paddr ||
        pte != (original | PteAccessed | PteDirty) ||
        (offset < 2 && (ptw_reads == reads || cas_count != swaps + 1))) begin
      fail($sformatf(
           "rerun store, leaf offset %0d: faults %b%b%b, paddr %h, PTE %h, %0d reads, %0d swaps",
           offset,
           rsp.page_fault,
           rsp.access_fault,
           rsp.ad_needed,
           rsp.paddr,
           pte,
           ptw_reads - reads,
           cas_count - swaps
           ));
    end
    ptw_interfere = 1;
  endtask

  task automatic cancel_at_leaf_directed();
    cancel_at_leaf(22, 1'b0, 0, 1'b0);
    cancel_at_leaf(23, 1'b0, 1, 1'b0);
    cancel_at_leaf(24, 1'b1, 1, 1'b1);
    cancel_at_leaf(25, 1'b1, 2, 1'b0);
  endtask

  // The walk cache shortens walks, keeps address spaces apart, and loses a
  // path on an address flush (more than sfence.vma asks for).
  task automatic walk_cache_directed();
    longint unsigned first_vaddr = make_vaddr(3, 8, 1, 0);
    longint unsigned neighbour_vaddr = make_vaddr(3, 8, 2, 0);
    longint unsigned cousin_vaddr = make_vaddr(3, 9, 1, 0);
    longint unsigned leaf_addr;
    longint unsigned pointer_addr;
    longint unsigned new_table_addr;
    int unsigned reads;
    dtlb_rsp_t rsp;
    bit mapped;
    bit [63:0] leaf = PteValid | PteRead | PteAccessed | PteDirty;

    mapping_space = 1;
    mapped =
        map_page(roots[1], 2, first_vaddr, 0, leaf | (64'h9a001 << 10), RegionNormal, leaf_addr);
    mapped &= map_page(
        roots[1], 2, neighbour_vaddr, 0, leaf | (64'h9a002 << 10), RegionNormal, leaf_addr
    );
    mapped &= map_page(
        roots[1], 2, cousin_vaddr, 0, leaf | (64'h9a003 << 10), RegionNormal, leaf_addr
    );
    if (!mapped) fail("walk-cache pages could not be mapped");
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);
    flush_now(1'b1, 1'b1, 0, 0);

    reads = ptw_reads;
    translate(first_vaddr, AccessRead, 0, rsp);
    if (ptw_reads - reads != 3) fail($sformatf("cold walk read %0d PTEs", ptw_reads - reads));
    reads = ptw_reads;
    translate(neighbour_vaddr, AccessRead, 0, rsp);
    if (ptw_reads - reads != 1)
      fail($sformatf("walk below a cached level-0 table read %0d PTEs", ptw_reads - reads));
    reads = ptw_reads;
    translate(cousin_vaddr, AccessRead, 0, rsp);
    if (ptw_reads - reads != 2)
      fail($sformatf("walk below a cached level-1 table read %0d PTEs", ptw_reads - reads));
    if (rsp.paddr != 40'h9a003000) fail("walk-cache path gave a wrong page");

    // Another address space does not see these tables
    set_context(2, PrivS, PrivS, 1'b0, 1'b0);
    translate(first_vaddr, AccessRead, 0, rsp);
    if (!rsp.page_fault) fail("walk cache leaked a table into another address space");
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);

    // Move the level-0 table under cousin_vaddr and flush that address only
    pointer_addr   = (longint'(memory.read(roots[1] + 3 * 8) >> 10) << 12) + 9 * 8;
    new_table_addr = new_table(RegionNormal);
    memory.write(new_table_addr + 1 * 8, leaf | (64'h9a004 << 10));
    memory.write(pointer_addr, pointer_pte(new_table_addr));
    flush_now(1'b0, 1'b0, cousin_vaddr, 1);
    translate(cousin_vaddr, AccessRead, 0, rsp);
    if (rsp.paddr != 40'h9a004000) fail("address flush kept a walk-cache path");
  endtask

  // A full walk cache gives up the paths it filled first. Cold walks under
  // four unused root slots fill its eight entries with a level-1 and a
  // level-0 path each, and a fifth replaces two entries. A walk beside the
  // fourth slot must still find both its paths, and one beside the first
  // must find neither.
  task automatic walk_cache_replacement_directed();
    longint unsigned slots = 5;
    longint unsigned first_slot = 10;
    longint unsigned leaf_addr;
    int unsigned reads;
    dtlb_rsp_t rsp;
    bit mapped = 1;
    bit [63:0] leaf = PteValid | PteRead | PteAccessed | PteDirty;

    mapping_space = 1;
    for (longint unsigned slot = 0; slot < slots; slot++) begin
      for (longint unsigned page = 0; page < 2; page++) begin
        mapped &= map_page(roots[1], 2, make_vaddr(first_slot + slot, 0, page, 0), 0,
                           leaf | ((64'h9d000 + 2 * slot + page) << 10), RegionNormal,
                           leaf_addr);
      end
    end
    if (!mapped) fail("walk-cache replacement pages could not be mapped");
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);
    flush_now(1'b1, 1'b1, 0, 0);

    for (longint unsigned slot = 0; slot < slots; slot++) begin
      reads = ptw_reads;
      translate(make_vaddr(first_slot + slot, 0, 0, 0), AccessRead, 0, rsp);
      if (ptw_reads - reads != 3)
        fail($sformatf("cold walk %0d read %0d PTEs", slot, ptw_reads - reads));
    end

    reads = ptw_reads;
    translate(make_vaddr(first_slot + 3, 0, 1, 0), AccessRead, 0, rsp);
    if (ptw_reads - reads != 1)
      fail($sformatf("walk beside the fourth slot read %0d PTEs, a newer path was replaced",
                     ptw_reads - reads));
    if (rsp.paddr != 40'h9d007000) fail("walk beside the fourth slot gave a wrong page");
    reads = ptw_reads;
    translate(make_vaddr(first_slot, 0, 1, 0), AccessRead, 0, rsp);
    if (ptw_reads - reads != 3)
      fail($sformatf("walk beside the first slot read %0d PTEs, its old paths were kept",
                     ptw_reads - reads));
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------

  task automatic reset_in_traffic();
    rst_n = 1'b0;
    dtlb_req_valid = 1'b0;
    walk_req_valid = 1'b0;
    flush_valid = 1'b0;
    ptw_rsp_valid = 1'b0;
    data_state = DataIdle;
    itlb_busy = 1'b0;
    itlb_accepted_flag = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // First cycle after reset
    ptw_negedge();
    start_data(pick_vaddr(), AccessRead, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    automatic int unsigned data_ops_started = 0;
    automatic int unsigned resets_done = 0;

    memory = new();
    memory.error_base = ErrorRegion;
    memory.error_limit = ErrorRegion + ErrorSize;
    model = new(memory);
    csr_ctx = '0;
    flush = '0;
    walk_req = '0;
    ptw_rsp = '0;
    dtlb_req_vaddr = '0;
    dtlb_req_access = AccessRead;
    dtlb_req_ad_allowed = 1'b0;
    build_tables();
    set_pmp(1'b1);
    set_context(1, PrivS, PrivS, 1'b0, 1'b0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // First cycle after reset
    ptw_negedge();
    start_data(make_vaddr(64'h1ff, 0, 0, 0), AccessRead, 1'b0);
    while (data_state != DataIdle) begin
      @(negedge clk);
      ptw_negedge();
      data_negedge();
    end

    directed();
    directed_ad_allowed = 0;
    directed_phase = 0;

    while (data_ops_started < NumDataOps || data_state != DataIdle || itlb_busy) begin
      @(negedge clk);
      flush_valid = 1'b0;
      ptw_negedge();
      data_negedge();
      itlb_negedge();

      if (resets_done == 0 && data_ops_started >= NumDataOps / 2 && data_state == DataWaitRetry)
      begin
        resets_done++;
        reset_in_traffic();
        continue;
      end

      if ($urandom_range(0, 400) == 0 && slots.size() > 0) begin
        edit_page_table();
      end else if ($urandom_range(0, 3000) == 0 && pointer_slots.size() > 0) begin
        edit_pointer();
      end else if (data_state == DataIdle && !itlb_busy && !lookup_in_flight && $urandom_range(
              0, 80
          ) == 0) begin
        switch_context();
      end

      if (data_state == DataIdle && data_ops_started < NumDataOps && $urandom_range(
              0, 2
          ) != 0) begin
        data_ops_started++;
        start_data(pick_vaddr(), coin() ? AccessWrite : AccessRead, $urandom_range(0, 2) == 0);
      end
    end

    repeat (5) @(negedge clk);

    $display("mln_mmu_tb: %0d data checks, %0d misses, %0d held answers, %0d walk answers",
             data_checks, miss_answers, hold_checks, itlb_checks);
    $display("mln_mmu_tb: pages 4K %0d, 2M %0d, 1G %0d; A/D updates %0d (%0d raced), %0d asked",
             level_count[0], level_count[1], level_count[2], cas_count, cas_interfered,
             ad_needed_count);
    $display(
        "mln_mmu_tb: %0d edits (%0d pointers), flush forms %0d/%0d/%0d/%0d, %0d during walks, %0d ASID switches",
        edits, pointer_edits, flush_form_count[0], flush_form_count[1], flush_form_count[2],
        flush_form_count[3], flush_in_walk, asid_switches);
    $display("mln_mmu_tb: hpm dtlb miss %0d, itlb miss %0d, walks %0d; stale A answers %0d",
             hpm_dtlb_miss, hpm_itlb_miss, hpm_walk, stale_ad_count);
    $display("mln_mmu_tb: %0d lookups killed by a shadow cycle, %0d of them missing in it",
             shadow_kills, shadow_misses);
    $display("mln_mmu_tb: %0d walks cancelled while reading a PTE, %0d at the leaf, %0d at random",
             walks_cancelled, leaf_cancels, random_cancels);
    $display("mln_mmu_tb: %0d swaps withdrawn", swaps_withdrawn);
    for (int reason = 0; reason < NumReasons; reason++) begin
      automatic reason_e named = reason_e'(reason);
      $display("mln_mmu_tb:   %-20s data %6d  instr %6d", named.name(), reason_count[reason],
               itlb_reason_count[reason]);
    end

    // Coverage of the smoke test
    for (int reason = 0; reason < NumReasons; reason++) begin
      automatic reason_e named = reason_e'(reason);
      if (reason_count[reason] == 0) fail($sformatf("no data lookup ended in %s", named.name()));
    end
    for (int level = 0; level < 3; level++) begin
      if (level_count[level] == 0) fail($sformatf("no translation of level %0d", level));
    end
    for (int form = 0; form < 4; form++) begin
      if (flush_form_count[form] == 0) fail($sformatf("flush form %0d never issued", form));
    end
    if (cas_count == 0 || cas_interfered == 0) fail("A/D updates not covered");
    if (pointer_edits == 0) fail("no pointer edits");
    if (flush_in_walk == 0) fail("no flush during a walk");
    if (resets_done != 1) fail("no reset in mid-traffic");
    if (swaps_withdrawn == 0) fail("no swap withdrawn after a cancel");
    if (shadow_misses == 0) fail("no DTLB miss in a shadow cycle");
    if (shadow_counted != 0) fail("DTLB miss counted in a shadow cycle");
    // ITLB misses are counted by the I-cache
    if (hpm_itlb_miss != 0) fail("HpmItlbMiss counted by the MMU");
    if (hpm_dtlb_miss == 0 || hpm_dtlb_miss > longint'(miss_answers) + 16 || hpm_walk == 0) begin
      fail($sformatf(
           "hpm counts out of range: %0d DTLB misses for %0d miss answers, %0d walks",
           hpm_dtlb_miss,
           miss_answers,
           hpm_walk
           ));
    end

    if (errors != 0) begin
      $display("mln_mmu_tb: FAIL, %0d errors", errors);
      $fatal(1);
    end
    $display("mln_mmu_tb: PASS");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd200_000_000);
    $display("mln_mmu_tb: FAIL, watchdog");
    $fatal(1);
  end

endmodule
