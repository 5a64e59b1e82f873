// Shared L2: a directory of unique owners, one AXI slave and one snoop master per core, and the devices

class mln_mc_read;
  int unsigned core;
  axi_ax_t ax;
  line_key_t line;
  longint unsigned order;
  longint unsigned ready_cycle;
  int unsigned beats_sent;
  bit started;
  bit [3:0] error_beats;
  line_data_t data;

  function bit fill();
    return ax.len != 0;
  endfunction

  function bit unique_copy();
    return ax.user[0];
  endfunction
endclass

class mln_mc_write;
  axi_ax_t ax;
  axi_w_t beats[$];
  longint unsigned ready_cycle;
  bit [1:0] resp;
endclass

// Bus and snoop state of one core's port
class mln_mc_port;
  int unsigned core;
  axi_rsp_t rsp;
  mln_mc_read reads[$];
  mln_mc_read active_read;
  axi_ax_t aw_waiting[$];
  axi_w_t w_waiting[$];
  mln_mc_write writes[$];
  mln_mc_write active_write;

  // Write-backs of this core between AW and B, by line
  int unsigned writebacks[line_key_t];

  // One snoop presented or waiting for its acknowledge at a time, the rest queued
  line_key_t snoop_queue[$];
  bit snoop_valid;
  bit snoop_busy;
  line_key_t snoop_line;
  longint unsigned snoop_accepted_cycle;
  bit snoop_overdue;

  mln_tb_irq_driver irq;
  bit finished;
  bit [31:0] finish_value;
  string uart_text;

  int unsigned reads_served;
  int unsigned writes_served;
  int unsigned snoops_sent;
  int unsigned snoops_acknowledged;

  function new(int unsigned core, int unsigned mtime_period);
    this.core = core;
    irq = new(mtime_period);
    rsp = '0;
    snoop_line = '0;
  endfunction

  function bit snoop_pending(line_key_t line);
    if ((snoop_valid || snoop_busy) && snoop_line == line) return 1;
    foreach (snoop_queue[i]) if (snoop_queue[i] == line) return 1;
    return 0;
  endfunction

  // From the first beat of a fill until its last is accepted, snoops to the line are held
  function bit burst_started(line_key_t line);
    foreach (reads[i]) if (reads[i].started && reads[i].fill() && reads[i].line == line) return 1;
    return 0;
  endfunction

  function bit snoops_idle();
    return !snoop_valid && !snoop_busy && snoop_queue.size() == 0;
  endfunction

  function bit writes_idle();
    return writes.size() == 0 && aw_waiting.size() == 0 && w_waiting.size() == 0 && !rsp.b_valid;
  endfunction
endclass

class mln_mc_l2;
  localparam paddr_t RamBase = 40'h00_8000_0000;
  localparam paddr_t RamEnd = 40'h00_8800_0000;
  localparam paddr_t FinisherBase = 40'h00_0010_0000;
  localparam paddr_t UartBase = 40'h00_1000_0000;
  localparam paddr_t UartEnd = 40'h00_1000_0100;
  localparam int unsigned L2HitCycles = 20;
  localparam int unsigned DramCycles = 200;
  localparam int unsigned DeviceCycles = 4;
  localparam int unsigned MaxReads = 32;

  // Far above the 128-cycle LR hold plus a write-back, so only a lost acknowledge reaches it
  localparam longint unsigned SnoopAckCycles = 10_000;

  // Back-invalidations pick one of the lines granted last half of the time, because those are the lines an
  // open epoch has most likely read
  localparam int unsigned RecentGrants = 16;

  mln_tb_options options;
  mln_tb_random random;
  mln_tb_memory ram;
  mln_tb_l2_tags tags;
  mln_mc_port ports[MaxCores];
  int unsigned cores;
  longint unsigned now;
  longint unsigned arrivals;

  // Directory: the one core holding a line with a unique copy, and the cores holding shared copies
  int unsigned owner[line_key_t];
  core_mask_t sharers[line_key_t];

  // Core-side view of each core's unique lines, kept by that core's bus checker
  mln_tb_bus_checker bus[MaxCores];

  bit injecting;
  int first_fail_core = -1;

  // Lines granted last, and which cores hold records of an open epoch (set by the harness every cycle)
  line_key_t recent_grants[$];
  bit epoch_open[MaxCores];

  // Self-test only: unique fills are served without snooping the other holders
  bit skip_snoops;
  int unsigned grants;
  int unsigned snoops_for_reads;
  int unsigned snoops_injected;
  int unsigned back_invalidations;
  int unsigned back_invalidation_snoops;
  int unsigned back_invalidations_in_epoch;
  int unsigned snoops_held;
  int unsigned l2_hits;
  int unsigned l2_misses;

  function new(mln_tb_options options, mln_tb_memory ram, int unsigned cores);
    this.options = options;
    this.ram = ram;
    this.cores = cores;
    random = new(options.seed, 11);
    tags = new();
    foreach (ports[c]) ports[c] = new(c, options.mtime_period);
    injecting = 1;
  endfunction

  local function void fail(int unsigned core, string message);
    if (first_fail_core < 0) first_fail_core = core;
    mln_tb_report::error("l2", $sformatf("core %0d: %s", core, message));
  endfunction

  // -------------------------------------------------------------------------
  // Address map
  // -------------------------------------------------------------------------

  function bit is_ram(paddr_t address);
    return address >= RamBase && address < RamEnd;
  endfunction

  local function bit is_finisher(paddr_t address);
    return address[PaWidth-1:12] == FinisherBase[PaWidth-1:12];
  endfunction

  local function bit is_uart(paddr_t address);
    return address >= UartBase && address < UartEnd;
  endfunction

  // Bursts go to RAM only. Only a line named with +bad_lines answers an error on purpose.
  local function bit is_mapped(int unsigned core, axi_ax_t ax);
    if (ax.len != 0) return is_ram(ax.addr);
    if (is_ram(ax.addr)) return 1;
    if (ports[core].irq.is_device(ax.addr)) return ax.size == 3'd2;
    return is_finisher(ax.addr) || is_uart(ax.addr) || ports[core].irq.is_clint(ax.addr);
  endfunction

  local function bit answers_error(int unsigned core, axi_ax_t ax);
    if (!is_mapped(core, ax)) begin
      fail(core, $sformatf("access to unmapped address %h (len %0d, size %0d)", ax.addr, ax.len, ax.size));
      return 1;
    end
    return is_ram(ax.addr) && options.is_bad_line(ax.addr[PaWidth-1:LineOffsetWidth]);
  endfunction

  local function bit [7:0] device_read_byte(int unsigned core, paddr_t address);
    if (is_uart(address)) return (address[7:0] == 8'h05) ? 8'h60 : 8'h00;
    if (ports[core].irq.is_clint(address) || ports[core].irq.is_device(address))
      return ports[core].irq.read_byte(address);
    return 8'h00;
  endfunction

  local function void device_write_byte(int unsigned core, paddr_t address, bit [7:0] value);
    mln_mc_port port = ports[core];
    if (is_finisher(address)) begin
      if (address[11:2] == 0) begin
        port.finish_value[int'(address[1:0])*8+:8] = value;
        port.finished = 1;
      end
    end else if (is_uart(address)) begin
      if (address[7:0] != 0) return;
      if (value == 8'h0A) begin
        mln_tb_report::note("uart", $sformatf("hart %0d: %s", core, port.uart_text));
        port.uart_text = "";
      end else if (value != 8'h0D) port.uart_text = {port.uart_text, $sformatf("%c", value)};
    end else port.irq.write_byte(address, value);
  endfunction

  // -------------------------------------------------------------------------
  // Directory
  // -------------------------------------------------------------------------

  function bit holds(int unsigned core, line_key_t line);
    if (owner.exists(line) && owner[line] == core) return 1;
    return sharers.exists(line) && sharers[line][core];
  endfunction

  local function void release_line(int unsigned core, line_key_t line);
    if (owner.exists(line) && owner[line] == core) owner.delete(line);
    if (sharers.exists(line)) begin
      core_mask_t mask = sharers[line];
      mask[core] = 1'b0;
      if (mask == 0) sharers.delete(line);
      else sharers[line] = mask;
    end
  endfunction

  // Queue a snoop to one core; a line already queued, presented or waiting is not queued twice
  function bit request_snoop(int unsigned core, line_key_t line);
    if (ports[core].snoop_pending(line)) return 0;
    ports[core].snoop_queue.push_back(line);
    return 1;
  endfunction

  // The line is granted at its first beat; every other holder must have acknowledged its snoop by then
  local function void grant(mln_mc_read read);
    line_key_t line = read.line;
    grants++;
    recent_grants.push_back(line);
    if (recent_grants.size() > RecentGrants) void'(recent_grants.pop_front());
    for (int unsigned d = 0; d < cores; d++) begin
      if (d == read.core && read.unique_copy()) continue;
      if (read.unique_copy() ? holds(d, line) : (owner.exists(line) && owner[line] == d))
        fail(read.core, $sformatf("line %h granted while the directory still lists core %0d", {line, 6'b0}, d));
      if (bus[d] != null && bus[d].held.exists(line))
        fail(read.core, $sformatf("line %h granted while core %0d holds it with a unique copy and was not snooped",
                                  {line, 6'b0}, d));
    end
    if (read.unique_copy()) begin
      core_mask_t own = '0;
      if (sharers.exists(line)) own[read.core] = sharers[line][read.core];
      owner[line] = read.core;
      if (own == 0) sharers.delete(line);
      else sharers[line] = own;
    end else begin
      core_mask_t mask = sharers.exists(line) ? sharers[line] : '0;
      owner.delete(line);
      mask[read.core] = 1'b1;
      sharers[line] = mask;
    end
  endfunction

  // At most one core owns a line, and no other core shares a line that is owned
  function void check_directory();
    line_key_t line;
    if (owner.first(line) == 0) return;
    do begin
      if (owner[line] >= cores) fail(owner[line], $sformatf("directory owner of %h out of range", {line, 6'b0}));
      if (sharers.exists(line) && (sharers[line] & ~(core_mask_t'(1) << owner[line])) != 0)
        fail(owner[line], $sformatf("line %h owned while other cores share it (%b)", {line, 6'b0}, sharers[line]));
    end while (owner.next(line) != 0);
  endfunction

  // -------------------------------------------------------------------------
  // Observe one core's handshakes of a rising edge
  // -------------------------------------------------------------------------

  function void observe(int unsigned core, mln_tb_sample_t sample);
    mln_mc_port port = ports[core];

    // An acknowledge refers to the snoop accepted before it
    if (sample.snoop_ack && port.snoop_busy) begin
      port.snoop_busy = 0;
      port.snoops_acknowledged++;
      release_line(core, port.snoop_line);
    end
    if (sample.snoop_valid && sample.snoop_ready) begin
      port.snoop_valid = 0;
      port.snoop_busy = 1;
      port.snoop_accepted_cycle = now;
      port.snoop_overdue = 0;
      port.snoops_sent++;
    end

    if (sample.req.ar_valid && sample.rsp.ar_ready) accept_read(core, sample.req.ar);
    if (sample.rsp.r_valid && sample.req.r_ready) begin
      port.rsp.r_valid = 0;
      if (port.active_read != null) begin
        port.active_read.beats_sent++;
        if (port.active_read.beats_sent > int'(port.active_read.ax.len)) finish_read(port, port.active_read);
      end
    end

    if (sample.req.aw_valid && sample.rsp.aw_ready) begin
      port.aw_waiting.push_back(sample.req.aw);
      // A write-back gives up only the unique copy. A shared copy in the I-cache stays listed.
      if (sample.req.aw.len != 0 && is_ram(sample.req.aw.addr)) begin
        line_key_t line = sample.req.aw.addr[PaWidth-1:LineOffsetWidth];
        if (owner.exists(line) && owner[line] == core) owner.delete(line);
        port.writebacks[line] = port.writebacks.exists(line) ? port.writebacks[line] + 1 : 1;
      end
    end
    if (sample.req.w_valid && sample.rsp.w_ready) port.w_waiting.push_back(sample.req.w);
    gather_writes(port);

    if (sample.rsp.b_valid && sample.req.b_ready) begin
      port.rsp.b_valid = 0;
      if (port.active_write != null) complete_write(port, port.active_write);
      port.active_write = null;
    end
  endfunction

  local function int unsigned read_latency(axi_ax_t ax);
    bit hit;
    if (!is_ram(ax.addr)) return (options.latency == LatencyFixed) ? DeviceCycles : random.between(1, 20);
    hit = tags.access(ax.addr[PaWidth-1:LineOffsetWidth]);
    if (hit) l2_hits++;
    else l2_misses++;
    if (options.latency == LatencyFixed) return hit ? L2HitCycles : DramCycles;
    return hit ? random.between(1, L2HitCycles) : random.between(L2HitCycles + 1, DramCycles);
  endfunction

  local function void accept_read(int unsigned core, axi_ax_t ax);
    mln_mc_read read = new();
    read.core = core;
    read.ax = ax;
    read.line = ax.addr[PaWidth-1:LineOffsetWidth];
    read.order = arrivals++;
    read.ready_cycle = now + 64'(read_latency(ax));
    if (answers_error(core, ax)) read.error_beats = 4'hF;
    ports[core].reads.push_back(read);
    ports[core].reads_served++;
  endfunction

  // A fill that erred is not allocated, so the core holds nothing
  local function void finish_read(mln_mc_port port, mln_mc_read read);
    bit [3:0] used_beats = read.fill() ? 4'hF : 4'h1;
    if (read.fill() && is_ram(read.ax.addr) && (read.error_beats & used_beats) != 0) release_line(port.core, read.line);
    foreach (port.reads[i]) begin
      if (port.reads[i] == read) begin
        port.reads.delete(i);
        break;
      end
    end
    port.active_read = null;
  endfunction

  // W beats follow the order of their AWs and may arrive first
  local function void gather_writes(mln_mc_port port);
    while (port.aw_waiting.size() > 0 && port.w_waiting.size() > int'(port.aw_waiting[0].len)) begin
      mln_mc_write write = new();
      write.ax = port.aw_waiting.pop_front();
      for (int beat = 0; beat <= int'(write.ax.len); beat++) write.beats.push_back(port.w_waiting.pop_front());
      write.resp = answers_error(port.core, write.ax) ? AxiRespSlvErr : AxiRespOkay;
      if (!is_ram(write.ax.addr))
        write.ready_cycle = now + 64'((options.latency == LatencyFixed) ? DeviceCycles : random.between(1, 20));
      else begin
        void'(tags.access(write.ax.addr[PaWidth-1:LineOffsetWidth]));
        write.ready_cycle = now + 64'((options.latency == LatencyFixed) ? L2HitCycles
                                                                        : random.between(1, L2HitCycles))
                            + 64'(options.write_delay);
      end
      port.writes.push_back(write);
      port.writes_served++;
    end
  endfunction

  // RAM changes when B is accepted; reads of the line by other cores wait until then
  local function void complete_write(mln_mc_port port, mln_mc_write write);
    if (write.resp == AxiRespOkay) begin
      foreach (write.beats[beat]) begin
        paddr_t base = (write.ax.len == 0) ? write.ax.addr : write.ax.addr + paddr_t'(beat) * 16;
        base[3:0] = 4'h0;
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (!write.beats[beat].strb[b]) continue;
          if (is_ram(base + paddr_t'(b))) ram.write_byte(base + paddr_t'(b), write.beats[beat].data[b*8+:8]);
          else device_write_byte(port.core, base + paddr_t'(b), write.beats[beat].data[b*8+:8]);
        end
      end
    end
    if (write.ax.len != 0 && is_ram(write.ax.addr)) begin
      line_key_t line = write.ax.addr[PaWidth-1:LineOffsetWidth];
      if (port.writebacks.exists(line)) begin
        if (port.writebacks[line] <= 1) port.writebacks.delete(line);
        else port.writebacks[line] = port.writebacks[line] - 1;
      end
    end
    foreach (port.writes[i]) begin
      if (port.writes[i] == write) begin
        port.writes.delete(i);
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

  local function bit oldest_for_id(mln_mc_port port, int index, bit reads_side);
    if (reads_side) begin
      for (int i = 0; i < index; i++) if (port.reads[i].ax.id == port.reads[index].ax.id) return 0;
    end else begin
      for (int i = 0; i < index; i++) if (port.writes[i].ax.id == port.writes[index].ax.id) return 0;
    end
    return 1;
  endfunction

  // A fill may start once older fills of its line have finished, no other core's write-back of the line is
  // waiting for B, and every other holder has acknowledged its snoop. Missing snoops are queued here.
  local function bit may_start(mln_mc_read read);
    line_key_t line = read.line;
    bit waiting = 0;
    if (!read.fill() || !is_ram(read.ax.addr)) return 1;

    for (int unsigned d = 0; d < cores; d++) begin
      foreach (ports[d].reads[i]) begin
        mln_mc_read other = ports[d].reads[i];
        if (other != read && other.fill() && other.line == line && other.order < read.order) return 0;
      end
      if (d != read.core && ports[d].writebacks.exists(line)) return 0;
    end
    if (ports[read.core].snoop_pending(line)) return 0;
    if (skip_snoops && read.unique_copy()) return 1;

    for (int unsigned d = 0; d < cores; d++) begin
      bit needed;
      if (read.unique_copy()) needed = d != read.core && holds(d, line);
      else needed = owner.exists(line) && owner[line] == d;
      if (!needed) continue;
      if (request_snoop(d, line)) snoops_for_reads++;
      waiting = 1;
    end
    return !waiting;
  endfunction

  local function mln_mc_read choose_read(mln_mc_port port);
    int candidates[$];
    int chosen;
    mln_mc_read active = port.active_read;
    if (active != null && active.beats_sent > 0 && options.interleave == 0) begin
      if (options.latency == LatencyRandom && random.chance(200)) return null;
      return active;
    end
    if (options.latency == LatencyRandom && random.chance(150)) return null;
    foreach (port.reads[i]) begin
      mln_mc_read read = port.reads[i];
      if (read.ready_cycle > now || !oldest_for_id(port, i, 1)) continue;
      if (!read.started && !may_start(read)) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return null;
    if (options.latency == LatencyRandom) chosen = candidates[random.below(candidates.size())];
    else begin
      chosen = candidates[0];
      foreach (candidates[i])
        if (port.reads[candidates[i]].ready_cycle < port.reads[chosen].ready_cycle) chosen = candidates[i];
    end
    return port.reads[chosen];
  endfunction

  local function void snapshot(mln_mc_read read);
    read.started = 1;
    read.data = '0;
    if (read.fill()) begin
      if (is_ram(read.ax.addr) && read.error_beats == 0) grant(read);
      read.data = ram.read_line(read.line);
      return;
    end
    for (int b = 0; b < (1 << read.ax.size); b++) begin
      paddr_t address = read.ax.addr + paddr_t'(b);
      bit [7:0] value = is_ram(address) ? ram.read_byte(address) : device_read_byte(read.core, address);
      read.data[int'(address[3:0])*8+:8] = value;
    end
  endfunction

  local function void present_beat(mln_mc_port port, mln_mc_read read);
    int unsigned beat = read.beats_sent;
    if (!read.started) snapshot(read);
    port.rsp.r_valid = 1;
    port.rsp.r.id = read.ax.id;
    port.rsp.r.last = beat == int'(read.ax.len);
    if (read.error_beats[beat]) begin
      port.rsp.r.resp = AxiRespSlvErr;
      port.rsp.r.data = {random.next(), random.next()};
    end else begin
      port.rsp.r.resp = AxiRespOkay;
      port.rsp.r.data = read.data[beat*AxiDataWidth+:AxiDataWidth];
    end
    port.active_read = read;
  endfunction

  local function void choose_response(mln_mc_port port);
    int candidates[$];
    if (options.latency == LatencyRandom && random.chance(200)) return;
    foreach (port.writes[i])
      if (port.writes[i].ready_cycle <= now && oldest_for_id(port, i, 0)) candidates.push_back(i);
    if (candidates.size() == 0) return;
    port.active_write = port.writes[candidates[(options.latency == LatencyRandom) ? random.below(candidates.size()) : 0]];
    port.rsp.b_valid = 1;
    port.rsp.b.id = port.active_write.ax.id;
    port.rsp.b.resp = port.active_write.resp;
  endfunction

  // The first queued line without a burst in progress is presented, never two at once
  local function void present_snoop(mln_mc_port port);
    if (port.snoop_busy && !port.snoop_overdue && now - port.snoop_accepted_cycle > SnoopAckCycles) begin
      fail(port.core, $sformatf("snoop to %h not acknowledged after %0d cycles", {port.snoop_line, 6'b0},
                                SnoopAckCycles));
      port.snoop_overdue = 1;
    end
    if (port.snoop_valid || port.snoop_busy || port.snoop_queue.size() == 0) return;
    if (options.latency == LatencyRandom && random.chance(300)) return;
    foreach (port.snoop_queue[i]) begin
      if (port.burst_started(port.snoop_queue[i])) begin
        snoops_held++;
        continue;
      end
      port.snoop_valid = 1;
      port.snoop_line = port.snoop_queue[i];
      port.snoop_queue.delete(i);
      return;
    end
  endfunction

  // Snoops on behalf of another agent, to a line some core holds
  local function void inject_snoop();
    line_key_t line;
    int unsigned steps;
    if (!injecting || options.snoop_rate == 0 || !random.chance(options.snoop_rate) || owner.num() == 0) return;
    steps = random.below(owner.num());
    void'(owner.first(line));
    repeat (steps) void'(owner.next(line));
    if (request_snoop(owner[line], line)) snoops_injected++;
  endfunction

  local function bit held_anywhere(line_key_t line);
    return owner.exists(line) || sharers.exists(line);
  endfunction

  // Any line that some core holds, owned or shared, each map in proportion to its size
  local function bit pick_held_line(output line_key_t line);
    int unsigned steps;
    int unsigned total = owner.num() + sharers.num();
    if (total == 0) return 0;
    steps = random.below(total);
    if (steps < owner.num()) begin
      void'(owner.first(line));
      repeat (steps) void'(owner.next(line));
    end else begin
      void'(sharers.first(line));
      repeat (steps - owner.num()) void'(sharers.next(line));
    end
    return 1;
  endfunction

  // Capacity eviction of an inclusive L2: the line is taken from every core that holds it
  local function void back_invalidate();
    line_key_t line;
    bit found = 0;
    if (!injecting || options.back_invalidate == 0 || !random.chance(options.back_invalidate)) return;
    if (recent_grants.size() > 0 && random.chance(500)) begin
      line = recent_grants[random.below(recent_grants.size())];
      found = held_anywhere(line);
    end
    if (!found && !pick_held_line(line)) return;
    back_invalidations++;
    for (int unsigned c = 0; c < cores; c++) begin
      if (!holds(c, line) || !request_snoop(c, line)) continue;
      back_invalidation_snoops++;
      if (epoch_open[c]) back_invalidations_in_epoch++;
    end
  endfunction

  function void prepare();
    inject_snoop();
    back_invalidate();
    for (int unsigned c = 0; c < cores; c++) begin
      mln_mc_port port = ports[c];
      port.rsp.ar_ready = ready_now(port.reads.size(), MaxReads);
      port.rsp.aw_ready = ready_now(port.aw_waiting.size(), 8);
      port.rsp.w_ready = ready_now(port.w_waiting.size(), 32);
      if (!port.rsp.r_valid) begin
        mln_mc_read read = choose_read(port);
        if (read != null) present_beat(port, read);
      end
      if (!port.rsp.b_valid) choose_response(port);
    end
    for (int unsigned c = 0; c < cores; c++) present_snoop(ports[c]);
  endfunction

  // -------------------------------------------------------------------------
  // End of a run
  // -------------------------------------------------------------------------

  // Snoop every line any core holds, so that RAM can be compared
  function void flush();
    line_key_t line;
    injecting = 0;
    if (owner.first(line) != 0) begin
      do void'(request_snoop(owner[line], line)); while (owner.next(line) != 0);
    end
    if (sharers.first(line) != 0) begin
      do begin
        for (int unsigned c = 0; c < cores; c++) if (sharers[line][c]) void'(request_snoop(c, line));
      end while (sharers.next(line) != 0);
    end
  endfunction

  function bit idle();
    for (int unsigned c = 0; c < cores; c++) if (!ports[c].snoops_idle() || !ports[c].writes_idle()) return 0;
    return 1;
  endfunction

  function void report();
    for (int unsigned c = 0; c < cores; c++)
      mln_tb_report::note("l2", $sformatf("core %0d: %0d reads, %0d writes, %0d snoops sent, %0d acknowledged", c,
                                          ports[c].reads_served, ports[c].writes_served, ports[c].snoops_sent,
                                          ports[c].snoops_acknowledged));
    mln_tb_report::note("l2", $sformatf({"%0d grants, %0d snoops for other cores' reads, %0d for another agent, ",
                                         "%0d cycles with a snoop held behind a fill burst, L2 %0d hits %0d misses"},
                                        grants, snoops_for_reads, snoops_injected, snoops_held, l2_hits, l2_misses));
    mln_tb_report::note("l2", $sformatf("%0d back-invalidations, %0d snoops, %0d of them to a core with an open epoch",
                                        back_invalidations, back_invalidation_snoops, back_invalidations_in_epoch));
  endfunction

  function int unsigned snoops_acknowledged();
    int unsigned total = 0;
    for (int unsigned c = 0; c < cores; c++) total += ports[c].snoops_acknowledged;
    return total;
  endfunction
endclass
