// Gate-level testbench of the mln_core netlist, in Icarus

`timescale 1ns / 10ps

// Every flop and input starts at X. Reset is asserted with the inputs idle
// after XCycles, held for ResetCycles and released, and from then on every
// control output must be 0 or 1 at each falling edge. Without +image the AXI
// readies stay high and nothing answers, and the check runs for CheckCycles.
// With +image the core boots into the policy stub and runs the program against
// a fixed-latency AXI slave with the test devices. Its retire records, late
// writes and epoch events go to the +trace file, which mln_gls_check.py
// compares with the reference commit log. The netlist is compiled once for both.
module mln_gls_tb;
  import mln_gls_pkg::*;

  localparam real ClockPeriod = 2.5;
  localparam int unsigned XCycles = 4;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 1000;
  localparam int unsigned DrainCycles = 64;
  localparam int unsigned NumControls = 13;
  localparam int unsigned ReportLimit = 20;

  // Address map and latencies of the Verilator testbench's fixed mode
  localparam paddr_t RamBase = 40'h00_8000_0000;
  localparam paddr_t RamEnd = 40'h00_8800_0000;
  localparam int unsigned RamWindowWords = 1 << 20;
  localparam paddr_t StubBase = 40'h00_87FF_FF00;
  localparam int unsigned StubWords = 32;
  localparam paddr_t FinisherBase = 40'h00_0010_0000;
  localparam paddr_t FinisherEnd = 40'h00_0010_1000;
  localparam paddr_t UartBase = 40'h00_1000_0000;
  localparam paddr_t UartEnd = 40'h00_1000_0100;
  localparam paddr_t ClintBase = 40'h00_0200_0000;
  localparam paddr_t ClintEnd = 40'h00_0201_0000;
  localparam int unsigned MtimecmpOffset = 'h4000;
  localparam int unsigned MtimeOffset = 'hBFF8;
  localparam int unsigned MtimePeriod = 40;
  localparam int unsigned L2HitCycles = 20;
  localparam int unsigned DramCycles = 200;
  localparam int unsigned DeviceCycles = 4;
  localparam int unsigned MaxReads = 32;
  localparam int unsigned MaxWrites = 8;
  localparam int unsigned MaxWriteBeats = 32;
  localparam int unsigned BeatsPerLine = 4;

  logic clk;
  logic rst_n;
  paddr_t boot_addr;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic irq_mtimer;
  logic irq_msoft;
  trace_t trace;
  logic snoop_ready;
  logic snoop_ack;

  mln_core u_core (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .hart_id_i          (64'd0),
      .boot_addr_i        (boot_addr),
      .dm_halt_addr_i     (64'h0000_0000_0000_0800),
      .dm_exception_addr_i(64'h0000_0000_0000_0808),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .snoop_valid_i      (1'b0),
      .snoop_ready_o      (snoop_ready),
      .snoop_line_i       ({LineAddrWidth{1'b0}}),
      .snoop_ack_o        (snoop_ack),
      .irq_mtimer_i       (irq_mtimer),
      .irq_msoft_i        (irq_msoft),
      .irq_mext_i         (1'b0),
      .irq_sext_i         (1'b0),
      .debug_req_i        (1'b0),
      .trace_o            (trace)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Memory and devices
  // ---------------------------------------------------------------------------

  logic [63:0] ram[RamWindowWords];
  logic [63:0] stub[StubWords];
  logic l2_present[RamWindowWords / 8];
  logic msip;
  logic [63:0] mtimecmp;
  logic [63:0] mtime;
  logic [31:0] finish_value;
  logic finished;
  int unsigned outside_accesses;
  string uart_text;

  function automatic bit is_ram(paddr_t address);
    return address >= RamBase && address < RamEnd;
  endfunction

  function automatic bit in_window(paddr_t address);
    return address >= RamBase && address < RamBase + 8 * RamWindowWords;
  endfunction

  function automatic bit in_stub(paddr_t address);
    return address >= StubBase && address < StubBase + 8 * StubWords;
  endfunction

  function automatic bit is_device(paddr_t address);
    return (address >= FinisherBase && address < FinisherEnd) || (address >= UartBase && address < UartEnd)
        || (address >= ClintBase && address < ClintEnd);
  endfunction

  // Bursts go to RAM only, and every unmapped address answers SLVERR
  function automatic bit is_error(paddr_t address, logic [7:0] len);
    if (len != 0) return !is_ram(address);
    return !is_ram(address) && !is_device(address);
  endfunction

  function automatic logic [7:0] read_byte(paddr_t address);
    int unsigned offset;
    if (in_window(address)) return ram[(address-RamBase)>>3][8*address[2:0]+:8];
    if (in_stub(address)) return stub[(address-StubBase)>>3][8*address[2:0]+:8];
    if (is_ram(address)) begin
      outside_accesses++;
      return 8'h00;
    end
    if (address >= UartBase && address < UartEnd) return (address[7:0] == 8'h05) ? 8'h60 : 8'h00;
    if (address >= ClintBase && address < ClintEnd) begin
      offset = address - ClintBase;
      if (offset == 0) return {7'b0, msip};
      if (offset >= MtimecmpOffset && offset < MtimecmpOffset + 8)
        return mtimecmp[(offset-MtimecmpOffset)*8+:8];
      if (offset >= MtimeOffset && offset < MtimeOffset + 8)
        return mtime[(offset-MtimeOffset)*8+:8];
    end
    return 8'h00;
  endfunction

  function automatic void write_byte(paddr_t address, logic [7:0] value);
    int unsigned offset;
    if (in_window(address)) ram[(address-RamBase)>>3][8*address[2:0]+:8] = value;
    else if (in_stub(address)) stub[(address-StubBase)>>3][8*address[2:0]+:8] = value;
    else if (is_ram(address)) outside_accesses++;
    else if (address >= FinisherBase && address < FinisherEnd) begin
      if (address[11:2] == 0) begin
        finish_value[8*address[1:0]+:8] = value;
        finished = 1'b1;
      end
    end else if (address >= UartBase && address < UartEnd) begin
      if (address[7:0] == 8'h00) begin
        if (value == 8'h0A) begin
          $display("mln_gls: uart: %s", uart_text);
          uart_text = "";
        end else if (value != 8'h0D) begin
          uart_text = $sformatf("%s%c", uart_text, value);
        end
      end
    end else if (address >= ClintBase && address < ClintEnd) begin
      offset = address - ClintBase;
      if (offset == 0) msip = value[0];
      if (offset >= MtimecmpOffset && offset < MtimecmpOffset + 8)
        mtimecmp[(offset-MtimecmpOffset)*8+:8] = value;
      if (offset >= MtimeOffset && offset < MtimeOffset + 8)
        mtime[(offset-MtimeOffset)*8+:8] = value;
    end
  endfunction

  // The first read of a line goes to DRAM, later ones hit the L2
  function automatic int unsigned read_latency(paddr_t address);
    int unsigned line;
    if (!in_window(address)) return is_ram(address) ? DramCycles : DeviceCycles;
    line = (address - RamBase) >> LineOffsetWidth;
    if (l2_present[line]) return L2HitCycles;
    l2_present[line] = 1'b1;
    return DramCycles;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI slave: reads and writes in tables, answered oldest first per ID
  // ---------------------------------------------------------------------------

  logic [MaxReads-1:0] read_busy;
  axi_ax_t read_ax[MaxReads];
  longint unsigned read_ready[MaxReads];
  longint unsigned read_order[MaxReads];
  logic read_active;
  int unsigned read_index;
  int unsigned read_beat;

  axi_ax_t aw_waiting[MaxWrites];
  int unsigned aw_count;
  axi_w_t w_waiting[MaxWriteBeats];
  int unsigned w_count;
  logic [MaxWrites-1:0] write_busy;
  axi_ax_t write_ax[MaxWrites];
  axi_w_t write_beats[MaxWrites * BeatsPerLine];
  longint unsigned write_ready[MaxWrites];
  longint unsigned write_order[MaxWrites];
  logic [1:0] write_resp[MaxWrites];
  logic b_active;
  int unsigned b_index;
  axi_ax_t aw_first;
  axi_ax_t b_ax;

  longint unsigned cycle;
  longint unsigned order;
  longint unsigned data_fills;
  longint unsigned read_count;
  longint unsigned write_count;

  function automatic int unsigned count_reads();
    int unsigned count = 0;
    for (int index = 0; index < MaxReads; index++) begin
      count += read_busy[index];
    end
    return count;
  endfunction

  // Icarus cannot select a field of an array element, so each element is copied out first
  function automatic bit oldest_read_of_id(int unsigned index);
    axi_ax_t ax;
    axi_ax_t other_ax;
    ax = read_ax[index];
    for (int other = 0; other < MaxReads; other++) begin
      other_ax = read_ax[other];
      if (read_busy[other] && other_ax.id == ax.id && read_order[other] < read_order[index])
        return 0;
    end
    return 1;
  endfunction

  function automatic bit oldest_write_of_id(int unsigned index);
    axi_ax_t ax;
    axi_ax_t other_ax;
    ax = write_ax[index];
    for (int other = 0; other < MaxWrites; other++) begin
      other_ax = write_ax[other];
      if (write_busy[other] && other_ax.id == ax.id && write_order[other] < write_order[index])
        return 0;
    end
    return 1;
  endfunction

  function automatic axi_r_t read_beat_data(int unsigned index, int unsigned beat);
    axi_r_t r;
    axi_ax_t ax;
    paddr_t base;
    logic [AxiDataWidth-1:0] data;
    ax = read_ax[index];
    r.id = ax.id;
    r.last = beat == ax.len;
    if (is_error(ax.addr, ax.len)) begin
      r.resp = AxiRespSlvErr;
      r.data = '0;
      return r;
    end
    r.resp = AxiRespOkay;
    data   = '0;
    if (ax.len != 0) begin
      base = {ax.addr[PaWidth-1:LineOffsetWidth], 6'b0} + 16 * beat;
      for (int lane = 0; lane < AxiStrbWidth; lane++) begin
        data[8*lane+:8] = read_byte(base + lane);
      end
    end else begin
      for (int lane = 0; lane < (1 << ax.size); lane++) begin
        base = ax.addr + lane;
        data[8*base[3:0]+:8] = read_byte(base);
      end
    end
    r.data = data;
    return r;
  endfunction

  // A write changes memory when its B response is accepted
  function automatic void complete_write(int unsigned index);
    axi_ax_t ax;
    axi_w_t w;
    logic [AxiStrbWidth-1:0] strb;
    logic [AxiDataWidth-1:0] data;
    paddr_t base;
    ax = write_ax[index];
    if (write_resp[index] != AxiRespOkay) return;
    for (int beat = 0; beat <= ax.len; beat++) begin
      w = write_beats[index*BeatsPerLine+beat];
      strb = w.strb;
      data = w.data;
      base = ax.addr + 16 * beat;
      base[3:0] = 4'h0;
      for (int lane = 0; lane < AxiStrbWidth; lane++) begin
        if (strb[lane]) write_byte(base + lane, data[8*lane+:8]);
      end
    end
  endfunction

  logic program_mode;

  // Observe the handshakes of each rising edge
  always @(posedge clk) begin
    if (rst_n === 1'b1 && program_mode) begin
      cycle <= cycle + 1;

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin : accept_read
        int unsigned free_index;
        free_index = MaxReads;
        for (int index = MaxReads - 1; index >= 0; index--) begin
          if (!read_busy[index]) free_index = index;
        end
        read_busy[free_index] = 1'b1;
        read_ax[free_index] = axi_req.ar;
        read_ready[free_index] = cycle + read_latency(axi_req.ar.addr);
        read_order[free_index] = order;
        order = order + 1;
        read_count = read_count + 1;
        if (axi_req.ar.len != 0 && axi_req.ar.user[0]) data_fills = data_fills + 1;
      end

      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (axi_rsp.r.last) begin
          read_busy[read_index] = 1'b0;
          read_active = 1'b0;
        end
        read_beat = read_beat + 1;
      end

      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        aw_waiting[aw_count] = axi_req.aw;
        aw_count = aw_count + 1;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_waiting[w_count] = axi_req.w;
        w_count = w_count + 1;
      end

      // W beats follow the order of their AWs and may come before them
      aw_first = aw_waiting[0];
      while (aw_count > 0 && w_count > aw_first.len) begin : gather_write
        int unsigned free_index;
        int unsigned beats;
        free_index = MaxWrites;
        for (int index = MaxWrites - 1; index >= 0; index--) begin
          if (!write_busy[index]) free_index = index;
        end
        beats = aw_first.len + 1;
        write_busy[free_index] = 1'b1;
        write_ax[free_index] = aw_first;
        for (int beat = 0; beat < beats; beat++) begin
          write_beats[free_index*BeatsPerLine+beat] = w_waiting[beat];
        end
        write_resp[free_index] = is_error(aw_first.addr, aw_first.len) ? AxiRespSlvErr :
            AxiRespOkay;
        if (!is_ram(aw_first.addr)) write_ready[free_index] = cycle + DeviceCycles;
        else begin
          void'(read_latency(aw_first.addr));
          write_ready[free_index] = cycle + L2HitCycles;
        end
        write_order[free_index] = order;
        order = order + 1;
        write_count = write_count + 1;
        for (int index = 1; index < aw_count; index++) begin
          aw_waiting[index-1] = aw_waiting[index];
        end
        aw_count = aw_count - 1;
        for (int index = beats; index < w_count; index++) begin
          w_waiting[index-beats] = w_waiting[index];
        end
        w_count  = w_count - beats;
        aw_first = aw_waiting[0];
      end

      if (axi_rsp.b_valid && axi_req.b_ready) begin
        complete_write(b_index);
        write_busy[b_index] = 1'b0;
        b_active = 1'b0;
      end

      if (cycle % MtimePeriod == MtimePeriod - 1) mtime = mtime + 1;
    end
  end

  // Drive the responses of the next cycle at the falling edge
  always @(negedge clk) begin
    if (rst_n === 1'b1 && program_mode) begin
      axi_rsp.ar_ready = count_reads() < MaxReads;
      axi_rsp.aw_ready = aw_count < MaxWrites;
      axi_rsp.w_ready  = w_count < MaxWriteBeats - BeatsPerLine;

      if (!read_active) begin : choose_read
        int chosen;
        chosen = -1;
        for (int index = 0; index < MaxReads; index++) begin
          if (read_busy[index] && read_ready[index] <= cycle && oldest_read_of_id(index)) begin
            if (chosen < 0 || read_ready[index] < read_ready[chosen]) chosen = index;
          end
        end
        if (chosen >= 0) begin
          read_active = 1'b1;
          read_index  = chosen;
          read_beat   = 0;
        end
      end
      axi_rsp.r_valid = read_active;
      if (read_active) axi_rsp.r = read_beat_data(read_index, read_beat);

      if (!b_active) begin : choose_response
        int chosen;
        chosen = -1;
        for (int index = 0; index < MaxWrites; index++) begin
          if (write_busy[index] && write_ready[index] <= cycle && oldest_write_of_id(index)) begin
            if (chosen < 0 || write_order[index] < write_order[chosen]) chosen = index;
          end
        end
        if (chosen >= 0) begin
          b_active = 1'b1;
          b_index  = chosen;
        end
      end
      axi_rsp.b_valid = b_active;
      b_ax = write_ax[b_index];
      axi_rsp.b.id = b_active ? b_ax.id : '0;
      axi_rsp.b.resp = b_active ? write_resp[b_index] : AxiRespOkay;

      irq_msoft = msip;
      irq_mtimer = mtime >= mtimecmp;
    end
  end

  // ---------------------------------------------------------------------------
  // Trace file
  // ---------------------------------------------------------------------------

  int trace_file;

  task automatic write_record(trace_retire_t record);
    $fwrite(
        trace_file,
        "R %0d %0d %0d %0d %0d %016h %08h %0d %0d %0d %0d %0d %016h %0d %016h %0d %016h %0d %0d %0d %016h %0d\n",
        cycle, record.speculative, record.behind, record.epoch, record.seq, record.pc, record.insn,
        record.priv, record.rd_write, record.rd_late, record.rd_fp, record.rd, record.rd_wdata,
        record.mem_write, record.mem_vaddr, record.mem_size, record.mem_wdata, record.trap,
        record.is_interrupt, record.cause, record.tval, record.debug);
  endtask

  // Records first, then the late write, then the epoch event of the same cycle
  always @(posedge clk) begin
    if (rst_n === 1'b1 && program_mode && trace_file != 0) begin
      if (trace.retire[0].valid) write_record(trace.retire[0]);
      if (trace.retire[1].valid) write_record(trace.retire[1]);
      if (trace.late.valid)
        $fwrite(
            trace_file,
            "L %0d %0d %0d %0d %016h\n",
            cycle,
            trace.late.seq,
            trace.late.rd_fp,
            trace.late.rd,
            trace.late.wdata
        );
      if (trace.spec_event.commit)
        $fwrite(trace_file, "C %0d %0d\n", cycle, trace.spec_event.epoch);
      if (trace.spec_event.fail)
        $fwrite(
            trace_file,
            "F %0d %b %0d\n",
            cycle,
            trace.spec_event.fail_epochs,
            trace.spec_event.fail_cause
        );
    end
  end

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------

  logic [NumControls-1:0] controls;
  string control_names[NumControls];

  assign controls = {
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.b_ready,
    axi_req.ar_valid,
    axi_req.r_ready,
    snoop_ready,
    snoop_ack,
    trace.retire[0].valid,
    trace.retire[1].valid,
    trace.late.valid,
    trace.drain.valid,
    trace.spec_event.commit,
    trace.spec_event.fail
  };

  initial begin
    control_names[12] = "axi_req_o.aw_valid";
    control_names[11] = "axi_req_o.w_valid";
    control_names[10] = "axi_req_o.b_ready";
    control_names[9]  = "axi_req_o.ar_valid";
    control_names[8]  = "axi_req_o.r_ready";
    control_names[7]  = "snoop_ready_o";
    control_names[6]  = "snoop_ack_o";
    control_names[5]  = "trace_o.retire[0].valid";
    control_names[4]  = "trace_o.retire[1].valid";
    control_names[3]  = "trace_o.late.valid";
    control_names[2]  = "trace_o.drain.valid";
    control_names[1]  = "trace_o.spec_event.commit";
    control_names[0]  = "trace_o.spec_event.fail";
  end

  // Icarus gets $isunknown wrong on concatenations, so every bit is tested alone
  int unsigned checked_cycles;
  int unsigned unknown_count;
  int unsigned reported;
  logic [NumControls-1:0] seen_high;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      checked_cycles = checked_cycles + 1;
      for (int index = NumControls - 1; index >= 0; index--) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          unknown_count = unknown_count + 1;
          if (reported < ReportLimit) begin
            $display("mln_gls: %s is %b in cycle %0d after the release of reset",
                     control_names[index], controls[index], checked_cycles);
            reported = reported + 1;
          end
        end else if (controls[index] === 1'b1) begin
          seen_high[index] = 1'b1;
        end
      end
    end
  end

  function automatic int unsigned count_seen_high();
    int unsigned count = 0;
    for (int index = 0; index < NumControls; index++) begin
      count += seen_high[index];
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  // The stub writes mlnspec, reads it back and jumps to the program at RamBase
  task automatic place_policy_stub(logic [4:0] policy);
    logic [31:0] insns[5];
    insns[0] = {12'h7C0, policy, 3'b101, 5'd0, 7'h73};
    insns[1] = {12'h7C0, 5'd0, 3'b010, 5'd5, 7'h73};
    insns[2] = {12'd1, 5'd0, 3'b000, 5'd5, 7'h13};
    insns[3] = {12'd31, 5'd5, 3'b001, 5'd5, 7'h13};
    insns[4] = {12'd0, 5'd5, 3'b000, 5'd0, 7'h67};
    for (int index = 0; index < 5; index++) begin
      stub[index/2][32*(index%2)+:32] = insns[index];
    end
  endtask

  string image;
  string trace_path;
  int unsigned policy;
  longint unsigned max_cycles;
  bit passed;

  initial begin
    program_mode = $value$plusargs("image=%s", image);
    if (program_mode && !$value$plusargs("trace=%s", trace_path)) begin
      $display("mln_gls: FAIL, +image= needs +trace=");
      $finish;
    end
    if (!$value$plusargs("policy=%d", policy)) policy = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;

    checked_cycles = 0;
    unknown_count = 0;
    reported = 0;
    seen_high = '0;
    read_busy = '0;
    read_active = 1'b0;
    read_index = 0;
    read_beat = 0;
    aw_count = 0;
    w_count = 0;
    write_busy = '0;
    b_active = 1'b0;
    b_index = 0;
    cycle = 0;
    order = 0;
    data_fills = 0;
    read_count = 0;
    write_count = 0;
    outside_accesses = 0;
    finished = 1'b0;
    finish_value = '0;
    msip = 1'b0;
    mtimecmp = '0;
    mtime = '0;
    uart_text = "";
    trace_file = 0;

    if (program_mode) begin
      for (int index = 0; index < RamWindowWords; index++) begin
        ram[index] = '0;
      end
      for (int index = 0; index < RamWindowWords / 8; index++) begin
        l2_present[index] = 1'b0;
      end
      for (int index = 0; index < StubWords; index++) begin
        stub[index] = '0;
      end
      $readmemh(image, ram);
      place_policy_stub(policy);
      trace_file = $fopen(trace_path, "w");
    end

    // Reset is asserted away from the clock edge, as an asynchronous source would
    repeat (XCycles) @(posedge clk);
    #(ClockPeriod / 4);
    boot_addr = program_mode ? StubBase : RamBase;
    axi_rsp   = '0;
    if (!program_mode) begin
      axi_rsp.aw_ready = 1'b1;
      axi_rsp.w_ready  = 1'b1;
      axi_rsp.ar_ready = 1'b1;
    end
    irq_mtimer = 1'b0;
    irq_msoft = 1'b0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b1;

    if (!program_mode) begin
      while (checked_cycles < CheckCycles) @(posedge clk);
      $display(
          "mln_gls: %0d control outputs checked for %0d cycles after %0d cycles of reset, %0d of them seen high",
          NumControls, checked_cycles, ResetCycles, count_seen_high());
      if (unknown_count == 0) $display("mln_gls: reset PASS");
      else $display("mln_gls: reset FAIL, %0d unknown control values", unknown_count);
      $finish;
    end

    while (!finished && cycle < max_cycles && unknown_count == 0) @(posedge clk);
    if (unknown_count == 0) repeat (DrainCycles) @(posedge clk);
    $fclose(trace_file);
    trace_file = 0;

    $display("mln_gls: cycles=%0d reads=%0d data_fills=%0d writes=%0d finisher=%h outside_ram=%0d",
             cycle, read_count, data_fills, write_count, finish_value, outside_accesses);
    passed = 0;
    if (unknown_count != 0) $display("mln_gls: program FAIL, unknown control outputs");
    else if (!finished)
      $display("mln_gls: program FAIL, no finisher write in %0d cycles", max_cycles);
    else if (finish_value != 32'h5555)
      $display("mln_gls: program FAIL, finisher code %h", finish_value);
    else if (outside_accesses != 0)
      $display("mln_gls: program FAIL, RAM accesses outside the modelled window");
    else passed = 1;
    if (passed) $display("mln_gls: program finished with the pass code");
    $finish;
  end

endmodule
