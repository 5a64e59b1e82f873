// Retire trace against the reference commit log, in program order

`include "mln_tb_fp_cover.svh"

class mln_tb_scoreboard;
  typedef struct {
    seq_t        seq;
    bit          rd_fp;
    bit [4:0]    rd;
    bit [63:0]   value;
    bit          compare_value;
    int unsigned line_number;
  } late_t;

  mln_tb_options options;
  mln_tb_commit_log log;
  mln_tb_bus_checker bus;

  int unsigned next_entry;

  // Lines of the policy stub that runs before the program, matched ahead of the log
  commit_entry_t stub_entries[$];
  int unsigned stub_next;
  longint unsigned records;
  longint unsigned records_after_log;
  bit seq_known;
  seq_t next_seq;
  late_t lates[$];
  longint unsigned last_retire_cycle;

  // An SC may fail after a snoop cleared its reservation; the core's retry is then skipped
  localparam longint unsigned SnoopWindowCycles = 1000;
  localparam int unsigned RetryRecordLimit = 1000;
  longint unsigned last_snoop_cycle;
  bit snoop_seen;
  longint unsigned lr_cycle;
  bit retrying;
  int unsigned retry_records;
  longint unsigned sc_retries;

  // Records of open epochs, held until their commit, and the latest stores of failed epochs
  localparam int unsigned FailedStoreLimit = 64;
  trace_retire_t held[$];
  trace_retire_t failed_stores[$];
  longint unsigned commits;
  longint unsigned fails;
  longint unsigned records_dropped;
  int unsigned fail_causes[string];

  mln_tb_fp_cover fp_cover;

  function new(mln_tb_options options, mln_tb_commit_log log, mln_tb_bus_checker bus);
    this.options = options;
    this.log = log;
    this.bus = bus;
    fp_cover = new();
    restart();
  endfunction

  function void restart();
    next_entry = 0;
    stub_next = 0;
    records = 0;
    records_after_log = 0;
    seq_known = 0;
    next_seq = '0;
    lates.delete();
    held.delete();
    failed_stores.delete();
    snoop_seen = 0;
    retrying = 0;
    last_retire_cycle = mln_tb_report::cycle;
    fp_cover.restart();
  endfunction

  function void snoop_accepted();
    snoop_seen = 1;
    last_snoop_cycle = mln_tb_report::cycle;
  endfunction

  static function bit is_lr(bit [31:0] insn);
    return insn[6:0] == 7'h2F && insn[31:27] == 5'b00010;
  endfunction

  static function bit is_sc(bit [31:0] insn);
    return insn[6:0] == 7'h2F && insn[31:27] == 5'b00011;
  endfunction

  // The interface lets a snoop held 128 cycles clear a reservation, so an SC that fails where the reference
  // succeeds is legal when a snoop came in since shortly before its LR
  local function bit sc_failure_allowed(trace_retire_t record, commit_entry_t entry);
    if (!is_sc(record.insn) || record.trap || entry.trap || record.pc != entry.pc || record.insn != entry.insn)
      return 0;
    if (!record.rd_write || record.rd_wdata == 0 || !entry.reg_valid || entry.reg_value != 0) return 0;
    return snoop_seen && last_snoop_cycle + SnoopWindowCycles >= lr_cycle;
  endfunction

  static function bit is_atomic(bit [31:0] insn);
    return insn[6:0] == 7'h2F;
  endfunction

  // Loads, stores, LR, SC and AMOs, 32-bit and compressed. Quadrants 0 and 2 of RVC hold loads and stores
  // in every funct3 but 000 and 100.
  static function bit is_memory_access(bit [31:0] insn);
    if (insn[1:0] == 2'b01) return 0;
    if (insn[1:0] != 2'b11) return insn[15:13] != 3'b000 && insn[15:13] != 3'b100;
    return insn[6:0] inside {7'h03, 7'h07, 7'h23, 7'h27, 7'h2F};
  endfunction

  static function bit stores_to(trace_retire_t record, paddr_t word, bit [7:0] mask, bit offset_only = 0);
    if (!record.mem_write || record.trap) return 0;
    if (offset_only ? record.mem_paddr[11:3] != word[11:3] : record.mem_paddr[PaWidth-1:3] != word[PaWidth-1:3])
      return 0;
    return (mln_tb_bus_checker::byte_mask(64'(record.mem_paddr), record.mem_size) & mask) != 0;
  endfunction

  static function string describe_store(trace_retire_t record);
    return $sformatf("the store at pc %h (seq %0d, %h=%h) of epoch %0d", record.pc, record.seq, record.mem_paddr,
                     narrow(record.mem_wdata, 1 << record.mem_size), record.epoch);
  endfunction

  // The store of an open epoch to these bytes, or an empty string
  function string held_store(paddr_t word, bit [7:0] mask, bit offset_only = 0);
    foreach (held[i]) if (stores_to(held[i], word, mask, offset_only)) return describe_store(held[i]);
    return "";
  endfunction

  // The same for open epochs and then for the latest failed ones
  function string uncommitted_store(paddr_t word, bit [7:0] mask);
    string source = held_store(word, mask);
    if (source != "") return {source, ", which has not committed"};
    for (int i = failed_stores.size() - 1; i >= 0; i--)
      if (stores_to(failed_stores[i], word, mask)) return {describe_store(failed_stores[i]), ", which failed"};
    return "";
  endfunction

  function bit complete();
    return stub_next >= stub_entries.size() && next_entry >= log.entries.size() && lates.size() == 0;
  endfunction

  // -------------------------------------------------------------------------
  // Formatting
  // -------------------------------------------------------------------------

  static function string priv_letter(priv_e priv);
    case (priv)
      PrivM: return "M";
      PrivS: return "S";
      PrivU: return "U";
      default: return "?";
    endcase
  endfunction

  static function bit [63:0] narrow(bit [63:0] value, int unsigned bytes);
    return (bytes >= 8) ? value : (value & ((64'd1 << (bytes * 8)) - 1));
  endfunction

  static function bit [63:0] trap_cause(trace_retire_t record);
    return {record.is_interrupt, 58'b0, record.cause};
  endfunction

  static function string format_record(trace_retire_t record);
    string text;
    if (record.trap) return $sformatf("T %016h %016h %016h", record.pc, trap_cause(record), record.tval);
    text = $sformatf("I %016h %08h %s", record.pc, record.insn, priv_letter(record.priv));
    if (record.rd_write)
      text = {text, $sformatf(" %s%0d=%016h%s", record.rd_fp ? "f" : "x", record.rd, record.rd_wdata,
                              record.rd_late ? " (late)" : "")};
    if (record.mem_write)
      text = {text, $sformatf(" m%0d@%016h=%016h (pa %h)", 1 << record.mem_size, record.mem_vaddr,
                              narrow(record.mem_wdata, 1 << record.mem_size), record.mem_paddr)};
    return {text, $sformatf("  (seq %0d)", record.seq)};
  endfunction

  // Counter CSRs 0xB00 to 0xB1F and 0xC00 to 0xC1F differ from the reference by design
  static function bit is_counter_read(bit [31:0] insn);
    bit [11:0] csr = insn[31:20];
    if (insn[6:0] != 7'h73 || insn[13:12] == 2'b00) return 0;
    return (csr >= 12'hB00 && csr <= 12'hB1F) || (csr >= 12'hC00 && csr <= 12'hC1F);
  endfunction

  local function void mismatch(string what, trace_retire_t record, string reference_text, int unsigned line_number);
    mln_tb_report::error("scoreboard", $sformatf(
        "first mismatch (%s) in %s, seed %0d, cycle %0d, record %0d, commit-log line %0d\n  core: %s\n  ref:  %s",
        what, options.name, options.seed, mln_tb_report::cycle, records, line_number,
        format_record(record), reference_text));
  endfunction

  // -------------------------------------------------------------------------
  // One cycle of trace
  // -------------------------------------------------------------------------

  // Every record and event, for debugging a run
  local function void print_trace(trace_t trace);
    for (int slot = 0; slot < 2; slot++) begin
      if (!trace.retire[slot].valid) continue;
      mln_tb_report::note("retire", $sformatf("%s%s epoch %0d: %s", trace.retire[slot].speculative ? "speculative" : "final",
                                              trace.retire[slot].behind ? " behind" : "", trace.retire[slot].epoch,
                                              format_record(trace.retire[slot])));
    end
    if (trace.late.valid)
      mln_tb_report::note("retire", $sformatf("late %s%0d=%016h (seq %0d)", trace.late.rd_fp ? "f" : "x",
                                                trace.late.rd, trace.late.wdata, trace.late.seq));
    if (trace.spec_event.commit) mln_tb_report::note("retire", $sformatf("commit of epoch %0d", trace.spec_event.epoch));
    if (trace.spec_event.fail)
      mln_tb_report::note("retire", $sformatf("fail of epochs %b (%s)", trace.spec_event.fail_epochs,
                                              trace.spec_event.fail_cause.name()));
  endfunction

  // Retire records first, then the late write, then the epoch event of the same cycle
  function void observe(trace_t trace);
    if (options.retire_trace) print_trace(trace);
    fp_cover.observe(trace);
    for (int slot = 0; slot < 2; slot++) if (trace.retire[slot].valid) accept(trace.retire[slot]);
    if (trace.late.valid) accept_late(trace.late);
    if (trace.spec_event.commit && !trace.spec_event.fail) commit_epoch(trace.spec_event.epoch);
    if (trace.spec_event.commit && trace.spec_event.fail)
      mln_tb_report::error("scoreboard", "commit and fail in one speculation event");
    else if (trace.spec_event.fail)
      fail_epoch(trace.spec_event.epoch, trace.spec_event.fail_epochs, trace.spec_event.fail_cause);
  endfunction

  // A speculative record waits for the commit or fail of its epoch; any other record is final
  local function void accept(trace_retire_t record);
    last_retire_cycle = mln_tb_report::cycle;
    if (record.mem_paddr != '0 && (record.trap || !is_memory_access(record.insn)))
      mismatch($sformatf("physical address %h on a %s", record.mem_paddr,
                         record.trap ? "trap record" : "record that accesses no memory"), record, "", next_entry + 1);
    if (options.policy == "off" && (record.speculative || record.behind || record.epoch != 0)) begin
      mismatch("speculative record with speculation off", record, "", next_entry + 1);
      return;
    end
    if (!record.speculative) begin
      if (record.behind || record.epoch != 0)
        mismatch("behind-thread or epoch field set on a non-speculative record", record, "", next_entry + 1);
      else if (held.size() > 0)
        mismatch($sformatf("non-speculative record while %0d records of open epochs are held", held.size()),
                 record, "", next_entry + 1);
      check_seq(record);
      compare(record);
      return;
    end
    if (record.trap) mismatch("speculative trap record", record, "", next_entry + 1);
    held.push_back(record);
  endfunction

  local function void check_seq(trace_retire_t record);
    if (seq_known && record.seq != next_seq)
      mismatch($sformatf("sequence number %0d where %0d was next", record.seq, next_seq), record, "",
               next_entry + 1);
    next_seq = record.seq + 1'b1;
    seq_known = 1;
  endfunction

  // The first field in which a record differs from its line, or an empty string
  local function string difference(trace_retire_t record, commit_entry_t entry);
    string what = "";
    if (record.trap != entry.trap) what = record.trap ? "trap where the reference retires" : "retire where the reference traps";
    else if (record.pc != entry.pc) what = "pc";
    else if (entry.trap) begin
      if (trap_cause(record) != entry.cause) what = "trap cause";
      else if (record.tval != entry.tval) what = "trap value";
    end else begin
      if (record.insn != entry.insn) what = "instruction";
      else if (record.priv != entry.priv) what = "privilege";
      else if (entry.reg_valid && !record.rd_write) what = "missing register write";
      else if (!entry.reg_valid && record.rd_write) what = "extra register write";
      else if (entry.reg_valid && (record.rd_fp != entry.reg_fp || record.rd != entry.reg_index)) what = "destination register";
      else if (entry.reg_valid && !record.rd_late && !is_counter_read(entry.insn)
               && record.rd_wdata != entry.reg_value)
        what = "register value";
      else if (entry.mem_valid != record.mem_write) what = entry.mem_valid ? "missing memory write" : "extra memory write";
      else if (entry.mem_valid) begin
        if ((1 << record.mem_size) != entry.mem_bytes) what = "memory write size";
        else if (record.mem_vaddr != entry.mem_vaddr) what = "memory write address";
        else if (narrow(record.mem_wdata, entry.mem_bytes) != entry.mem_value) what = "memory write data";
      end
    end
    return what;
  endfunction

  local function void compare(trace_retire_t record);
    commit_entry_t entry;
    string what = "";
    records++;
    if (record.trap && !record.is_interrupt && record.cause == 5'd7) bus.store_faulted(record.tval);
    if (is_counter_read(record.insn) && record.rd_write && !record.trap)
      mln_tb_report::note("counter", $sformatf("csr %h read %016h into x%0d", record.insn[31:20], record.rd_wdata,
                                               record.rd));

    if (stub_next < stub_entries.size()) begin
      entry = stub_entries[stub_next++];
      what = difference(record, entry);
      if (what != "") mismatch({what, " in the policy stub"}, record, entry.text, 0);
      return;
    end

    // A self-checking program has no log, and every store it retires must drain
    if (options.self_checking()) begin
      if (record.rd_write && record.rd_late && !record.trap) begin
        late_t late;
        late.seq = record.seq;
        late.rd_fp = record.rd_fp;
        late.rd = record.rd;
        late.compare_value = 0;
        lates.push_back(late);
      end
      if (record.mem_write && !record.trap) expect_store(record, 0);
      return;
    end

    if (next_entry >= log.entries.size()) begin
      // Past the finisher store the core keeps running; its stores must still drain
      records_after_log++;
      if (record.mem_write && !record.trap) expect_store(record, 1);
      return;
    end

    entry = log.entries[next_entry];
    if (is_lr(record.insn) && !record.trap) lr_cycle = mln_tb_report::cycle;

    // Skip the retry after a failed SC until the SC comes back to the reference's line
    if (retrying) begin
      if (record.pc == entry.pc && sc_failure_allowed(record, entry)) return;
      if (record.pc == entry.pc) retrying = 0;
      else if (record.mem_write || record.trap || ++retry_records > RetryRecordLimit) begin
        mismatch("SC retry that stores, traps or does not return", record, entry.text, entry.line_number);
        retrying = 0;
        next_entry++;
        return;
      end else return;
    end else if (sc_failure_allowed(record, entry)) begin
      mln_tb_report::note("scoreboard", $sformatf("SC at %h failed after a snoop; its retry is not compared",
                                                  record.pc));
      sc_retries++;
      retrying = 1;
      retry_records = 0;
      return;
    end

    what = difference(record, entry);
    if (what != "") begin
      mismatch(what, record, entry.text, entry.line_number);
      next_entry++;
      return;
    end

    if (entry.reg_valid && record.rd_late) begin
      late_t late;
      late.seq = record.seq;
      late.rd_fp = entry.reg_fp;
      late.rd = entry.reg_index;
      late.value = entry.reg_value;
      late.compare_value = !is_counter_read(entry.insn);
      late.line_number = entry.line_number;
      lates.push_back(late);
    end
    // The record has just matched the reference's store, so its own physical address and value stand for it
    if (entry.mem_valid) expect_store(record, 0);
    next_entry++;
  endfunction

  // A physical address keeps the page offset of its virtual one
  local function void expect_store(trace_retire_t record, bit after_log);
    if (record.mem_paddr[11:0] != record.mem_vaddr[11:0])
      mismatch("memory write physical page offset", record, "", next_entry + 1);
    bus.expect_store(record.mem_paddr, record.mem_size, record.mem_wdata, records, after_log, is_atomic(record.insn));
  endfunction

  local function void accept_late(trace_late_t late);
    foreach (lates[i]) begin
      if (lates[i].seq != late.seq) continue;
      if (late.rd_fp != lates[i].rd_fp || late.rd != lates[i].rd
          || (lates[i].compare_value && late.wdata != lates[i].value))
        mln_tb_report::error("scoreboard", $sformatf(
            "first mismatch (late write) in %s, seed %0d, cycle %0d, seq %0d, commit-log line %0d\n  core: %s%0d=%016h\n  ref:  %s%0d=%016h",
            options.name, options.seed, mln_tb_report::cycle, late.seq, lates[i].line_number,
            late.rd_fp ? "f" : "x", late.rd, late.wdata, lates[i].rd_fp ? "f" : "x", lates[i].rd, lates[i].value));
      lates.delete(i);
      return;
    end
    foreach (held[i]) begin
      if (held[i].seq == late.seq && held[i].rd_late) begin
        held[i].rd_late = 0;
        held[i].rd_wdata = late.wdata;
        return;
      end
    end
    mln_tb_report::error("scoreboard", $sformatf("late write for seq %0d (%s%0d=%016h) matches no divide",
                                                 late.seq, late.rd_fp ? "f" : "x", late.rd, late.wdata));
  endfunction

  // -------------------------------------------------------------------------
  // Epochs
  // -------------------------------------------------------------------------

  // The records of the epoch, in sequence order from the next expected number, are the committed
  // instructions that follow the last compared record
  local function void commit_epoch(epoch_t epoch);
    trace_retire_t records_of_epoch[$];
    commits++;
    if (options.policy == "off") begin
      mln_tb_report::error("scoreboard", $sformatf("commit of epoch %0d with speculation off", epoch));
      return;
    end
    for (int i = 0; i < held.size(); i++) begin
      if (held[i].epoch != epoch) continue;
      records_of_epoch.push_back(held[i]);
      held.delete(i);
      i--;
    end
    records_of_epoch.sort() with (seq_t'(item.seq - next_seq));
    foreach (records_of_epoch[i]) begin
      check_seq(records_of_epoch[i]);
      compare(records_of_epoch[i]);
    end
  endfunction

  local function void fail_epoch(epoch_t epoch, epoch_mask_t failed, fail_cause_e cause);
    longint unsigned dropped = 0;
    fails++;
    if (options.policy == "off") begin
      mln_tb_report::error("scoreboard", $sformatf("fail of epoch %0d (%s) with speculation off", epoch, cause.name()));
      return;
    end
    if (!failed[epoch])
      mln_tb_report::error("scoreboard", $sformatf("fail names epoch %0d but its mask is %b", epoch, failed));
    for (int i = 0; i < held.size(); i++) begin
      if (!failed[held[i].epoch]) continue;
      if (held[i].mem_write && !held[i].trap) failed_stores.push_back(held[i]);
      held.delete(i);
      i--;
      dropped++;
    end
    while (failed_stores.size() > FailedStoreLimit) void'(failed_stores.pop_front());
    fail_causes[cause.name()]++;
    records_dropped += dropped;
    bus.speculation_failed();
  endfunction

  // Commits and fails by cause, for the end of the log
  function void report();
    string text = "";
    fp_cover.report();
    if (commits == 0 && fails == 0) return;
    foreach (fail_causes[name]) text = {text, $sformatf(" %s %0d", name, fail_causes[name])};
    mln_tb_report::note("scoreboard", $sformatf("%0d commits, %0d fails (%0d records dropped)%s", commits, fails,
                                                records_dropped, text));
  endfunction
endclass
