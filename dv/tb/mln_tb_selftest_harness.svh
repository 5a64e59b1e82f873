// Harness of the self-test: the traffic generator takes the place of the core and its program

class mln_tb_selftest_harness extends mln_tb_harness;
  mln_tb_axi_traffic traffic;

  function new(virtual mln_tb_core_if vif);
    super.new(vif, "none");
  endfunction

  virtual function void build();
    super.build();
    scoreboard = null;
    store_shadow = null;
    traffic = new(options, bus);
  endfunction

  virtual function bit load_program();
    image.clear();
    traffic.make_image(image);
    return 1;
  endfunction

  virtual function void reset_extra();
    traffic.reset(image, cycle);
  endfunction

  virtual function void release_extra();
    traffic.reset_released(cycle);
  endfunction

  virtual function void observe_extra(mln_tb_sample_t sample);
    traffic.observe(sample);
  endfunction

  virtual function void prepare_extra();
    traffic.prepare(cycle);
  endfunction

  virtual function void drive_extra();
    traffic.drive(vif, in_reset);
  endfunction

  virtual task run();
    options.parse();
    options.name = "selftest";
    build();
    print_header();
    void'(load_program());
    vif.rst_ni = 1'b1;
    vif.debug_req = 1'b0;
    assert_reset();
    release_reset();
    if (options.reset_at != 0) begin
      while (cycle - run_start_cycle < options.reset_at && mln_tb_report::errors == 0) step();
      mln_tb_report::note("harness", $sformatf("reset asserted with %0d reads and %0d writes outstanding",
                                               memory.reads.size(), memory.writes.size()));
      assert_reset();
      release_reset();
    end
    while (!traffic.done && mln_tb_report::errors == 0) begin
      step();
      if (cycle - run_start_cycle > 64'(options.traffic_cycles) + 100_000)
        mln_tb_report::error("watchdog", "self-test traffic did not finish");
    end
    if (mln_tb_report::errors == 0) flush_and_compare();
    if (mln_tb_report::errors == 0) traffic.final_check(ram);
    mln_tb_report::note("selftest", $sformatf("%0d reads, %0d writes, %0d error responses, %0d L2 hits, %0d L2 misses",
                                              memory.read_count, memory.write_count, memory.error_count,
                                              memory.l2_hits, memory.l2_misses));
    verdict();
  endtask
endclass
