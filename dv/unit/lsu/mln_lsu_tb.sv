// LSU smoke test: random memory traffic against reference memory models

`include "mln_assert.svh"

// The testbench plays the pipeline (E1 to W with holds, registered kills,
// traps and interrupts whose flush arrives one cycle after W decides it, and
// a W that waits for the parked load, plus windows of
// speculative loads and stores in one or two epochs that commit or fail,
// stores deferred with an unknown address or value and replayed before the
// commit, and windows that fill one L1D set with read lines), the MMU (identity translation, a synonym window, faulting
// pages, TLB misses and A/D updates through the walker port), the bus (fills
// reordered across tags with random latency, error lines, a write-back sink,
// an uncached device) and the L2 snoop port. Loads are checked at retire
// against a ops-order memory, every write the LSU reports is checked in
// order, and at the end every line is snooped out and the bus memory compared.
module mln_lsu_tb;

  import mln_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned NumOps = 6000;

  localparam cfg_t Cfg = Small ? CfgSmall : CfgLarge;

  // ---------------------------------------------------------------------------
  // Address map of the test
  // ---------------------------------------------------------------------------

  localparam longint unsigned HotBase = 64'h8000_0000;
  localparam longint unsigned WideBase = 64'h8001_0000;
  localparam longint unsigned DeferBase = 64'h8002_0000;
  localparam longint unsigned ConflictBase = 64'h8010_0000;
  localparam longint unsigned PteBase = 64'h8020_0000;
  localparam longint unsigned DirtyBase = 64'h8400_0000;
  localparam longint unsigned FaultPage = 64'h8800_0000;
  localparam longint unsigned DeniedPage = 64'h8900_0000;
  localparam longint unsigned AliasBase = 64'h9000_0000;
  localparam longint unsigned ErrorBase = 64'hA000_0000;
  localparam longint unsigned DeviceBase = 64'h1000_0000;
  localparam longint unsigned DeviceErrorBase = 64'h1F00_0000;
  localparam int unsigned DirtyPages = 4;
  localparam int unsigned PteCount = 16;

  // Lines of one conflict window share a set in both builds: one more than
  // the ways, a way apart
  localparam int unsigned ConflictLines = mln_lsu_pkg::NumWays + 1;
  localparam longint unsigned ConflictStride = 64'h2000;

  typedef enum int {
    OpLoad,
    OpStore,
    OpLr,
    OpSc,
    OpAmo,
    OpFence,
    OpFenceI,
    OpSfence
  } op_kind_e;

  typedef enum int {
    DeferNone,
    DeferAddress,
    DeferData
  } defer_e;

  typedef struct {
    op_kind_e        kind;
    amo_op_e         amo;
    mem_size_e       size;
    bit              zero_extend;
    longint unsigned vaddr;
    longint unsigned data;
    bit              spec_ok;
    defer_e          defer;
    int              conflict_group;
    int              conflict_line;
    bit              replay;
    int              replay_of;
    int              replay_sq_index;
    int              replay_sq_age;
    bit              replay_epoch;
  } op_t;

  // A speculative load or store as it retired, checked and applied at commit
  typedef struct {
    bit              store;
    int              index;
    longint unsigned word;
    int              offset;
    mem_size_e       size;
    bit              zero_extend;
    longint unsigned value;
  } spec_record_t;

  typedef struct {
    longint unsigned word;
    byte unsigned    mask;
    longint unsigned data;
    bit              dropped;
  } write_t;

  typedef struct {
    bit              write;
    longint unsigned addr;
    mem_size_e       size;
    longint unsigned wdata;
  } device_access_t;

  typedef struct {
    int              tag;
    longint unsigned line;
    int              beat;
    longint          ready_at;
    int              error_beat;
  } fill_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  lsu_req_t        lsu_req;
  logic            exec_hold;
  logic            kill_e1;
  logic            kill_e2;
  logic            lsu_stall;
  lsu_rsp_t        lsu_rsp;
  logic            lsu_oldest;
  spec_ctl_t       spec_ctl;
  spec_fail_req_t  spec_fail;
  sq_retire_t      sq_retire;
  logic [MaxMshrs-1:0] mshr_pending;
  lsu_park_t       park;
  logic            park_release;
  logic            flush;
  logic            irrevocable;
  csr_ctx_t        csr_ctx;
  logic            dtlb_req_valid;
  xlen_t           dtlb_req_vaddr;
  access_e         dtlb_req_access;
  logic            dtlb_req_ad_allowed;
  dtlb_rsp_t       dtlb_rsp;
  logic            dtlb_retry;
  logic            ptw_req_valid;
  logic            ptw_req_ready;
  ptw_req_t        ptw_req;
  logic            ptw_rsp_valid;
  ptw_rsp_t        ptw_rsp;
  logic            fill_req_valid;
  logic            fill_req_ready;
  fill_req_t       fill_req;
  logic            fill_beat_valid;
  fill_beat_t      fill_beat;
  logic            writeback_valid;
  logic            writeback_ready;
  writeback_req_t  writeback;
  logic            uncached_req_valid;
  logic            uncached_req_ready;
  uncached_req_t   uncached_req;
  logic            uncached_rsp_valid;
  uncached_rsp_t   uncached_rsp;
  logic            snoop_valid;
  logic            snoop_ready;
  line_addr_t      snoop_line;
  logic            snoop_done;
  logic            fill_store_error;
  trace_drain_t    drain;
  hpm_increments_t hpm;

  mln_lsu #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .lsu_req_i            (lsu_req),
      .exec_hold_i          (exec_hold),
      .kill_e1_i            (kill_e1),
      .kill_e2_i            (kill_e2),
      .lsu_stall_o          (lsu_stall),
      .lsu_rsp_o            (lsu_rsp),
      .lsu_oldest_i         (lsu_oldest),
      .flush_i              (flush),
      .lsu_irrevocable_o    (irrevocable),
      .csr_ctx_i            (csr_ctx),
      .trigger_cfg_i        ('0),
      .spec_ctl_i           (spec_ctl),
      .spec_fail_o          (spec_fail),
      .sq_retire_i          (sq_retire),
      .mshr_pending_o       (mshr_pending),
      .park_o               (park),
      .park_release_i       (park_release),
      .dtlb_req_valid_o     (dtlb_req_valid),
      .dtlb_req_vaddr_o     (dtlb_req_vaddr),
      .dtlb_req_access_o    (dtlb_req_access),
      .dtlb_req_ad_allowed_o(dtlb_req_ad_allowed),
      .dtlb_rsp_i           (dtlb_rsp),
      .dtlb_retry_i         (dtlb_retry),
      .ptw_req_valid_i      (ptw_req_valid),
      .ptw_req_ready_o      (ptw_req_ready),
      .ptw_req_i            (ptw_req),
      .ptw_rsp_valid_o      (ptw_rsp_valid),
      .ptw_rsp_o            (ptw_rsp),
      .fill_req_valid_o     (fill_req_valid),
      .fill_req_ready_i     (fill_req_ready),
      .fill_req_o           (fill_req),
      .fill_beat_valid_i    (fill_beat_valid),
      .fill_beat_i          (fill_beat),
      .writeback_valid_o    (writeback_valid),
      .writeback_ready_i    (writeback_ready),
      .writeback_o          (writeback),
      .uncached_req_valid_o (uncached_req_valid),
      .uncached_req_ready_i (uncached_req_ready),
      .uncached_req_o       (uncached_req),
      .uncached_rsp_valid_i (uncached_rsp_valid),
      .uncached_rsp_i       (uncached_rsp),
      .snoop_valid_i        (snoop_valid),
      .snoop_ready_o        (snoop_ready),
      .snoop_line_i         (snoop_line),
      .snoop_done_o         (snoop_done),
      .fill_store_error_o   (fill_store_error),
      .drain_o              (drain),
      .hpm_o                (hpm)
  );

  // ---------------------------------------------------------------------------
  // Memories: bus side, ops order, and as written by the LSU
  // ---------------------------------------------------------------------------

  longint unsigned bus_mem[longint unsigned];
  longint unsigned ref_mem[longint unsigned];
  longint unsigned written_mem[longint unsigned];
  bit touched_lines[longint unsigned];
  int errors = 0;

  function automatic longint unsigned initial_word(longint unsigned word);
    return {word[31:0] ^ 32'h5A5A_0F0F, ~word[31:0] + 32'h1234_5678};
  endfunction

  function automatic longint unsigned read_bus(longint unsigned word);
    return bus_mem.exists(word) ? bus_mem[word] : initial_word(word);
  endfunction

  function automatic longint unsigned read_ref(longint unsigned word);
    return ref_mem.exists(word) ? ref_mem[word] : initial_word(word);
  endfunction

  function automatic longint unsigned read_written(longint unsigned word);
    return written_mem.exists(word) ? written_mem[word] : initial_word(word);
  endfunction

  function automatic byte unsigned bytes_of(mem_size_e size);
    case (size)
      Size1:   return 8'h01;
      Size2:   return 8'h03;
      Size4:   return 8'h0F;
      default: return 8'hFF;
    endcase
  endfunction

  function automatic int width_of(mem_size_e size);
    case (size)
      Size1:   return 8;
      Size2:   return 16;
      Size4:   return 32;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned apply_bytes(longint unsigned old_word, longint unsigned lanes,
                                                  byte unsigned mask);
    longint unsigned result = old_word;
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) begin
        result[8*i+:8] = lanes[8*i+:8];
      end
    end
    return result;
  endfunction

  // Value of an access of this size at byte offset, sign- or zero-extended
  function automatic longint unsigned value_at(longint unsigned word, int offset, mem_size_e size,
                                               bit zero_extend);
    longint unsigned raw = word >> (8 * offset);
    int width = width_of(size);
    if (width == 64) begin
      return raw;
    end
    raw = raw & ((64'd1 << width) - 1);
    if (!zero_extend && raw[width-1]) begin
      raw = raw | ~((64'd1 << width) - 1);
    end
    return raw;
  endfunction

  function automatic longint unsigned truncate(longint unsigned value, mem_size_e size);
    int width = width_of(size);
    return (width == 64) ? value : (value & ((64'd1 << width) - 1));
  endfunction

  function automatic longint unsigned amo_result(amo_op_e op, longint unsigned old_value,
                                                 longint unsigned operand, mem_size_e size);
    longint signed   a;
    longint signed   b;
    longint unsigned ua;
    longint unsigned ub;
    if (size == Size4) begin
      a  = longint'(int'(old_value[31:0]));
      b  = longint'(int'(operand[31:0]));
      ua = {32'd0, old_value[31:0]};
      ub = {32'd0, operand[31:0]};
    end else begin
      a  = old_value;
      b  = operand;
      ua = old_value;
      ub = operand;
    end
    case (op)
      AmoSwap: return operand;
      AmoAdd:  return old_value + operand;
      AmoXor:  return old_value ^ operand;
      AmoAnd:  return old_value & operand;
      AmoOr:   return old_value | operand;
      AmoMin:  return (a < b) ? old_value : operand;
      AmoMax:  return (a > b) ? old_value : operand;
      AmoMinu: return (ua < ub) ? old_value : operand;
      AmoMaxu: return (ua > ub) ? old_value : operand;
      default: return operand;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Translation and expected outcome
  // ---------------------------------------------------------------------------

  function automatic longint unsigned translate(longint unsigned vaddr);
    // The synonym window flips bit 12, which the large L1D takes from the VA
    if (vaddr >= AliasBase && vaddr < AliasBase + 64'h0100_0000) begin
      return (vaddr - AliasBase + HotBase) ^ 64'h1000;
    end
    return vaddr;
  endfunction

  function automatic bit is_device(longint unsigned paddr);
    return paddr < 64'h8000_0000;
  endfunction

  function automatic bit in_error_lines(longint unsigned paddr);
    return paddr >= ErrorBase && paddr < ErrorBase + 64'h1000;
  endfunction

  function automatic bit in_dirty_pages(longint unsigned vaddr);
    return vaddr >= DirtyBase && vaddr < DirtyBase + DirtyPages * 64'h1000;
  endfunction

  function automatic bit has_address(op_kind_e kind);
    return kind inside {OpLoad, OpStore, OpLr, OpSc, OpAmo};
  endfunction

  function automatic bit reads(op_kind_e kind);
    return kind inside {OpLoad, OpLr};
  endfunction

  // Exception the op must take: 0 when none
  function automatic int expected_cause(op_t op, output bit valid);
    longint unsigned paddr = translate(op.vaddr);
    int alignment = width_of(op.size) / 8;
    valid = 1'b1;
    if (!has_address(op.kind)) begin
      valid = 1'b0;
      return 0;
    end
    if ((op.vaddr % alignment) != 0) begin
      return reads(op.kind) ? ExcLoadMisaligned : ExcStoreMisaligned;
    end
    if (op.vaddr >= FaultPage && op.vaddr < FaultPage + 64'h1000) begin
      return reads(op.kind) ? ExcLoadPageFault : ExcStorePageFault;
    end
    if (op.vaddr >= DeniedPage && op.vaddr < DeniedPage + 64'h1000) begin
      return reads(op.kind) ? ExcLoadAccessFault : ExcStoreAccessFault;
    end
    if (is_device(paddr)) begin
      if (!(op.kind inside {OpLoad, OpStore}) || paddr >= DeviceErrorBase) begin
        return reads(op.kind) ? ExcLoadAccessFault : ExcStoreAccessFault;
      end
    end
    if (in_error_lines(paddr) && (op.kind inside {OpLoad, OpLr, OpAmo})) begin
      return reads(op.kind) ? ExcLoadAccessFault : ExcStoreAccessFault;
    end
    valid = 1'b0;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Program generator
  // ---------------------------------------------------------------------------

  op_t ops[$];
  int sc_countdown = 0;
  longint unsigned sc_address = 0;
  int burst_left = 0;
  longint unsigned burst_address = 0;

  // A stretch of store-heavy traffic over many lines with slow fills and
  // frequent interrupts fills the store queue and leaves MSHRs as prefetches
  bit stress = 1'b0;

  function automatic longint unsigned hot_line();
    return HotBase + ($urandom_range(0, 3) * 64) + ($urandom_range(0, 7) * 64'h2000);
  endfunction

  function automatic longint unsigned pick_address(mem_size_e size);
    int choice = $urandom_range(0, 99);
    longint unsigned base;
    int alignment = width_of(size) / 8;
    int offset = $urandom_range(0, 63) & ~(alignment - 1);
    if ($urandom_range(0, 199) == 0) begin
      offset = $urandom_range(0, 63);
    end
    if (choice < 55) begin
      base = hot_line();
    end else if (choice < 70) begin
      base = (hot_line() - HotBase + AliasBase) ^ 64'h1000;
    end else if (choice < 82) begin
      base = WideBase + $urandom_range(0, 255) * 64;
    end else if (choice < 88) begin
      base = DirtyBase + $urandom_range(0, DirtyPages - 1) * 64'h1000 + $urandom_range(0, 3) * 64;
    end else if (choice < 89) begin
      base = FaultPage;
    end else if (choice < 90) begin
      base = DeniedPage + 64'h40;
    end else if (choice < 92) begin
      base = ErrorBase + $urandom_range(0, 3) * 64;
    end else if (choice < 98) begin
      base   = DeviceBase;
      offset = $urandom_range(0, 31) & ~(alignment - 1);
    end else begin
      base   = DeviceErrorBase;
      offset = 0;
    end
    return base + offset;
  endfunction

  // Recent addresses come back often, so loads meet older stores in flight
  longint unsigned recent[4] = '{HotBase, HotBase + 8, HotBase + 64, HotBase + 128};

  function automatic longint unsigned reuse_or_pick(mem_size_e size);
    longint unsigned address;
    int alignment = width_of(size) / 8;
    int slot = $urandom_range(0, 3);
    if ($urandom_range(0, 2) == 0) begin
      address = (recent[slot] & ~64'(7)) + ($urandom_range(0, 7) & ~(alignment - 1));
    end else begin
      address = pick_address(size);
      recent[slot] = address;
    end
    return address;
  endfunction

  function automatic mem_size_e pick_size();
    return mem_size_e'($urandom_range(0, 3));
  endfunction

  // Speculative windows hold only cacheable loads and stores that cannot
  // fault, many of them to recent words so that they forward and overlap
  int window_left = 0;

  function automatic longint unsigned safe_address(mem_size_e size);
    int alignment = width_of(size) / 8;
    int offset = $urandom_range(0, 63) & ~(alignment - 1);
    int choice = $urandom_range(0, 9);
    int slot = $urandom_range(0, 3);
    longint unsigned address;
    if (choice < 4) begin
      address = (recent[slot] & ~64'(7)) + ($urandom_range(0, 7) & ~(alignment - 1));
      if (in_safe_region(address)) begin
        return address;
      end
    end
    if (choice < 7) begin
      address = hot_line() + offset;
    end else if (choice < 9) begin
      address = ((hot_line() - HotBase + AliasBase) ^ 64'h1000) + offset;
    end else begin
      address = WideBase + $urandom_range(0, 255) * 64 + offset;
    end
    recent[slot] = address;
    return address;
  endfunction

  function automatic bit in_safe_region(longint unsigned vaddr);
    return (vaddr >= HotBase && vaddr < HotBase + 64'h1_0000) ||
        (vaddr >= WideBase && vaddr < WideBase + 64'h4000) ||
        (vaddr >= AliasBase && vaddr < AliasBase + 64'h1_0000);
  endfunction

  // A window may start with loads of one line more than a set holds, so the
  // last fill must evict a line the epoch has read. Stores deferred with an
  // unknown value go to words that no load of the window reads, because such
  // a load would wait for the replay, which comes only at the end.
  int conflict_left = 0;
  int conflict_groups = 0;

  function automatic longint unsigned conflict_address(int group, int line);
    return ConflictBase + 64'(line) * ConflictStride + 64'(group % 64) * 64;
  endfunction

  function automatic longint unsigned defer_data_address(mem_size_e size);
    int alignment = width_of(size) / 8;
    return DeferBase + ($urandom_range(0, 511) * 8) + ($urandom_range(0, 7) & ~(alignment - 1));
  endfunction

  function automatic op_t new_op();
    op_t op;
    int  choice = $urandom_range(0, 99);
    op.amo = AmoSwap;
    op.zero_extend = $urandom_range(0, 1);
    op.data = {$urandom(), $urandom()};
    op.size = pick_size();
    op.spec_ok = 1'b0;
    op.defer = DeferNone;
    op.conflict_group = 0;
    op.conflict_line = 0;
    op.replay = 1'b0;
    op.replay_of = 0;
    op.replay_sq_index = 0;
    op.replay_sq_age = 0;
    op.replay_epoch = 1'b0;
    if (window_left == 0 && sc_countdown == 0 && burst_left == 0 && !stress &&
        $urandom_range(0, 29) == 0) begin
      window_left = $urandom_range(12, 48);
      if ($urandom_range(0, 3) == 0) begin
        conflict_left = ConflictLines;
        conflict_groups++;
      end
    end
    if (window_left > 0) begin
      window_left--;
      op.spec_ok = 1'b1;
      if (conflict_left > 0) begin
        op.kind = OpLoad;
        op.size = Size8;
        op.conflict_group = conflict_groups;
        op.conflict_line = ConflictLines - conflict_left;
        op.vaddr = conflict_address(op.conflict_group, op.conflict_line);
        conflict_left--;
        return op;
      end
      op.kind = $urandom_range(0, 1) ? OpLoad : OpStore;
      if (op.kind == OpStore && $urandom_range(0, 3) == 0) begin
        op.defer = $urandom_range(0, 1) ? DeferAddress : DeferData;
      end
      op.vaddr = (op.defer == DeferData) ? defer_data_address(op.size) : safe_address(op.size);
      return op;
    end
    if (sc_countdown > 0) begin
      sc_countdown--;
      if (sc_countdown == 0) begin
        op.kind  = OpSc;
        op.size  = Size8;
        op.vaddr = sc_address;
        return op;
      end
    end
    // Bursts of stores to one word, then a load, so that several entries match
    if (burst_left == 0 && $urandom_range(0, 79) == 0) begin
      burst_left = $urandom_range(3, 8);
      burst_address = hot_line() + $urandom_range(0, 7) * 8;
    end
    if (burst_left > 0) begin
      burst_left--;
      op.kind  = (burst_left == 0) ? OpLoad : OpStore;
      op.size  = (burst_left == 0 || $urandom_range(0, 1)) ? Size8 : Size4;
      op.vaddr = burst_address;
      return op;
    end
    if (stress) begin
      op.kind  = (choice < 70) ? OpStore : OpLoad;
      op.size  = Size8;
      op.vaddr = WideBase + $urandom_range(0, 255) * 64 + $urandom_range(0, 7) * 8;
      return op;
    end
    if (choice < 42) begin
      op.kind = OpLoad;
    end else if (choice < 80) begin
      op.kind = OpStore;
    end else if (choice < 88) begin
      op.kind = OpAmo;
      op.amo  = amo_op_e'($urandom_range(0, 8));
      op.size = $urandom_range(0, 1) ? Size4 : Size8;
    end else if (choice < 93) begin
      op.kind = OpLr;
      op.size = Size8;
    end else if (choice < 95) begin
      op.kind = OpSc;
      op.size = Size8;
    end else if (choice < 97) begin
      op.kind = OpFence;
    end else if (choice < 98) begin
      op.kind = OpFenceI;
    end else begin
      op.kind = OpSfence;
    end
    op.vaddr = reuse_or_pick(op.size);
    if (op.kind == OpLr && sc_countdown == 0) begin
      op.vaddr = hot_line() + $urandom_range(0, 7) * 8;
      sc_address = op.vaddr;
      sc_countdown = $urandom_range(1, 4);
    end
    return op;
  endfunction

  function automatic lsu_op_e op_code(op_kind_e kind);
    case (kind)
      OpLoad: return LsuLoad;
      OpStore: return LsuStore;
      OpLr: return LsuLr;
      OpSc: return LsuSc;
      OpAmo: return LsuAmo;
      OpFence: return LsuFence;
      OpFenceI: return LsuFenceI;
      default: return LsuSfenceVma;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit valid;
    int index;
  } slot_t;

  slot_t e1;
  slot_t e2;
  slot_t e3;
  slot_t w;
  lsu_rsp_t w_rsp;
  int next_index = 0;
  bit issuing = 1'b0;
  bit random_hold_q = 1'b0;
  bit w_hold_q = 1'b0;
  bit w_parked_q = 1'b0;
  bit w_from_park_q = 1'b0;
  int parked_loads = 0;
  bit kill_q = 1'b0;
  bit kill_taken_q = 1'b0;
  bit kill_held_q = 1'b0;
  int kill_restart_q = 0;
  bit flush_q = 1'b0;
  int flush_restart_q = 0;
  bit interrupt_q = 1'b0;
  bit swap_interrupt_q = 1'b0;
  bit ptw_swap_sent_q = 1'b0;
  bit younger_trap_q = 1'b0;
  logic [31:0] offset_q;
  int retired = 0;
  longint last_retire_cycle = 0;

  // Reservation as the ops sees it
  bit reserved = 1'b0;
  longint unsigned reserved_line = 0;

  // Counters
  int loads_checked = 0;
  int stores_retired = 0;
  int amos_retired = 0;
  int sc_success = 0;
  int sc_fail = 0;
  int traps = 0;
  int interrupts = 0;
  int kills = 0;
  int held_kills = 0;
  int shadow_cycles = 0;
  int shadow_stores = 0;
  int shadow_loads = 0;
  int shadow_snoops = 0;
  int shadow_fills = 0;
  int forwarded_error_loads = 0;
  int resets = 0;

  write_t expected_writes[$];
  write_t seen_writes[$];
  device_access_t device_log[$];

  logic hold;
  logic w_stop;
  logic flush_now;
  logic kill_now;
  logic trap_now;
  logic younger_trap_now;
  logic interrupt_now;
  logic walker_swap;
  logic w_irrevocable;
  logic commit_kind;

  assign hold = exec_hold || lsu_stall;
  // A load parked at W holds W until the LSU hands over its data
  assign w_stop = w_hold_q || w_parked_q;
  assign exec_hold = random_hold_q || (w.valid && w_stop);
  // W decides in one cycle and the LSU sees the flush from a flop in the next,
  // the shadow cycle, in which W holds nothing and the E3 op is not the oldest
  assign lsu_oldest = e3.valid && !w.valid && !spec_on_v && !flush_q;
  assign trap_now = w.valid && !w_stop && w_rsp.exception.valid && !flush_q;
  // The W op retires and the instruction paired behind it traps
  assign younger_trap_now = younger_trap_q && w.valid && !w_stop && !w_rsp.exception.valid &&
      !spec_on_v && !flush_q;
  // An op that performed its access before it left E3 is never cancelled in W
  logic w_performed_q;
  logic w_performed_next;

  // The walker cannot withdraw a swap it has offered, so from the offer to
  // the answer W must hold interrupts off. As in the core, W reads the
  // walker's compare_swap, which the model like the walker keeps high only
  // while it holds a swap, and lsu_irrevocable_o once the port has taken it.
  assign walker_swap = (ptw_req_valid && ptw_req.compare_swap) || ptw_swap_sent_q;
  assign w_irrevocable = irrevocable || ptw_req.compare_swap;
  assign interrupt_now = (interrupt_q || swap_interrupt_q) && !w_irrevocable &&
      !(w.valid && w_performed_q) && !trap_now && !younger_trap_now && rst_n && !spec_on_v &&
      !flush_q;
  assign flush_now = trap_now || younger_trap_now || interrupt_now || fail_now;
  assign flush = flush_q;

  // An E1 mispredict kills from a flop too: the next cycle drops its younger
  // slot, in E2 if the pipeline moved and in E1 if it held, and whatever was
  // issued behind it
  assign kill_now = kill_q && e1.valid && !flush_q && !kill_taken_q && rst_n;
  assign kill_e2 = kill_taken_q && !kill_held_q;
  assign kill_e1 = kill_taken_q && e1.valid;

  // Only a store that took a queue entry is marked at W; I/O stores went out
  // uncached from E3
  always_comb begin
    commit_kind = 1'b0;
    if (w.valid) begin
      commit_kind = (ops[w.index].kind == OpStore) && !is_device(translate(ops[w.index].vaddr));
    end
  end

  always_comb begin
    sq_retire = '0;
    sq_retire.valid = w.valid && !w_stop && !w_rsp.exception.valid && commit_kind && !interrupt_now &&
        !fail_now && !flush_q;
    sq_retire.speculative = w.valid && op_speculative[w.index];
    sq_retire.epoch = w.valid && op_epoch[w.index];
  end

  assign park_release = w.valid && w_from_park_q && !w_stop && !flush_q && rst_n;



  op_t next_op;

  always_comb begin
    next_op = ops[next_index];
  end

  // Speculation as the testbench plays it: one window at a time, entered
  // with the pipeline empty, with a second checkpoint in the large build
  bit spec_on = 1'b0;
  bit epoch_live[2] = '{0, 0};
  int checkpoint[2] = '{0, 0};
  bit oldest_q = 1'b0;

  // What the DUT sees, updated at the end of each clock edge so that it never
  // reads speculation state half-way through an edge
  bit spec_on_v = 1'b0;
  bit epoch_live_v[2] = '{0, 0};
  int checkpoint_v[2] = '{0, 0};
  bit oldest_v = 1'b0;
  bit epoch_one_retired = 1'b0;
  spec_record_t records[2][$];
  bit op_speculative[int];
  bit op_epoch[int];
  bit pipeline_empty;
  bit issue_blocked;
  bit commit_now;
  bit commit_epoch_now;
  bit fail_now;
  epoch_mask_t fail_mask_now;
  bit fail_q = 1'b0;
  epoch_mask_t fail_mask_q = '0;
  bit random_fail_q = 1'b0;
  bit random_commit_q = 1'b0;
  int spec_windows = 0;
  int spec_commits = 0;
  int spec_fails[fail_cause_e];
  int random_fails = 0;
  int queue_full_fails = 0;
  int agent_writes = 0;

  // Fills the drain starts for committed stores behind the head, and late
  // entries pushed into the spill
  int fills_ahead = 0;
  int late_spills = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_drain.ahead_lookup_q && dut.u_drain.mshr_alloc_o.valid) begin
      fills_ahead++;
    end
    if (rst_n && dut.u_late.push_out) begin
      late_spills++;
    end
  end

  // The drain asks for the arrays first while more than half of the store
  // queue is in use, wherever the head is
  int urgent_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_sq.urgent_o != ($countones(dut.u_sq.valid) > Cfg.sq_entries / 2)) begin
        fail($sformatf("store queue urgent %0d with %0d of %0d entries in use, head %0d",
                       dut.u_sq.urgent_o, $countones(dut.u_sq.valid), Cfg.sq_entries,
                       dut.u_sq.head_q.index));
      end
      if (dut.u_sq.urgent_o) urgent_cycles++;
    end
  end

  // A parked load looks its line up again with a store queue search of its
  // own, which must ask for exactly the bytes that the load reads
  int park_searches = 0;

  always @(posedge clk) begin
    if (rst_n && w.valid && w_parked_q && dut.u_park.req_o) begin
      automatic byte unsigned mask = bytes_of(ops[w.index].size) << ops[w.index].vaddr[2:0];
      park_searches++;
      if (dut.u_park.search_mask_o != mask) begin
        fail($sformatf(
             "op %0d parked: store queue search of bytes %h, expected %h",
             w.index,
             dut.u_park.search_mask_o,
             mask
             ));
      end
    end
  end

  // After two snoop or eviction fails of the younger epoch without a commit,
  // the next such fail must name the oldest epoch. The LSU names a fail one
  // cycle before it shows it, so a fail counts from the cycle after it shows.
  int young_line_fails = 0;
  int young_line_fails_named = 0;
  int young_fails_escalated = 0;
  bit line_fail;

  assign line_fail = spec_fail.valid &&
      (spec_fail.cause == FailSnoop || spec_fail.cause == FailEviction);

  always @(posedge clk) begin
    if (!rst_n) begin
      young_line_fails = 0;
      young_line_fails_named = 0;
    end else begin
      if (line_fail && young_line_fails_named >= 2) begin
        if (spec_fail.epoch != spec_ctl.oldest_epoch) begin
          fail($sformatf(
               "%s fail of the younger epoch after %0d without a commit",
               spec_fail.cause.name(),
               young_line_fails_named
               ));
        end else begin
          young_fails_escalated++;
        end
      end
      young_line_fails_named = young_line_fails;
      if (spec_ctl.commit || spec_ctl.mode == ModeNonSpeculative) begin
        young_line_fails = 0;
        young_line_fails_named = 0;
      end else if (line_fail && spec_fail.epoch != spec_ctl.oldest_epoch) begin
        young_line_fails++;
      end
    end
  end

  // Deferred stores wait for their replay, which the window ends with
  typedef struct {
    int  index;
    int  sq_index;
    int  sq_age;
    bit  epoch;
  } replay_t;

  replay_t pending_replays[$];
  int      replays_outstanding[2] = '{0, 0};
  bit      replay_retired[int];
  int      deferred_stores = 0;
  int      replays_done = 0;
  int      conflict_windows = 0;
  int      conflict_fails = 0;

  function automatic bit epoch_of(int index);
    return epoch_live_v[1] && (index >= checkpoint_v[1]);
  endfunction

  assign pipeline_empty = !e1.valid && !e2.valid && !e3.valid && !w.valid;

  always_comb begin
    issue_blocked = 1'b0;
    if (next_index < ops.size()) begin
      issue_blocked = spec_on_v ? !next_op.spec_ok : next_op.spec_ok;
    end
  end

  // A memory-side fail names its epoch and every younger one; ours pick all
  // epochs or the younger one alone
  // A speculative store that finds the queue full would turn the thread into
  // a scout, which always ends in a fail of every epoch; we fail at once.
  bit store_queue_full_now;

  assign store_queue_full_now = w.valid && !w_stop && op_speculative[w.index] && w_rsp.sq_full &&
      !flush_q;

  always_comb begin
    fail_now = 1'b0;
    fail_mask_now = '0;
    if (spec_on_v && rst_n) begin
      if (store_queue_full_now) begin
        fail_now = 1'b1;
        fail_mask_now[0] = epoch_live_v[0];
        fail_mask_now[1] = epoch_live_v[1];
      end else if (spec_fail.valid && epoch_live_v[spec_fail.epoch]) begin
        fail_now = 1'b1;
        fail_mask_now[spec_fail.epoch] = 1'b1;
        if (spec_fail.epoch == oldest_v) begin
          fail_mask_now[!oldest_v] = epoch_live_v[!oldest_v];
        end
      end else if (random_fail_q) begin
        fail_now = 1'b1;
        if (epoch_live_v[1] && epoch_live_v[0] && $urandom_range(0, 1)) begin
          fail_mask_now[1] = 1'b1;
        end else begin
          fail_mask_now[0] = epoch_live_v[0];
          fail_mask_now[1] = epoch_live_v[1];
        end
      end
    end
  end

  // The older epoch commits once a younger op has retired, or when the window
  // is over and the pipeline is empty
  always_comb begin
    commit_now = 1'b0;
    commit_epoch_now = oldest_v;
    if (spec_on_v && !fail_now && rst_n) begin
      if (epoch_live_v[0] && epoch_live_v[1] && epoch_one_retired && random_commit_q &&
          replays_outstanding[0] == 0) begin
        commit_now = 1'b1;
        commit_epoch_now = 1'b0;
      end else if (pipeline_empty && (!issuing || next_index >= ops.size() || !next_op.spec_ok) &&
                   replays_outstanding[0] == 0 && replays_outstanding[1] == 0) begin
        commit_now = 1'b1;
      end
    end
  end

  always_comb begin
    spec_ctl = '0;
    spec_ctl.mode = spec_on_v ? ModeSpeculative : ModeNonSpeculative;
    spec_ctl.oldest_epoch = oldest_v;
    spec_ctl.current_epoch = epoch_live_v[1];
    spec_ctl.commit = commit_now;
    spec_ctl.commit_epoch = commit_epoch_now;
    spec_ctl.fail = fail_q;
    spec_ctl.fail_epochs = fail_mask_q;
  end

  always_comb begin
    lsu_req = '0;
    if (issuing && next_index < ops.size()) begin
      lsu_req.valid = !hold && !flush_q && !kill_taken_q && !issue_blocked;
      lsu_req.speculative = spec_on_v;
      lsu_req.epoch = next_op.replay ? next_op.replay_epoch : epoch_of(next_index);
      lsu_req.op = op_code(next_op.kind);
      lsu_req.amo_op = next_op.amo;
      lsu_req.size = next_op.size;
      lsu_req.mem_unsigned = next_op.zero_extend;
      lsu_req.offset = offset_q;
      lsu_req.base = next_op.vaddr - {{32{offset_q[31]}}, offset_q};
      lsu_req.store_data = next_op.data;
      lsu_req.seq = seq_t'(next_index);
      // What is not known yet is given wrong, so that a use of it shows
      if (spec_on_v && !next_op.replay && next_op.defer == DeferAddress) begin
        lsu_req.base_na = 1'b1;
        lsu_req.base = ~lsu_req.base;
      end
      if (spec_on_v && !next_op.replay && next_op.defer == DeferData) begin
        lsu_req.data_na = 1'b1;
        lsu_req.store_data = ~lsu_req.store_data;
      end
      if (next_op.replay) begin
        lsu_req.behind = 1'b1;
        lsu_req.sq_index = sq_index_t'(next_op.replay_sq_index);
        lsu_req.sq_age = sq_pointer_t'(next_op.replay_sq_age);
      end
    end
  end

  task automatic fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Apply or check the records of an epoch that commits, against memory as it
  // is now: a committed epoch must look as if it ran at its commit
  task automatic commit_records(bit epoch);
    longint unsigned view[longint unsigned];
    int conflict_reads[int];
    foreach (records[epoch][i]) begin
      automatic spec_record_t r = records[epoch][i];
      automatic int group = ops[r.index].conflict_group;
      automatic longint unsigned old_word = view.exists(r.word) ? view[r.word] : read_ref(r.word);
      automatic byte unsigned mask = bytes_of(r.size) << r.offset;
      if (group != 0 && !r.store) begin
        conflict_reads[group] = conflict_reads.exists(group) ? conflict_reads[group] + 1 : 1;
      end
      if (r.store) begin
        view[r.word] = apply_bytes(old_word, r.value << (8 * r.offset), mask);
        ref_mem[r.word] = view[r.word];
        expected_writes.push_back('{r.word, mask, r.value << (8 * r.offset), 1'b0});
        stores_retired++;
      end else begin
        automatic longint unsigned expected = value_at(old_word, r.offset, r.size, r.zero_extend);
        if (expected != r.value) begin
          fail($sformatf("op %0d speculative load of word %h committed %h, expected %h", r.index,
                         r.word << 3, r.value, expected));
        end
        loads_checked++;
      end
    end
    // Every way of the set was read by this epoch when the last line came in
    foreach (conflict_reads[group]) begin
      if (conflict_reads[group] == ConflictLines) begin
        fail($sformatf("epoch %0d read %0d lines of one set (window %0d) and committed",
                       epoch, ConflictLines, group));
      end
    end
    records[epoch].delete();
  endtask

  // A fail removes the replays it restarts over. A replay of an epoch that
  // lives on goes back to the pending list, and every store from the
  // restart issues again without deferring, so that a window always ends.
  task automatic drop_replays(int restart, epoch_mask_t failed_epochs);
    replay_t kept[$];
    foreach (pending_replays[i]) begin
      if (failed_epochs[pending_replays[i].epoch]) begin
        replays_outstanding[pending_replays[i].epoch]--;
      end else begin
        kept.push_back(pending_replays[i]);
      end
    end
    for (int i = ops.size() - 1; i >= restart; i--) begin
      if (ops[i].replay) begin
        if (!replay_retired.exists(i)) begin
          if (failed_epochs[ops[i].replay_epoch]) begin
            replays_outstanding[ops[i].replay_epoch]--;
          end else begin
            kept.push_front('{ops[i].replay_of, ops[i].replay_sq_index, ops[i].replay_sq_age,
                              ops[i].replay_epoch});
          end
        end
        ops.delete(i);
      end
    end
    pending_replays = kept;
    for (int i = restart; i < ops.size(); i++) begin
      ops[i].defer = DeferNone;
    end
  endtask

  // The window is over: its deferred stores replay in order, then it commits
  task automatic insert_replays();
    foreach (pending_replays[i]) begin
      automatic op_t op = ops[pending_replays[i].index];
      op.replay = 1'b1;
      op.replay_of = pending_replays[i].index;
      op.replay_sq_index = pending_replays[i].sq_index;
      op.replay_sq_age = pending_replays[i].sq_age;
      op.replay_epoch = pending_replays[i].epoch;
      op.defer = DeferNone;
      op.conflict_group = 0;
      op.spec_ok = 1'b1;
      ops.insert(next_index + i, op);
    end
    pending_replays.delete();
  endtask

  // Retire the op in W, or take its trap
  task automatic retire(slot_t slot, lsu_rsp_t rsp);
    op_t op = ops[slot.index];
    bit exc_expected;
    int cause = expected_cause(op, exc_expected);
    longint unsigned paddr = translate(op.vaddr);
    longint unsigned word = paddr >> 3;
    int offset = paddr[2:0];
    byte unsigned mask = bytes_of(op.size) << offset;
    longint unsigned old_word = read_ref(word);
    longint unsigned expected;
    longint unsigned new_value;
    bit device = is_device(paddr);

    if (rsp.vaddr != op.vaddr && !(op_speculative[slot.index] && op.defer == DeferAddress)) begin
      fail($sformatf("op %0d vaddr %h, expected %h", slot.index, rsp.vaddr, op.vaddr));
    end

    // A replay fills in the entry its store took; the store's record holds
    // the value already
    if (op.replay) begin
      if (rsp.exception.valid || rsp.poisoned) begin
        fail($sformatf("replay %0d of store %0d: exception %0d poisoned %0d", slot.index,
                       op.replay_of, rsp.exception.valid, rsp.poisoned));
      end
      replay_retired[slot.index] = 1'b1;
      replays_outstanding[op.replay_epoch]--;
      replays_done++;
      return;
    end

    if (op_speculative[slot.index]) begin
      if (rsp.exception.valid || rsp.poisoned || !(op.kind inside {OpLoad, OpStore})) begin
        fail($sformatf("speculative op %0d kind %0d: exception %0d poisoned %0d", slot.index,
                       op.kind, rsp.exception.valid, rsp.poisoned));
      end
      if (op.kind == OpStore && op.defer != DeferAddress && !rsp.mem_write) begin
        fail($sformatf("speculative store %0d took no entry", slot.index));
      end
      records[op_epoch[slot.index]].push_back('{op.kind == OpStore, slot.index, word, offset,
                                                op.size, op.zero_extend,
                                                (op.kind == OpStore) ? truncate(op.data, op.size) :
                                                rsp.data});
      epoch_one_retired |= op_epoch[slot.index];
      if (op.kind == OpStore && op.defer != DeferNone) begin
        pending_replays.push_back('{slot.index, rsp.sq_index, rsp.sq_age, op_epoch[slot.index]});
        replays_outstanding[op_epoch[slot.index]]++;
        deferred_stores++;
      end
      return;
    end

    // Device accesses are logged once each, in ops order
    if (device && has_address(
            op.kind
        ) && (!exc_expected || paddr >= DeviceErrorBase) && (op.kind inside {OpLoad, OpStore}) &&
            (op.vaddr % (width_of(
            op.size
        ) / 8) == 0)) begin
      if (device_log.size() == 0) begin
        fail($sformatf("op %0d: device access missing", slot.index));
      end else begin
        device_access_t access = device_log.pop_front();
        if (access.addr != paddr || access.write != (op.kind == OpStore) ||
            access.size != op.size || (access.write && access.wdata != truncate(
                op.data, op.size
            ))) begin
          fail($sformatf("op %0d: device access %p differs", slot.index, access));
        end
      end
    end

    if (rsp.exception.valid) begin
      traps++;
      // A device store that erred is not reported as a write
      if (in_error_lines(paddr) && op.kind == OpLoad && !exc_expected) begin
        fail($sformatf("op %0d: unexpected fault", slot.index));
      end else if (!exc_expected || rsp.exception.cause != exc_cause_e'(cause) ||
                   rsp.exception.tval != op.vaddr) begin
        fail($sformatf(
             "op %0d kind %0d vaddr %h: exception %0d, expected %0d (%0d)",
             slot.index,
             op.kind,
             op.vaddr,
             rsp.exception.cause,
             cause,
             exc_expected
             ));
      end
      return;
    end

    if (exc_expected && !(in_error_lines(paddr) && op.kind == OpLoad)) begin
      fail($sformatf(
           "op %0d kind %0d vaddr %h: no exception, expected %0d",
           slot.index,
           op.kind,
           op.vaddr,
           cause
           ));
      return;
    end

    case (op.kind)
      OpLoad, OpLr: begin
        expected = value_at(old_word, offset, op.size, op.kind == OpLoad ? op.zero_extend : 1'b0);
        if (rsp.data != expected) begin
          fail($sformatf(
               "op %0d load %h size %0d (parked %0d): got %h, expected %h",
               slot.index,
               op.vaddr,
               op.size,
               w_from_park_q,
               rsp.data,
               expected
               ));
        end
        loads_checked++;
        if (exc_expected) begin
          forwarded_error_loads++;
        end
        if (op.kind == OpLr) begin
          reserved = 1'b1;
          reserved_line = paddr >> 6;
        end
      end
      OpStore: begin
        if (!rsp.mem_write || rsp.mem_wdata != truncate(op.data, op.size)) begin
          fail($sformatf(
               "op %0d store: mem_write %0d data %h", slot.index, rsp.mem_write, rsp.mem_wdata));
        end
        ref_mem[word] = apply_bytes(old_word, op.data << (8 * offset), mask);
        expected_writes.push_back('{word, mask, op.data << (8 * offset), in_error_lines(paddr)});
        stores_retired++;
      end
      OpAmo: begin
        expected = value_at(old_word, offset, op.size, 1'b0);
        if (rsp.data != expected) begin
          fail($sformatf(
               "op %0d amo %0d %h: got %h, expected %h",
               slot.index,
               op.amo,
               op.vaddr,
               rsp.data,
               expected
               ));
        end
        new_value = amo_result(op.amo, expected, op.data, op.size);
        ref_mem[word] = apply_bytes(old_word, new_value << (8 * offset), mask);
        expected_writes.push_back('{word, mask, new_value << (8 * offset), 1'b0});
        amos_retired++;
      end
      OpSc: begin
        if (rsp.data == 64'd0) begin
          if (!reserved || reserved_line != (paddr >> 6)) begin
            fail($sformatf("op %0d: SC succeeded without a reservation", slot.index));
          end
          ref_mem[word] = apply_bytes(old_word, op.data << (8 * offset), mask);
          expected_writes.push_back('{word, mask, op.data << (8 * offset), 1'b0});
          sc_success++;
        end else if (rsp.data == 64'd1) begin
          sc_fail++;
        end else begin
          fail($sformatf("op %0d: SC returned %h", slot.index, rsp.data));
        end
        reserved = 1'b0;
      end
      default: begin
      end
    endcase
  endtask

  // Pipeline step
  always @(posedge clk) begin
    if (!rst_n) begin
      e1 <= '{0, 0};
      e2 <= '{0, 0};
      e3 <= '{0, 0};
      w  <= '{0, 0};
      w_performed_q <= 1'b0;
      w_parked_q <= 1'b0;
      w_from_park_q <= 1'b0;
      flush_q <= 1'b0;
      fail_q <= 1'b0;
      fail_mask_q <= '0;
      kill_taken_q <= 1'b0;
    end else begin
      automatic slot_t e1_next = e1;
      automatic slot_t e2_next = e2;
      automatic slot_t e3_next = e3;
      automatic slot_t w_next = w;
      automatic lsu_rsp_t w_rsp_next = w_rsp;
      automatic bit w_parked_next = w_parked_q;
      automatic bit w_from_park_next = w_from_park_q;
      w_performed_next = w_performed_q;

      if (lsu_rsp.valid && lsu_rsp.deferred && !(ops[e3.index].kind == OpLoad)) begin
        fail("deferred response of an op that is not a load");
      end

      // The parked load hands over its data or its access fault
      if (w.valid && w_parked_q && park.done) begin
        w_rsp_next.data = park.data;
        w_rsp_next.exception = park.exception;
        w_parked_next = 1'b0;
      end

      if (lsu_rsp.valid && !e3.valid) begin
        fail("response without an op in E3");
      end

      // Shadow cycle of a flush: every slot goes and issue restarts. The
      // kill cycle of an E1 mispredict drops its younger op and what was
      // issued behind it.
      if (flush_q) begin
        // The coincidences of the shadow cycle that the LSU's cover points name
        shadow_cycles++;
        shadow_stores += dut.u_pipe.shadow_store_e3 ? 1 : 0;
        shadow_loads += dut.u_pipe.shadow_load_mark_e2 ? 1 : 0;
        shadow_snoops += (snoop_valid && snoop_ready) ? 1 : 0;
        shadow_fills += dut.seq_update.set_valid ? 1 : 0;
        next_index = flush_restart_q;
        if (kill_taken_q && kill_restart_q < next_index) begin
          next_index = kill_restart_q;
        end
        e1_next = '{0, 0};
        e2_next = '{0, 0};
        e3_next = '{0, 0};
        w_next = '{0, 0};
        w_parked_next = 1'b0;
        w_from_park_next = 1'b0;
      end else if (kill_taken_q) begin
        kills++;
        held_kills += kill_held_q ? 1 : 0;
        next_index = kill_restart_q;
        e1_next = '{0, 0};
        if (!kill_held_q) begin
          e2_next = '{0, 0};
        end
      end

      if (fail_now) begin
        // Issue restarts at the oldest failed checkpoint or the oldest op
        // dropped, whichever comes first. A second fail in a shadow cycle
        // drops no slot of its own.
        automatic int restart = fail_mask_now[oldest_q] ? checkpoint[oldest_q] : checkpoint[1];
        foreach (fail_mask_now[e]) begin
          if (fail_mask_now[e]) begin
            records[e].delete();
            epoch_live[e] = 1'b0;
          end
        end
        if (store_queue_full_now) begin
          queue_full_fails++;
        end else if (spec_fail.valid) begin
          spec_fails[spec_fail.cause] = spec_fails.exists(spec_fail.cause) ?
              spec_fails[spec_fail.cause] + 1 : 1;
        end else begin
          random_fails++;
        end
        if (w_next.valid && w_next.index < restart) restart = w_next.index;
        if (e3_next.valid && e3_next.index < restart) restart = e3_next.index;
        if (e2_next.valid && e2_next.index < restart) restart = e2_next.index;
        if (e1_next.valid && e1_next.index < restart) restart = e1_next.index;
        if (next_index < restart) restart = next_index;
        flush_restart_q <= restart;
        drop_replays(restart, fail_mask_now);
        if (spec_fail.valid && spec_fail.cause == FailEviction &&
            ops[checkpoint[0]].conflict_group != 0) begin
          conflict_fails++;
        end
        if (!epoch_live[0] && !epoch_live[1]) begin
          // Speculation stays off for the rest of the window
          spec_on = 1'b0;
          for (int i = restart; i < ops.size(); i++) begin
            ops[i].spec_ok = 1'b0;
          end
          window_left = 0;
        end else begin
          oldest_q = epoch_live[1] && !epoch_live[0];
          epoch_one_retired = 1'b0;
        end
      end else if (trap_now || younger_trap_now) begin
        retire(w, w_rsp);
        retired += younger_trap_now ? 1 : 0;
        flush_restart_q <= w.index + 1;
        reserved = 1'b0;
      end else if (interrupt_now) begin
        interrupts++;
        flush_restart_q <= w_next.valid ? w_next.index : e3_next.valid ? e3_next.index :
            e2_next.valid ? e2_next.index : e1_next.valid ? e1_next.index : next_index;
        reserved = 1'b0;
      end

      // Decision cycle of a flush: W retires nothing more, and the stages
      // behind it move on as usual until the shadow cycle drops them
      if (!flush_q) begin
        if (flush_now) begin
          w_next = '{0, 0};
          w_from_park_next = 1'b0;
        end else if (w.valid && !w_stop) begin
          retire(w, w_rsp);
          retired++;
          last_retire_cycle = cycle;
          w_next = '{0, 0};
          w_from_park_next = 1'b0;
        end
        if (!hold) begin
          if (e3_next.valid) begin
            if (!lsu_rsp.valid) begin
              fail("E3 op left without a response");
            end
            w_next = e3_next;
            w_rsp_next = lsu_rsp;
            w_performed_next = w_irrevocable;
            w_parked_next = lsu_rsp.deferred;
            w_from_park_next = lsu_rsp.deferred;
            parked_loads += lsu_rsp.deferred ? 1 : 0;
          end
          e3_next = e2_next;
          e2_next = e1_next;
          e1_next = '{0, 0};
          if (lsu_req.valid) begin
            e1_next = '{1, next_index};
            op_speculative[next_index] = lsu_req.speculative;
            op_epoch[next_index] = lsu_req.epoch;
            next_index++;
          end
        end
      end

      flush_q <= flush_now;
      fail_q <= fail_now;
      fail_mask_q <= fail_mask_now;
      kill_taken_q <= kill_now;
      kill_held_q <= hold;
      kill_restart_q <= e1.index;

      e1 <= e1_next;
      e2 <= e2_next;
      e3 <= e3_next;
      w <= w_next;
      w_rsp <= w_rsp_next;
      w_performed_q <= w_performed_next;
      w_parked_q <= w_parked_next;
      w_from_park_q <= w_from_park_next;

      if (spec_on && !fail_now && pipeline_empty && pending_replays.size() > 0 &&
          (!issuing || next_index >= ops.size() || !ops[next_index].spec_ok)) begin
        insert_replays();
      end

      // Commit, entry into speculation and the second checkpoint
      if (commit_now) begin
        commit_records(commit_epoch_now);
        epoch_live[commit_epoch_now] = 1'b0;
        spec_commits++;
        oldest_q = !commit_epoch_now;
        epoch_one_retired = 1'b0;
        if (!epoch_live[0] && !epoch_live[1]) begin
          spec_on = 1'b0;
          oldest_q = 1'b0;
        end
      end
      if (!spec_on && !fail_now && issuing && pipeline_empty && !lsu_req.valid &&
          next_index < ops.size() && ops[next_index].spec_ok) begin
        spec_on = 1'b1;
        epoch_live[0] = 1'b1;
        checkpoint[0] = next_index;
        oldest_q = 1'b0;
        spec_windows++;
        conflict_windows += (ops[next_index].conflict_group != 0) ? 1 : 0;
      end else if (spec_on && !Small && epoch_live[0] && !epoch_live[1] && !oldest_q &&
                   !fail_now && !commit_now && lsu_req.valid && $urandom_range(0, 7) == 0 &&
                   !(next_index < ops.size() && ops[next_index].conflict_group != 0)) begin
        // The loads of a conflict window share one epoch
        // Takes effect from the op issued next
        epoch_live[1] = 1'b1;
        checkpoint[1] = next_index;
        epoch_one_retired = 1'b0;
      end
    end
    spec_on_v <= spec_on;
    epoch_live_v <= epoch_live;
    checkpoint_v <= checkpoint;
    oldest_v <= oldest_q;

    // Random pipeline behaviour for the next cycle
    random_hold_q <= $urandom_range(0, 9) == 0;
    w_hold_q <= $urandom_range(0, 7) == 0;
    kill_q <= issuing && ($urandom_range(0, 39) == 0);
    interrupt_q <= issuing && ($urandom_range(0, stress ? 39 : 299) == 0);
    random_fail_q <= $urandom_range(0, 999) == 0;
    random_commit_q <= $urandom_range(0, 3) == 0;
    younger_trap_q <= issuing && ($urandom_range(0, 99) == 0);
    offset_q <= $urandom_range(
        0, 3
    ) == 0 ? 32'(-$urandom_range(
        0, 2047
    )) : 32'($urandom_range(
        0, 2047
    ));
    while (ops.size() < next_index + 4) begin
      stress = (ops.size() >= NumOps / 8) && (ops.size() < NumOps / 8 + 1000);
      ops.push_back(new_op());
    end
  end

  // ---------------------------------------------------------------------------
  // Writes reported by the LSU, in ops order
  // ---------------------------------------------------------------------------

  task automatic match_writes();
    while (expected_writes.size() > 0 && seen_writes.size() > 0) begin
      write_t expected = expected_writes.pop_front();
      write_t seen = seen_writes.pop_front();
      if (expected.dropped != seen.dropped || (!seen.dropped && (expected.word != seen.word ||
          expected.mask != seen.mask ||
          apply_bytes(
              0, expected.data, expected.mask
          ) != apply_bytes(
              0, seen.data, seen.mask
          )))) begin
        fail($sformatf("write %p, expected %p", seen, expected));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (drain.valid) begin
        automatic longint unsigned word = drain.paddr >> 3;
        written_mem[word] = apply_bytes(read_written(word), drain.data, drain.byte_mask);
        if (drain.paddr[2:0] != 3'd0) begin
          fail("drain record not word aligned");
        end
        if (!(drain.paddr >= PteBase && drain.paddr < PteBase + 64'h1000)) begin
          seen_writes.push_back('{word, drain.byte_mask, drain.data, 1'b0});
        end
      end
      if (fill_store_error) begin
        seen_writes.push_back('{0, 8'h00, 0, 1'b1});
      end
      match_writes();
    end
  end

  // ---------------------------------------------------------------------------
  // MMU model
  // ---------------------------------------------------------------------------

  bit tlb_present[longint unsigned];
  bit page_dirty[longint unsigned];
  longint unsigned pte_model[PteCount];
  bit walk_busy = 1'b0;
  bit walk_swap = 1'b0;
  longint walk_done_at = 0;
  longint unsigned walk_page = 0;
  bit ptw_sent = 1'b0;
  bit ptw_check_read = 1'b0;
  bit ptw_stale_swap = 1'b0;
  int stale_swaps = 0;
  bit stale_swaps_on;

  // A run of their own, so that the random traffic of the other runs stays
  initial stale_swaps_on = $test$plusargs("stale_swaps");
  int ptw_read_index = 0;
  int swaps_done = 0;
  int swap_interrupts = 0;
  int pte_reads_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dtlb_rsp <= '0;
      dtlb_retry <= 1'b0;
      ptw_req_valid <= 1'b0;
      ptw_req <= '0;
      swap_interrupt_q <= 1'b0;
      ptw_swap_sent_q <= 1'b0;
      walk_busy = 1'b0;
      ptw_sent  = 1'b0;
    end else begin
      dtlb_retry <= 1'b0;
      swap_interrupt_q <= 1'b0;

      // Lookups
      if (dtlb_req_valid) begin
        automatic dtlb_rsp_t rsp = '0;
        automatic longint unsigned vaddr = dtlb_req_vaddr;
        automatic longint unsigned page = vaddr >> 12;
        rsp.paddr = paddr_t'(translate(vaddr));
        rsp.hit   = 1'b1;
        if (vaddr >= FaultPage && vaddr < FaultPage + 64'h1000) begin
          rsp.page_fault = 1'b1;
        end else if (vaddr >= DeniedPage && vaddr < DeniedPage + 64'h1000) begin
          rsp.access_fault = 1'b1;
        end else if (!tlb_present.exists(page) || $urandom_range(0, 24) == 0) begin
          rsp.hit = 1'b0;
          if (!walk_busy) begin
            walk_busy = 1'b1;
            walk_swap = 1'b0;
            walk_page = page;
            walk_done_at = cycle + $urandom_range(3, 30);
          end
        end else if (in_dirty_pages(
                vaddr
            ) && dtlb_req_access == AccessWrite && !page_dirty.exists(
                page
            )) begin
          if (!dtlb_req_ad_allowed) begin
            rsp.ad_needed = 1'b1;
          end else begin
            rsp.hit = 1'b0;
            if (!walk_busy) begin
              walk_busy = 1'b1;
              walk_swap = 1'b1;
              walk_page = page;
              walk_done_at = cycle + $urandom_range(2, 10);
            end
          end
        end
        dtlb_rsp <= rsp;
      end

      // Walks end with a retry pulse; A/D walks swap the PTE first
      if (walk_busy && cycle >= walk_done_at && !ptw_check_read) begin
        if (!walk_swap) begin
          tlb_present[walk_page] = 1'b1;
          walk_busy = 1'b0;
          dtlb_retry <= 1'b1;
        end else if (!ptw_sent && !ptw_req_valid) begin
          automatic int index = int'(walk_page - (DirtyBase >> 12));
          ptw_req_valid <= 1'b1;
          ptw_req.addr <= paddr_t'(PteBase + index * 8);
          ptw_req.compare_swap <= 1'b1;
          ptw_req.expected <= pte_model[index];
          ptw_req.swap_data <= pte_model[index] | 64'h80;
          // An interrupt asks to be taken in the cycle of the offer
          swap_interrupt_q <= issuing;
        end
      end

      // Reads of the walker for fetch-side misses. With +stale_swaps and the
      // pipeline empty, a fetch may also set A with a swap that expects a
      // value the PTE no longer holds, as when another hart has changed it
      // since the walk. Such a swap must not write.
      if (!walk_busy && !ptw_req_valid && !ptw_sent && $urandom_range(0, 39) == 0) begin
        ptw_read_index = $urandom_range(0, PteCount - 1);
        ptw_check_read = 1'b1;
        ptw_stale_swap = 1'b0;
        if (stale_swaps_on && pipeline_empty && !spec_on_v) begin
          ptw_stale_swap = $urandom_range(0, 3) == 0;
        end
        ptw_req_valid <= 1'b1;
        ptw_req.addr <= paddr_t'(PteBase + ptw_read_index * 8);
        ptw_req.compare_swap <= ptw_stale_swap;
        ptw_req.expected <= ptw_stale_swap ? ~pte_model[ptw_read_index] : '0;
        ptw_req.swap_data <= ptw_stale_swap ? pte_model[ptw_read_index] ^ 64'h100 : '0;
        swap_interrupt_q <= issuing && ptw_stale_swap;
        if (ptw_stale_swap) stale_swaps++;
      end

      if (ptw_swap_sent_q && !irrevocable) begin
        fail("walker swap in flight without lsu_irrevocable_o");
      end
      // W's gate in the offer cycles is the model's own, so only the requests
      // that meet a swap are counted here
      if (walker_swap && (interrupt_q || swap_interrupt_q)) begin
        swap_interrupts++;
      end

      // An interrupt may cancel a plain PTE read, so only a swap that the
      // port has taken makes it irrevocable
      if (!ptw_swap_sent_q && dut.u_ptw.irrevocable_o) begin
        fail("page-table port irrevocable with no swap in flight");
      end

      if (ptw_req_valid && ptw_req_ready) begin
        ptw_req_valid <= 1'b0;
        ptw_swap_sent_q <= ptw_req.compare_swap;
        ptw_req.compare_swap <= 1'b0;
        ptw_sent = 1'b1;
      end

      if (ptw_rsp_valid) begin
        if (!ptw_sent) begin
          fail("walker response without a request");
        end
        ptw_sent = 1'b0;
        ptw_swap_sent_q <= 1'b0;
        if (ptw_rsp.access_fault) begin
          fail("walker access fault on page-table memory");
        end
        if (ptw_check_read) begin
          ptw_check_read = 1'b0;
          pte_reads_done++;
          if (ptw_rsp.data != pte_model[ptw_read_index]) begin
            automatic string request = "read";
            if (ptw_stale_swap) request = "stale swap";
            fail($sformatf(
                 "PTE %s %0d: %h, expected %h",
                 request,
                 ptw_read_index,
                 ptw_rsp.data,
                 pte_model[ptw_read_index]
                 ));
          end
        end else begin
          automatic int index = int'(walk_page - (DirtyBase >> 12));
          if (ptw_rsp.data != pte_model[index]) begin
            fail($sformatf(
                 "PTE swap %0d returned %h, expected %h", index, ptw_rsp.data, pte_model[index]));
          end
          pte_model[index] = pte_model[index] | 64'h80;
          page_dirty[walk_page] = 1'b1;
          tlb_present[walk_page] = 1'b1;
          walk_busy = 1'b0;
          swaps_done++;
          dtlb_retry <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bus model
  // ---------------------------------------------------------------------------

  longint unsigned snoop_queue[$];
  longint unsigned snoops_waiting[$];
  fill_t fills[$];
  bit fill_tag_busy[16];
  longint unsigned line_in_beats[longint unsigned];
  bit uncached_busy = 1'b0;
  longint uncached_at = 0;
  uncached_rsp_t uncached_pending;
  int fills_done = 0;
  int fill_errors = 0;
  int writebacks_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_req_ready <= 1'b0;
      fill_beat_valid <= 1'b0;
      writeback_ready <= 1'b0;
      uncached_req_ready <= 1'b0;
      uncached_rsp_valid <= 1'b0;
      fills.delete();
      uncached_busy = 1'b0;
      foreach (fill_tag_busy[i]) fill_tag_busy[i] = 1'b0;
      line_in_beats.delete();
    end else begin
      // Fill requests
      if (fill_req_valid && fill_req_ready) begin
        fill_t fill;
        automatic longint unsigned paddr = {fill_req.line, 6'd0};
        if (fill_tag_busy[fill_req.tag]) begin
          fail($sformatf("fill tag %0d reused", fill_req.tag));
        end
        foreach (fills[i]) begin
          if (fills[i].line == fill_req.line) begin
            fail($sformatf("two fills of line %h", paddr));
          end
        end
        if (!fill_req.unique_copy || is_device(paddr)) begin
          fail($sformatf("bad fill request %p", fill_req));
        end
        fill.tag = fill_req.tag;
        fill.line = fill_req.line;
        fill.beat = 0;
        fill.ready_at = cycle + ((stress || $urandom_range(0, 9) == 0) ? $urandom_range(100, 300) :
                                 $urandom_range(2, 40));
        fill.error_beat = in_error_lines(paddr) ? $urandom_range(0, 3) : -1;
        fill_tag_busy[fill.tag] = 1'b1;
        touched_lines[fill.line] = 1'b1;
        fills.push_back(fill);
      end
      fill_req_ready  <= $urandom_range(0, 3) != 0;

      // One beat a cycle from any fill whose data is ready
      fill_beat_valid <= 1'b0;
      if (fills.size() > 0 && $urandom_range(0, 4) != 0) begin
        automatic int pick = $urandom_range(0, fills.size() - 1);
        automatic bit snooped = 1'b0;
        foreach (snoops_waiting[i]) begin
          snooped |= snoops_waiting[i] == fills[pick].line;
        end
        snooped |= snoop_valid && (snoop_line == line_addr_t'(fills[pick].line));
        // The L2 serves a line under snoop only once the snoop is acknowledged
        if (fills[pick].ready_at <= cycle && !(snooped && fills[pick].beat == 0)) begin
          fill_beat_t beat;
          automatic longint unsigned word = fills[pick].line << 3;
          beat.tag = fills[pick].tag;
          beat.beat = fills[pick].beat;
          beat.data = {
            read_bus(word + 2 * fills[pick].beat + 1), read_bus(word + 2 * fills[pick].beat)
          };
          beat.error = fills[pick].error_beat == fills[pick].beat;
          beat.last = fills[pick].beat == 3;
          fill_beat_valid <= 1'b1;
          fill_beat <= beat;
          line_in_beats[fills[pick].line] = 1;
          if (beat.last) begin
            line_in_beats.delete(fills[pick].line);
            fill_tag_busy[fills[pick].tag] = 1'b0;
            fills_done++;
            fill_errors += (fills[pick].error_beat >= 0) ? 1 : 0;
            fills.delete(pick);
          end else begin
            fills[pick].beat++;
          end
        end
      end

      // Write-back sink
      if (writeback_valid && writeback_ready) begin
        automatic longint unsigned paddr = {writeback.line, 6'd0};
        if (is_device(paddr) || in_error_lines(paddr)) begin
          fail($sformatf("write-back of line %h", paddr));
        end
        for (int i = 0; i < 8; i++) begin
          bus_mem[(writeback.line<<3)+i] = writeback.data[64*i+:64];
        end
        writebacks_done++;
      end
      writeback_ready <= $urandom_range(0, 3) != 0;

      // Uncached device
      uncached_rsp_valid <= 1'b0;
      if (uncached_req_valid && uncached_req_ready) begin
        automatic longint unsigned addr = uncached_req.addr;
        if (uncached_busy) begin
          fail("second uncached request outstanding");
        end
        if (!is_device(addr)) begin
          fail("uncached request to main memory");
        end
        device_log.push_back('{uncached_req.write, addr, uncached_req.size, uncached_req.wdata});
        uncached_pending = '0;
        if (addr >= DeviceErrorBase) begin
          uncached_pending.error = 1'b1;
        end else if (uncached_req.write) begin
          bus_mem[addr>>3] = apply_bytes(
            read_bus(
              addr >> 3
            ),
            uncached_req.wdata << (8 * addr[2:0]),
            bytes_of(
              uncached_req.size) << addr[2:0]
          );
        end else begin
          uncached_pending.rdata = read_bus(addr >> 3) >> (8 * addr[2:0]);
        end
        uncached_busy = 1'b1;
        uncached_at   = cycle + $urandom_range(1, 12);
      end
      if (uncached_busy && cycle >= uncached_at) begin
        uncached_rsp_valid <= 1'b1;
        uncached_rsp <= uncached_pending;
        uncached_busy = 1'b0;
      end
      uncached_req_ready <= !uncached_busy && $urandom_range(0, 2) != 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Snoops from the L2
  // ---------------------------------------------------------------------------

  bit snoop_random = 1'b0;
  int snoops_done = 0;
  longint snoop_started = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_valid <= 1'b0;
      snoops_waiting.delete();
    end else begin
      if (snoop_valid && snoop_ready) begin
        snoops_waiting.push_back(snoop_line);
        snoop_started = cycle;
        snoop_valid <= 1'b0;
      end

      if (snoop_done) begin
        if (snoops_waiting.size() == 0) begin
          fail("snoop acknowledge without a snoop");
        end else begin
          automatic longint unsigned line = snoops_waiting.pop_front();
          for (int i = 0; i < 8; i++) begin
            automatic longint unsigned word = (line << 3) + i;
            if (read_bus(word) != read_written(word)) begin
              fail($sformatf(
                   "line %h word %0d after snoop: bus %h, written %h",
                   line << 6,
                   i,
                   read_bus(
                       word
                   ),
                   read_written(
                       word
                   )
                   ));
            end
          end
          snoops_done++;
          // Another agent writes the line, which any epoch that read it
          // before the snoop must not survive
          if (spec_on_v && !(line >= (PteBase >> 6) && line < ((PteBase >> 6) + 64))) begin
            // Not in a commit cycle, whose stores this block may see or not
            automatic bit pending = commit_now;
            foreach (expected_writes[i]) begin
              pending |= (expected_writes[i].word >> 3) == line;
            end
            if (!pending) begin
              for (int i = 0; i < 8; i++) begin
                automatic longint unsigned word = (line << 3) + i;
                automatic longint unsigned value = {$urandom(), $urandom()};
                bus_mem[word] = value;
                written_mem[word] = value;
                ref_mem[word] = value;
              end
              agent_writes++;
            end
          end
        end
      end

      if (snoops_waiting.size() > 0 && cycle - snoop_started > 3000) begin
        fail("snoop not acknowledged");
        snoop_started = cycle;
      end

      // The L2 holds snoops to a line while its fill is between beats
      if (!snoop_valid && !(snoop_valid && snoop_ready) && snoops_waiting.size() == 0) begin
        automatic longint unsigned line = 0;
        automatic bit send = 1'b0;
        if (snoop_queue.size() > 0) begin
          line = snoop_queue[0];
          send = !line_in_beats.exists(line);
          if (send) begin
            void'(snoop_queue.pop_front());
          end
        end else if (snoop_random && $urandom_range(0, 24) == 0) begin
          automatic int choice = $urandom_range(0, 9);
          if (choice < 6) begin
            line = hot_line() >> 6;
          end else if (choice < 8) begin
            line = (WideBase >> 6) + $urandom_range(0, 255);
          end else begin
            line = (PteBase >> 6) + $urandom_range(0, 1);
          end
          send = !line_in_beats.exists(line);
        end
        if (send) begin
          snoop_valid <= 1'b1;
          snoop_line  <= line_addr_t'(line);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(NumOps) * 200) begin
      $fatal(1, "test did not finish in %0d cycles (retired %0d)", cycle, retired);
    end
    if (rst_n && issuing && cycle - last_retire_cycle > 5000) begin
      $fatal(1, "no retirement for 5000 cycles (op %0d, E3 %p, W %p)", next_index, e3, w);
    end
  end

  initial begin
    csr_ctx = '0;
    csr_ctx.priv = PrivM;
    csr_ctx.data_priv = PrivM;
    for (int i = 0; i < PteCount; i++) begin
      pte_model[i] = 64'h2000_0000_0000_00CF ^ (64'(i) << 10);
      pte_model[i][7] = 1'b0;
      bus_mem[(PteBase>>3)+i] = pte_model[i];
      ref_mem[(PteBase>>3)+i] = pte_model[i];
      written_mem[(PteBase>>3)+i] = pte_model[i];
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    issuing = 1'b1;
    snoop_random = 1'b1;
    last_retire_cycle = cycle;

    // Reset in the middle of traffic: the cache and every transfer in flight
    // are lost, so the environment restarts from the memory behind the bus.
    wait (retired >= NumOps / 2);
    @(posedge clk);
    next_index = w.valid ? w.index : e3.valid ? e3.index : e2.valid ? e2.index :
        e1.valid ? e1.index : next_index;
    issuing = 1'b0;
    snoop_random = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    ref_mem = bus_mem;
    written_mem = bus_mem;
    for (int i = ops.size() - 1; i >= next_index; i--) begin
      if (ops[i].replay) begin
        ops.delete(i);
      end
    end
    pending_replays.delete();
    replays_outstanding = '{0, 0};
    spec_on = 1'b0;
    epoch_live = '{0, 0};
    records[0].delete();
    records[1].delete();
    expected_writes.delete();
    seen_writes.delete();
    device_log.delete();
    line_in_beats.delete();
    tlb_present.delete();
    page_dirty.delete();
    ptw_check_read = 1'b0;
    reserved = 1'b0;
    for (int i = 0; i < PteCount; i++) begin
      pte_model[i] = read_bus((PteBase >> 3) + i);
      if (pte_model[i][7]) begin
        page_dirty[(DirtyBase>>12)+i] = 1'b1;
      end
    end
    resets++;
    rst_n <= 1'b1;
    issuing = 1'b1;
    snoop_random = 1'b1;
    last_retire_cycle = cycle;

    wait (retired >= NumOps);
    issuing = 1'b0;
    snoop_random = 1'b0;
    repeat (20) @(posedge clk);
    wait (!e1.valid && !e2.valid && !e3.valid && !w.valid);
    wait (!spec_on);
    @(posedge clk);

    // Let the store queue drain, then snoop every line out
    begin
      automatic longint start = cycle;
      while (expected_writes.size() > 0 && cycle - start < 20000) begin
        @(posedge clk);
      end
      if (expected_writes.size() > 0) begin
        fail($sformatf("%0d writes never reported", expected_writes.size()));
      end
    end
    wait (!ptw_req_valid && !ptw_sent);
    foreach (touched_lines[line]) begin
      snoop_queue.push_back(line);
    end
    for (int i = 0; i < PteCount / 8; i++) begin
      snoop_queue.push_back((PteBase >> 6) + i);
    end
    wait (snoop_queue.size() == 0 && snoops_waiting.size() == 0);
    repeat (50) @(posedge clk);

    // Final image: memory behind the bus against ops order
    foreach (ref_mem[word]) begin
      automatic longint unsigned paddr = word << 3;
      if (!in_error_lines(
              paddr
          ) && !(paddr >= PteBase && paddr < PteBase + 64'h1000) && read_bus(
              word
          ) != ref_mem[word]) begin
        fail($sformatf("memory %h: %h, expected %h", paddr, read_bus(word), ref_mem[word]));
      end
    end
    for (int i = 0; i < PteCount; i++) begin
      if (read_bus((PteBase >> 3) + i) != pte_model[i]) begin
        fail($sformatf(
             "PTE %0d in memory %h, expected %h", i, read_bus((PteBase >> 3) + i), pte_model[i]));
      end
    end
    if (device_log.size() != 0) begin
      fail($sformatf("%0d device accesses without an op", device_log.size()));
    end
    if (sc_success == 0 || swaps_done == 0 || swap_interrupts == 0 || pte_reads_done == 0 ||
        shadow_stores == 0 || shadow_loads == 0 || shadow_snoops == 0 || shadow_fills == 0 ||
        fills_ahead == 0) begin
      fail("a feature was never exercised");
    end

    $display("lsu %s: %0d retired, %0d loads checked, %0d stores, %0d AMOs, SC %0d/%0d,",
             Small ? "small" : "large", retired, loads_checked, stores_retired, amos_retired,
             sc_success, sc_fail);
    $display("  %0d traps, %0d interrupts, %0d kills (%0d in E1), %0d shadow cycles with",
             traps, interrupts, kills, held_kills, shadow_cycles);
    $display("  %0d stores in E3, %0d marking loads in E2, %0d snoops and %0d fills,",
             shadow_stores, shadow_loads, shadow_snoops, shadow_fills);
    $display("  %0d fills (%0d erred), %0d write-backs,", fills_done, fill_errors, writebacks_done);
    $display("  %0d snoops, %0d A/D swaps, %0d PTE reads, %0d resets, %0d parked loads,",
             snoops_done, swaps_done, pte_reads_done, resets, parked_loads);
    $display("  %0d cycles with the store queue more than half in use,", urgent_cycles);
    $display("  %0d speculative windows, %0d commits, %0d random fails, %0d agent writes,",
             spec_windows, spec_commits, random_fails, agent_writes);
    $display("  %0d fails on a full store queue", queue_full_fails);
    $display("  %0d fills started ahead of the drain, %0d late entries spilled", fills_ahead,
             late_spills);
    $display("  %0d deferred stores, %0d replays, %0d conflict windows, %0d of them failed by an eviction",
             deferred_stores, replays_done, conflict_windows, conflict_fails);
    $display("  %0d line fails naming the oldest epoch after two of the younger",
             young_fails_escalated);
    $display("  %0d A/D swaps with a stale expected value", stale_swaps);
    $display("  %0d interrupt requests held off by a walker swap", swap_interrupts);
    $display("  %0d store queue searches of parked loads", park_searches);
    foreach (spec_fails[cause]) begin
      $display("  fail %s: %0d", cause.name(), spec_fails[cause]);
    end
    $display("  %0d cycles", cycle);
    if (errors != 0) begin
      $fatal(1, "FAILED with %0d errors", errors);
    end
    $display("PASSED");
    $finish;
  end

endmodule
