// AXI4 slave: RAM behind a simple L2, the test devices, and the L2's snoop rules

class mln_tb_read;
  axi_ax_t ax;
  longint unsigned ready_cycle;
  int unsigned beats_sent;
  bit [3:0] error_beats;
  bit started;
  line_data_t data;
endclass

class mln_tb_write;
  axi_ax_t ax;
  axi_w_t beats[$];
  longint unsigned ready_cycle;
  bit [1:0] resp;
endclass

typedef class mln_tb_snoop_driver;

class mln_tb_axi_memory;
  localparam paddr_t RamBase = 40'h00_8000_0000;
  localparam paddr_t RamEnd = 40'h00_8800_0000;
  localparam paddr_t FinisherBase = 40'h00_0010_0000;
  localparam paddr_t FinisherEnd = 40'h00_0010_1000;
  localparam paddr_t UartBase = 40'h00_1000_0000;
  localparam paddr_t UartEnd = 40'h00_1000_0100;
  localparam int unsigned L2HitCycles = 20;
  localparam int unsigned DramCycles = 200;
  localparam int unsigned DeviceCycles = 4;
  localparam int unsigned MaxReads = 32;
  localparam paddr_t ColdFlushAddress = 40'h00_0020_0008;

  mln_tb_options options;
  mln_tb_random random;
  mln_tb_memory ram;
  mln_tb_l2_tags l2;
  mln_tb_irq_driver irq;
  mln_tb_snoop_driver snoop;
  mln_tb_debug debug;
  longint unsigned now;

  mln_tb_read reads[$];
  mln_tb_read active_read;
  axi_ax_t aw_waiting[$];
  axi_w_t w_waiting[$];
  mln_tb_write writes[$];
  mln_tb_write active_write;
  axi_rsp_t rsp;

  // Lines the core may hold: L1D fills (unique) and I-cache fills (shared)
  bit held_unique[line_key_t];
  bit held_shared[line_key_t];

  bit finished;
  bit [31:0] finish_value;

  // Snoops every line the core holds with a unique copy, then empties the L2, so later reads go to DRAM
  bit cold_flush;
  string uart_text;

  int unsigned read_count;
  int unsigned write_count;
  int unsigned error_count;
  int unsigned l2_hits;
  int unsigned l2_misses;

  function new(mln_tb_options options, mln_tb_memory ram, mln_tb_irq_driver irq);
    this.options = options;
    this.ram = ram;
    this.irq = irq;
    random = new(options.seed, 1);
    l2 = new();
    debug = new(options);
    reset();
  endfunction

  // Every transaction is abandoned, as the core does at its own reset
  function void reset();
    reads.delete();
    writes.delete();
    aw_waiting.delete();
    w_waiting.delete();
    active_read = null;
    active_write = null;
    held_unique.delete();
    held_shared.delete();
    l2.clear();
    rsp = '0;
    finished = 0;
    cold_flush = 0;
    finish_value = '0;
    uart_text = "";
    rsp.ar_ready = options.latency == LatencyFixed;
    rsp.aw_ready = options.latency == LatencyFixed;
    rsp.w_ready = options.latency == LatencyFixed;
    debug.reset();
  endfunction

  // -------------------------------------------------------------------------
  // Address map
  // -------------------------------------------------------------------------

  function bit is_ram(paddr_t address);
    return address >= RamBase && address < RamEnd;
  endfunction

  function bit is_finisher(paddr_t address);
    return address >= FinisherBase && address < FinisherEnd;
  endfunction

  function bit is_uart(paddr_t address);
    return address >= UartBase && address < UartEnd;
  endfunction

  // Bursts go to RAM only, and the interrupt device takes 32-bit accesses only
  function bit is_error(axi_ax_t ax);
    if (debug.claims(ax.addr)) return debug.access_error(ax);
    if (ax.len != 0) return !is_ram(ax.addr) || options.is_bad_line(ax.addr[PaWidth-1:LineOffsetWidth]);
    if (is_ram(ax.addr)) return options.is_bad_line(ax.addr[PaWidth-1:LineOffsetWidth]);
    if (irq.is_device(ax.addr) || is_cold_flush(ax.addr)) return ax.size != 3'd2;
    return !(is_finisher(ax.addr) || is_uart(ax.addr) || irq.is_clint(ax.addr));
  endfunction

  local function void start_cold_flush();
    line_key_t line;
    cold_flush = 1;
    if (snoop == null || held_unique.first(line) == 0) return;
    do snoop.request(line); while (held_unique.next(line) != 0);
  endfunction

  // The L2 is emptied once the snoops and their write-backs are done
  local function void finish_cold_flush();
    if (!cold_flush || (snoop != null && !snoop.idle()) || writes.size() != 0 || aw_waiting.size() != 0) return;
    l2.clear();
    cold_flush = 0;
  endfunction

  function bit is_cold_flush(paddr_t address);
    return address[PaWidth-1:2] == ColdFlushAddress[PaWidth-1:2];
  endfunction

  function bit [7:0] device_read_byte(paddr_t address);
    if (debug.claims(address)) return debug.read_byte(address);
    if (is_cold_flush(address)) return (address[1:0] == 0) ? {7'b0, cold_flush} : 8'h00;
    if (is_uart(address)) return (address[7:0] == 8'h05) ? 8'h60 : 8'h00;
    if (irq.is_clint(address) || irq.is_device(address)) return irq.read_byte(address);
    return 8'h00;
  endfunction

  function void device_write_byte(paddr_t address, bit [7:0] value);
    if (debug.claims(address)) debug.write_byte(address, value);
    else if (is_cold_flush(address)) begin
      if (address[1:0] == 0 && !cold_flush) start_cold_flush();
    end else if (is_finisher(address)) begin
      if (address[11:2] == 0) begin
        finish_value[int'(address[1:0])*8+:8] = value;
        finished = 1;
      end
    end else if (is_uart(address)) begin
      if (address[7:0] == 0) begin
        if (value == 8'h0A) begin
          mln_tb_report::note("uart", uart_text);
          uart_text = "";
        end else if (value != 8'h0D) uart_text = {uart_text, $sformatf("%c", value)};
      end
    end else irq.write_byte(address, value);
  endfunction

  // -------------------------------------------------------------------------
  // Observe the handshakes of one rising edge
  // -------------------------------------------------------------------------

  function void observe(mln_tb_sample_t sample);
    debug.observe(sample);
    if (sample.req.ar_valid && sample.rsp.ar_ready) accept_read(sample.req.ar);

    if (sample.rsp.r_valid && sample.req.r_ready) begin
      rsp.r_valid = 0;
      if (active_read != null) begin
        active_read.beats_sent++;
        if (active_read.beats_sent > int'(active_read.ax.len)) finish_read(active_read);
      end
    end

    if (sample.req.aw_valid && sample.rsp.aw_ready) begin
      aw_waiting.push_back(sample.req.aw);
      if (sample.req.aw.len != 0) begin
        held_unique.delete(sample.req.aw.addr[PaWidth-1:LineOffsetWidth]);
        held_shared.delete(sample.req.aw.addr[PaWidth-1:LineOffsetWidth]);
      end
    end
    if (sample.req.w_valid && sample.rsp.w_ready) w_waiting.push_back(sample.req.w);
    gather_writes();

    if (sample.rsp.b_valid && sample.req.b_ready) begin
      rsp.b_valid = 0;
      if (active_write != null) complete_write(active_write);
      active_write = null;
    end
  endfunction

  local function int unsigned read_latency(axi_ax_t ax);
    bit hit;
    if (!is_ram(ax.addr)) return (options.latency == LatencyFixed) ? DeviceCycles : random.between(1, 20);
    hit = l2.access(ax.addr[PaWidth-1:LineOffsetWidth]);
    if (hit) l2_hits++;
    else l2_misses++;
    if (options.latency == LatencyFixed) return hit ? L2HitCycles : DramCycles;
    if (random.chance(600)) return random.between(1, 30);
    if (random.chance(800)) return random.between(30, 250);
    return random.between(250, 600);
  endfunction

  local function void accept_read(axi_ax_t ax);
    mln_tb_read read = new();
    read.ax = ax;
    read.ready_cycle = now + 64'(read_latency(ax));
    if (is_error(ax)) begin
      error_count++;
      if (options.latency == LatencyFixed || ax.len == 0) read.error_beats = 4'hF;
      else begin
        read.error_beats = 4'(random.next());
        if (read.error_beats == 0) read.error_beats = 4'b1000;
      end
    end
    reads.push_back(read);
    read_count++;

    // Aimed at a fill before it has any data: the fill is then served only after the acknowledge
    if (snoop != null && ax.len != 0 && is_ram(ax.addr) && options.snoop_fills != 0
        && random.chance(options.snoop_fills))
      snoop.request(ax.addr[PaWidth-1:LineOffsetWidth]);
  endfunction

  local function bit is_icache_fill(axi_ax_t ax);
    return ax.len != 0 && !ax.user[0] && ax.prot[2];
  endfunction

  // The I-cache is another agent: a line the L1D may hold is snooped out before the fill is served
  local function bit icache_fill_blocked(int index);
    mln_tb_read read = reads[index];
    line_key_t line = read.ax.addr[PaWidth-1:LineOffsetWidth];
    if (!is_icache_fill(read.ax) || read.beats_sent != 0) return 0;
    for (int i = 0; i < index; i++)
      if (reads[i].ax.user[0] && reads[i].ax.addr[PaWidth-1:LineOffsetWidth] == line) return 1;
    if (!held_unique.exists(line)) return 0;
    if (snoop != null) snoop.request(line);
    return 1;
  endfunction

  local function void finish_read(mln_tb_read read);
    line_key_t line = read.ax.addr[PaWidth-1:LineOffsetWidth];
    bit [3:0] used_beats = (read.ax.len == 3) ? 4'hF : 4'h1;
    if (read.ax.len == 3 && (read.error_beats & used_beats) == 0) begin
      if (read.ax.user[0]) held_unique[line] = 1;
      else held_shared[line] = 1;
    end
    foreach (reads[i]) begin
      if (reads[i] == read) begin
        reads.delete(i);
        break;
      end
    end
    active_read = null;
  endfunction

  // W beats follow the order of their AWs and may arrive before them
  local function void gather_writes();
    while (aw_waiting.size() > 0 && w_waiting.size() > int'(aw_waiting[0].len)) begin
      mln_tb_write write = new();
      write.ax = aw_waiting.pop_front();
      for (int beat = 0; beat <= int'(write.ax.len); beat++) write.beats.push_back(w_waiting.pop_front());
      write.resp = is_error(write.ax) ? AxiRespSlvErr : AxiRespOkay;
      if (write.resp != AxiRespOkay) error_count++;
      if (!is_ram(write.ax.addr))
        write.ready_cycle = now + 64'((options.latency == LatencyFixed) ? DeviceCycles : random.between(1, 20));
      else begin
        void'(l2.access(write.ax.addr[PaWidth-1:LineOffsetWidth]));
        write.ready_cycle = now + 64'((options.latency == LatencyFixed) ? L2HitCycles : random.between(1, 80))
                            + 64'(options.write_delay);
      end
      writes.push_back(write);
      write_count++;
    end
  endfunction

  // Memory changes when B is accepted, so a read that overtakes a write returns old data
  local function void complete_write(mln_tb_write write);
    if (write.resp == AxiRespOkay) begin
      foreach (write.beats[beat]) begin
        paddr_t base = (write.ax.len == 0) ? write.ax.addr : write.ax.addr + paddr_t'(beat) * 16;
        base[3:0] = 4'h0;
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (!write.beats[beat].strb[b]) continue;
          if (is_ram(base + paddr_t'(b))) ram.write_byte(base + paddr_t'(b), write.beats[beat].data[b*8+:8]);
          else device_write_byte(base + paddr_t'(b), write.beats[beat].data[b*8+:8]);
        end
      end
    end
    foreach (writes[i]) begin
      if (writes[i] == write) begin
        writes.delete(i);
        break;
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Choose what to drive at the next falling edge
  // -------------------------------------------------------------------------

  local function bit ready_now(int unsigned waiting, int unsigned limit);
    if (waiting >= limit) return 0;
    return (options.latency == LatencyFixed) ? 1'b1 : random.chance(650);
  endfunction

  local function bit oldest_for_id(int index, bit reads_side);
    if (reads_side) begin
      for (int i = 0; i < index; i++) if (reads[i].ax.id == reads[index].ax.id) return 0;
    end else begin
      for (int i = 0; i < index; i++) if (writes[i].ax.id == writes[index].ax.id) return 0;
    end
    return 1;
  endfunction

  local function mln_tb_read choose_read();
    int chosen = -1;
    int candidates[$];
    if (active_read != null && active_read.beats_sent > 0 && options.interleave == 0) begin
      if (options.latency == LatencyRandom && random.chance(200)) return null;
      return active_read;
    end
    if (options.latency == LatencyRandom && random.chance(150)) return null;
    if (hold_reads) return null;
    foreach (reads[i]) begin
      mln_tb_read read = reads[i];
      if (read.ready_cycle > now || !oldest_for_id(i, 1)) continue;
      if (read.beats_sent == 0 && snoop != null
          && snoop.holds_line(read.ax.addr[PaWidth-1:LineOffsetWidth]))
        continue;
      if (icache_fill_blocked(i)) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return null;
    if (options.latency == LatencyRandom) chosen = candidates[random.below(candidates.size())];
    else begin
      chosen = candidates[0];
      foreach (candidates[i])
        if (reads[candidates[i]].ready_cycle < reads[chosen].ready_cycle) chosen = candidates[i];
    end
    return reads[chosen];
  endfunction

  local function void snapshot(mln_tb_read read);
    read.started = 1;
    read.data = '0;
    if (read.ax.len != 0 && debug.claims(read.ax.addr)) begin
      for (int b = 0; b < LineBytes; b++)
        read.data[b*8+:8] = debug.read_byte({read.ax.addr[PaWidth-1:LineOffsetWidth], 6'(b)});
      return;
    end
    if (read.ax.len != 0) begin
      read.data = ram.read_line(read.ax.addr[PaWidth-1:LineOffsetWidth]);
      return;
    end
    for (int b = 0; b < (1 << read.ax.size); b++) begin
      paddr_t address = read.ax.addr + paddr_t'(b);
      bit [7:0] value = is_ram(address) ? ram.read_byte(address) : device_read_byte(address);
      read.data[int'(address[3:0])*8+:8] = value;
    end
  endfunction

  local function void present_beat(mln_tb_read read);
    int unsigned beat = read.beats_sent;
    if (!read.started) snapshot(read);
    rsp.r_valid = 1;
    rsp.r.id = read.ax.id;
    rsp.r.last = beat == int'(read.ax.len);
    if (read.error_beats[beat]) begin
      rsp.r.resp = AxiRespSlvErr;
      rsp.r.data = {random.next(), random.next()};
    end else begin
      rsp.r.resp = AxiRespOkay;
      rsp.r.data = read.data[beat*AxiDataWidth+:AxiDataWidth];
    end
    active_read = read;
  endfunction

  local function void choose_response();
    int candidates[$];
    if (options.latency == LatencyRandom && random.chance(200)) return;
    foreach (writes[i]) if (writes[i].ready_cycle <= now && oldest_for_id(i, 0)) candidates.push_back(i);
    if (candidates.size() == 0) return;
    active_write = writes[candidates[(options.latency == LatencyRandom) ? random.below(candidates.size()) : 0]];
    rsp.b_valid = 1;
    rsp.b.id = active_write.ax.id;
    rsp.b.resp = active_write.resp;
  endfunction

  // Read responses held back until a predicted shadow cycle
  bit hold_reads;

  function void prepare();
    finish_cold_flush();
    rsp.ar_ready = ready_now(reads.size(), MaxReads);
    rsp.aw_ready = ready_now(aw_waiting.size(), 8);
    rsp.w_ready = ready_now(w_waiting.size(), 32);
    if (!rsp.r_valid) begin
      mln_tb_read read = choose_read();
      if (read != null) present_beat(read);
    end
    if (!rsp.b_valid) choose_response();
    debug.prepare(this);
  endfunction

  function void drive(virtual mln_tb_core_if vif);
    vif.axi_rsp = rsp;
    debug.drive(vif);
  endfunction

  // -------------------------------------------------------------------------
  // Queries for the snoop driver and the end of a run
  // -------------------------------------------------------------------------

  // From the first beat until the last is accepted, the L2 holds snoops to the line
  function bit line_in_burst(line_key_t line);
    foreach (reads[i]) if (reads[i].started && reads[i].ax.addr[PaWidth-1:LineOffsetWidth] == line) return 1;
    return 0;
  endfunction

  function void waiting_read_lines(ref line_key_t lines[$]);
    lines.delete();
    foreach (reads[i])
      if (!reads[i].started && reads[i].ax.len != 0) lines.push_back(reads[i].ax.addr[PaWidth-1:LineOffsetWidth]);
  endfunction

  function void snoop_done(line_key_t line);
    held_unique.delete(line);
    held_shared.delete(line);
  endfunction

  function bit writes_idle();
    return writes.size() == 0 && aw_waiting.size() == 0 && w_waiting.size() == 0 && !rsp.b_valid;
  endfunction
endclass
