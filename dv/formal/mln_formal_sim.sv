// Random simulation of the formal harnesses, with their properties as concurrent assertions

module mln_formal_sim;

  parameter int unsigned NumCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Store-queue harness inputs
  logic       sq_write_req;
  logic       sq_write_known;
  logic       sq_retire_req;
  logic       sq_take_req;
  logic       sq_commit_req;
  logic       sq_fail_req;
  logic       sq_fail_young_req;
  logic       sq_flush_req;
  logic       sq_update_req;
  logic [1:0] sq_update_pick;
  logic       sq_drain_ready;

  // NA harness inputs
  logic [1:0]      na_write_req;
  logic [1:0][1:0] na_write_addr;
  logic [1:0]      na_write_defer;
  logic [1:0][1:0] na_write_data;
  logic            na_take_req;
  logic [1:0]      na_take_boundary;
  logic            na_replay_req;
  logic [1:0]      na_merge_data;
  logic            na_commit_req;
  logic            na_fail_req;
  logic            na_fail_young_req;
  logic [1:0][1:0] na_read_addr;

  // Speculation control with the register state
  logic            sn_simultaneous;
  logic [1:0]      sn_write_req;
  logic [1:0][1:0] sn_write_addr;
  logic [1:0]      sn_write_defer;
  logic [1:0]      sn_write_branch;
  logic [1:0][1:0] sn_write_data;
  logic            sn_take_req;
  logic            sn_take_after_first;
  logic            sn_replay_req;
  logic [1:0]      sn_retire_req;
  logic [1:0][1:0] sn_merge_data;
  logic            sn_mispredict_req;
  logic            sn_lsu_fail_req;
  logic            sn_lsu_fail_oldest;
  logic [1:0][1:0] sn_read_addr;

  mln_formal_spec_na u_spec_na (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .simultaneous_i    (sn_simultaneous),
      .write_req_i       (sn_write_req),
      .write_addr_i      (sn_write_addr),
      .write_defer_i     (sn_write_defer),
      .write_branch_i    (sn_write_branch),
      .write_data_i      (sn_write_data),
      .take_req_i        (sn_take_req),
      .take_after_first_i(sn_take_after_first),
      .replay_req_i      (sn_replay_req),
      .retire_req_i      (sn_retire_req),
      .merge_data_i      (sn_merge_data),
      .mispredict_req_i  (sn_mispredict_req),
      .lsu_fail_req_i    (sn_lsu_fail_req),
      .lsu_fail_oldest_i (sn_lsu_fail_oldest),
      .read_addr_i       (sn_read_addr)
  );

  mln_formal_sq u_sq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .write_req_i     (sq_write_req),
      .write_known_i   (sq_write_known),
      .retire_req_i    (sq_retire_req),
      .take_req_i      (sq_take_req),
      .commit_req_i    (sq_commit_req),
      .fail_req_i      (sq_fail_req),
      .fail_young_req_i(sq_fail_young_req),
      .flush_req_i     (sq_flush_req),
      .update_req_i    (sq_update_req),
      .update_pick_i   (sq_update_pick),
      .drain_ready_i   (sq_drain_ready)
  );

  mln_formal_na u_na (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .write_req_i     (na_write_req),
      .write_addr_i    (na_write_addr),
      .write_defer_i   (na_write_defer),
      .write_data_i    (na_write_data),
      .take_req_i      (na_take_req),
      .take_boundary_i (na_take_boundary),
      .replay_req_i    (na_replay_req),
      .merge_data_i    (na_merge_data),
      .commit_req_i    (na_commit_req),
      .fail_req_i      (na_fail_req),
      .fail_young_req_i(na_fail_young_req),
      .read_addr_i     (na_read_addr)
  );

  // Events the random run must reach
  int unsigned sq_young_releases = 0;
  int unsigned sq_drains = 0;
  int unsigned sq_full_cycles = 0;
  int unsigned na_young_merges = 0;
  int unsigned na_take_writes = 0;
  int unsigned na_syncs = 0;
  int unsigned spec_syncs = 0;
  int unsigned spec_commit_copies = 0;
  int unsigned spec_young_fails = 0;
  int unsigned sq_speculative_drains = 0;
  int unsigned na_replayed_epochs = 0;
  int unsigned spec_recoveries = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_sq.fail && !(&u_sq.fail_epochs) && u_sq.survivor_count < u_sq.count_q) sq_young_releases++;
      if (u_sq.pop) sq_drains++;
      if (u_sq.full) sq_full_cycles++;
      if (u_na.fail_young && u_na.merge) na_young_merges++;
      if ((u_na.take_arf || u_na.take_cpf) && u_na.write_valid[0] && u_na.take_include[0]) na_take_writes++;
      if (u_na.commit && !u_na.two_open) na_syncs++;
      if (u_spec_na.spec_ctl.commit && !u_spec_na.commit_copy) spec_syncs++;
      if (u_spec_na.commit_copy) spec_commit_copies++;
      if (u_spec_na.restore_cpf) spec_young_fails++;
      if (u_sq.tracked_drain) sq_speculative_drains++;
      if (u_na.phase_q == u_na.PhaseReplayed && (u_na.commit || u_na.fail)) na_replayed_epochs++;
      if (u_spec_na.recovery_retire) spec_recoveries++;
    end
  end

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  initial begin
    static int unsigned seed = 1;
    static int unsigned reset_count = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    for (int unsigned cycle = 0; cycle < NumCycles; cycle++) begin
      @(negedge clk);

      // Reset at the start and now and then in mid-traffic
      if (cycle < 3 || $urandom_range(4999) == 0) begin
        rst_n = 1'b0;
        reset_count++;
      end else begin
        rst_n = 1'b1;
      end

      sq_write_req = chance(50);
      sq_write_known = chance(70);
      sq_retire_req = chance(50);
      sq_take_req = chance(10);
      sq_commit_req = chance(20);
      sq_fail_req = chance(3);
      sq_fail_young_req = chance(50);
      sq_flush_req = chance(3);
      sq_update_req = chance(40);
      sq_update_pick = 2'($urandom);
      sq_drain_ready = chance(60);

      na_write_req = 2'($urandom);
      na_write_addr = 4'($urandom);
      na_write_defer = {chance(40), chance(40)};
      na_write_data = 4'($urandom);
      na_take_req = chance(10);
      na_take_boundary = 2'($urandom);
      na_replay_req = chance(60);
      na_merge_data = 2'($urandom);
      na_commit_req = chance(30);
      na_fail_req = chance(3);
      na_fail_young_req = chance(50);
      na_read_addr = 4'($urandom);

      sn_simultaneous = chance(50);
      sn_write_req = 2'($urandom);
      sn_write_addr = 4'($urandom);
      sn_write_defer = {chance(40), chance(40)};
      sn_write_branch = {chance(20), chance(30)};
      sn_write_data = 4'($urandom);
      sn_take_req = chance(10);
      sn_take_after_first = chance(70);
      sn_replay_req = chance(70);
      sn_retire_req = {chance(60), chance(70)};
      sn_merge_data = 4'($urandom);
      sn_mispredict_req = chance(30);
      sn_lsu_fail_req = chance(1);
      sn_lsu_fail_oldest = chance(50);
      sn_read_addr = 4'($urandom);
    end
    $display("mln_formal_sim: %0d cycles, %0d reset cycles, seed %0d", NumCycles, reset_count, seed);
    $display("store queue: %0d drains, %0d young-end releases by a younger-epoch fail, %0d cycles full",
             sq_drains, sq_young_releases, sq_full_cycles);
    $display("store queue: %0d drains of a store marked in an epoch", sq_speculative_drains);
    $display("NA: %0d thread syncs, %0d takes with an older write, %0d young fails with a merge",
             na_syncs, na_take_writes, na_young_merges);
    $display("NA: %0d epochs ended after a merge", na_replayed_epochs);
    $display("speculation control: %0d thread syncs, %0d commits with a CPF copy, %0d younger-epoch fails",
             spec_syncs, spec_commit_copies, spec_young_fails);
    $display("speculation control: %0d recoveries after a fail of every epoch", spec_recoveries);
    if (sq_drains == 0 || sq_young_releases == 0 || sq_full_cycles == 0 || na_syncs == 0 ||
        na_take_writes == 0 || na_young_merges == 0 || spec_syncs == 0 || spec_commit_copies == 0 ||
        spec_young_fails == 0 || sq_speculative_drains == 0 || na_replayed_epochs == 0 ||
        spec_recoveries == 0) begin
      $fatal(1, "a required event was not reached");
    end
    $finish;
  end

endmodule
