// Expected store-queue contents per epoch, which every retired load is checked against in its own cycle

class mln_tb_store_shadow;
  localparam paddr_t RamBase = 40'h00_8000_0000;
  localparam paddr_t RamEnd = 40'h00_8800_0000;
  localparam longint unsigned EarlyDrainCycles = 2000;

  // A retired store that has not drained. order counts instructions in program order from the first
  // record, so that it does not wrap like seq.
  typedef struct {
    longint unsigned order;
    bit              committed;
    epoch_t          epoch;
    paddr_t          word;
    bit [7:0]        mask;
    bit [63:0]       data;
    bit [63:0]       pc;
    seq_t            seq;
  } entry_t;

  typedef struct {
    trace_retire_t   record;
    longint unsigned order;
    longint unsigned cycle;
  } load_t;

  typedef struct {
    paddr_t          word;
    bit [7:0]        mask;
    bit [63:0]       data;
    longint unsigned cycle;
  } drain_t;

  mln_tb_options options;
  mln_tb_memory image;

  entry_t entries[$];
  drain_t early_drains[$];

  // Every record of an open epoch, by order, with its epoch
  epoch_t held[longint unsigned];
  bit seq_known;
  seq_t committed_seq;
  longint unsigned committed_order;

  // Loads that differ from the shadow wait for the epoch event of their cycle. Ahead loads with older
  // records still missing are checked again at the commit of their epoch, whatever they read.
  load_t suspects[$];
  load_t pending[$];

  longint unsigned loads_checked;
  longint unsigned loads_forwarded;
  longint unsigned loads_at_commit;
  int unsigned peak_entries;

  function new(mln_tb_options options);
    this.options = options;
    image = new();
  endfunction

  function void reset(mln_tb_memory initial_image);
    image.copy(initial_image);
    entries.delete();
    early_drains.delete();
    held.delete();
    suspects.delete();
    pending.delete();
    seq_known = 0;
    committed_seq = '0;
    committed_order = 0;
  endfunction

  static function bit is_ram(paddr_t address);
    return address >= RamBase && address < RamEnd;
  endfunction

  static function bit is_atomic(bit [31:0] insn);
    return insn[6:0] == 7'h2F;
  endfunction

  // Loads that read memory into rd: integer, FP and compressed loads, and LR. AMOs are left out, because
  // their drain may come before their record and would already be in the image.
  static function bit decode_load(bit [31:0] insn, output int unsigned bytes, output bit sign, output bit box);
    sign = 0;
    box = 0;
    bytes = 0;
    if (insn[1:0] != 2'b11) begin
      if (insn[1:0] == 2'b01 || insn[31:16] != 0) return 0;
      case (insn[15:13])
        3'b010: begin
          bytes = 4;
          sign = 1;
        end
        3'b011, 3'b001: bytes = 8;
        default: return 0;
      endcase
      return 1;
    end
    case (insn[6:0])
      7'h03: begin
        if (insn[14:12] == 3'b111) return 0;
        bytes = 1 << insn[13:12];
        sign = !insn[14];
      end
      7'h07: begin
        if (insn[14:12] == 3'b010) box = 1;
        else if (insn[14:12] != 3'b011) return 0;
        bytes = (insn[14:12] == 3'b010) ? 4 : 8;
      end
      7'h2F: begin
        if (insn[31:27] != 5'b00010 || insn[14:13] != 2'b01) return 0;
        bytes = insn[12] ? 8 : 4;
        sign = 1;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // -------------------------------------------------------------------------
  // Program order
  // -------------------------------------------------------------------------

  local function longint unsigned order_of(seq_t seq);
    if (!seq_known) begin
      seq_known = 1;
      committed_seq = seq;
    end
    return committed_order + longint'(seq_t'(seq - committed_seq));
  endfunction

  local function void advance(longint unsigned next_order);
    if (next_order <= committed_order) return;
    committed_seq = seq_t'(committed_seq + seq_t'(next_order - committed_order));
    committed_order = next_order;
  endfunction

  // Every older record is known: nothing older waits unreplayed in a deferred queue
  local function bit complete(longint unsigned order);
    for (longint unsigned older = committed_order; older < order; older++) if (!held.exists(older)) return 0;
    return 1;
  endfunction

  // -------------------------------------------------------------------------
  // Expected data
  // -------------------------------------------------------------------------

  // The bytes of the youngest store older than the load, byte by byte, and memory below them
  local function bit [63:0] expected_word(paddr_t word, longint unsigned order, output int source);
    bit [63:0] value = image.read_word(word);
    longint unsigned youngest[8] = '{default: 0};
    bit covered[8] = '{default: 0};
    source = -1;
    foreach (entries[i]) begin
      if (entries[i].word != word || entries[i].order >= order) continue;
      for (int b = 0; b < 8; b++) begin
        if (!entries[i].mask[b] || (covered[b] && youngest[b] > entries[i].order)) continue;
        covered[b] = 1;
        youngest[b] = entries[i].order;
        value[b*8+:8] = entries[i].data[b*8+:8];
        if (source < 0 || entries[source].order < entries[i].order) source = i;
      end
    end
    return value;
  endfunction

  local function bit [63:0] expected_value(trace_retire_t record, longint unsigned order, output int source);
    int unsigned bytes;
    bit sign;
    bit box;
    bit [63:0] word_value;
    bit [63:0] value;
    void'(decode_load(record.insn, bytes, sign, box));
    word_value = expected_word({record.mem_paddr[PaWidth-1:3], 3'b0}, order, source);
    value = word_value >> (record.mem_paddr[2:0] * 8);
    if (bytes < 8) begin
      bit top = value[bytes*8-1];
      value &= (64'd1 << (bytes * 8)) - 1;
      if (box) value |= 64'hFFFF_FFFF_0000_0000;
      else if (sign && top) value |= ~((64'd1 << (bytes * 8)) - 1);
    end
    return value;
  endfunction

  local function string describe(trace_retire_t record);
    string kind = "non-speculative";
    string epoch = "";
    if (record.speculative) begin
      kind = record.behind ? "replayed" : "ahead";
      epoch = $sformatf(", epoch %0d", record.epoch);
    end
    return $sformatf("%s load at pc %h (seq %0d%s)", kind, record.pc, record.seq, epoch);
  endfunction

  local function string describe_source(int source);
    string state;
    if (source < 0) return "memory, with no older store to those bytes waiting";
    state = entries[source].committed ? "committed, not drained" : $sformatf("epoch %0d", entries[source].epoch);
    return $sformatf("the store at pc %h (seq %0d, %s) to %h (mask %b, data %h)", entries[source].pc,
                     entries[source].seq, state, entries[source].word, entries[source].mask, entries[source].data);
  endfunction

  // Compares a load with the shadow; an empty string when it matches
  local function string difference(load_t load);
    int source;
    bit [63:0] expected = expected_value(load.record, load.order, source);
    if (expected == load.record.rd_wdata) return "";
    return $sformatf("%s read %h at %h where the youngest older store gives %h, from %s", describe(load.record),
                     load.record.rd_wdata, load.record.mem_paddr, expected, describe_source(source));
  endfunction

  local function void stale(load_t load, string what, string when);
    mln_tb_report::error("store shadow", $sformatf("first stale load in %s, seed %0d, cycle %0d%s: %s", options.name,
                                                   options.seed, load.cycle, when, what));
  endfunction

  // A load that read past a store still waiting to replay may be wrong until the alias check fails its
  // epoch, and one that matched may turn out wrong once that store is known
  local function void check_load(trace_retire_t record, longint unsigned order);
    load_t load;
    int source;
    load.record = record;
    load.order = order;
    load.cycle = mln_tb_report::cycle;
    if (record.speculative && !complete(order)) begin
      pending.push_back(load);
      return;
    end
    if (expected_value(record, order, source) != record.rd_wdata) begin
      suspects.push_back(load);
      return;
    end
    loads_checked++;
    if (source >= 0) loads_forwarded++;
  endfunction

  // -------------------------------------------------------------------------
  // One cycle of trace: records, then the epoch event, then the drain
  // -------------------------------------------------------------------------

  function void observe(trace_t trace);
    epoch_mask_t failed = '0;
    for (int slot = 0; slot < 2; slot++) if (trace.retire[slot].valid) retire(trace.retire[slot]);
    if (trace.spec_event.commit && !trace.spec_event.fail) commit(trace.spec_event.epoch);
    else if (trace.spec_event.fail) begin
      failed = trace.spec_event.fail_epochs;
      fail(failed);
    end

    // A speculative record is dropped with its epoch when the fail comes in its own cycle
    foreach (suspects[i]) begin
      string what;
      if (suspects[i].record.speculative && failed[suspects[i].record.epoch]) continue;
      what = difference(suspects[i]);
      if (what != "") stale(suspects[i], what, "");
    end
    suspects.delete();

    if (trace.drain.valid) drain(trace.drain);
    while (early_drains.size() > 0 && early_drains[0].cycle + EarlyDrainCycles < mln_tb_report::cycle)
      void'(early_drains.pop_front());
  endfunction

  local function void retire(trace_retire_t record);
    int unsigned bytes;
    bit sign;
    bit box;
    longint unsigned order = order_of(record.seq);
    if (record.speculative) held[order] = record.epoch;
    else advance(order + 1);
    if (record.trap || !is_ram(record.mem_paddr)) return;
    if (record.rd_write && !record.rd_late && decode_load(record.insn, bytes, sign, box)) check_load(record, order);
    if (record.mem_write) store(record, order);
  endfunction

  local function void store(trace_retire_t record, longint unsigned order);
    entry_t entry;
    bit [63:0] value = record.mem_wdata;
    int unsigned bytes = 1 << record.mem_size;
    if (bytes < 8) value &= (64'd1 << (bytes * 8)) - 1;
    entry.order = order;
    entry.committed = !record.speculative;
    entry.epoch = record.epoch;
    entry.word = {record.mem_paddr[PaWidth-1:3], 3'b0};
    entry.mask = mln_tb_bus_checker::byte_mask(64'(record.mem_paddr), record.mem_size);
    entry.data = value << (record.mem_paddr[2:0] * 8);
    entry.pc = record.pc;
    entry.seq = record.seq;

    // An AMO or SC may have drained before its record
    if (is_atomic(record.insn)) begin
      foreach (early_drains[i]) begin
        if (early_drains[i].word != entry.word || early_drains[i].mask != entry.mask
            || early_drains[i].data != entry.data)
          continue;
        early_drains.delete(i);
        return;
      end
    end
    entries.push_back(entry);
    if (entries.size() > peak_entries) peak_entries = entries.size();
  endfunction

  local function void commit(epoch_t epoch);
    longint unsigned next_order = committed_order;
    longint unsigned orders[$];
    load_t loads[$];
    foreach (held[order]) if (held[order] == epoch) orders.push_back(order);
    foreach (orders[i]) begin
      if (orders[i] + 1 > next_order) next_order = orders[i] + 1;
      held.delete(orders[i]);
    end
    advance(next_order);
    foreach (entries[i]) if (!entries[i].committed && entries[i].epoch == epoch) entries[i].committed = 1;

    // Every record older than the epoch's loads is known now
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].record.epoch != epoch) continue;
      loads.push_back(pending[i]);
      pending.delete(i);
      i--;
    end
    loads.sort() with (item.order);
    foreach (loads[i]) begin
      int source;
      bit [63:0] expected = expected_value(loads[i].record, loads[i].order, source);
      loads_at_commit++;
      if (expected != loads[i].record.rd_wdata) begin
        stale(loads[i], difference(loads[i]), $sformatf(" (record held to the commit of epoch %0d at cycle %0d)",
                                                        epoch, mln_tb_report::cycle));
        return;
      end
      loads_checked++;
      if (source >= 0) loads_forwarded++;
    end
  endfunction

  local function void fail(epoch_mask_t failed);
    longint unsigned orders[$];
    foreach (held[order]) if (failed[held[order]]) orders.push_back(order);
    foreach (orders[i]) held.delete(orders[i]);
    for (int i = 0; i < entries.size(); i++) begin
      if (entries[i].committed || !failed[entries[i].epoch]) continue;
      entries.delete(i);
      i--;
    end
    for (int i = 0; i < pending.size(); i++) begin
      if (!failed[pending[i].record.epoch]) continue;
      pending.delete(i);
      i--;
    end
  endfunction

  // The oldest committed store to the word leaves the shadow. Memory takes every drain, the walker's A and
  // D updates included.
  local function void drain(trace_drain_t record);
    paddr_t word = {record.paddr[PaWidth-1:3], 3'b0};
    bit [63:0] data = record.data & mln_tb_bus_checker::byte_bits(record.byte_mask);
    int oldest = -1;
    if (!is_ram(word)) return;
    image.write_word(word, data, record.byte_mask);
    foreach (entries[i])
      if (entries[i].committed && entries[i].word == word && (oldest < 0 || entries[i].order < entries[oldest].order))
        oldest = i;
    if (oldest >= 0 && entries[oldest].mask == record.byte_mask && entries[oldest].data == data) begin
      entries.delete(oldest);
      return;
    end
    early_drains.push_back('{word: word, mask: record.byte_mask, data: data, cycle: mln_tb_report::cycle});
  endfunction

  function void report();
    mln_tb_report::note("store shadow", $sformatf(
        "%0d loads checked, %0d of them against a store not yet drained, %0d held to their commit, at most %0d stores waiting",
        loads_checked, loads_forwarded, loads_at_commit, peak_entries));
  endfunction
endclass
