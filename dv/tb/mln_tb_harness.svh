// Runs one program on the core: reset, clocking of every component, end of test and verdict

class mln_tb_harness;
  localparam paddr_t BootAddress = 40'h00_8000_0000;
  // Top of RAM, which programs leave alone because QEMU keeps its device tree there
  localparam paddr_t PolicyStubAddress = 40'h00_87FF_FF00;
  localparam bit [31:0] FinishPass = 32'h0000_5555;
  localparam longint unsigned LogWaitCycles = 5_000;
  localparam longint unsigned DrainWaitCycles = 50_000;
  localparam longint unsigned FlushWaitCycles = 50_000;

  virtual mln_tb_core_if vif;
  mln_tb_options options;
  mln_tb_random random;
  mln_tb_memory image;
  mln_tb_memory ram;
  mln_tb_irq_driver irq;
  mln_tb_axi_memory memory;
  mln_tb_snoop_driver snoop;
  mln_tb_bus_checker bus;
  mln_tb_commit_log log;
  mln_tb_scoreboard scoreboard;
  mln_tb_store_shadow store_shadow;

  longint unsigned cycle;
  longint unsigned run_start_cycle;
  longint unsigned resets;
  bit in_reset;

  mln_tb_random aim_random;
  mln_tb_flush_aim flush_aim;
  bit pair_reversed;
  longint unsigned irq_offset;
  longint unsigned halt_offset;
  int unsigned interrupts_measured;
  longint unsigned worst_latency;

  function new(virtual mln_tb_core_if vif, string build);
    this.vif = vif;
    options = new();
    options.build = build;
  endfunction

  // -------------------------------------------------------------------------
  // Set-up
  // -------------------------------------------------------------------------

  virtual function void build();
    random = new(options.seed, 0);
    aim_random = new(options.seed, 5);
    flush_aim = new();
    image = new();
    ram = new();
    irq = new(options.mtime_period);
    irq.raise_at_flush = options.irq_flush;
    memory = new(options, ram, irq);
    snoop = new(options, memory);
    bus = new(options);
    log = new();
    scoreboard = new(options, log, bus);
    bus.scoreboard = scoreboard;
    store_shadow = new(options);
  endfunction

  // The core boots into a stub that writes mlnspec, reads it back and jumps to the program, because QEMU
  // has no mlnspec and the programs must not touch it
  function void place_policy_stub();
    bit [31:0] insns[$];
    commit_entry_t entry;
    bit [4:0] policy = 5'(options.policy_value());
    insns.push_back({12'h7C0, policy, 3'b101, 5'd0, 7'h73});
    insns.push_back({12'h7C0, 5'd0, 3'b010, 5'd5, 7'h73});
    insns.push_back({12'd1, 5'd0, 3'b000, 5'd5, 7'h13});
    insns.push_back({12'd31, 5'd5, 3'b001, 5'd5, 7'h13});
    insns.push_back({12'd0, 5'd5, 3'b000, 5'd0, 7'h67});
    scoreboard.stub_entries.delete();
    foreach (insns[i]) begin
      paddr_t address = PolicyStubAddress + paddr_t'(i * 4);
      image.write_word({address[PaWidth-1:3], 3'b0}, {2{insns[i]}}, address[2] ? 8'hF0 : 8'h0F);
      entry.trap = 0;
      entry.mem_valid = 0;
      entry.mem_bytes = 0;
      entry.mem_vaddr = 0;
      entry.mem_value = 0;
      entry.cause = 0;
      entry.tval = 0;
      entry.line_number = 0;
      entry.pc = 64'(address);
      entry.insn = insns[i];
      entry.priv = PrivM;
      entry.reg_valid = insns[i][11:7] != 0;
      entry.reg_index = insns[i][11:7];
      entry.reg_value = (i == 1) ? 64'(policy) : (i == 2) ? 64'd1 : 64'h8000_0000;
      entry.text = $sformatf("I %016h %08h M%s  (policy stub)", entry.pc, entry.insn,
                             entry.reg_valid ? $sformatf(" x5=%016h", entry.reg_value) : "");
      scoreboard.stub_entries.push_back(entry);
    end
    vif.boot_addr = PolicyStubAddress;
  endfunction

  // The rest of RAM reads as zero, as in the reference
  virtual function bit load_program();
    int unsigned words;
    image.clear();
    words = image.load_hex(options.image, BootAddress);
    if (words == 0) return 0;
    place_policy_stub();
    mln_tb_report::note("harness", $sformatf("%0d bytes of image from %s", words * 8, options.image));
    if (options.self_checking()) begin
      mln_tb_report::note("harness", "self-checking program: no reference log, the finisher gives the verdict");
      return 1;
    end
    return log.load(options.commits);
  endfunction

  // Clean state of everything outside the core
  virtual function void reset_components();
    ram.copy(image);
    irq.reset();
    flush_aim.reset();
    memory.reset();
    memory.hold_reads = 0;
    snoop.reset();
    bus.reset(image);
    if (scoreboard != null) scoreboard.restart();
    if (store_shadow != null) store_shadow.reset(image);
  endfunction

  // -------------------------------------------------------------------------
  // Clocking
  // -------------------------------------------------------------------------

  function mln_tb_sample_t capture();
    mln_tb_sample_t sample;
    sample.rst_n = vif.rst_ni;
    sample.req = vif.axi_req;
    sample.rsp = vif.axi_rsp;
    sample.snoop_valid = vif.snoop_valid;
    sample.snoop_ready = vif.snoop_ready;
    sample.snoop_line = vif.snoop_line;
    sample.snoop_ack = vif.snoop_ack;
    sample.trace = vif.trace;
    return sample;
  endfunction

  virtual function void observe_extra(mln_tb_sample_t sample);
  endfunction

  virtual function void prepare_extra();
  endfunction

  virtual function void drive_extra();
  endfunction

  virtual function void reset_extra();
  endfunction

  virtual function void release_extra();
  endfunction

  function void drive();
    if (in_reset) begin
      vif.axi_rsp = '0;
      vif.axi_rsp.ar_ready = memory.rsp.ar_ready;
      vif.axi_rsp.aw_ready = memory.rsp.aw_ready;
      vif.axi_rsp.w_ready = memory.rsp.w_ready;
      vif.snoop_valid = 1'b0;
      vif.snoop_line = '0;
      irq.drive_idle(vif);
    end else begin
      memory.drive(vif);
      snoop.drive(vif);
      irq.drive(vif);
    end
    drive_extra();
  endfunction

  // Interrupt latency from the first edge the raised input is sampled to the trap record
  function void measure_interrupt(trace_retire_t record);
    longint unsigned latency;
    if (!irq.raise_measured) return;
    latency = cycle - irq.raised_cycle;
    irq.raise_measured = 0;
    interrupts_measured++;
    if (latency > worst_latency) worst_latency = latency;
    mln_tb_report::note("interrupt", $sformatf("cause %0d taken at pc %h, %0d cycles after the input rose (bound %0d)",
                                               record.cause, record.pc, latency, options.irq_latency_max));
    if (latency > options.irq_latency_max)
      mln_tb_report::error("interrupt", $sformatf("taken %0d cycles after the input rose, bound %0d", latency,
                                                  options.irq_latency_max));
  endfunction

  // Stores retired in M-mode name their physical line, so a snoop can be aimed at it as it drains
  function void aim_store_snoop(trace_retire_t record);
    paddr_t address = record.mem_vaddr[PaWidth-1:0];
    if (options.snoop_stores == 0 || !record.mem_write || record.trap || record.priv != PrivM) return;
    if (record.mem_vaddr[63:PaWidth] != 0 || !memory.is_ram(address)) return;
    if (aim_random.chance(options.snoop_stores)) snoop.request(address[PaWidth-1:LineOffsetWidth]);
  endfunction

  // An LR names no address in the trace, so the snoop goes to the line given with +snoop_line
  function void aim_reservation_snoop(trace_retire_t record);
    if (options.snoop_lr == 0 || !options.snoop_line_set || !mln_tb_scoreboard::is_lr(record.insn) || record.trap)
      return;
    if (aim_random.chance(options.snoop_lr)) snoop.request(options.snoop_line);
  endfunction

  // Snoops at +snoop_line on records of the ahead thread in an open epoch, or of replays, so that an epoch
  // that read the line fails
  function void aim_speculative_snoop(trace_retire_t record);
    int unsigned rate = record.behind ? options.snoop_replay : options.snoop_speculative;
    if (rate == 0 || !record.speculative) return;
    if (aim_random.chance(rate)) snoop.request(options.snoop_line);
  endfunction

  // Two snoops in consecutive cycles, in turn in each order, so that the fails they cause meet
  function void aim_snoop_pair(trace_retire_t record);
    line_key_t first = options.snoop_line;
    line_key_t second = options.snoop_line + line_key_t'(1);
    if (options.snoop_pair == 0 || !record.speculative || record.behind) return;
    if (!aim_random.chance(options.snoop_pair)) return;
    pair_reversed = !pair_reversed;
    snoop.request(pair_reversed ? second : first);
    snoop.request(pair_reversed ? first : second);
  endfunction

  // Snoops, read responses, the delayed interrupt and halt requests placed at predicted shadow cycles. A
  // program makes one interrupt or halt at a time, so each of those takes the next offset of its own,
  // whatever number of flushes the program makes in between.
  function void aim_at_flush(trace_t trace);
    bit was_pending = flush_aim.pending(cycle);
    flush_aim.observe(trace, cycle);
    if (!was_pending && flush_aim.pending(cycle) && aim_random.chance(options.fill_flush)) memory.hold_reads = 1;
    if (!flush_aim.due(cycle)) return;
    memory.hold_reads = 0;
    if (options.snoop_flush != 0 && aim_random.chance(options.snoop_flush)) snoop.request(options.snoop_line);
    if (flush_aim.armed_offset == irq_offset && irq.raise_waiting) begin
      irq.raise();
      irq_offset = (irq_offset + 1) % mln_tb_flush_aim::Offsets;
    end
    if (flush_aim.armed_offset == halt_offset && memory.debug.flush_due())
      halt_offset = (halt_offset + 1) % mln_tb_flush_aim::Offsets;
  endfunction

  function void watch_trace(trace_t trace);
    for (int slot = 0; slot < 2; slot++) begin
      if (!trace.retire[slot].valid) continue;
      aim_speculative_snoop(trace.retire[slot]);
      aim_snoop_pair(trace.retire[slot]);
      if (trace.retire[slot].trap && trace.retire[slot].is_interrupt) measure_interrupt(trace.retire[slot]);
      aim_store_snoop(trace.retire[slot]);
      aim_reservation_snoop(trace.retire[slot]);
      if (mln_tb_scoreboard::is_lr(trace.retire[slot].insn) && !trace.retire[slot].trap) snoop.reservation_open = 1;
      else if (mln_tb_scoreboard::is_sc(trace.retire[slot].insn) || trace.retire[slot].trap)
        snoop.reservation_open = 0;
    end
  endfunction

  // Sample at the rising edge, drive at the falling edge
  task step();
    mln_tb_sample_t sample;
    @(posedge vif.clk_i);
    cycle++;
    mln_tb_report::cycle = cycle;
    memory.now = cycle;
    sample = capture();
    if (!in_reset && sample.rst_n) begin
      if (scoreboard != null && sample.snoop_valid && sample.snoop_ready) scoreboard.snoop_accepted();
      if (store_shadow != null) store_shadow.observe(sample.trace);
      if (scoreboard != null) scoreboard.observe(sample.trace);
      watch_trace(sample.trace);
      aim_at_flush(sample.trace);
      bus.observe(sample);
      memory.observe(sample);
      snoop.observe(sample);
      observe_extra(sample);
      irq.tick();
      snoop.prepare();
      memory.prepare();
      prepare_extra();
    end
    @(negedge vif.clk_i);
    drive();
  endtask

  // Reset is asserted and released between clock edges, as an asynchronous reset may be
  task assert_reset();
    case (random.below(3))
      0: #0.3;
      1: #0.6;
      default: #0.9;
    endcase
    vif.rst_ni = 1'b0;
    in_reset = 1;
    resets++;
    reset_components();
    reset_extra();
    drive();
  endtask

  task release_reset();
    repeat (random.between(3, 12)) step();
    case (random.below(3))
      0: #0.2;
      1: #0.5;
      default: #0.8;
    endcase
    vif.rst_ni = 1'b1;
    in_reset = 0;
    snoop.arm_release_offer();
    release_extra();
    scoreboard_restart_clock();
  endtask

  function void scoreboard_restart_clock();
    run_start_cycle = cycle;
    if (scoreboard != null) scoreboard.last_retire_cycle = cycle;
  endfunction

  // -------------------------------------------------------------------------
  // A run
  // -------------------------------------------------------------------------

  function void print_header();
    mln_tb_report::note("harness", $sformatf(
        "program %s, build %s, policy %s, latency %s, seed %0d, snoops %0d per 1000 cycles", options.name,
        options.build, options.policy, options.latency_name(), options.seed, options.snoop_rate));
  endfunction

  // The small build has no simultaneous policy and would read it back as exclusive
  function bit check_policy();
    if (options.policy_value() < 0) begin
      mln_tb_report::error("harness", $sformatf("unknown policy '%s'", options.policy));
      return 0;
    end
    if (options.build == "small" && options.policy == "simultaneous") begin
      mln_tb_report::error("harness", "the small build has no simultaneous policy");
      return 0;
    end
    return 1;
  endfunction

  virtual task run();
    options.parse();
    build();
    print_header();
    if (mln_tb_report::errors == 0 && check_policy() && load_program()) begin
      vif.rst_ni = 1'b1;
      vif.debug_req = 1'b0;
      assert_reset();
      release_reset();
      if (options.reset_at != 0) reset_in_traffic();
      if (mln_tb_report::errors == 0) run_program();
      if (mln_tb_report::errors == 0) end_of_test();
    end
    verdict();
  endtask

  // Reset in the middle of the program, then run it again from a clean state
  task reset_in_traffic();
    while (cycle - run_start_cycle < options.reset_at && !memory.finished && mln_tb_report::errors == 0) step();
    mln_tb_report::note("harness", $sformatf("reset asserted with %0d reads and %0d writes outstanding",
                                             memory.reads.size(), memory.writes.size()));
    assert_reset();
    release_reset();
  endtask

  task run_program();
    while (!memory.finished && mln_tb_report::errors == 0) begin
      step();
      if (cycle - run_start_cycle >= options.timeout_cycles)
        mln_tb_report::error("watchdog", $sformatf("no finisher write after %0d cycles", options.timeout_cycles));
      else if (cycle - scoreboard.last_retire_cycle >= options.hang_cycles)
        mln_tb_report::error("watchdog", $sformatf("hang: nothing retired for %0d cycles, %0d of %0d commit-log lines matched",
                                                   options.hang_cycles, scoreboard.next_entry, log.entries.size()));
    end
    if (memory.finished)
      mln_tb_report::note("harness", $sformatf("finisher written %0d cycles after the release of reset",
                                               cycle - run_start_cycle));
  endtask

  // The finisher store is the last line of the log; then every store must drain and RAM must match
  virtual task end_of_test();
    longint unsigned start;
    if (irq.raise_measured)
      mln_tb_report::error("interrupt", $sformatf("raised at cycle %0d and never taken", irq.raised_cycle));
    if (irq.raise_waiting)
      mln_tb_report::error("interrupt", "a delayed raise still waits for a flush to aim at");
    if (irq.raises_not_aimed != 0)
      mln_tb_report::note("interrupt", $sformatf("%0d delayed raises found no flush to aim at in %0d cycles",
                                                 irq.raises_not_aimed, irq.WaitCycles));
    if (flush_aim.predictions != 0)
      mln_tb_report::note("harness", $sformatf("%0d shadow cycles predicted from the spacing of flushes",
                                               flush_aim.predictions));
    if (interrupts_measured != 0)
      mln_tb_report::note("interrupt", $sformatf("%0d raised by the testbench, worst latency %0d cycles (bound %0d)",
                                                 interrupts_measured, worst_latency, options.irq_latency_max));
    memory.debug.end_of_test();
    if (memory.finish_value != FinishPass)
      mln_tb_report::error("program", $sformatf("finisher written with %h (fail code %0d)", memory.finish_value,
                                                memory.finish_value[31:16]));

    start = cycle;
    while (!scoreboard.complete() && mln_tb_report::errors == 0 && cycle - start < LogWaitCycles) step();
    if (!scoreboard.complete())
      mln_tb_report::error("scoreboard", $sformatf(
          "commit log not finished %0d cycles after the finisher write: %0d of %0d lines matched, %0d late writes due",
          LogWaitCycles, scoreboard.next_entry, log.entries.size(), scoreboard.lates.size()));
    scoreboard.report();
    if (store_shadow != null) store_shadow.report();
    if (options.policy != "off" && scoreboard.fails < longint'(options.min_fails))
      mln_tb_report::error("scoreboard", $sformatf("%0d fails where the run forces at least %0d", scoreboard.fails,
                                                   options.min_fails));
    flush_and_compare();
  endtask

  task flush_and_compare();
    longint unsigned start = cycle;
    while (!bus.stores_drained() && mln_tb_report::errors == 0 && cycle - start < DrainWaitCycles) step();
    if (mln_tb_report::errors != 0) return;

    snoop.flush_held();
    start = cycle;
    while (!(snoop.idle() && memory.writes_idle()) && mln_tb_report::errors == 0 && cycle - start < FlushWaitCycles)
      step();
    if (!snoop.idle())
      mln_tb_report::error("harness", $sformatf("snoops of the final flush not acknowledged after %0d cycles",
                                                FlushWaitCycles));
    if (mln_tb_report::errors == 0) bus.final_check(ram);
    if (mln_tb_report::errors == 0 && options.io_read_check) begin
      int unsigned reads = bus.uncached_reads.exists(options.io_read_address)
                         ? bus.uncached_reads[options.io_read_address] : 0;
      if (reads != options.io_read_count)
        mln_tb_report::error("bus", $sformatf("%0d uncached reads of %h where the program makes %0d", reads,
                                              options.io_read_address, options.io_read_count));
      else
        mln_tb_report::note("bus", $sformatf("%0d uncached reads of %h, as the program makes", reads,
                                             options.io_read_address));
    end
  endtask

  function void verdict();
    string result = (mln_tb_report::errors == 0) ? "PASS" : "FAIL";
    $display("mln_tb: %s %s build=%s policy=%s latency=%s seed=%0d cycles=%0d retired=%0d commits=%0d fails=%0d drains=%0d writebacks=%0d snoops=%0d resets=%0d errors=%0d",
             result, options.name, options.build, options.policy, options.latency_name(), options.seed, cycle,
             (scoreboard != null) ? scoreboard.records : 0, (scoreboard != null) ? scoreboard.commits : 0,
             (scoreboard != null) ? scoreboard.fails : 0, bus.drains, bus.writebacks, bus.snoops_acknowledged,
             resets, mln_tb_report::errors);
    if (mln_tb_report::errors != 0) begin
      $display("mln_tb: first error: %s", mln_tb_report::first_error);
      $fatal(1, "mln_tb: run failed");
    end
    $finish;
  endfunction
endclass
