// Fetch and I-cache smoke test against a model of memory, translation and program flow

module mln_fetch_tb;

  import mln_pkg::*;

  parameter build_e Build = BuildLarge;
  parameter int unsigned Cycles = 200000;

  localparam cfg_t Cfg = build_cfg(Build);

  // ---------------------------------------------------------------------------
  // Memory map of the test
  // ---------------------------------------------------------------------------

  localparam longint unsigned MemBase = 64'h8000_0000;
  localparam int unsigned MemBytes = 'hD000;
  localparam longint unsigned CodeEnd = MemBase + 'hC000;
  localparam longint unsigned NoExecPage = MemBase + 'hC000;
  localparam longint unsigned AliasPage = MemBase + 'h1_1000;
  localparam longint unsigned AliasTarget = MemBase + 'h2000;
  localparam longint unsigned AdPage = MemBase + 'h7000;
  localparam longint unsigned PmpWord = MemBase + 'h5008;
  localparam longint unsigned BadLine = MemBase + 'h9040;
  localparam longint unsigned IoAddr = 64'h1000_0000;
  localparam int unsigned NumPages = 13;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  pc_t                          boot_pc;
  fetch_insn_t            [1:0] fetch_insn;
  logic                   [1:0] fetch_pop;
  redirect_t                    redirect;
  redirect_t                    e1_redirect;
  bp_update_t                   bp_update;
  csr_ctx_t                     csr_ctx;
  logic                         pipeline_empty;
  logic                         flush_all;
  logic                         tlb_flush_valid;
  tlb_flush_t                   tlb_flush;
  logic                         walk_req_valid;
  logic                         walk_req_ready;
  walk_req_t                    walk_req;
  logic                         walk_rsp_valid;
  walk_rsp_t                    walk_rsp;
  logic                         fill_req_valid;
  logic                         fill_req_ready;
  fill_req_t                    fill_req;
  logic                         fill_beat_valid;
  fill_beat_t                   fill_beat;
  logic                         snoop_valid;
  logic                         snoop_ready;
  line_addr_t                   snoop_line;
  logic                         snoop_done;
  hpm_increments_t              fetch_hpm;
  hpm_increments_t              icache_hpm;

  logic                         ic_ready;
  logic                         ic_req;
  pc_t                          ic_req_pc;
  logic                         ic_squash;
  logic                         ic_flush;
  mln_fetch_pkg::ic_rsp_t       ic_rsp;
  logic                         fetch_idle;

  mln_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .boot_pc_i   (boot_pc),
      .fetch_insn_o(fetch_insn),
      .fetch_pop_i (fetch_pop),
      .redirect_i  (redirect),
      .e1_redirect_i(e1_redirect),
      .bp_update_i (bp_update),
      .ic_ready_i  (ic_ready),
      .ic_req_o    (ic_req),
      .ic_req_pc_o (ic_req_pc),
      .ic_squash_o (ic_squash),
      .ic_flush_o  (ic_flush),
      .ic_rsp_i    (ic_rsp),
      .fetch_idle_o(fetch_idle),
      .hpm_o       (fetch_hpm)
  );

  mln_icache #(
      .Cfg(Cfg)
  ) u_icache (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fetch_ready_o    (ic_ready),
      .fetch_req_i      (ic_req),
      .fetch_pc_i       (ic_req_pc),
      .fetch_squash_i   (ic_squash),
      .fetch_flush_i    (ic_flush),
      .fetch_rsp_o      (ic_rsp),
      .fetch_idle_i     (fetch_idle),
      .csr_ctx_i        (csr_ctx),
      .pipeline_empty_i (pipeline_empty),
      .flush_all_i      (flush_all),
      .tlb_flush_valid_i(tlb_flush_valid),
      .tlb_flush_i      (tlb_flush),
      .walk_req_valid_o (walk_req_valid),
      .walk_req_ready_i (walk_req_ready),
      .walk_req_o       (walk_req),
      .walk_rsp_valid_i (walk_rsp_valid),
      .walk_rsp_i       (walk_rsp),
      .fill_req_valid_o (fill_req_valid),
      .fill_req_ready_i (fill_req_ready),
      .fill_req_o       (fill_req),
      .fill_beat_valid_i(fill_beat_valid),
      .fill_beat_i      (fill_beat),
      .snoop_valid_i    (snoop_valid),
      .snoop_ready_o    (snoop_ready),
      .snoop_line_i     (snoop_line),
      .snoop_done_o     (snoop_done),
      .hpm_o            (icache_hpm)
  );

  // ---------------------------------------------------------------------------
  // Error reporting and coverage counts
  // ---------------------------------------------------------------------------

  int unsigned errors;
  longint unsigned cycle;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("too many errors");
      $fatal(1, "mln_fetch_tb failed");
    end
  endtask

  int unsigned count_correct;
  int unsigned count_wrong_path;
  int unsigned count_mispredict;
  int unsigned count_branches;
  int unsigned count_taken_hits;
  int unsigned count_return_hits;
  int unsigned count_straddle;
  int unsigned count_cross_page_fault;
  int unsigned count_pmp_partial;
  int unsigned count_fault;
  int unsigned count_fill_error_fault;
  int unsigned count_alias;
  int unsigned count_ad_retry;
  int unsigned count_snoops;
  int unsigned count_flush_all;
  int unsigned count_modify;
  int unsigned count_traps;
  int unsigned count_fills;
  int unsigned count_prefetch;
  int unsigned count_walks;
  int unsigned count_io_fault;
  int unsigned count_overlap;
  int unsigned count_state_checks;
  int unsigned count_repairs;
  int unsigned count_repairs_changed;
  int unsigned count_stray;
  int unsigned count_stray_shadow;

  // ---------------------------------------------------------------------------
  // Memory, page table and PMP model
  // ---------------------------------------------------------------------------

  byte unsigned mem[MemBytes];

  typedef struct {
    longint unsigned ppn;
    bit              execute;
    bit              accessed;
  } page_t;

  page_t page_table[longint unsigned];
  bit    translate_on;

  // Words without execute, keyed by physical address bits 39:2
  bit    pmp_denied[longint unsigned];

  function automatic bit in_memory(longint unsigned pa);
    return pa >= MemBase && pa < MemBase + MemBytes;
  endfunction

  function automatic logic [15:0] mem16(longint unsigned pa);
    return {mem[int'(pa-MemBase)+1], mem[int'(pa-MemBase)]};
  endfunction

  task automatic put16(longint unsigned pa, logic [15:0] value);
    mem[int'(pa-MemBase)]   = value[7:0];
    mem[int'(pa-MemBase)+1] = value[15:8];
  endtask

  task automatic put32(longint unsigned pa, logic [31:0] value);
    put16(pa, value[15:0]);
    put16(pa + 2, value[31:16]);
  endtask

  // Translate a fetch of two bytes: 0 no fault, else the exception cause
  function automatic int unsigned translate(longint unsigned va, output longint unsigned pa);
    pa = va;
    if (translate_on) begin
      longint unsigned vpn;
      if (!(va[63:38] == '0 || va[63:38] == '1)) begin
        return ExcInstrPageFault;
      end
      vpn = va[38:12];
      if (!page_table.exists(vpn) || !page_table[vpn].execute) begin
        return ExcInstrPageFault;
      end
      pa = {page_table[vpn].ppn[27:0], va[11:0]};
    end else if (va[63:40] != '0) begin
      return ExcInstrAccessFault;
    end
    if (pa < MemBase || !in_memory(pa)) begin
      return ExcInstrAccessFault;
    end
    if (pmp_denied.exists(pa[39:2])) begin
      return ExcInstrAccessFault;
    end
    if (pa[39:6] == BadLine[39:6]) begin
      return ExcInstrAccessFault;
    end
    return 0;
  endfunction

  // Expected fetch at a PC
  typedef struct {
    bit              fault;
    int unsigned     cause;
    longint unsigned tval;
    bit              compressed;
    logic [31:0]     bits;
    bit              straddle_page;
  } expect_t;

  function automatic expect_t model_fetch(longint unsigned pc);
    expect_t                result;
    longint unsigned        pa;
    int unsigned            cause;
    logic            [15:0] low;
    result = '{default: 0};
    cause  = translate(pc, pa);
    if (cause != 0) begin
      result.fault = 1;
      result.cause = cause;
      result.tval  = pc;
      return result;
    end
    low = mem16(pa);
    if (low[1:0] != 2'b11) begin
      result.compressed = 1;
      result.bits = {16'h0, low};
      return result;
    end
    result.straddle_page = (pc[11:0] == 12'hFFE);
    cause = translate(pc + 2, pa);
    if (cause != 0) begin
      result.fault = 1;
      result.cause = cause;
      result.tval  = pc + 2;
      return result;
    end
    result.bits = {mem16(pa), low};
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction encodings
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] enc_branch(int offset, logic [2:0] funct3);
    logic [12:0] imm;
    imm = 13'(offset);
    return {imm[12], imm[10:5], 5'd11, 5'd10, funct3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_jal(int offset, logic [4:0] rd);
    logic [20:0] imm;
    imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_jalr(logic [4:0] rd, logic [4:0] rs1);
    return {12'd0, rs1, 3'b000, rd, 7'b1100111};
  endfunction

  function automatic logic [15:0] enc_cj(int offset);
    logic [11:0] imm;
    imm = 12'(offset);
    return {3'b101, imm[11], imm[4], imm[9:8], imm[10], imm[6], imm[7], imm[3:1], imm[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cb(int offset, bit not_equal);
    logic [8:0] imm;
    imm = 9'(offset);
    return {2'b11, not_equal, imm[8], imm[4:3], 3'b010, imm[7:6], imm[2:1], imm[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cjr(logic [4:0] rs1, bit link);
    return {3'b100, link, rs1, 5'd0, 2'b10};
  endfunction

  function automatic logic [15:0] random_compressed();
    // c.addi or c.li with a nonzero register
    logic [4:0] rd;
    rd = 5'($urandom_range(8, 31));
    return {($urandom_range(0, 1) != 0) ? 3'b000 : 3'b010, 1'($urandom), rd, 5'($urandom), 2'b01};
  endfunction

  function automatic logic [31:0] random_wide();
    // addi with random fields
    return {12'($urandom), 5'($urandom), 3'b000, 5'($urandom_range(8, 31)), 7'b0010011};
  endfunction

  // ---------------------------------------------------------------------------
  // Control-flow decode of the model
  // ---------------------------------------------------------------------------

  typedef enum int {
    FlowNone,
    FlowBranch,
    FlowJal,
    FlowJalr
  } model_flow_e;

  typedef struct {
    model_flow_e flow;
    longint signed     offset;
    int unsigned       rd;
    int unsigned       rs1;
  } decoded_t;

  function automatic decoded_t model_decode(logic [31:0] bits, bit compressed);
    decoded_t result;
    result = '{flow : FlowNone, offset: 0, rd: 0, rs1: 0};
    if (!compressed) begin
      unique case (bits[6:0])
        7'b1100011: begin
          result.flow   = FlowBranch;
          result.offset = longint'(signed'({bits[31], bits[7], bits[30:25], bits[11:8], 1'b0}));
        end
        7'b1101111: begin
          result.flow = FlowJal;
          result.rd = bits[11:7];
          result.offset = longint'(signed'({bits[31], bits[19:12], bits[20], bits[30:21], 1'b0}));
        end
        7'b1100111: begin
          result.flow = FlowJalr;
          result.rd   = bits[11:7];
          result.rs1  = bits[19:15];
        end
        default: ;
      endcase
    end else begin
      unique case ({
        bits[15:13], bits[1:0]
      })
        5'b101_01: begin
          result.flow = FlowJal;
          result.offset = longint'(signed'({
            bits[12], bits[8], bits[10:9], bits[6], bits[7], bits[2], bits[11], bits[5:3], 1'b0
          }));
        end
        5'b110_01, 5'b111_01: begin
          result.flow = FlowBranch;
          result.offset = longint'(signed'({
            bits[12], bits[6:5], bits[2], bits[11:10], bits[4:3], 1'b0
          }));
        end
        5'b100_10: begin
          if (bits[11:7] != 0 && bits[6:2] == 0) begin
            result.flow = FlowJalr;
            result.rs1  = bits[11:7];
            result.rd   = bits[12] ? 1 : 0;
          end
        end
        default: ;
      endcase
    end
    return result;
  endfunction

  function automatic bit is_link(int unsigned register);
    return register == 1 || register == 5;
  endfunction

  function automatic btb_kind_e model_kind(decoded_t decoded);
    unique case (decoded.flow)
      FlowBranch: return BtbBranch;
      FlowJal: return is_link(decoded.rd) ? BtbCall : BtbJump;
      default: begin
        if (is_link(decoded.rd)) begin
          return BtbIndirectCall;
        end
        return is_link(decoded.rs1) ? BtbReturn : BtbIndirect;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------

  longint unsigned starts[$];
  longint unsigned mutable_starts[$];
  longint unsigned overlap_starts[$];
  longint unsigned alias_starts[$];

  // Start at or after an address, or zero when none is in range
  function automatic longint unsigned start_at_or_after(longint unsigned addr,
                                                        longint unsigned limit);
    int low;
    int high;
    low  = 0;
    high = starts.size() - 1;
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (starts[middle] < addr) begin
        low = middle + 1;
      end else begin
        high = middle;
      end
    end
    if (starts[low] >= addr && starts[low] <= limit) begin
      return starts[low];
    end
    return 0;
  endfunction

  typedef struct {
    longint unsigned addr;
    int              kind;
  } pending_t;

  task automatic build_program();
    longint unsigned addr;
    pending_t pending[$];

    for (int index = 0; index < MemBytes; index++) begin
      mem[index] = 8'($urandom);
    end

    addr = MemBase;
    while (addr < CodeEnd - 16) begin
      int choice;
      choice = $urandom_range(0, 99);
      starts.push_back(addr);

      // A 32-bit instruction whose second half is the word without execute
      if (addr >= PmpWord - 8 && addr < PmpWord - 2) begin
        choice = 0;
      end else if (addr == PmpWord - 2) begin
        choice = 50;
      end

      if (choice < 45) begin
        put16(addr, random_compressed());
        mutable_starts.push_back(addr);
        addr += 2;
      end else if (choice < 83) begin
        put32(addr, random_wide());
        addr += 4;
      end else begin
        int kind;
        kind = $urandom_range(0, 99);
        pending.push_back('{addr, kind});
        if (kind >= 60 && kind < 70 && mutable_starts.size() != 0 &&
            mutable_starts[$] == addr - 2) begin
          overlap_starts.push_back(addr - 2);
        end
        if (kind < 30 || (kind >= 50 && kind < 60) || (kind >= 70 && kind < 78) ||
            (kind >= 78 && kind < 84) || (kind >= 93)) begin
          addr += 4;
        end else begin
          addr += 2;
        end
      end
    end
    while (addr < CodeEnd - 2) begin
      starts.push_back(addr);
      put16(addr, random_compressed());
      addr += 2;
    end

    // The last instruction runs into the page after the code
    starts.push_back(addr);
    put32(addr, random_wide());
    put32(CodeEnd + 2, enc_jal(int'(longint'(MemBase) - longint'(CodeEnd + 2)), 5'd0));

    // The last halfword of memory starts a 32-bit instruction
    put16(MemBase + MemBytes - 2, 16'h0013);

    // Targets
    foreach (pending[index]) begin
      longint unsigned at;
      longint unsigned target;
      int              kind;
      at   = pending[index].addr;
      kind = pending[index].kind;
      if (kind < 30) begin
        // Conditional branch, backward or forward
        if ($urandom_range(0, 1) != 0) begin
          target = start_at_or_after(at - $urandom_range(4, 400), at + 4094);
        end else begin
          target = start_at_or_after(at + $urandom_range(4, 2000), at + 4094);
        end
        if (target == 0 || target + 4096 < at) target = at + 4;
        put32(at, enc_branch(int'(target - at), 3'($urandom_range(0, 1) ? 3'b000 : 3'b101)));
      end else if (kind < 50) begin
        if ($urandom_range(0, 1) != 0) begin
          target = start_at_or_after(at - $urandom_range(2, 200), at + 254);
        end else begin
          target = start_at_or_after(at + $urandom_range(2, 200), at + 254);
        end
        if (target == 0 || target + 256 < at) target = at + 2;
        put16(at, enc_cb(int'(target - at), 1'($urandom)));
      end else if (kind < 60) begin
        target = start_at_or_after(at + $urandom_range(4, 600), at + 4000);
        if (target == 0) target = at + 4;
        put32(at, enc_jal(int'(target - at), 5'd0));
      end else if (kind < 70) begin
        target = start_at_or_after(at + $urandom_range(2, 600), at + 2000);
        if (target == 0) target = at + 2;
        put16(at, enc_cj(int'(target - at)));
      end else if (kind < 78) begin
        // Call
        target = start_at_or_after(at - 3000 + $urandom_range(0, 6000), at + 6000);
        if (target == 0 || target == at) target = at + 4;
        put32(at, enc_jal(int'(target - at), 5'd1));
      end else if (kind < 84) begin
        put32(at, enc_jalr(5'd0, 5'd1));
      end else if (kind < 89) begin
        put16(at, enc_cjr(5'd1, 1'b0));
      end else if (kind < 93) begin
        put16(at, enc_cjr(5'd6, 1'($urandom)));
      end else begin
        put32(at, enc_jalr(($urandom_range(0, 1) != 0) ? 5'd1 : 5'd0, 5'd7));
      end
    end

    // Starts of the alias page that are starts of the page it maps
    foreach (starts[index]) begin
      if (starts[index] >= BadLine - 4 && starts[index] < BadLine + 64) begin
        bad_line_starts.push_back(starts[index]);
      end
      if (starts[index] >= AliasTarget && starts[index] < AliasTarget + 'h1000) begin
        alias_starts.push_back(starts[index] - AliasTarget + AliasPage);
      end
    end
  endtask

  task automatic build_page_table();
    for (int page = 0; page < NumPages; page++) begin
      longint unsigned va;
      va = MemBase + page * 'h1000;
      page_table[va[38:12]] = '{ppn: va >> 12, execute: 1, accessed: 1};
    end
    page_table[NoExecPage[38:12]].execute = 0;
    page_table[AdPage[38:12]].accessed = 0;
    page_table[AliasPage[38:12]] = '{ppn: AliasTarget >> 12, execute: 1, accessed: 1};
  endtask

  // Random restart point: mostly code, sometimes the alias page, a page that
  // is not mapped, or I/O
  longint unsigned bad_line_starts[$];

  // Every fourth restart goes to the next special place in turn
  int unsigned special_turn;
  int unsigned restarts;

  function automatic longint unsigned random_target();
    restarts++;
    if (restarts % 4 == 0) begin
      special_turn++;
      unique case (special_turn % 7)
        0:
        if (alias_starts.size() != 0) return alias_starts[$urandom_range(0, alias_starts.size()-1)];
        1: return MemBase + 'hD000 + 2 * $urandom_range(0, 100);
        2: return IoAddr + 2 * $urandom_range(0, 100);
        3: return PmpWord - 2;
        4: return CodeEnd - 2;
        5: return MemBase + MemBytes - 2;
        default:
        if (bad_line_starts.size() != 0) begin
          return bad_line_starts[$urandom_range(0, bad_line_starts.size()-1)];
        end
      endcase
    end
    return starts[$urandom_range(0, starts.size()-1)];
  endfunction

  // Per-branch taken bias and per-jump target choices
  function automatic int unsigned taken_percent(longint unsigned pc);
    int unsigned hash;
    hash = int'(pc[15:1] ^ (pc[15:1] >> 5));
    unique case (hash % 4)
      0: return 5;
      1: return 50;
      2: return 85;
      default: return 97;
    endcase
  endfunction

  function automatic longint unsigned indirect_target(longint unsigned pc);
    int unsigned choice;
    choice = int'(pc[20:1]) * 7 + (($urandom_range(0, 9) == 0) ? 1 : 0);
    return starts[choice%starts.size()];
  endfunction

  // ---------------------------------------------------------------------------
  // Back end model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned pc;
    bit              compressed;
    bit              fault;
    bit              control;
    btb_kind_e       kind;
    bit              conditional;
    bit              taken;
    longint unsigned target;
    longint unsigned next_pc;
    bit              mispredict;
    bit              wrong_path;
    bit              checkpoint;
    bp_pred_t        pred;
    longint unsigned ready_cycle;
  } inflight_t;

  inflight_t       inflight            [$];
  longint unsigned arch_pc;
  bit              wrong_path;
  bit              stream_valid;
  longint unsigned stream_pc;
  bit              stream_fault;
  longint unsigned call_stack          [$];
  longint unsigned last_progress;
  bit              quiesce;

  // Return stack phase: the training of returns is read from the
  // resolutions seen before each pass starts
  bit              directed;
  bit              driver_calls        [longint unsigned];
  longint unsigned directed_targets    [longint unsigned];
  bit              returns_resolved    [longint unsigned];
  bit              returns_trained     [longint unsigned];
  int unsigned     count_return_checks;

  // PMP boundary phase: one case per slot and block, and decode pops in pairs
  typedef struct {
    longint unsigned start;
    longint unsigned tval;
    int unsigned     slot;
  } pmp_case_t;

  bit          pair_pops;
  pmp_case_t   pmp_cases      [$];
  int unsigned pmp_case_index;
  int unsigned count_pmp_slot [2];

  // Global history and return-stack pointer in effect before the next
  // correct-path instruction. Every taken jump or branch shifts the parity of
  // its address bits [5:1] and target bits [5:1] into the history, and the
  // pointer follows calls and returns. A redirect without a prediction record leaves fetch with
  // whatever it had, so the model takes its values from the next instruction.
  typedef logic [RasPointerWidth-1:0] ras_pointer_t;

  bit              model_synced;
  ghist_t          model_history;
  ras_pointer_t    model_pointer;

  // One correct-path instruction at a time is marked as a checkpoint. When it
  // is the oldest in flight, the back end restarts at it with a repairing
  // redirect instead of resolving it, as a failed speculation would.
  bit              checkpoint_pending;
  bit              checkpoint_synced;
  ghist_t          checkpoint_history;
  ras_pointer_t    checkpoint_pointer;
  longint unsigned checkpoint_call_stack[$];

  // A mispredict redirects from E1 in the cycle it resolves. Any other
  // restart is decided at W in one cycle and reaches fetch from the flush
  // register in the next, the shadow cycle.
  redirect_t pending_redirect;
  bit        kill_cycle;

  task automatic redirect_to(longint unsigned pc, redirect_cause_e cause);
    if ($test$plusargs("trace")) $display("%0d redirect %h cause %0d", cycle, pc, cause);
    if (cause == RedirectMispredict) begin
      e1_redirect.valid = 1'b1;
      e1_redirect.pc = pc;
      e1_redirect.cause = cause;
    end else begin
      pending_redirect.valid = 1'b1;
      pending_redirect.pc = pc;
      pending_redirect.cause = cause;
    end
    inflight.delete();
    wrong_path = 0;
    stream_valid = 1;
    stream_pc = pc;
    stream_fault = 0;
    arch_pc = pc;
    checkpoint_pending = 0;
    if (cause != RedirectMispredict) model_synced = 0;
  endtask

  // Restart at a checkpointed instruction with the values its record holds
  task automatic repair_to(inflight_t record);
    if ($test$plusargs("trace")) $display("%0d repair %h", cycle, record.pc);
    if (u_fetch.history_q != record.pred.history ||
        u_fetch.u_ras.pointer_q != record.pred.ras_pointer) begin
      count_repairs_changed++;
    end
    redirect_to(record.pc, RedirectFail);
    pending_redirect.repair = 1'b1;
    pending_redirect.history = record.pred.history;
    pending_redirect.ras_pointer = record.pred.ras_pointer;
    call_stack = checkpoint_call_stack;
    model_synced = checkpoint_synced;
    model_history = checkpoint_history;
    model_pointer = checkpoint_pointer;
    count_repairs++;
  endtask

  // Check one instruction handed to decode and put it in flight
  task automatic take(fetch_insn_t insn);
    inflight_t       record;
    expect_t         expected;
    decoded_t        decoded;
    longint unsigned length;
    longint unsigned predicted_next;

    record = '{
        pc: insn.pc,
        compressed: insn.compressed,
        fault: 0,
        control: 0,
        kind: BtbJump,
        conditional: 0,
        taken: 0,
        target: 0,
        next_pc: 0,
        mispredict: 0,
        wrong_path: 0,
        checkpoint: 0,
        pred: insn.pred,
        ready_cycle: 0
    };

    if (stream_fault) begin
      fail($sformatf("instruction at %h delivered after a fetch fault", insn.pc));
    end
    if (stream_valid && insn.pc != stream_pc) begin
      fail($sformatf("PC %h, expected %h from the previous prediction", insn.pc, stream_pc));
    end
    if (!wrong_path && insn.pc != arch_pc) begin
      fail($sformatf("PC %h on the correct path, expected %h", insn.pc, arch_pc));
    end

    // Bits or fault against the model
    expected = model_fetch(insn.pc);
    if (expected.fault != insn.exception.valid) begin
      fail($sformatf(
           "PC %h: fault %0d (cause %0d tval %h), expected %0d (cause %0d), translate %0d",
           insn.pc,
           insn.exception.valid,
           insn.exception.cause,
           insn.exception.tval,
           expected.fault,
           expected.cause,
           translate_on
           ));
    end else if (expected.fault) begin
      if (insn.exception.cause != exc_cause_e'(expected.cause) ||
          insn.exception.tval != expected.tval) begin
        fail($sformatf(
             "PC %h: cause %0d tval %h, expected %0d %h",
             insn.pc,
             insn.exception.cause,
             insn.exception.tval,
             expected.cause,
             expected.tval
             ));
      end
    end else if (insn.compressed != expected.compressed || insn.insn != expected.bits) begin
      fail($sformatf(
           "PC %h: insn %h compressed %0d, expected %h %0d",
           insn.pc,
           insn.insn,
           insn.compressed,
           expected.bits,
           expected.compressed
           ));
    end

    // History and pointer in effect, then a possible checkpoint
    if (!wrong_path) begin
      if (!model_synced) begin
        model_history = insn.pred.history;
        model_pointer = insn.pred.ras_pointer;
        model_synced  = 1;
      end else if (insn.pred.history != model_history ||
                   insn.pred.ras_pointer != model_pointer) begin
        fail($sformatf(
             "PC %h: history %h pointer %0d, expected %h %0d",
             insn.pc,
             insn.pred.history,
             insn.pred.ras_pointer,
             model_history,
             model_pointer
             ));
      end else begin
        count_state_checks++;
      end

      if (!directed && !checkpoint_pending && !expected.fault && $urandom_range(0, 199) == 0) begin
        record.checkpoint = 1;
        checkpoint_pending = 1;
        checkpoint_synced = model_synced;
        checkpoint_history = model_history;
        checkpoint_pointer = model_pointer;
        checkpoint_call_stack = call_stack;
      end
    end

    length = insn.compressed ? 2 : 4;
    predicted_next = insn.pred.taken ? insn.pred.target : insn.pc + length;

    if (insn.exception.valid) begin
      record.fault = 1;
      stream_fault = 1;
      if (!wrong_path) begin
        count_fault++;
        if (expected.tval != insn.pc && expected.straddle_page) count_cross_page_fault++;
        if (pmp_denied.exists(expected.tval[39:2]) && expected.tval != insn.pc) count_pmp_partial++;
        if (insn.pc[39:6] == BadLine[39:6]) count_fill_error_fault++;
        if (insn.pc < MemBase) count_io_fault++;
      end
    end else begin
      decoded = model_decode(insn.insn, insn.compressed);
      if (decoded.flow == FlowNone && insn.pred.taken) begin
        fail($sformatf("PC %h: taken prediction on an instruction that does not jump", insn.pc));
      end
      if (!insn.compressed && insn.pc[3:1] == 3'd7) count_straddle++;
      if (insn.pc[39:12] == AliasPage[39:12]) count_alias++;

      if (decoded.flow != FlowNone && !wrong_path) begin
        record.control = 1;
        record.kind = model_kind(decoded);
        record.conditional = decoded.flow == FlowBranch;
        record.target = insn.pc + decoded.offset;
        unique case (record.kind)
          BtbBranch: record.taken = $urandom_range(1, 100) <= taken_percent(insn.pc);
          BtbReturn: begin
            record.taken = 1;
            if (directed && returns_trained.exists(insn.pc)) check_return(insn);
            record.target = (call_stack.size() != 0) ? call_stack.pop_back() : random_target();
          end
          BtbIndirect, BtbIndirectCall: begin
            record.taken = 1;
            record.target = directed_targets.exists(insn.pc) ? directed_targets[insn.pc] :
                indirect_target(insn.pc);
          end
          default:   record.taken = 1;
        endcase
        if (directed && driver_calls.exists(insn.pc)) returns_trained = returns_resolved;
        if (!wrong_path && (record.kind == BtbCall || record.kind == BtbIndirectCall)) begin
          call_stack.push_back(insn.pc + length);
          if (call_stack.size() > 64) void'(call_stack.pop_front());
        end
      end
      record.next_pc = record.taken ? record.target : insn.pc + length;

      if (record.control) begin
        bit f2_push;
        bit f2_pop;
        f2_push = insn.pred.taken && (insn.pred.kind inside {BtbCall, BtbIndirectCall});
        f2_pop  = insn.pred.taken && (insn.pred.kind == BtbReturn);
        // A branch to the next instruction is not repaired either, so the
        // predicted direction stays in the history
        if ((predicted_next == record.next_pc) ? insn.pred.taken : record.taken) begin
          model_history = {model_history[GhistWidth-2:0], ^{insn.pc[5:1], record.next_pc[5:1]}};
        end
        if (record.kind inside {BtbCall, BtbIndirectCall}) begin
          model_pointer++;
        end else if (record.kind == BtbReturn) begin
          model_pointer--;
        end

        // A BTB entry of the wrong kind with the right target is not
        // repaired, so fetch pushed or popped differently
        if (predicted_next == record.next_pc &&
            (f2_push != (record.kind inside {BtbCall, BtbIndirectCall}) ||
             f2_pop != (record.kind == BtbReturn))) begin
          model_synced = 0;
        end
      end
    end

    if (wrong_path) begin
      record.wrong_path = 1;
      count_wrong_path++;
    end else begin
      count_correct++;
      last_progress = cycle;
      if (!record.fault) begin
        record.mispredict = predicted_next != record.next_pc;
        arch_pc = record.next_pc;
        if (record.mispredict) begin
          wrong_path = 1;
          count_mispredict++;
        end else if (record.control && record.taken) begin
          if (record.kind == BtbReturn) count_return_hits++;
          else count_taken_hits++;
        end
        if (record.control) count_branches++;
      end
    end

    stream_pc = predicted_next;
    record.ready_cycle = cycle + $urandom_range(2, 6);
    if (inflight.size() != 0 && inflight[$].ready_cycle > record.ready_cycle) begin
      record.ready_cycle = inflight[$].ready_cycle;
    end
    inflight.push_back(record);
  endtask

  // Resolve the oldest instruction in flight: branch update, mispredict or trap
  task automatic resolve();
    inflight_t record;
    record = inflight.pop_front();
    if (record.wrong_path) begin
      fail($sformatf("wrong-path instruction at %h reached resolution", record.pc));
      return;
    end
    if (record.checkpoint) begin
      repair_to(record);
      return;
    end

    if (record.control) begin
      bp_update.valid = 1'b1;
      bp_update.pc = record.pc;
      bp_update.compressed = record.compressed;
      bp_update.kind = record.kind;
      bp_update.conditional = record.conditional;
      bp_update.taken = record.taken;
      bp_update.target = record.target;
      bp_update.mispredict = record.mispredict;
      bp_update.pred = record.pred;
      if (directed && record.kind == BtbReturn) returns_resolved[record.pc] = 1;
    end

    if (record.fault && pair_pops) begin
      count_traps++;
      next_pmp_case();
    end else if (record.fault) begin
      count_traps++;
      switch_mode_maybe();
      redirect_to(random_target(), RedirectTrap);
    end else if (record.mispredict) begin
      redirect_to(record.next_pc, RedirectMispredict);
    end else if ($urandom_range(0, 999) == 0 && !directed) begin
      count_traps++;
      switch_mode_maybe();
      redirect_to(random_target(), RedirectTrap);
    end else if ($urandom_range(0, 999) == 0 && !directed) begin
      tlb_flush_valid = 1'b1;
      tlb_flush = '{all_addresses: 1'b1, all_asids: 1'b1, vpn: '0, asid: '0};
      redirect_to(record.next_pc, RedirectRefetch);
    end
  endtask

  task automatic switch_mode_maybe();
    if ($urandom_range(0, 3) == 0) begin
      translate_on = !translate_on;
      csr_ctx.priv = translate_on ? PrivS : PrivM;
      csr_ctx.satp.mode = translate_on ? SatpSv39 : SatpBare;
      tlb_flush_valid = 1'b1;
      tlb_flush = '{all_addresses: 1'b1, all_asids: 1'b1, vpn: '0, asid: '0};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Walker stand-in
  // ---------------------------------------------------------------------------

  bit              walk_busy;
  longint unsigned walk_due;
  walk_req_t       walk_held;

  // Transfers are taken at the clock edge and handled at the next negative edge
  logic            walk_fire;
  walk_req_t       walk_fire_req;
  logic            walk_fire_pipeline_empty;
  logic            fill_fire;
  fill_req_t       fill_fire_req;
  logic            snoop_accepted;

  always @(posedge clk) begin
    if ($test$plusargs("trace") && ic_rsp.valid && ic_rsp.fault != 0) begin
      $display(
          "%0d F2 fault pc %h cause %0d: miss %0d pf %0d af %0d ppn %h pmp %0d rpmp %0d/%b rfault %0d",
          cycle, u_fetch.f2_pc_q, ic_rsp.cause, u_icache.itlb_miss, u_icache.itlb_page_fault,
          u_icache.itlb_access_fault, u_icache.itlb_ppn, u_icache.u_lookup.f2_pmp_allow_q,
          u_icache.u_lookup.replay_pmp_valid_q, u_icache.u_lookup.replay_pmp_allow_q, u_icache.u_lookup.replay_fault_q);
    end
    walk_fire <= walk_req_valid && walk_req_ready;
    walk_fire_req <= walk_req;
    walk_fire_pipeline_empty <= pipeline_empty;
    fill_fire <= fill_req_valid && fill_req_ready;
    fill_fire_req <= fill_req;
    snoop_accepted <= snoop_valid && snoop_ready;
  end

  // ITLB contents as the walks and flushes leave them. An address flush must
  // keep the translations of every other page, so a later walk for a page
  // that the ITLB held at the flush is an error. A flush during a walk drops
  // its result, and the check stops once 32 pages are held, because the ITLB
  // may then have replaced one.
  bit          itlb_pages             [longint unsigned];
  bit          itlb_kept              [longint unsigned];
  bit          itlb_walk_in_flight;
  bit          itlb_walk_flushed;
  int unsigned count_address_flushes;

  always @(posedge clk) begin
    if (!rst_n) begin
      itlb_pages.delete();
      itlb_kept.delete();
      itlb_walk_in_flight = 0;
      itlb_walk_flushed = 0;
    end else begin
      if (walk_rsp_valid) begin
        if (!itlb_walk_flushed && !tlb_flush_valid && !walk_rsp.page_fault && !walk_rsp.ad_needed &&
            walk_rsp.entry.perm.accessed) begin
          itlb_pages[64'(walk_rsp.entry.vpn)] = 1;
          if (itlb_pages.size() >= 32) itlb_kept.delete();
        end
        itlb_walk_in_flight = 0;
        itlb_walk_flushed = 0;
      end

      if (walk_req_valid && walk_req_ready) begin
        if (itlb_kept.exists(64'(walk_req.vpn))) begin
          fail($sformatf("walk for page %h, which an address flush of another page had to keep",
                         walk_req.vpn));
        end
        itlb_walk_in_flight = 1;
      end

      if (tlb_flush_valid) begin
        if (walk_req_valid || itlb_walk_in_flight) itlb_walk_flushed = 1;
        if (tlb_flush.all_addresses) begin
          itlb_pages.delete();
          itlb_kept.delete();
        end else begin
          itlb_pages.delete(64'(tlb_flush.vpn));
          itlb_kept = itlb_pages;
          count_address_flushes++;
        end
      end
    end
  end

  task automatic walker_step();
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    if (walk_busy && cycle >= walk_due) begin
      longint unsigned vpn;
      walk_busy = 0;
      walk_rsp_valid = 1'b1;
      vpn = 64'(walk_held.vpn);
      if (!page_table.exists(vpn)) begin
        walk_rsp.page_fault = 1'b1;
      end else if (!page_table[vpn].accessed && !walk_held.ad_allowed) begin
        walk_rsp.ad_needed = 1'b1;
        count_ad_retry++;
      end else begin
        page_table[vpn].accessed = 1;
        walk_rsp.entry.vpn = walk_held.vpn;
        walk_rsp.entry.ppn = ppn_t'(page_table[vpn].ppn);
        walk_rsp.entry.page_size = Page4K;
        walk_rsp.entry.perm.execute = page_table[vpn].execute;
        walk_rsp.entry.perm.read = 1'b1;
        walk_rsp.entry.perm.accessed = 1'b1;
      end
    end
    if (walk_fire) begin
      if (walk_busy) fail("second walk while one is outstanding");
      if (walk_fire_req.access != AccessExecute) fail("walk request is not an execute access");
      if (walk_fire_req.ad_allowed && !walk_fire_pipeline_empty) begin
        fail("A update allowed with work in flight");
      end
      walk_busy = 1;
      walk_held = walk_fire_req;
      walk_due  = cycle + $urandom_range(2, 25);
      count_walks++;
    end
    walk_req_ready = !walk_busy && ($urandom_range(0, 3) != 0);
  endtask

  // ---------------------------------------------------------------------------
  // Bus stand-in
  // ---------------------------------------------------------------------------

  typedef struct {
    line_addr_t              line;
    logic [FillTagWidth-1:0] tag;
    int unsigned             beat;
    longint unsigned         due;
    bit                      error;
  } fill_t;

  fill_t fills[$];

  task automatic bus_step();
    int eligible[$];
    fill_beat_valid = 1'b0;
    fill_beat = '0;
    if (fill_fire) begin
      longint unsigned pa;
      pa = {fill_fire_req.line, 6'd0};
      if (pa < MemBase) fail($sformatf("fill request to I/O address %h", pa));
      foreach (fills[index]) begin
        if (fills[index].tag == fill_fire_req.tag) fail("fill tag reused while outstanding");
      end
      fills.push_back('{line: fill_fire_req.line, tag: fill_fire_req.tag, beat: 0,
                      due: cycle + $urandom_range(2, 40),
                      error: !in_memory(pa) || (pa[39:6] == BadLine[39:6])});
      count_fills++;
      if ($test$plusargs("trace")) begin
        $display("%0d fill line %h tag %0d prefetch %0d", cycle, pa, fill_fire_req.tag,
                 fill_fire_req.prefetch);
      end
      if (fill_fire_req.prefetch) count_prefetch++;
    end
    foreach (fills[index]) begin
      if (fills[index].due <= cycle) eligible.push_back(index);
    end
    if (eligible.size() != 0 && $urandom_range(0, 3) != 0) begin
      int              pick;
      longint unsigned pa;
      pick = eligible[$urandom_range(0, eligible.size()-1)];
      pa = {fills[pick].line, 6'd0} + 16 * fills[pick].beat;
      fill_beat_valid = 1'b1;
      fill_beat.tag = fills[pick].tag;
      fill_beat.beat = 2'(fills[pick].beat);
      fill_beat.error = fills[pick].error;
      fill_beat.last = fills[pick].beat == 3;
      if (!fills[pick].error) begin
        for (int part = 0; part < 8; part++) begin
          fill_beat.data[16*part+:16] = mem16(pa + 2 * part);
        end
      end
      if ($test$plusargs("trace"))
        $display(
            "%0d beat tag %0d beat %0d last %0d err %0d",
            cycle,
            fill_beat.tag,
            fill_beat.beat,
            fill_beat.last,
            fill_beat.error
        );
      fills[pick].beat++;
      if (fills[pick].beat == 4) fills.delete(pick);
    end
    fill_req_ready = $urandom_range(0, 9) < 7;
  endtask

  // ---------------------------------------------------------------------------
  // Snoop stand-in
  // ---------------------------------------------------------------------------

  int unsigned snoops_pending;


  task automatic snoop_step(bit allow_new);
    if (snoop_accepted) begin
      snoop_valid = 1'b0;
      snoops_pending++;
      count_snoops++;
    end
    if (snoop_done) begin
      if (snoops_pending == 0) fail("snoop done without a snoop");
      else snoops_pending--;
    end
    if (!snoop_valid && allow_new && $urandom_range(0, 299) == 0) begin
      snoop_valid = 1'b1;
      snoop_line  = line_addr_t'((starts[$urandom_range(0, starts.size()-1)]) >> 6);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Events that need a quiet pipeline: code change with a snoop or a cache
  // flush, page permission and A bit changes
  // ---------------------------------------------------------------------------

  typedef enum int {
    QuietNone,
    QuietDrain,
    QuietSnoopWait
  } quiet_e;

  quiet_e quiet_state;
  int     quiet_kind;

  // Either swap one compressed instruction for another, or merge it with the
  // c.j behind it into one 32-bit instruction whose second half still reads
  // as that c.j, which leaves the BTB an entry inside an instruction
  task automatic modify_code(output longint unsigned line_pa);
    longint unsigned at;
    if (overlap_starts.size() != 0 && $urandom_range(0, 2) == 0) begin
      int pick;
      pick = $urandom_range(0, overlap_starts.size() - 1);
      at   = overlap_starts[pick];
      overlap_starts.delete(pick);
      put16(at, {1'b0, 3'b000, 5'($urandom_range(8, 31)), 7'b0010011});
      count_overlap++;
    end else begin
      at = mutable_starts[$urandom_range(0, mutable_starts.size()-1)];
      put16(at, random_compressed());
    end
    line_pa = at;
    count_modify++;
  endtask

  task automatic quiet_step();
    unique case (quiet_state)
      QuietNone: begin
        if ($urandom_range(0, 3999) == 0) begin
          quiet_state = QuietDrain;
          quiet_kind  = $urandom_range(0, 3);
        end
      end
      QuietDrain: begin
        if (inflight.size() == 0 && !restarting() && !snoop_valid && snoops_pending == 0) begin
          longint unsigned line_pa;
          unique case (quiet_kind)
            0: begin
              modify_code(line_pa);
              snoop_valid = 1'b1;
              snoop_line  = line_addr_t'(line_pa >> 6);
              quiet_state = QuietSnoopWait;
            end
            1: begin
              modify_code(line_pa);
              flush_all = 1'b1;
              count_flush_all++;
              redirect_to(arch_pc, RedirectRefetch);
              quiet_state = QuietNone;
            end
            2: begin
              longint unsigned vpn;
              vpn = (MemBase >> 12) + $urandom_range(1, 11);
              page_table[vpn].execute = !page_table[vpn].execute;
              tlb_flush_valid = 1'b1;
              tlb_flush = '{all_addresses: 1'b0, all_asids: 1'b1, vpn: vpn_t'(vpn), asid: '0};
              redirect_to(arch_pc, RedirectRefetch);
              quiet_state = QuietNone;
            end
            default: begin
              page_table[AdPage[38:12]].accessed = 0;
              tlb_flush_valid = 1'b1;
              tlb_flush = '{all_addresses: 1'b1, all_asids: 1'b1, vpn: '0, asid: '0};
              redirect_to(arch_pc, RedirectRefetch);
              quiet_state = QuietNone;
            end
          endcase
        end
      end
      default: begin
        if (!snoop_valid && snoops_pending == 0) begin
          redirect_to(arch_pc, RedirectRefetch);
          quiet_state = QuietNone;
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Traffic of one cycle and reset in traffic
  // ---------------------------------------------------------------------------

  task automatic reset_in_traffic();
    rst_n = 1'b0;
    fetch_pop = '0;
    redirect = '0;
    e1_redirect = '0;
    pending_redirect = '0;
    kill_cycle = 0;
    bp_update = '0;
    flush_all = 1'b0;
    tlb_flush_valid = 1'b0;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    fill_req_ready = 1'b0;
    fill_beat_valid = 1'b0;
    snoop_valid = 1'b0;
    fills.delete();
    inflight.delete();
    call_stack.delete();
    model_synced = 0;
    checkpoint_pending = 0;
    walk_busy = 0;
    snoops_pending = 0;
    quiet_state = QuietNone;
    translate_on = 0;
    csr_ctx.priv = PrivM;
    csr_ctx.satp.mode = SatpBare;
    arch_pc = boot_pc;
    wrong_path = 0;
    stream_valid = 1;
    stream_pc = boot_pc;
    stream_fault = 0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (snoop_ready || walk_req_valid || fill_req_valid || fetch_insn[0].valid) begin
        fail("an interface is active in reset");
      end
    end
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  // A branch behind the one that decides this cycle's outcome, mispredicting
  // to a PC of no program path. In a decision cycle fetch follows it for one
  // cycle, and in a shadow or kill cycle fetch must ignore it.
  task automatic stray_mispredict();
    longint unsigned pc;
    pc = MemBase + 2 * $urandom_range(0, 2000);
    e1_redirect.valid = 1'b1;
    e1_redirect.pc = pc;
    e1_redirect.cause = RedirectMispredict;
    bp_update = '0;
    bp_update.valid = 1'b1;
    bp_update.pc = pc - 4;
    bp_update.kind = BtbBranch;
    bp_update.conditional = 1'b1;
    bp_update.taken = 1'b1;
    bp_update.target = pc;
    bp_update.mispredict = 1'b1;
    bp_update.pred.history = ghist_t'($urandom);
    bp_update.pred.ras_pointer = ras_pointer_t'($urandom);
    count_stray++;
  endtask

  function automatic bit restarting();
    return redirect.valid || pending_redirect.valid || e1_redirect.valid;
  endfunction

  task automatic traffic_cycle();
    bit shadow;
    bit kill;
    redirect = pending_redirect;
    pending_redirect = '0;
    e1_redirect = '0;
    bp_update = '0;
    fetch_pop = '0;
    flush_all = 1'b0;
    tlb_flush_valid = 1'b0;
    shadow = redirect.valid;
    kill = kill_cycle;

    // Fetch must hold nothing in [1] without [0]
    if (fetch_insn[1].valid && !fetch_insn[0].valid) fail("slot 1 valid without slot 0");

    if (!shadow && !kill && inflight.size() != 0 && inflight[0].ready_cycle <= cycle) begin
      resolve();
    end

    // Stray E1 mispredicts in the decision, shadow and kill cycles
    if (!directed && !bp_update.valid && !e1_redirect.valid &&
        (pending_redirect.valid || shadow || kill) && $urandom_range(0, 3) == 0) begin
      stray_mispredict();
      if (shadow) count_stray_shadow++;
    end
    kill_cycle = e1_redirect.valid && !redirect.valid && !kill;

    if (!restarting() && !directed) begin
      quiet_step();
    end

    // Decode pops at random while nothing redirects this cycle. In the PMP
    // phase it waits for a full pair, so every case lands in the slot it aims at.
    if (pair_pops) begin
      if (!restarting() && fetch_insn[0].valid &&
          (fetch_insn[1].valid || fetch_insn[0].exception.valid)) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (fetch_insn[slot].valid && !stream_fault) begin
            fetch_pop[slot] = 1'b1;
            take(fetch_insn[slot]);
            if (fetch_insn[slot].exception.valid) check_pmp_case(slot, fetch_insn[slot]);
          end
        end
      end
    end else if (!restarting() && quiet_state == QuietNone && $urandom_range(0, 4) != 0) begin
      int want;
      want = $urandom_range(1, 2);
      if (fetch_insn[0].valid) begin
        fetch_pop[0] = 1'b1;
        take(fetch_insn[0]);
        if (want == 2 && fetch_insn[1].valid) begin
          fetch_pop[1] = 1'b1;
          take(fetch_insn[1]);
        end
      end
    end

    pipeline_empty = inflight.size() == 0;
    walker_step();
    bus_step();
    snoop_step(quiet_state == QuietNone && !directed);

    if (quiet_state == QuietNone && cycle - last_progress > 5000) begin
      fail($sformatf("no progress on the correct path at %h", arch_pc));
      $display(
          "  fetch pc %h stopped %0d f2 %0d queue %0d want %0d go %0d bp_ready %0d ic_ready %0d",
          u_fetch.fetch_pc_q, u_fetch.stopped_q, u_fetch.f2_valid_q, u_fetch.queue_count,
          u_fetch.want, u_fetch.go, u_fetch.bp_ready, ic_ready);
      $display(
          "  icache wait %0d mshr busy %b tag busy %0d snoop active %0d probe %0d inflight %0d wrong %0d",
          u_icache.u_lookup.wait_q, u_icache.mshr_busy, u_icache.tag_port_busy, u_icache.u_snoop.active_q,
          u_icache.probe_pending_q, inflight.size(), wrong_path);
      $display("  mshr states %p present %0d/%0d fills %0d req valid %0d ready %0d",
               u_icache.u_mshr.state_q, u_icache.u_mshr.present_q, u_icache.u_mshr.present_index_q,
               fills.size(), fill_req_valid, fill_req_ready);
      last_progress = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Return stack phase
  // ---------------------------------------------------------------------------

  // A chain of functions with one entry stub per call site. Pass 0 trains
  // the returns in the BTB. Passes 1 and 2 enter every level through a call
  // the BTB has never seen, so each call is repaired at resolution with its
  // own push. Pass 2 also ends in a leaf whose return misses the BTB, and its
  // first level calls with c.jalr. Pass 3 reuses the sites of pass 1, which
  // the BTB predicts by then.
  localparam int unsigned ReturnLevels = 5;
  localparam int unsigned ReturnSites = 3;
  localparam int unsigned ReturnPasses = 4;
  localparam int unsigned PassSite[ReturnPasses] = '{0, 1, 2, 1};
  localparam int unsigned PaddingWords = 64;
  localparam int unsigned LevelBytes = ReturnSites * 16 + 32;
  localparam longint unsigned DriverBase = MemBase + 'h1000;
  localparam longint unsigned FunctionBase = DriverBase + 'h800;
  localparam longint unsigned LeafBase = FunctionBase + ReturnLevels * LevelBytes;
  localparam longint unsigned FreshLeafBase = LeafBase + 32;
  localparam int unsigned ExpectedReturnChecks = 3 * ReturnLevels + 2;
  localparam longint unsigned ReturnPhaseCycles = 40000;

  localparam logic [31:0] Nop = 32'h0000_0013;
  localparam logic [15:0] CompressedNop = 16'h0001;

  longint unsigned return_done;

  function automatic longint unsigned stub_at(int unsigned level, int unsigned site);
    return FunctionBase + level * LevelBytes + site * 16;
  endfunction

  function automatic longint unsigned tail_at(int unsigned level);
    return FunctionBase + level * LevelBytes + ReturnSites * 16;
  endfunction

  task automatic put_nops(longint unsigned at, int unsigned words);
    for (int unsigned word = 0; word < words; word++) begin
      put32(at + 4 * word, Nop);
    end
  endtask

  // Straight code behind every call site and leaf keeps wrong paths from
  // reaching a predicted call, whose push could overwrite a live entry
  task automatic build_return_program();
    longint unsigned at;

    // Driver: one call site per pass, then the end of the phase
    at = DriverBase;
    for (int unsigned pass = 0; pass < ReturnPasses; pass++) begin
      put32(at, enc_jal(int'(stub_at(0, PassSite[pass]) - at), 5'd1));
      driver_calls[at] = 1;
      put_nops(at + 4, PaddingWords);
      at += 4 + 4 * PaddingWords;
    end
    return_done = at;
    put32(at, enc_jal(0, 5'd0));
    put_nops(at + 4, PaddingWords);

    // Levels: each stub calls the next level and jumps to the shared tail
    for (int unsigned level = 0; level < ReturnLevels; level++) begin
      for (int unsigned site = 0; site < ReturnSites; site++) begin
        longint unsigned callee;
        at = stub_at(level, site);
        if (level + 1 < ReturnLevels) begin
          callee = stub_at(level + 1, site);
        end else begin
          callee = (site == 2) ? FreshLeafBase : LeafBase;
        end
        if (level == 0 && site == 2) begin
          put16(at, enc_cjr(5'd6, 1'b1));
          directed_targets[at] = callee;
          put32(at + 2, enc_jal(int'(tail_at(level) - (at + 2)), 5'd0));
          put_nops(at + 6, 2);
          put16(at + 14, CompressedNop);
        end else begin
          put32(at, enc_jal(int'(callee - at), 5'd1));
          put32(at + 4, enc_jal(int'(tail_at(level) - (at + 4)), 5'd0));
          put_nops(at + 8, 2);
        end
      end

      // Tail: odd levels return with c.jr
      at = tail_at(level);
      put_nops(at, 7);
      if (level % 2 == 1) begin
        put16(at + 28, enc_cjr(5'd1, 1'b0));
        put16(at + 30, CompressedNop);
      end else begin
        put32(at + 28, enc_jalr(5'd0, 5'd1));
      end
    end

    put_nops(LeafBase, 7);
    put32(LeafBase + 28, enc_jalr(5'd0, 5'd1));
    put_nops(FreshLeafBase, 1);
    put16(FreshLeafBase + 4, enc_cjr(5'd1, 1'b0));
    put16(FreshLeafBase + 6, CompressedNop);
    put_nops(FreshLeafBase + 8, PaddingWords);
  endtask

  // A return trained in an earlier pass is predicted taken to the link
  // address of the innermost open call
  task automatic check_return(fetch_insn_t insn);
    longint unsigned link;
    count_return_checks++;
    link = (call_stack.size() != 0) ? call_stack[$] : 0;
    if (!insn.pred.taken || insn.pred.target != link) begin
      fail($sformatf(
           "return at %h predicted taken %0d to %h, expected %h at call depth %0d",
           insn.pc,
           insn.pred.taken,
           insn.pred.target,
           link,
           call_stack.size()
           ));
    end
  endtask

  // Runs after a reset, so the BTB and the I-cache start empty and the code
  // written here cannot be stale
  task automatic run_return_phase();
    longint unsigned phase_start;

    build_return_program();
    directed = 1;
    count_return_checks = 0;
    boot_pc = DriverBase;
    reset_in_traffic();

    phase_start = cycle;
    while (arch_pc != return_done) begin
      @(negedge clk);
      cycle++;
      traffic_cycle();
      if (cycle - phase_start > ReturnPhaseCycles) begin
        fail($sformatf("return stack phase stuck at %h", arch_pc));
        break;
      end
    end

    $display("return stack phase: %0d of %0d returns checked", count_return_checks,
             ExpectedReturnChecks);
    if (count_return_checks != ExpectedReturnChecks) begin
      fail("return stack phase did not check every trained return");
    end
  endtask

  // ---------------------------------------------------------------------------
  // PMP boundary phase
  // ---------------------------------------------------------------------------

  // Block k holds c.nop in halfwords 0 to 2k and a 32-bit nop at halfword
  // 2k+1, whose second half lies in the denied word k+1 of the block. A case
  // that starts at the block puts the 32-bit nop in slot 1, and one that
  // starts at the nop itself puts it in slot 0. Random traffic seldom reaches
  // the slot 1 form because decode must pop exactly the pair before it.
  localparam int unsigned PmpBlocks = 3;
  localparam longint unsigned PmpPhaseBase = MemBase + 'h3000;
  localparam longint unsigned PmpPhaseCycles = 20000;

  task automatic build_pmp_program();
    pmp_denied.delete();
    csr_ctx.pmp = '0;
    for (int unsigned block = 0; block < PmpBlocks; block++) begin
      longint unsigned base;
      longint unsigned wide;
      longint unsigned word;
      base = PmpPhaseBase + 64 * block;
      wide = base + 4 * block + 2;
      word = base + 4 * (block + 1);
      for (int unsigned halfword = 0; halfword <= 2 * block; halfword++) begin
        put16(base + 2 * halfword, CompressedNop);
      end
      put32(wide, Nop);
      pmp_denied[word[39:2]] = 1;
      csr_ctx.pmp.cfg[block] = '{
          lock: 1'b1,
          reserved: '0,
          mode: PmpNa4,
          execute: 1'b0,
          write: 1'b1,
          read: 1'b1
      };
      csr_ctx.pmp.addr[block] = word[PaWidth-1:2];
      pmp_cases.push_back('{start: base, tval: word, slot: 1});
      pmp_cases.push_back('{start: wide, tval: word, slot: 0});
    end
    csr_ctx.pmp.cfg[PmpBlocks] = '{
        lock: 1'b0,
        reserved: '0,
        mode: PmpNapot,
        execute: 1'b1,
        write: 1'b1,
        read: 1'b1
    };
    csr_ctx.pmp.addr[PmpBlocks] = '1;
  endtask

  task automatic check_pmp_case(int unsigned slot, fetch_insn_t insn);
    pmp_case_t expected;
    expected = pmp_cases[pmp_case_index];
    if (slot != expected.slot || insn.pc != expected.tval - 2 ||
        insn.exception.tval != expected.tval) begin
      fail($sformatf(
           "PMP case %0d: fault in slot %0d at %h tval %h, expected slot %0d at %h tval %h",
           pmp_case_index,
           slot,
           insn.pc,
           insn.exception.tval,
           expected.slot,
           expected.tval - 2,
           expected.tval
           ));
    end else begin
      count_pmp_slot[slot]++;
    end
  endtask

  task automatic next_pmp_case();
    pmp_case_index++;
    redirect_to(pmp_cases[pmp_case_index%pmp_cases.size()].start, RedirectTrap);
  endtask

  // Runs after a reset, like the return stack phase
  task automatic run_pmp_phase();
    longint unsigned phase_start;

    build_pmp_program();
    directed = 1;
    pair_pops = 1;
    pmp_case_index = 0;
    boot_pc = pmp_cases[0].start;
    reset_in_traffic();

    phase_start = cycle;
    while (pmp_case_index < pmp_cases.size()) begin
      @(negedge clk);
      cycle++;
      traffic_cycle();
      if (cycle - phase_start > PmpPhaseCycles) begin
        fail($sformatf("PMP phase stuck in case %0d at %h", pmp_case_index, arch_pc));
        break;
      end
    end
    pair_pops = 0;

    $display("PMP phase: %0d slot 0 and %0d slot 1 faults checked of %0d each", count_pmp_slot[0],
             count_pmp_slot[1], PmpBlocks);
    if (count_pmp_slot[0] != PmpBlocks || count_pmp_slot[1] != PmpBlocks) begin
      fail("PMP phase did not check every case");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("mln_fetch_tb: build %s, seed %0d, %0d cycles",
             (Build == BuildLarge) ? "large" : "small", seed, Cycles);

    build_program();
    build_page_table();

    errors = 0;
    cycle = 0;
    restarts = 0;
    special_turn = 0;
    rst_n = 1'b0;
    boot_pc = MemBase;
    fetch_pop = '0;
    redirect = '0;
    e1_redirect = '0;
    pending_redirect = '0;
    kill_cycle = 0;
    bp_update = '0;
    csr_ctx = '0;
    csr_ctx.priv = PrivM;
    csr_ctx.satp.mode = SatpBare;
    translate_on = 0;

    // PMP: one locked word without execute, then everything
    csr_ctx.pmp.cfg[0] = '{
        lock: 1'b1,
        reserved: '0,
        mode: PmpNa4,
        execute: 1'b0,
        write: 1'b1,
        read: 1'b1
    };
    csr_ctx.pmp.addr[0] = PmpWord[PaWidth-1:2];
    pmp_denied[PmpWord[39:2]] = 1;
    csr_ctx.pmp.cfg[1] = '{
        lock: 1'b0,
        reserved: '0,
        mode: PmpNapot,
        execute: 1'b1,
        write: 1'b1,
        read: 1'b1
    };
    csr_ctx.pmp.addr[1] = '1;

    pipeline_empty = 1'b1;
    flush_all = 1'b0;
    tlb_flush_valid = 1'b0;
    tlb_flush = '0;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    fill_req_ready = 1'b0;
    fill_beat_valid = 1'b0;
    fill_beat = '0;
    snoop_valid = 1'b0;
    snoop_line = '0;
    snoops_pending = 0;
    walk_busy = 0;
    quiet_state = QuietNone;
    directed = 0;
    model_synced = 0;
    checkpoint_pending = 0;

    arch_pc = MemBase;
    wrong_path = 0;
    stream_valid = 1;
    stream_pc = MemBase;
    stream_fault = 0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    last_progress = 0;

    while (cycle < Cycles) begin
      @(negedge clk);
      cycle++;

      // Reset in mid-traffic: the bus, walker and back end forget everything too
      if (cycle == Cycles / 2) begin
        reset_in_traffic();
        continue;
      end

      traffic_cycle();
    end

    run_return_phase();
    run_pmp_phase();

    // Every feature must have been seen
    $display(
        "correct %0d, wrong path %0d, branches %0d, mispredicts %0d, taken hits %0d, return hits %0d",
        count_correct, count_wrong_path, count_branches, count_mispredict, count_taken_hits,
        count_return_hits);
    $display("straddles %0d, faults %0d (page cross %0d, pmp partial %0d, fill error %0d, io %0d)",
             count_straddle, count_fault, count_cross_page_fault, count_pmp_partial,
             count_fill_error_fault, count_io_fault);
    $display("alias %0d, A retries %0d, snoops %0d, flush all %0d, code changes %0d, traps %0d",
             count_alias, count_ad_retry, count_snoops, count_flush_all, count_modify, count_traps);
    $display("fills %0d, prefetches %0d, walks %0d, merged c.j %0d", count_fills, count_prefetch,
             count_walks, count_overlap);
    $display("history and pointer checks %0d, repairs %0d (%0d changed fetch state)",
             count_state_checks, count_repairs, count_repairs_changed);
    $display("stray E1 mispredicts %0d (%0d in a shadow cycle)", count_stray, count_stray_shadow);
    $display("address flushes %0d", count_address_flushes);

    if (count_correct < 10000) fail("too few instructions on the correct path");
    if (count_taken_hits == 0) fail("no correctly predicted taken jump");
    if (count_return_hits == 0) fail("no correctly predicted return");
    if (count_straddle == 0) fail("no straddling instruction");
    if (count_cross_page_fault == 0) fail("no fault on the second half across a page");
    if (count_pmp_partial == 0) fail("no PMP fault on a second half");
    if (count_fill_error_fault == 0) fail("no fill error fault");
    if (count_io_fault == 0) fail("no I/O fetch fault");
    if (count_alias == 0) fail("no fetch through the alias page");
    if (count_ad_retry == 0) fail("no A-bit retry");
    if (count_snoops == 0) fail("no snoop");
    if (count_flush_all == 0) fail("no cache flush");
    if (count_prefetch == 0) fail("no prefetch");
    if (count_stray_shadow == 0) fail("no stray E1 mispredict in a shadow cycle");
    if (count_state_checks < 10000) fail("too few history and pointer checks");
    if (count_repairs_changed == 0) fail("no repairing redirect that changed the fetch state");
    if (count_mispredict * 5 > count_branches * 2) fail("predictor mispredicts more than 40%");

    if (errors == 0) begin
      $display("mln_fetch_tb: 1 passed, 0 failed");
    end else begin
      $display("mln_fetch_tb: 0 passed, 1 failed (%0d errors)", errors);
      $fatal(1, "mln_fetch_tb failed");
    end
    $finish;
  end

endmodule
