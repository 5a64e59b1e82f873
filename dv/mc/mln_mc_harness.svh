// Runs one program on every core: reset, clocking, per-core checks, watchdog, final flush and verdict

class mln_mc_harness;
  localparam paddr_t BootAddress = 40'h00_8000_0000;
  localparam bit [31:0] FinishPass = 32'h0000_5555;
  localparam longint unsigned DrainWaitCycles = 50_000;
  localparam longint unsigned FlushWaitCycles = 50_000;
  localparam int unsigned BackInvalidateRate = 5;

  virtual mln_tb_core_if vifs[MaxCores];
  int unsigned built_cores;
  int unsigned cores;
  string build;

  mln_tb_options options;
  mln_tb_random random;
  mln_tb_memory image;
  mln_tb_memory ram;
  mln_mc_l2 l2;
  mln_tb_commit_log log;
  mln_tb_bus_checker bus[MaxCores];
  mln_tb_scoreboard scoreboard[MaxCores];

  // Words that RAM must hold once every core has finished and the caches are empty
  paddr_t expect_address[$];
  bit [63:0] expect_value[$];

  longint unsigned cycle;
  bit in_reset;
  bit injected;
  bit ack_last_cycle;
  int first_error_core = -1;
  longint unsigned first_error_cycle;

  function new(string build, int unsigned built_cores);
    this.build = build;
    this.built_cores = built_cores;
    cores = built_cores;
  endfunction

  function void attach(int unsigned core, virtual mln_tb_core_if vif);
    vifs[core] = vif;
  endfunction

  // -------------------------------------------------------------------------
  // Set-up
  // -------------------------------------------------------------------------

  local function void parse_expectations(string text);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        paddr_t address;
        bit [63:0] value;
        if (i > start && $sscanf(text.substr(start, i - 1), "%h:%h", address, value) == 2) begin
          expect_address.push_back(address);
          expect_value.push_back(value);
        end else mln_tb_report::error("options", $sformatf("expectation list '%s' not understood", text));
        start = i + 1;
      end
    end
  endfunction

  function bit parse();
    string text;
    options = new();
    options.build = build;
    options.hang_cycles = 50_000;
    options.timeout_cycles = 2_000_000;
    options.back_invalidate = BackInvalidateRate;
    options.parse();
    options.commits = "none";
    void'($value$plusargs("cores=%d", cores));
    if ($value$plusargs("expect=%s", text)) parse_expectations(text);
    if (cores < 1 || cores > built_cores) begin
      mln_tb_report::error("options", $sformatf("%0d cores asked for, %0d built", cores, built_cores));
      return 0;
    end
    if (options.policy != "off" && options.policy != "exclusive" && options.policy != "simultaneous") begin
      mln_tb_report::error("options", $sformatf("unknown policy '%s'", options.policy));
      return 0;
    end
    if (options.policy == "simultaneous" && build == "small") begin
      mln_tb_report::error("options", "the small build has no simultaneous policy");
      return 0;
    end
    return mln_tb_report::errors == 0;
  endfunction

  function void build_components();
    random = new(options.seed, 0);
    image = new();
    ram = new();
    log = new();
    l2 = new(options, ram, cores);
    for (int unsigned c = 0; c < cores; c++) begin
      bus[c] = new(options);
      scoreboard[c] = new(options, log, bus[c]);
      bus[c].scoreboard = scoreboard[c];
      l2.bus[c] = bus[c];
    end
  endfunction

  // Every core's checker applies its drains to one committed image, which write-backs and RAM must match
  function bit load_program();
    int unsigned words = image.load_hex(options.image, BootAddress);
    if (words == 0) return 0;
    mln_tb_report::note("harness", $sformatf("%0d bytes of image from %s", words * 8, options.image));
    ram.copy(image);
    for (int unsigned c = 0; c < cores; c++) begin
      bus[c].reset(image);
      if (c != 0) bus[c].image = bus[0].image;
    end
    return 1;
  endfunction

  // -------------------------------------------------------------------------
  // Clocking
  // -------------------------------------------------------------------------

  function mln_tb_sample_t capture(int unsigned core);
    mln_tb_sample_t sample;
    sample.rst_n = vifs[core].rst_ni;
    sample.req = vifs[core].axi_req;
    sample.rsp = vifs[core].axi_rsp;
    sample.snoop_valid = vifs[core].snoop_valid;
    sample.snoop_ready = vifs[core].snoop_ready;
    sample.snoop_line = vifs[core].snoop_line;
    sample.snoop_ack = vifs[core].snoop_ack;
    sample.trace = vifs[core].trace;
    return sample;
  endfunction

  // Cores past the active count stay in reset with quiet inputs
  function void drive();
    for (int unsigned c = 0; c < built_cores; c++) begin
      if (in_reset || c >= cores) begin
        vifs[c].axi_rsp = '0;
        vifs[c].snoop_valid = 1'b0;
        vifs[c].snoop_line = '0;
        vifs[c].irq_msoft = 1'b0;
        vifs[c].irq_mtimer = 1'b0;
        vifs[c].irq_mext = 1'b0;
        vifs[c].irq_sext = 1'b0;
      end else begin
        vifs[c].axi_rsp = l2.ports[c].rsp;
        vifs[c].snoop_valid = l2.ports[c].snoop_valid;
        vifs[c].snoop_line = l2.ports[c].snoop_line;
        l2.ports[c].irq.drive(vifs[c]);
      end
    end
  endfunction

  // A drain goes to a line the directory grants to its core. Its store and epoch are checked by the core's own
  // bus checker.
  function void check_drain(int unsigned core, trace_drain_t drain);
    line_key_t line = drain.paddr[PaWidth-1:LineOffsetWidth];
    if (!drain.valid || pma_is_io(drain.paddr)) return;
    if (!l2.owner.exists(line) || l2.owner[line] != core)
      mln_tb_report::error("directory", $sformatf("core %0d drained a store into %h, which the directory grants to %s",
                                                  core, drain.paddr,
                                                  l2.owner.exists(line) ? $sformatf("core %0d", l2.owner[line])
                                                                        : "no core"));
  endfunction

  local function void blame(int unsigned core, int unsigned errors_before);
    if (first_error_core < 0 && errors_before == 0 && mln_tb_report::errors != 0) first_error_core = core;
  endfunction

  // Self-test of the checks: core 1's port is made to misbehave once, as the core itself might, and the
  // run must then fail with the check that catches it
  function void inject(int unsigned core, ref mln_tb_sample_t sample);
    if (core != 1 || options.inject == "") return;
    case (options.inject)
      "writeback_data": begin
        if (injected || !sample.req.w_valid || !sample.rsp.w_ready || sample.req.w.strb != '1) return;
        sample.req.w.data[0] = !sample.req.w.data[0];
        injected = 1;
      end
      "double_ack": begin
        if (!injected && ack_last_cycle && !sample.snoop_ack) begin
          sample.snoop_ack = 1'b1;
          injected = 1;
        end
        ack_last_cycle = sample.snoop_ack;
      end
      "lost_ack": begin
        if (injected || !sample.snoop_ack) return;
        sample.snoop_ack = 1'b0;
        injected = 1;
      end
      "stale_drain": begin
        if (injected || !sample.trace.drain.valid || pma_is_io(sample.trace.drain.paddr)) return;
        sample.trace.drain.data = ~sample.trace.drain.data;
        injected = 1;
      end
      "no_snoop": l2.skip_snoops = 1;
      default: mln_tb_report::error("options", $sformatf("unknown injection '%s'", options.inject));
    endcase
  endfunction

  // Sample at the rising edge, drive at the falling edge
  task step();
    mln_tb_sample_t samples[MaxCores];
    @(posedge vifs[0].clk_i);
    cycle++;
    mln_tb_report::cycle = cycle;
    l2.now = cycle;
    for (int unsigned c = 0; c < cores; c++) begin
      samples[c] = capture(c);
      if (!in_reset && samples[c].rst_n) inject(c, samples[c]);
    end
    if (!in_reset) begin
      for (int unsigned c = 0; c < cores; c++) begin
        int unsigned errors_before = mln_tb_report::errors;
        if (!samples[c].rst_n) continue;
        if (samples[c].snoop_valid && samples[c].snoop_ready) scoreboard[c].snoop_accepted();
        scoreboard[c].observe(samples[c].trace);
        check_drain(c, samples[c].trace.drain);
        bus[c].observe(samples[c]);
        l2.observe(c, samples[c]);
        l2.ports[c].irq.tick();
        blame(c, errors_before);
      end
      l2.check_directory();
      for (int unsigned c = 0; c < cores; c++) l2.epoch_open[c] = scoreboard[c].held.size() > 0;
      l2.prepare();
    end
    if (mln_tb_report::errors != 0 && first_error_cycle == 0) begin
      first_error_cycle = cycle;
      if (first_error_core < 0) first_error_core = l2.first_fail_core;
    end
    @(negedge vifs[0].clk_i);
    drive();
  endtask

  // Reset is asserted and released between clock edges
  task reset_cores();
    #0.3;
    for (int unsigned c = 0; c < built_cores; c++) vifs[c].rst_ni = 1'b0;
    in_reset = 1;
    drive();
    repeat (random.between(3, 12)) step();
    #0.5;
    for (int unsigned c = 0; c < cores; c++) vifs[c].rst_ni = 1'b1;
    in_reset = 0;
    for (int unsigned c = 0; c < cores; c++) scoreboard[c].last_retire_cycle = cycle;
  endtask

  // -------------------------------------------------------------------------
  // A run
  // -------------------------------------------------------------------------

  function bit all_finished();
    for (int unsigned c = 0; c < cores; c++) if (!l2.ports[c].finished) return 0;
    return 1;
  endfunction

  function string unfinished();
    string text = "";
    for (int unsigned c = 0; c < cores; c++)
      if (!l2.ports[c].finished) text = {text, (text == "") ? "" : " ", $sformatf("%0d", c)};
    return text;
  endfunction

  task run_program();
    while (!all_finished() && mln_tb_report::errors == 0) begin
      step();
      if (cycle >= options.timeout_cycles)
        mln_tb_report::error("watchdog", $sformatf("cores %s did not finish within %0d cycles", unfinished(),
                                                   options.timeout_cycles));
      for (int unsigned c = 0; c < cores; c++) begin
        if (l2.ports[c].finished || cycle - scoreboard[c].last_retire_cycle < options.hang_cycles) continue;
        mln_tb_report::error("watchdog", $sformatf("core %0d retired nothing for %0d cycles", c, options.hang_cycles));
        if (first_error_core < 0) first_error_core = c;
        break;
      end
    end
  endtask

  // Every committed store drains, every line is snooped out, then RAM must equal the committed image
  task end_of_test();
    longint unsigned start;
    bit drained;
    for (int unsigned c = 0; c < cores; c++) begin
      if (l2.ports[c].finish_value == FinishPass) continue;
      mln_tb_report::error("program", $sformatf("hart %0d wrote the finisher with %h (fail code %0h)", c,
                                                l2.ports[c].finish_value, l2.ports[c].finish_value[31:16]));
      if (first_error_core < 0) first_error_core = c;
    end
    if (mln_tb_report::errors != 0) return;

    start = cycle;
    do begin
      drained = 1;
      for (int unsigned c = 0; c < cores; c++) drained &= bus[c].stores_drained() && scoreboard[c].complete();
      if (!drained) step();
    end while (!drained && mln_tb_report::errors == 0 && cycle - start < DrainWaitCycles);

    l2.flush();
    start = cycle;
    while (!l2.idle() && mln_tb_report::errors == 0 && cycle - start < FlushWaitCycles) step();
    if (!l2.idle())
      mln_tb_report::error("harness", $sformatf("final flush not acknowledged after %0d cycles", FlushWaitCycles));
    if (mln_tb_report::errors != 0) return;

    for (int unsigned c = 0; c < cores; c++) begin
      int unsigned errors_before = mln_tb_report::errors;
      bus[c].final_check(ram);
      blame(c, errors_before);
      if (mln_tb_report::errors != 0) return;
    end
    foreach (expect_address[i]) begin
      bit [63:0] value = ram.read_word(expect_address[i]);
      if (value != expect_value[i])
        mln_tb_report::error("memory", $sformatf("final word at %h is %0d (%h), expected %0d", expect_address[i],
                                                 value, value, expect_value[i]));
      else mln_tb_report::note("memory", $sformatf("final word at %h is %0d as expected", expect_address[i], value));
    end
  endtask

  task run();
    if (parse()) begin
      build_components();
      mln_tb_report::note("harness", $sformatf(
          "program %s, build %s, %0d of %0d cores, policy %s, latency %s, seed %0d, snoops %0d per 1000 cycles",
          options.name, build, cores, built_cores, options.policy, options.latency_name(), options.seed,
          options.snoop_rate));
      if (load_program()) begin
        reset_cores();
        run_program();
        if (mln_tb_report::errors == 0) end_of_test();
      end
    end
    verdict();
  endtask

  function void verdict();
    string result = (mln_tb_report::errors == 0) ? "PASS" : "FAIL";
    int unsigned drains = 0;
    int unsigned writebacks = 0;
    longint unsigned retired = 0;
    if (l2 != null) l2.report();
    for (int unsigned c = 0; c < cores; c++) begin
      if (bus[c] == null) continue;
      drains += bus[c].drains;
      writebacks += bus[c].writebacks;
      retired += scoreboard[c].records;
    end
    $display("mln_mc: %s %s build=%s cores=%0d policy=%s latency=%s seed=%0d %s", result, options.name, build, cores,
             options.policy, options.latency_name(), options.seed,
             $sformatf("cycles=%0d retired=%0d drains=%0d writebacks=%0d grants=%0d snoops=%0d errors=%0d", cycle,
                       retired, drains, writebacks, (l2 != null) ? l2.grants : 0,
                       (l2 != null) ? l2.snoops_acknowledged() : 0, mln_tb_report::errors));
    if (mln_tb_report::errors != 0) begin
      if (first_error_cycle == 0) first_error_cycle = cycle;
      $display("mln_mc: first error (core %0d, cycle %0d): %s", first_error_core, first_error_cycle,
               mln_tb_report::first_error);
      $fatal(1, "mln_mc: run failed");
    end
    $finish;
  endfunction
endclass
