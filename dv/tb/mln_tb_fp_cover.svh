// Cover counts of FP work under speculation, with the minimums a run requires

class mln_tb_fp_cover;
  // Records of F and D instructions: replays of the behind thread, records of the ahead thread in an open
  // epoch, and records of either thread dropped at a fail
  longint unsigned replayed;
  longint unsigned run_ahead;
  longint unsigned failed;

  // Minimums from +require_fp_replay, +require_fp_speculative and +require_fp_failed
  longint unsigned require_replayed;
  longint unsigned require_run_ahead;
  longint unsigned require_failed;
  bit required;

  // Speculative FP records of each open epoch, not yet committed or failed
  longint unsigned open_records[NumEpochs];

  function new();
    required = 0;
    if ($value$plusargs("require_fp_replay=%d", require_replayed)) required = 1;
    if ($value$plusargs("require_fp_speculative=%d", require_run_ahead)) required = 1;
    if ($value$plusargs("require_fp_failed=%d", require_failed)) required = 1;
    replayed = 0;
    run_ahead = 0;
    failed = 0;
    restart();
  endfunction

  // A reset in traffic drops the open epochs but keeps the totals
  function void restart();
    foreach (open_records[e]) open_records[e] = 0;
  endfunction

  // Loads, stores, multiply-adds and OP-FP, and the compressed FP loads and stores of RV64C
  static function bit is_fp(bit [31:0] insn);
    if (insn[1:0] != 2'b11) begin
      if (insn[31:16] != 0) return 0;
      return insn[14:13] == 2'b01 && (insn[1:0] == 2'b00 || insn[1:0] == 2'b10);
    end
    case (insn[6:0])
      7'b0000111, 7'b0100111: return insn[14:12] == 3'b010 || insn[14:12] == 3'b011;
      7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111, 7'b1010011: return 1;
      default: return 0;
    endcase
  endfunction

  // Records of one cycle first, then its event, as the scoreboard takes them
  function void observe(trace_t trace);
    for (int slot = 0; slot < 2; slot++) begin
      trace_retire_t record = trace.retire[slot];
      if (!record.valid || record.trap || !is_fp(record.insn)) continue;
      if (record.behind) replayed++;
      else if (record.speculative) run_ahead++;
      if (record.speculative) open_records[record.epoch]++;
    end
    if (trace.spec_event.commit && !trace.spec_event.fail) open_records[trace.spec_event.epoch] = 0;
    if (trace.spec_event.fail) begin
      foreach (open_records[e]) begin
        if (!trace.spec_event.fail_epochs[e]) continue;
        failed += open_records[e];
        open_records[e] = 0;
      end
    end
  endfunction

  local function void check(string what, longint unsigned count, longint unsigned minimum);
    if (count < minimum)
      mln_tb_report::error("fp cover", $sformatf("%0d %s FP records where the run requires at least %0d", count, what,
                                                 minimum));
  endfunction

  // Counts at the end of every run, which fails where a count is below its minimum
  function void report();
    mln_tb_report::note("fp cover", $sformatf("%0d replayed, %0d run ahead, %0d in failed epochs", replayed,
                                              run_ahead, failed));
    if (!required) return;
    check("replayed", replayed, require_replayed);
    check("run-ahead", run_ahead, require_run_ahead);
    check("failed-epoch", failed, require_failed);
  endfunction
endclass
