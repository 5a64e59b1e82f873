// Speculation control unit test: random W-side traffic against the reference model

module mln_spec_tb;

  import mln_pkg::*;
  import mln_spec_tb_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned NumCycles = 40000;

  localparam cfg_t Cfg = Small ? CfgSmall : CfgLarge;
  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned StallLimit = 4000;

  logic clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  mln_spec_tb_if vif (.clk_i(clk));

  mln_spec #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (vif.rst_ni),
      .policy_i          (vif.policy),
      .spec_ctl_o        (vif.spec_ctl),
      .spec_allowed_o    (vif.spec_allowed),
      .ahead_stop_o      (vif.ahead_stop),
      .cpf_free_o        (vif.cpf_free),
      .dq_room_o         (vif.dq_room),
      .dq_half_o         (vif.dq_half),
      .dq_three_quarter_o(vif.dq_three_quarter),
      .take_arf_i        (vif.take_arf),
      .take_cpf_i        (vif.take_cpf),
      .start_i           (vif.start),
      .append_valid_i    (vif.append_valid),
      .append_new_i      (vif.append_new),
      .append_entry_i    (vif.append_entry),
      .append_tag_o      (vif.append_tag),
      .scout_i           (vif.scout),
      .ahead_retire_i    (vif.ahead_retire),
      .behind_retire_i   (vif.behind_retire),
      .record_valid_i    (vif.record_valid),
      .record_seq_i      (vif.record_seq),
      .inflight_na_i     (vif.inflight_na),
      .behind_div_pending_i(1'b0),
      .behind_div_tag_i  ('0),
      .replay_valid_o    (vif.replay_valid),
      .replay_entry_o    (vif.replay_entry),
      .replay_tag_o      (vif.replay_tag),
      .replay_take_i     (vif.replay_take),
      .mshr_pending_i    (vif.mshr_pending),
      .branch_fail_i     (vif.branch_fail),
      .branch_resolve_i  (vif.branch_resolve),
      .replay_remiss_i   (1'b0),
      .replay_fault_i    (vif.replay_fault),
      .replay_fault_seq_i(vif.replay_fault_seq),
      .squash_i          (vif.squash),
      .flush_i           (vif.flush),
      .lsu_fail_i        (vif.lsu_fail),
      .irq_pending_i     (vif.irq_pending),
      .wrf_na_i          ('0),
      .wrf_tag_i         ('0),
      .cpf_na_i          ('0),
      .cpf_tag_i         ('0),
      .restore_arf_o     (vif.restore_arf),
      .restore_cpf_o     (vif.restore_cpf),
      .commit_copy_o     (vif.commit_copy),
      .fail_external_o   (vif.fail_external),
      .fail_o            (vif.fail),
      .new_epoch_o       (vif.new_epoch),
      .fail_redirect_o   (vif.fail_redirect),
      .restart_seq_o     (vif.restart_seq),
      .commit_instret_o  (vif.commit_instret),
      .trace_event_o     (vif.trace_event),
      .hpm_o             (vif.hpm)
  );

  spec_model      model;
  spec_generator  generator;
  spec_driver     driver;
  spec_monitor    monitor;
  spec_scoreboard scoreboard;

  longint cycle;
  longint last_progress;
  int     progress_count;

  initial begin
    static longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(int'(seed)));
    $display("mln_spec_tb: %s build, seed %0d, %0d cycles", Small ? "small" : "large", seed, NumCycles);

    model = new(Cfg);
    generator = new(model, vif);
    driver = new(vif);
    monitor = new(vif);
    scoreboard = new(model, generator);
    if ($test$plusargs("verbose")) scoreboard.verbose = 1;
    void'($value$plusargs("miss_rate=%d", generator.miss_rate));
    void'($value$plusargs("defer_rate=%d", generator.defer_rate));
    void'($value$plusargs("fill_max=%d", generator.fill_max));
    void'($value$plusargs("mispredict_rate=%d", generator.mispredict_rate));
    void'($value$plusargs("external_fail_rate=%d", generator.external_fail_rate));
    $display("knobs: miss %0d%%, defer %0d%%, fills up to %0d cycles, mispredict %0d%%, outside fails %0d%%",
             generator.miss_rate, generator.defer_rate, generator.fill_max, generator.mispredict_rate,
             generator.external_fail_rate);
    if ($test$plusargs("no_squash_after_resolve")) begin
      generator.avoid_squash_after_resolve = 1;
      $display("left out: a squash between the resolution of a replayed mispredict and its W");
    end

    // Reset with every input quiet
    vif.rst_ni = 1'b0;
    vif.policy = PolicyExclusive;
    vif.mshr_pending = '0;
    vif.lsu_fail = '0;
    vif.irq_pending = 1'b0;
    vif.flush = 1'b0;
    vif.inflight_na = 1'b0;
    driver.clear_w();
    repeat (4) @(posedge clk);
    #1;
    vif.rst_ni = 1'b1;

    cycle = 0;
    last_progress = 0;
    progress_count = 0;
    while (cycle < longint'(NumCycles)) begin
      spec_sample status;
      spec_sample sample;
      spec_item item;

      @(posedge clk);
      #1;
      driver.clear_w();
      generator.drive_background();
      #1;
      status = monitor.sample(cycle);
      item = generator.next(status);
      driver.drive_w(item);
      #1;
      sample = monitor.sample(cycle);
      scoreboard.check(sample);

      // Watchdog: speculation must end by a commit or a fail
      if (sample.spec_ctl.commit || sample.spec_ctl.fail || !model.speculative()) begin
        last_progress = cycle;
      end
      if (sample.spec_ctl.commit || sample.spec_ctl.fail) progress_count++;
      if (cycle - last_progress > longint'(StallLimit)) begin
        $fatal(1, "no commit or fail for %0d cycles in mode %s", StallLimit, sample.spec_ctl.mode.name());
      end
      cycle++;
    end

    scoreboard.report();
    if (progress_count < 50) begin
      $display("ERROR only %0d commits and fails in the run", progress_count);
      scoreboard.errors++;
    end
    for (int cause = int'(FailMispredictAll); cause <= int'(FailScout); cause++) begin
      if (scoreboard.fails_by_cause[cause] == 0) begin
        $display("ERROR no fail with cause %s in the run", fail_cause_e'(cause));
        scoreboard.errors++;
      end
    end
    if (!Small && scoreboard.fails_by_cause[int'(FailMispredictYoung)] == 0) begin
      $display("ERROR no young-only mispredict fail in the run");
      scoreboard.errors++;
    end
    if (scoreboard.errors != 0) $fatal(1, "FAILED with %0d errors", scoreboard.errors);
    $display("PASSED");
    $finish;
  end

  // Wall-clock guard against a hung simulation
  initial begin
    #(longint'(NumCycles + 100) * ClockPeriod * 2);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
