// Transaction-level checks of what leaves the core: AXI rules, snoops and store data

typedef class mln_tb_scoreboard;

class mln_tb_bus_checker;
  localparam int unsigned MaxWritebacks = 4;
  localparam int unsigned EarlyDrainCycles = 2000;

  typedef struct {
    paddr_t          paddr;
    bit [7:0]        mask;
    bit [63:0]       data;
    longint unsigned record;
    bit              after_log;
    bit              before_retire;
  } store_t;

  typedef struct {
    paddr_t          paddr;
    bit [7:0]        mask;
    bit [63:0]       data;
    longint unsigned cycle;
  } word_write_t;

  mln_tb_options options;

  // Stores of open and failed epochs, which must not reach the L1D or the bus
  mln_tb_scoreboard scoreboard;

  // Initial image with every drained store applied: what RAM must hold once the caches are empty
  mln_tb_memory image;
  bit [LineBytes-1:0] unchecked_bytes[line_key_t];

  store_t stores[$];
  word_write_t early_drains[$];
  word_write_t io_drains[$];
  word_write_t io_writes[$];
  // Uncached stores wait for their B response: only one that the device took
  // without an error has a drain record
  word_write_t uncached_by_id[int];

  bit read_busy[16];
  axi_ax_t read_ax[16];
  int unsigned read_beats[16];
  int unsigned reads_busy;

  axi_ax_t aw_queue[$];
  axi_w_t w_queue[$];
  axi_ax_t writes_busy[$];
  int unsigned writebacks_busy;
  int unsigned uncached_busy;
  int unsigned writeback_lines[line_key_t];

  bit held[line_key_t];
  bit invalidated[line_key_t];
  line_key_t snoops[$];

  int unsigned drains;
  int unsigned writebacks;
  int unsigned ad_updates;
  int unsigned snoops_acknowledged;
  int unsigned uncached_reads[paddr_t];
  int unsigned io_matched;

  function new(mln_tb_options options);
    this.options = options;
    image = new();
  endfunction

  function void reset(mln_tb_memory initial_image);
    image.copy(initial_image);
    unchecked_bytes.delete();
    stores.delete();
    early_drains.delete();
    io_drains.delete();
    io_writes.delete();
    uncached_by_id.delete();
    foreach (read_busy[i]) read_busy[i] = 0;
    reads_busy = 0;
    aw_queue.delete();
    w_queue.delete();
    writes_busy.delete();
    writebacks_busy = 0;
    uncached_busy = 0;
    writeback_lines.delete();
    held.delete();
    invalidated.delete();
    snoops.delete();
    uncached_reads.delete();
    if (options.bus_match_offset) mln_tb_report::note("bus", "drains are paired with committed stores by page offset");
  endfunction

  local function void fail(string message);
    mln_tb_report::error("bus", message);
  endfunction

  static function bit [63:0] byte_bits(bit [7:0] mask);
    bit [63:0] bits;
    for (int b = 0; b < 8; b++) bits[b*8+:8] = {8{mask[b]}};
    return bits;
  endfunction

  // -------------------------------------------------------------------------
  // One rising edge
  // -------------------------------------------------------------------------

  // Every transfer, one line each, for debugging a run
  local function void print_transfers(mln_tb_sample_t sample);
    if (sample.req.ar_valid && sample.rsp.ar_ready)
      mln_tb_report::note("bus", $sformatf("AR id %0d addr %h len %0d size %0d user %0d prot %b", sample.req.ar.id,
                                           sample.req.ar.addr, sample.req.ar.len, sample.req.ar.size,
                                           sample.req.ar.user, sample.req.ar.prot));
    if (sample.rsp.r_valid && sample.req.r_ready)
      mln_tb_report::note("bus", $sformatf("R  id %0d resp %0d last %0d data %h", sample.rsp.r.id, sample.rsp.r.resp,
                                           sample.rsp.r.last, sample.rsp.r.data));
    if (sample.req.aw_valid && sample.rsp.aw_ready)
      mln_tb_report::note("bus", $sformatf("AW id %0d addr %h len %0d size %0d", sample.req.aw.id, sample.req.aw.addr,
                                           sample.req.aw.len, sample.req.aw.size));
    if (sample.req.w_valid && sample.rsp.w_ready)
      mln_tb_report::note("bus", $sformatf("W  strb %h last %0d data %h", sample.req.w.strb, sample.req.w.last,
                                           sample.req.w.data));
    if (sample.rsp.b_valid && sample.req.b_ready)
      mln_tb_report::note("bus", $sformatf("B  id %0d resp %0d", sample.rsp.b.id, sample.rsp.b.resp));
    if (sample.snoop_valid && sample.snoop_ready)
      mln_tb_report::note("bus", $sformatf("snoop %h", {sample.snoop_line, 6'b0}));
    if (sample.snoop_ack) mln_tb_report::note("bus", "snoop acknowledge");
    if (sample.trace.drain.valid)
      mln_tb_report::note("bus", $sformatf("drain %h mask %b data %h", sample.trace.drain.paddr,
                                           sample.trace.drain.byte_mask, sample.trace.drain.data));
  endfunction

  function void observe(mln_tb_sample_t sample);
    if (options.bus_trace) print_transfers(sample);
    // A drain of this edge precedes the acknowledge and the write-back of its line
    if (sample.trace.drain.valid) drain(sample.trace.drain);
    check_early_drains();

    // The acknowledge is checked before this edge's B, which it must not depend on
    if (sample.snoop_ack) acknowledge_snoop();
    if (sample.snoop_valid && sample.snoop_ready) snoops.push_back(sample.snoop_line);

    if (sample.rsp.b_valid && sample.req.b_ready) write_response(sample.rsp.b);
    if (sample.req.ar_valid && sample.rsp.ar_ready) read_request(sample.req.ar);
    if (sample.rsp.r_valid && sample.req.r_ready) read_beat(sample.rsp.r);
    if (sample.req.aw_valid && sample.rsp.aw_ready) write_request(sample.req.aw);
    if (sample.req.w_valid && sample.rsp.w_ready) w_queue.push_back(sample.req.w);
    match_write_data();
  endfunction

  // -------------------------------------------------------------------------
  // Reads
  // -------------------------------------------------------------------------

  // Instructions of the debug module's range are fetched uncached, as lines or single beats of up to 16
  // bytes; data accesses to it follow the I/O rules
  static function bit is_debug_fetch(axi_ax_t ar);
    return ar.addr < 40'h00_0000_1000 && ar.prot[2] && !ar.user[0]
           && (ar.len == 0 ? ar.size <= 3'd4 && (ar.addr & ((40'd1 << ar.size) - 1)) == 0
                           : ar.len == 3 && ar.size == 3'd4 && ar.addr[LineOffsetWidth-1:0] == 0);
  endfunction

  local function void read_request(axi_ax_t ar);
    line_key_t line = ar.addr[PaWidth-1:LineOffsetWidth];
    bit fill = ar.len == 3;
    if (is_debug_fetch(ar)) begin
      if (ar.burst != AxiBurstIncr) fail($sformatf("AR debug-module fetch with burst %0d", ar.burst));
    end else if (fill) begin
      if (ar.size != 3'd4 || ar.burst != AxiBurstIncr || ar.addr[LineOffsetWidth-1:0] != 0)
        fail($sformatf("AR line fill with size %0d, burst %0d, address %h", ar.size, ar.burst, ar.addr));
      if (pma_is_io(ar.addr)) fail($sformatf("AR line fill of I/O address %h", ar.addr));
      if (ar.cache != 4'b0011) fail($sformatf("AR line fill with cache %b", ar.cache));
      if (ar.user[0] && ar.prot[2]) fail("AR L1D fill (user 1) marked as an instruction access");
    end else if (ar.len == 0) begin
      if (ar.size > 3 || (ar.addr & ((40'd1 << ar.size) - 1)) != 0)
        fail($sformatf("AR single beat of size %0d at unaligned or wide address %h", ar.size, ar.addr));
      if (ar.cache != 4'b0000) fail($sformatf("AR uncached read with cache %b", ar.cache));
      if (ar.user[0]) fail("AR uncached read asks for a unique copy");
      if (uncached_reads.exists(ar.addr)) uncached_reads[ar.addr]++;
      else uncached_reads[ar.addr] = 1;
    end else fail($sformatf("AR burst shape: len %0d at %h", ar.len, ar.addr));
    if (ar.lock) fail("AR with lock set");
    if (ar.prot[1:0] != 0) fail($sformatf("AR with prot %b", ar.prot));
    if (ar.id >= 4'(NumReadIds)) fail($sformatf("AR uses ID %0d, outside 0 to %0d", ar.id, NumReadIds - 1));
    if (read_busy[ar.id]) fail($sformatf("read ID %0d reused while outstanding", ar.id));
    if (reads_busy >= NumReadIds) fail($sformatf("more than %0d reads outstanding", NumReadIds));
    if (writeback_lines.exists(line))
      fail($sformatf("read of line %h while its write-back has no B response", {line, 6'b0}));
    if (!read_busy[ar.id]) reads_busy++;
    read_busy[ar.id] = 1;
    read_ax[ar.id] = ar;
    read_beats[ar.id] = 0;
  endfunction

  local function void read_beat(axi_r_t r);
    axi_ax_t ar = read_ax[r.id];
    if (!read_busy[r.id]) begin
      fail($sformatf("R beat for ID %0d with no read outstanding", r.id));
      return;
    end
    if (r.last != (read_beats[r.id] == int'(ar.len)))
      fail($sformatf("R last flag %0d on beat %0d of ID %0d", r.last, read_beats[r.id], r.id));
    if (r.resp != AxiRespOkay) read_ax[r.id].user = '0;
    read_beats[r.id]++;
    if (r.last) begin
      read_busy[r.id] = 0;
      reads_busy--;
      if (ar.len == 3 && read_ax[r.id].user[0]) begin
        held[ar.addr[PaWidth-1:LineOffsetWidth]] = 1;
        invalidated.delete(ar.addr[PaWidth-1:LineOffsetWidth]);
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Writes
  // -------------------------------------------------------------------------

  local function void write_request(axi_ax_t aw);
    line_key_t line = aw.addr[PaWidth-1:LineOffsetWidth];
    if (aw.id < 4'(NumReadIds)) fail($sformatf("AW uses ID %0d, outside 8 to 15", aw.id));
    if (aw.lock) fail("AW with lock set");
    if (aw.len == 3) begin
      if (aw.size != 3'd4 || aw.burst != AxiBurstIncr || aw.addr[LineOffsetWidth-1:0] != 0)
        fail($sformatf("AW write-back with size %0d, burst %0d, address %h", aw.size, aw.burst, aw.addr));
      if (pma_is_io(aw.addr)) fail($sformatf("AW write-back to I/O address %h", aw.addr));
      if (aw.cache != 4'b0011) fail($sformatf("AW write-back with cache %b", aw.cache));
      if (writebacks_busy >= MaxWritebacks)
        fail($sformatf("more than %0d write-backs outstanding", MaxWritebacks));
      if (writeback_lines.exists(line))
        fail($sformatf("second write-back of line %h before the first one's B response", aw.addr));
      if (invalidated.exists(line))
        fail($sformatf("write-back of line %h after its snoop was acknowledged", aw.addr));
      else if (!held.exists(line))
        fail($sformatf("write-back of line %h, which the core does not hold with a unique copy", aw.addr));
      held.delete(line);
      writeback_lines[line] = 1;
      writebacks_busy++;
    end else if (aw.len == 0) begin
      if (aw.size > 3 || (aw.addr & ((40'd1 << aw.size) - 1)) != 0)
        fail($sformatf("AW single beat of size %0d at unaligned address %h", aw.size, aw.addr));
      if (!pma_is_io(aw.addr)) fail($sformatf("uncached store to cacheable address %h", aw.addr));
      if (aw.cache != 4'b0000) fail($sformatf("AW uncached store with cache %b", aw.cache));
      if (uncached_busy >= 1) fail("second uncached store outstanding");
      uncached_busy++;
    end else fail($sformatf("AW burst shape: len %0d at %h", aw.len, aw.addr));
    aw_queue.push_back(aw);
    writes_busy.push_back(aw);
  endfunction

  local function void match_write_data();
    while (aw_queue.size() > 0 && w_queue.size() > int'(aw_queue[0].len)) begin
      axi_ax_t aw = aw_queue.pop_front();
      axi_w_t beats[$];
      for (int beat = 0; beat <= int'(aw.len); beat++) beats.push_back(w_queue.pop_front());
      foreach (beats[beat])
        if (beats[beat].last != (beat == int'(aw.len)))
          fail($sformatf("W last flag %0d on beat %0d of the write to %h", beats[beat].last, beat, aw.addr));
      if (aw.len == 3) check_writeback(aw, beats);
      else if (aw.len == 0) check_uncached_store(aw, beats[0]);
    end
  endfunction

  // A write-back may carry only committed data; A and D bits set by the walker are the exception
  local function void check_writeback(axi_ax_t aw, axi_w_t beats[$]);
    int unsigned mismatches = 0;
    writebacks++;
    foreach (beats[beat]) begin
      if (beats[beat].strb != '1) fail($sformatf("write-back of %h has strobes %h on beat %0d", aw.addr, beats[beat].strb, beat));
      for (int half = 0; half < 2; half++) begin
        paddr_t word_address = aw.addr + paddr_t'(beat * 16 + half * 8);
        bit [63:0] written = beats[beat].data[half*64+:64];
        bit [63:0] committed = image.read_word(word_address);
        if (written == committed) continue;
        if (is_ad_update(committed, written)) begin
          image.write_word(word_address, written, 8'hFF);
          ad_updates++;
          continue;
        end
        if (mismatches == 0)
          fail($sformatf("write-back of %h carries %h at %h where the committed value is %h",
                         aw.addr, written, word_address, committed));
        mismatches++;
      end
    end
  endfunction

  local function void check_uncached_store(axi_ax_t aw, axi_w_t beat);
    bit [15:0] lanes = strobe_lanes(aw.addr, aw.size);
    word_write_t write;
    if (beat.strb != lanes) fail($sformatf("uncached store to %h has strobes %h, expected %h", aw.addr, beat.strb, lanes));
    write.paddr = {aw.addr[PaWidth-1:3], 3'b0};
    write.mask = beat.strb[int'(aw.addr[3])*8+:8];
    write.data = beat.data[int'(aw.addr[3])*64+:64] & byte_bits(write.mask);
    write.cycle = mln_tb_report::cycle;
    uncached_by_id[int'(aw.id)] = write;
  endfunction

  local function void write_response(axi_b_t b);
    int index = -1;
    foreach (writes_busy[i]) begin
      if (writes_busy[i].id == b.id) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      fail($sformatf("B response for ID %0d with no write outstanding", b.id));
      return;
    end
    if (writes_busy[index].len == 3) begin
      writeback_lines.delete(writes_busy[index].addr[PaWidth-1:LineOffsetWidth]);
      writebacks_busy--;
    end else begin
      uncached_busy--;
      if (uncached_by_id.exists(int'(b.id))) begin
        if (b.resp == AxiRespOkay) begin
          io_writes.push_back(uncached_by_id[int'(b.id)]);
          pair_io();
        end
        uncached_by_id.delete(int'(b.id));
      end
    end
    writes_busy.delete(index);
  endfunction

  static function bit [15:0] strobe_lanes(paddr_t address, bit [2:0] size);
    int unsigned lanes = ((1 << (1 << size)) - 1) << address[3:0];
    return lanes[15:0];
  endfunction

  static function bit [7:0] byte_mask(bit [63:0] address, mem_size_e size);
    int unsigned mask = ((1 << (1 << size)) - 1) << address[2:0];
    return mask[7:0];
  endfunction

  static function bit is_ad_update(bit [63:0] committed, bit [63:0] written);
    bit [63:0] changed = committed ^ written;
    return changed != 0 && (changed & ~64'hC0) == 0 && (written & changed) == changed;
  endfunction

  // -------------------------------------------------------------------------
  // Snoops
  // -------------------------------------------------------------------------

  local function void acknowledge_snoop();
    line_key_t line;
    if (snoops.size() == 0) begin
      fail("snoop acknowledge with no snoop outstanding");
      return;
    end
    line = snoops.pop_front();
    if (writeback_lines.exists(line))
      fail($sformatf("snoop to %h acknowledged before the B response of its write-back", {line, 6'b0}));
    if (held.exists(line)) invalidated[line] = 1;
    held.delete(line);
    snoops_acknowledged++;
  endfunction

  // -------------------------------------------------------------------------
  // Committed stores against drains, and drains against the bus, by physical word
  // -------------------------------------------------------------------------

  // A committed store, in program order, at the physical address the core's record gives. Only an access
  // performed before it retires (an AMO, an SC or an I/O store) may find its drain already waiting.
  function void expect_store(paddr_t paddr, mem_size_e size, bit [63:0] value, longint unsigned record,
                             bit after_log, bit before_retire);
    store_t store;
    int unsigned bytes = 1 << size;
    bit [63:0] narrow = (bytes == 8) ? value : (value & ((64'd1 << (bytes * 8)) - 1));
    store.paddr = paddr;
    store.mask = byte_mask(64'(paddr), size);
    store.data = narrow << (paddr[2:0] * 8);
    store.record = record;
    store.after_log = after_log;
    store.before_retire = before_retire || pma_is_io(paddr);
    if (paddr < 40'h00_0000_1000) return;
    if (options.bus_match_offset) begin
      foreach (early_drains[i]) begin
        if (same_word(early_drains[i].paddr, paddr) && (early_drains[i].mask & store.mask) != 0) begin
          compare_drain(early_drains[i], store);
          early_drains.delete(i);
          return;
        end
      end
      stores.push_back(store);
      return;
    end
    if (early_drains.size() > 0 && early_drains[0].paddr != word_of(paddr))
      fail($sformatf("drain to %h (mask %b, data %h) came before its store retired, but the next committed store is record %0d at %h%s",
                     early_drains[0].paddr, early_drains[0].mask, early_drains[0].data, record, paddr,
                     uncommitted_source(early_drains[0])));
    else if (early_drains.size() > 0) begin
      word_write_t drained = early_drains.pop_front();
      if (!store.before_retire)
        fail($sformatf("drain to %h (mask %b, data %h) came before record %0d retired, which is no AMO, SC or I/O store%s",
                       drained.paddr, drained.mask, drained.data, record, uncommitted_source(drained)));
      compare_drain(drained, store);
      return;
    end
    stores.push_back(store);
  endfunction

  static function paddr_t word_of(paddr_t address);
    return {address[PaWidth-1:3], 3'b0};
  endfunction

  // The comparison mode sees only the page offset of the word
  local function bit same_word(paddr_t first, paddr_t second);
    if (options.bus_match_offset) return first[11:3] == second[11:3];
    return first[PaWidth-1:3] == second[PaWidth-1:3];
  endfunction

  // Names the store of an open or failed epoch that a stray drain matches, if any
  local function string uncommitted_source(word_write_t drained);
    string source = (scoreboard != null) ? scoreboard.uncommitted_store(drained.paddr, drained.mask) : "";
    return (source == "") ? "" : {"; it matches ", source};
  endfunction

  local function void compare_drain(word_write_t drained, store_t store);
    if (drained.mask != store.mask || ((drained.data ^ store.data) & byte_bits(store.mask)) != 0)
      fail($sformatf({"drain to %h (mask %b, data %h) is not the oldest committed store to that word, ",
                      "which is record %0d at %h (mask %b, data %h)"}, drained.paddr, drained.mask,
                     drained.data, store.record, store.paddr, store.mask, store.data));
    if (store.after_log && !pma_is_io(drained.paddr)) begin
      line_key_t line = drained.paddr[PaWidth-1:LineOffsetWidth];
      bit [LineBytes-1:0] bytes = unchecked_bytes.exists(line) ? unchecked_bytes[line] : '0;
      bytes[int'(drained.paddr[5:3])*8+:8] |= drained.mask;
      unchecked_bytes[line] = bytes;
    end
  endfunction

  local function void drain(trace_drain_t record);
    word_write_t drained;
    int index = -1;
    string source;
    drains++;
    drained.paddr = word_of(record.paddr);
    drained.mask = record.byte_mask;
    drained.data = record.data & byte_bits(record.byte_mask);
    drained.cycle = mln_tb_report::cycle;
    if (record.byte_mask == 0) fail($sformatf("drain to %h with an empty byte mask", drained.paddr));

    if (pma_is_io(drained.paddr)) begin
      io_drains.push_back(drained);
      pair_io();
      if (drained.paddr < 40'h00_0000_1000) return;
    end else if (invalidated.exists(drained.paddr[PaWidth-1:LineOffsetWidth]))
      fail($sformatf("store drained into line %h after its snoop was acknowledged", {drained.paddr[PaWidth-1:6], 6'b0}));
    else if (!held.exists(drained.paddr[PaWidth-1:LineOffsetWidth]))
      fail($sformatf("store drained into line %h, which the core does not hold", {drained.paddr[PaWidth-1:6], 6'b0}));

    foreach (stores[i]) begin
      if (same_word(stores[i].paddr, drained.paddr) && (stores[i].mask & drained.mask) != 0) begin
        index = i;
        break;
      end
    end
    if (index >= 0) begin
      compare_drain(drained, stores[index]);
      stores.delete(index);
    end else begin
      source = (scoreboard != null) ? scoreboard.held_store(drained.paddr, drained.mask, options.bus_match_offset) : "";
      if (source != "")
        fail($sformatf("drain to %h (mask %b, data %h) of %s, whose epoch has not committed", drained.paddr,
                       drained.mask, drained.data, source));
      else if (!pma_is_io(drained.paddr) && drained.mask == 8'hFF
               && is_ad_update(image.read_word(drained.paddr), record.data))
        ad_updates++;
      else early_drains.push_back(drained);
    end

    if (!pma_is_io(drained.paddr)) image.write_word(drained.paddr, record.data, record.byte_mask);
  endfunction

  // Only a store performed by the oldest instruction without speculation drains before it retires, so a fail
  // never finds one waiting; otherwise the store would match its own re-execution
  function void speculation_failed();
    foreach (early_drains[i])
      fail($sformatf("drain to %h (mask %b, data %h) before its store retired, and then speculation failed%s",
                     early_drains[i].paddr, early_drains[i].mask, early_drains[i].data,
                     uncommitted_source(early_drains[i])));
    early_drains.delete();
  endfunction

  // An I/O store is sent before it retires, so one that then takes an access fault leaves a drain with
  // no committed store behind it
  function void store_faulted(bit [63:0] tval);
    paddr_t word = {tval[PaWidth-1:3], 3'b0};
    if (tval[63:PaWidth] != 0 || !pma_is_io(word)) return;
    foreach (early_drains[i]) begin
      if (early_drains[i].paddr == word) begin
        early_drains.delete(i);
        return;
      end
    end
  endfunction

  local function void check_early_drains();
    if (early_drains.size() > 0 && mln_tb_report::cycle > early_drains[0].cycle + 64'(EarlyDrainCycles)) begin
      fail($sformatf("drain to %h (mask %b, data %h) matches no retired store after %0d cycles%s",
                     early_drains[0].paddr, early_drains[0].mask, early_drains[0].data, EarlyDrainCycles,
                     uncommitted_source(early_drains[0])));
      void'(early_drains.pop_front());
    end
  endfunction

  // I/O stores reach the bus in drain order
  local function void pair_io();
    while (io_drains.size() > 0 && io_writes.size() > 0) begin
      word_write_t drained = io_drains.pop_front();
      word_write_t written = io_writes.pop_front();
      if (drained.paddr != written.paddr || drained.mask != written.mask || drained.data != written.data)
        fail($sformatf("uncached store on the bus (%h, mask %b, data %h) differs from the drain (%h, mask %b, data %h)",
                       written.paddr, written.mask, written.data, drained.paddr, drained.mask, drained.data));
      io_matched++;
    end
  endfunction

  // -------------------------------------------------------------------------
  // End of a run
  // -------------------------------------------------------------------------

  // Stores retired after the end of the log may still sit in the core when the run ends
  local function bit must_drain(store_t store);
    return !store.after_log && !options.is_bad_line(store.paddr[PaWidth-1:LineOffsetWidth]);
  endfunction

  // An uncached store whose B has come may still wait for its drain record
  function bit stores_drained();
    foreach (stores[i]) if (must_drain(stores[i])) return 0;
    return early_drains.size() == 0 && io_writes.size() == 0;
  endfunction

  // RAM is compared once every line the core held has been snooped out
  function void final_check(mln_tb_memory ram);
    int unsigned differences = 0;
    line_key_t line;
    foreach (stores[i]) begin
      if (!must_drain(stores[i])) continue;
      fail($sformatf("committed store of record %0d to %h (mask %b, data %h) never drained",
                     stores[i].record, stores[i].paddr, stores[i].mask, stores[i].data));
    end
    foreach (early_drains[i])
      fail($sformatf("drain to %h (mask %b, data %h) matches no retired store%s", early_drains[i].paddr,
                     early_drains[i].mask, early_drains[i].data, uncommitted_source(early_drains[i])));
    if (io_drains.size() > 0) fail($sformatf("%0d I/O drains never reached the bus", io_drains.size()));
    if (io_writes.size() > 0) fail($sformatf("%0d uncached stores on the bus have no drain", io_writes.size()));
    if (snoops.size() > 0) fail($sformatf("%0d snoops never acknowledged", snoops.size()));

    if (image.lines.first(line) != 0) begin
      do differences += compare_line(ram, line, differences);
      while (image.lines.next(line) != 0);
    end
    if (ram.lines.first(line) != 0) begin
      do if (!image.lines.exists(line)) differences += compare_line(ram, line, differences);
      while (ram.lines.next(line) != 0);
    end
    if (differences > 0) fail($sformatf("%0d bytes of RAM differ from the committed image", differences));
  endfunction

  local function int unsigned compare_line(mln_tb_memory ram, line_key_t line, int unsigned reported);
    line_data_t expected = image.read_line(line);
    line_data_t actual = ram.read_line(line);
    bit [LineBytes-1:0] skip = unchecked_bytes.exists(line) ? unchecked_bytes[line] : '0;
    int unsigned count = 0;
    if (options.is_bad_line(line) || expected == actual) return 0;
    for (int b = 0; b < LineBytes; b++) begin
      if (skip[b] || expected[b*8+:8] == actual[b*8+:8]) continue;
      if (reported + count < 5)
        fail($sformatf("RAM byte %h is %h, committed value %h", {line, 6'b0} + paddr_t'(b), actual[b*8+:8],
                       expected[b*8+:8]));
      count++;
    end
    return count;
  endfunction
endclass
