// Bus master standing in for the core, to self-test the AXI model and the bus checks

class mln_tb_axi_traffic;
  typedef enum {
    LineInvalid,
    LineFilling,
    LineValid,
    LineWriting
  } line_state_e;

  typedef struct {
    line_key_t line;
    bit        processed;
    int        wait_id;
  } snoop_wait_t;

  localparam int unsigned PoolLines = 48;
  localparam int unsigned FirstWritebackId = 8;
  localparam int unsigned WritebackIds = 4;
  localparam int unsigned UncachedWriteId = 12;
  localparam paddr_t ErrorAddress = 40'h00_0030_0000;
  localparam paddr_t UartLsr = 40'h00_1000_0005;
  localparam paddr_t ClintMsip = 40'h00_0200_0000;
  localparam paddr_t ClintMtimecmp = 40'h00_0200_4000;
  localparam paddr_t ClintMtime = 40'h00_0200_BFF8;
  localparam paddr_t FinisherAddress = 40'h00_0010_0000;

  mln_tb_options options;
  mln_tb_random random;
  mln_tb_bus_checker bus;
  mln_tb_memory expected;

  line_key_t pool[PoolLines];
  line_state_e state[PoolLines];
  bit dirty[PoolLines];
  bit unique_copy[PoolLines];
  line_data_t data[PoolLines];
  int unsigned fill_beats[PoolLines];

  bit read_busy[NumReadIds];
  axi_ax_t read_ax[NumReadIds];
  int read_line[NumReadIds];
  line_data_t read_data[NumReadIds];
  bit read_error[NumReadIds];
  bit [63:0] read_expect[NumReadIds];
  bit read_expect_error[NumReadIds];
  bit read_compare[NumReadIds];

  axi_ax_t aw_pending[$];
  axi_w_t w_pending[$];
  bit write_busy[16];
  bit aw_accepted[16];
  int early_ack_id;
  int write_line[16];
  line_data_t write_data[16];
  axi_ax_t uncached_ax;
  bit [63:0] uncached_value;

  snoop_wait_t snoop_queue[$];

  axi_req_t req;
  bit snoop_ready;
  bit snoop_ack;
  trace_drain_t drain;

  bit [31:0] device_value;
  bit msip_value;
  bit [63:0] mtimecmp_value;

  longint unsigned now;
  longint unsigned start_cycle;
  longint unsigned quiet_until;
  longint unsigned store_count;
  bit finisher_sent;
  bit done;
  bit injected;
  bit extra_ack;
  bit ar_refused;

  int unsigned fills;
  int unsigned writebacks;
  int unsigned uncached_reads;
  int unsigned uncached_writes;
  int unsigned snoops_taken;

  function new(mln_tb_options options, mln_tb_bus_checker bus);
    this.options = options;
    this.bus = bus;
    random = new(options.seed, 3);
    expected = new();
    for (int i = 0; i < PoolLines; i++) begin
      // Most lines share one page; the last ones map to the L2 set of the first line
      int unsigned conflict = (i < 40) ? 0 : i - 39;
      paddr_t address = (i < 40) ? 40'h00_8000_0000 + paddr_t'(i) * 64 : 40'h00_8000_0000 + paddr_t'(conflict) * 40'h10_0000;
      pool[i] = address[PaWidth-1:LineOffsetWidth];
    end
    if (options.bad_lines.size() > 0) pool[PoolLines-1] = options.bad_lines[0];
  endfunction

  function void make_image(mln_tb_memory image);
    for (int i = 0; i < PoolLines; i++) begin
      line_data_t value;
      for (int word = 0; word < 8; word++) value[word*64+:64] = random.next();
      if (i % 5 != 0) image.write_line(pool[i], value);
    end
  endfunction

  function void reset(mln_tb_memory image, longint unsigned cycle);
    expected.copy(image);
    foreach (state[i]) begin
      state[i] = LineInvalid;
      dirty[i] = 0;
      fill_beats[i] = 0;
    end
    foreach (read_busy[i]) read_busy[i] = 0;
    foreach (write_busy[i]) write_busy[i] = 0;
    early_ack_id = -1;
    aw_pending.delete();
    w_pending.delete();
    snoop_queue.delete();
    req = '0;
    snoop_ready = 0;
    snoop_ack = 0;
    drain = '0;
    device_value = '0;
    msip_value = 0;
    mtimecmp_value = '0;
    start_cycle = cycle;
    finisher_sent = 0;
    done = 0;
    extra_ack = 0;
  endfunction

  // Like the core, stay quiet for two cycles after reset is released
  function void reset_released(longint unsigned cycle);
    start_cycle = cycle;
    quiet_until = cycle + 2;
  endfunction

  local function void fail(string message);
    mln_tb_report::error("selftest", message);
  endfunction

  local function bit injecting(string fault);
    return options.inject == fault && !injected;
  endfunction

  local function int pool_index(line_key_t line);
    foreach (pool[i]) if (pool[i] == line) return i;
    return -1;
  endfunction

  // -------------------------------------------------------------------------
  // Responses at the rising edge
  // -------------------------------------------------------------------------

  function void observe(mln_tb_sample_t sample);
    ar_refused = sample.req.ar_valid && !sample.rsp.ar_ready;
    if (sample.req.ar_valid && sample.rsp.ar_ready) req.ar_valid = 0;
    if (sample.rsp.r_valid && sample.req.r_ready) receive_beat(sample.rsp.r);
    if (sample.req.aw_valid && sample.rsp.aw_ready) begin
      aw_accepted[sample.req.aw.id] = 1;
      void'(aw_pending.pop_front());
      req.aw_valid = 0;
    end
    if (sample.req.w_valid && sample.rsp.w_ready) begin
      void'(w_pending.pop_front());
      req.w_valid = 0;
    end
    if (sample.rsp.b_valid && sample.req.b_ready) write_done(sample.rsp.b);
    if (sample.snoop_valid && sample.snoop_ready) begin
      snoop_wait_t waiting;
      waiting.line = sample.snoop_line;
      waiting.processed = 0;
      waiting.wait_id = -1;
      snoop_queue.push_back(waiting);
      snoops_taken++;
    end
  endfunction

  local function void receive_beat(axi_r_t r);
    int unsigned beat;
    int id = int'(r.id);
    if (id >= NumReadIds || !read_busy[id]) begin
      fail($sformatf("R beat for idle ID %0d", id));
      return;
    end
    if (r.resp != AxiRespOkay) read_error[id] = 1;
    if (read_line[id] >= 0) begin
      beat = fill_beats[read_line[id]];
      if (beat < 4) read_data[id][beat*AxiDataWidth+:AxiDataWidth] = r.data;
      fill_beats[read_line[id]]++;
    end else read_data[id][AxiDataWidth-1:0] = r.data;
    if (r.last) finish_read(id);
  endfunction

  local function void finish_read(int id);
    int index = read_line[id];
    read_busy[id] = 0;
    if (index < 0) begin
      bit [63:0] value = read_data[id][int'(read_ax[id].addr[3])*64+:64] >> (read_ax[id].addr[2:0] * 8);
      value = mln_tb_scoreboard::narrow(value, 1 << read_ax[id].size);
      if (read_error[id] != read_expect_error[id])
        fail($sformatf("uncached read of %h answered %s", read_ax[id].addr, read_error[id] ? "SLVERR" : "OKAY"));
      else if (!read_error[id] && read_compare[id] && value != read_expect[id])
        fail($sformatf("uncached read of %h returned %h, expected %h", read_ax[id].addr, value, read_expect[id]));
      return;
    end

    fill_beats[index] = 0;
    if (read_error[id]) begin
      if (!options.is_bad_line(pool[index])) fail($sformatf("fill of %h got SLVERR", {pool[index], 6'b0}));
      state[index] = LineInvalid;
      return;
    end
    if (options.is_bad_line(pool[index])) fail($sformatf("fill of bad line %h got no error", {pool[index], 6'b0}));
    if (read_data[id] != expected.read_line(pool[index]))
      fail($sformatf("fill of %h returned data that differs from RAM", {pool[index], 6'b0}));
    state[index] = LineValid;
    data[index] = read_data[id];
    dirty[index] = 0;
    unique_copy[index] = read_ax[id].user[0];
  endfunction

  local function void write_done(axi_b_t b);
    int index;
    if (!write_busy[b.id]) begin
      fail($sformatf("B response for idle ID %0d", b.id));
      return;
    end
    write_busy[b.id] = 0;
    index = write_line[b.id];
    if (index < 0) begin
      if (b.resp != AxiRespOkay) fail($sformatf("uncached store to %h answered SLVERR", uncached_ax.addr));
      else if (uncached_ax.addr == mln_tb_irq_driver::DeviceBase) device_value = {30'b0, uncached_value[1:0]};
      else if (uncached_ax.addr == ClintMsip) msip_value = uncached_value[0];
      else if (uncached_ax.addr == ClintMtimecmp) mtimecmp_value = uncached_value;
      else if (uncached_ax.addr == FinisherAddress) done = 1;
      return;
    end
    if (b.resp == AxiRespOkay) expected.write_line(pool[index], write_data[b.id]);
    else if (!options.is_bad_line(pool[index])) fail($sformatf("write-back of %h answered SLVERR", {pool[index], 6'b0}));
    if (state[index] == LineWriting) state[index] = LineInvalid;
  endfunction

  // -------------------------------------------------------------------------
  // New requests before the falling edge
  // -------------------------------------------------------------------------

  local function int free_read_id();
    int first = random.below(NumReadIds);
    for (int i = 0; i < NumReadIds; i++) if (!read_busy[(first+i)%NumReadIds]) return (first + i) % NumReadIds;
    return -1;
  endfunction

  local function int free_writeback_id();
    int count = WritebackIds + (options.inject == "writeback_overflow" ? 1 : 0);
    for (int i = 0; i < count; i++) if (!write_busy[FirstWritebackId+i]) return FirstWritebackId + i;
    return -1;
  endfunction

  local function void issue_read();
    axi_ax_t ar = '0;
    int id = free_read_id();
    int candidates[$];
    if (injecting("read_id_reuse")) begin
      foreach (read_busy[i]) begin
        if (read_busy[i]) begin
          id = i;
          injected = 1;
          break;
        end
      end
    end
    if (id < 0) return;
    ar.id = 4'(id);
    ar.burst = AxiBurstIncr;
    read_error[id] = 0;
    read_compare[id] = 0;
    read_expect_error[id] = 0;

    if (random.chance(850) || write_busy[UncachedWriteId]) begin
      foreach (state[i]) if (state[i] == LineInvalid) candidates.push_back(i);
      if (candidates.size() == 0) return;
      read_line[id] = candidates[random.below(candidates.size())];
      state[read_line[id]] = LineFilling;
      fill_beats[read_line[id]] = 0;
      ar.addr = {pool[read_line[id]], 6'b0};
      ar.len = 8'd3;
      ar.size = 3'd4;
      ar.cache = 4'b0011;
      ar.user = 1'(random.chance(800));
      ar.prot = ar.user[0] ? 3'b000 : 3'b100;
      if (injecting("burst_shape")) begin
        ar.len = 8'd2;
        injected = 1;
      end
      fills++;
    end else begin
      read_line[id] = -1;
      read_compare[id] = 1;
      case (random.below(6))
        0: begin
          ar.addr = ClintMsip;
          ar.size = 3'd2;
          read_expect[id] = {63'b0, msip_value};
        end
        1: begin
          ar.addr = mln_tb_irq_driver::DeviceBase;
          ar.size = 3'd2;
          read_expect[id] = 64'(device_value);
        end
        2: begin
          ar.addr = ClintMtimecmp;
          ar.size = 3'd3;
          read_expect[id] = mtimecmp_value;
        end
        3: begin
          ar.addr = ClintMtime;
          ar.size = 3'd3;
          read_compare[id] = 0;
        end
        4: begin
          ar.addr = UartLsr;
          ar.size = 3'd0;
          read_expect[id] = 64'h60;
        end
        default: begin
          ar.addr = random.chance(500) ? ErrorAddress : mln_tb_irq_driver::DeviceBase;
          ar.size = 3'd3;
          read_expect_error[id] = 1;
        end
      endcase
      uncached_reads++;
    end
    read_busy[id] = 1;
    read_ax[id] = ar;
    req.ar_valid = 1;
    req.ar = ar;
  endfunction

  local function void send_drain(paddr_t address, int unsigned size, bit [63:0] value);
    drain.valid = 1;
    drain.paddr = {address[PaWidth-1:3], 3'b0};
    drain.byte_mask = mln_tb_bus_checker::byte_mask(64'(address), mem_size_e'(size));
    drain.data = value << (address[2:0] * 8);
  endfunction

  local function void store_to_line();
    int candidates[$];
    int index;
    int unsigned size = random.below(4);
    int unsigned offset;
    bit [63:0] value = random.next();
    paddr_t address;
    foreach (state[i]) if (state[i] == LineValid && unique_copy[i]) candidates.push_back(i);
    if (candidates.size() == 0) return;
    index = candidates[random.below(candidates.size())];
    offset = random.below(LineBytes) & ~((1 << size) - 1);
    address = {pool[index], 6'b0} + paddr_t'(offset);
    value = mln_tb_scoreboard::narrow(value, 1 << size);
    store_count++;
    bus.expect_store(address, mem_size_e'(size), value, store_count, 0, 0);
    if (injecting("lost_store")) begin
      injected = 1;
      return;
    end
    for (int b = 0; b < (1 << size); b++) data[index][(offset+b)*8+:8] = value[b*8+:8];
    dirty[index] = 1;
    send_drain(address, size, value);
  endfunction

  local function void uncached_store(paddr_t address, int unsigned size, bit [63:0] value);
    axi_ax_t aw = '0;
    axi_w_t w = '0;
    aw.id = 4'(UncachedWriteId);
    aw.addr = address;
    aw.size = 3'(size);
    aw.burst = AxiBurstIncr;
    w.data = 128'(value) << (address[3:0] * 8);
    w.strb = mln_tb_bus_checker::strobe_lanes(address, 3'(size));
    w.last = 1;
    aw_pending.push_back(aw);
    w_pending.push_back(w);
    write_busy[UncachedWriteId] = 1;
    write_line[UncachedWriteId] = -1;
    uncached_ax = aw;
    uncached_value = value;
    store_count++;
    bus.expect_store(address, mem_size_e'(size), value, store_count, 0, 0);
    send_drain(address, size, value);
    uncached_writes++;
  endfunction

  local function void random_uncached_store();
    foreach (read_busy[i]) if (read_busy[i] && read_line[i] < 0) return;
    if (write_busy[UncachedWriteId] || options.inject == "writeback_overflow") return;
    case (random.below(4))
      0: uncached_store(mln_tb_axi_memory::UartBase, 0, 64'(8'h61 + random.below(26)));
      1: uncached_store(mln_tb_irq_driver::DeviceBase, 2, 64'(random.below(4)));
      2: uncached_store(ClintMsip, 2, 64'(random.below(2)));
      default: uncached_store(ClintMtimecmp, 3, random.next());
    endcase
  endfunction

  local function int start_writeback(int index);
    int id = free_writeback_id();
    axi_ax_t aw = '0;
    if (id < 0) return -1;
    aw.id = 4'(id);
    aw.addr = {pool[index], 6'b0};
    aw.len = 8'd3;
    aw.size = 3'd4;
    aw.burst = AxiBurstIncr;
    aw.cache = 4'b0011;
    write_data[id] = data[index];
    if (injecting("uncommitted_data")) begin
      write_data[id][7:0] = ~write_data[id][7:0];
      injected = 1;
    end
    for (int beat = 0; beat < 4; beat++) begin
      axi_w_t w;
      w.data = write_data[id][beat*AxiDataWidth+:AxiDataWidth];
      w.strb = '1;
      w.last = beat == 3;
      w_pending.push_back(w);
    end
    aw_pending.push_back(aw);
    aw_accepted[id] = 0;
    write_busy[id] = 1;
    write_line[id] = index;
    state[index] = LineWriting;
    dirty[index] = 0;
    writebacks++;
    if (options.inject == "writeback_overflow" && id == FirstWritebackId + WritebackIds) injected = 1;
    return id;
  endfunction

  local function void evict();
    int candidates[$];
    int index;
    foreach (state[i]) if (state[i] == LineValid) candidates.push_back(i);
    if (candidates.size() == 0) return;
    index = candidates[random.below(candidates.size())];
    if (dirty[index]) void'(start_writeback(index));
    else state[index] = LineInvalid;
  endfunction

  // Snoops are answered in order: dirty data is written back and its B received first
  local function void handle_snoop();
    int index;
    if (extra_ack) begin
      snoop_ack = 1;
      extra_ack = 0;
      return;
    end
    if (snoop_queue.size() == 0) return;
    if (!snoop_queue[0].processed) begin
      index = pool_index(snoop_queue[0].line);
      if (index >= 0) begin
        case (state[index])
          LineValid: begin
            if (dirty[index]) begin
              snoop_queue[0].wait_id = start_writeback(index);
              if (snoop_queue[0].wait_id < 0) return;
            end else state[index] = LineInvalid;
          end
          LineFilling:
          if (fill_beats[index] != 0) fail($sformatf("snoop to %h in the middle of its fill", {pool[index], 6'b0}));
          LineWriting: begin
            foreach (write_line[id])
              if (write_busy[id] && write_line[id] == index && id >= FirstWritebackId) snoop_queue[0].wait_id = id;
          end
          default: ;
        endcase
      end
      snoop_queue[0].processed = 1;
      if (injecting("ack_before_b") && snoop_queue[0].wait_id >= 0) begin
        early_ack_id = snoop_queue[0].wait_id;
        snoop_queue[0].wait_id = -1;
        injected = 1;
      end
    end
    if (early_ack_id >= 0) begin
      if (!aw_accepted[early_ack_id]) return;
      early_ack_id = -1;
    end
    if (snoop_queue[0].wait_id >= 0 && write_busy[snoop_queue[0].wait_id]) return;
    void'(snoop_queue.pop_front());
    snoop_ack = 1;
    if (injecting("double_ack")) begin
      extra_ack = 1;
      injected = 1;
    end
  endfunction

  function bit idle();
    foreach (read_busy[i]) if (read_busy[i]) return 0;
    foreach (write_busy[i]) if (write_busy[i]) return 0;
    return aw_pending.size() == 0 && w_pending.size() == 0 && snoop_queue.size() == 0;
  endfunction

  function void prepare(longint unsigned cycle);
    bit active;
    now = cycle;
    active = cycle - start_cycle < 64'(options.traffic_cycles);
    drain = '0;
    snoop_ack = 0;
    if (cycle < quiet_until) return;

    if (req.ar_valid && ar_refused && injecting("valid_drop")) begin
      req.ar_valid = 0;
      injected = 1;
    end
    if (!req.ar_valid && active && (random.chance(300) || injecting("read_id_reuse"))) issue_read();
    if (active && random.chance(250)) store_to_line();
    else if (active && random.chance(25)) random_uncached_store();
    if (active && random.chance(options.inject == "writeback_overflow" ? 300 : 40)) evict();
    handle_snoop();

    if (!req.aw_valid && aw_pending.size() > 0 && random.chance(700)) begin
      req.aw_valid = 1;
      req.aw = aw_pending[0];
    end
    if (!req.w_valid && w_pending.size() > 0 && random.chance(700)) begin
      req.w_valid = 1;
      req.w = w_pending[0];
    end
    req.r_ready = random.chance(850);
    req.b_ready = random.chance(850);
    snoop_ready = snoop_queue.size() < 2 && random.chance(600);

    if (!active && !finisher_sent && idle() && drain.valid == 0) begin
      uncached_store(FinisherAddress, 2, 64'h5555);
      finisher_sent = 1;
    end
  endfunction

  function void drive(virtual mln_tb_core_if vif, bit in_reset);
    trace_t trace = '0;
    if (in_reset) begin
      vif.axi_req = '0;
      vif.axi_req.ar_valid = options.inject == "reset_valid";
      vif.snoop_ready = 0;
      vif.snoop_ack = 0;
      vif.trace = '0;
      return;
    end
    trace.drain = drain;
    vif.axi_req = req;
    vif.snoop_ready = snoop_ready;
    vif.snoop_ack = snoop_ack;
    vif.trace = trace;
  endfunction

  // After the final flush every line of the pool is back in RAM
  function void final_check(mln_tb_memory ram);
    foreach (pool[i]) begin
      if (options.is_bad_line(pool[i])) continue;
      if (expected.read_line(pool[i]) != ram.read_line(pool[i]))
        fail($sformatf("RAM line %h differs from the data written back", {pool[i], 6'b0}));
    end
    mln_tb_report::note("selftest", $sformatf(
        "%0d fills, %0d write-backs, %0d stores, %0d uncached reads, %0d uncached stores, %0d snoops",
        fills, writebacks, store_count, uncached_reads, uncached_writes, snoops_taken));
  endfunction
endclass
