// Classes of the mln_fpu unit testbench

package mln_fpu_tb_pkg;

  import mln_pkg::*;

  localparam int unsigned NumOps = int'(FpuClass) + 1;
  localparam int unsigned NumTags = 1 << $bits(fpu_tag_t);
  localparam int unsigned DivTimeout = 4000;
  localparam int unsigned DivLatencySingle = 29;
  localparam int unsigned DivLatencyDouble = 58;
  localparam int unsigned MaxReports = 30;
  localparam int unsigned MaxErrors = 200;
  localparam int unsigned ProfilesPerPhase = 3;

  function automatic bit is_iterative(fpu_op_e op);
    return op inside {FpuDiv, FpuSqrt};
  endfunction

  // Flags (fflags bit numbers) that each operation must be seen to raise
  function automatic bit can_raise(fpu_op_e op, int flag);
    case (op)
      FpuMadd, FpuMsub, FpuNmsub, FpuNmadd, FpuMul, FpuCvtFF: return flag != 3;
      FpuAdd, FpuSub: return flag inside {0, 2, 4};
      FpuDiv: return 1'b1;
      FpuSqrt, FpuCvtFI: return flag inside {0, 4};
      FpuCvtIF: return flag == 0;
      FpuMin, FpuMax, FpuEq, FpuLt, FpuLe: return flag == 4;
      default: return 1'b0;
    endcase
  endfunction

  function automatic string rm_name(logic [2:0] rm);
    case (rm)
      3'd0: return "rne";
      3'd1: return "rtz";
      3'd2: return "rdn";
      3'd3: return "rup";
      3'd4: return "rmm";
      default: return $sformatf("rm%0d", rm);
    endcase
  endfunction

  function automatic string flags_name(fp_flags_t flags);
    string text = "";
    if (flags.invalid) text = {text, "NV "};
    if (flags.divide_by_zero) text = {text, "DZ "};
    if (flags.overflow) text = {text, "OF "};
    if (flags.underflow) text = {text, "UF "};
    if (flags.inexact) text = {text, "NX "};
    return (text == "") ? "none" : text.substr(0, text.len() - 2);
  endfunction

  // ---------------------------------------------------------------------------
  // One reference vector
  // ---------------------------------------------------------------------------

  class fpu_vector;
    int unsigned index;
    fpu_req_t    req;
    xlen_t       expected_result;
    fp_flags_t   expected_flags;
    bit          random;
    int unsigned drops;
    bit          reported;
    bit          crossed_flush;

    function string describe();
      string integer_type = "";
      if (req.op inside {FpuCvtFI, FpuCvtIF}) begin
        integer_type = req.int_word ? " word" : " long";
        if (req.int_unsigned) integer_type = {integer_type, " unsigned"};
      end
      return {
        req.op.name(),
        req.fp_double ? " d" : " s",
        " rm=",
        rm_name(req.rm),
        integer_type,
        $sformatf(" a=%016h b=%016h c=%016h", req.operand_a, req.operand_b, req.operand_c)
      };
    endfunction
  endclass

  // Requests without their tag, as keys of the reference table
  function automatic string request_key(fpu_req_t req);
    return $sformatf(
        "%0d %0d %0d %0d %0d %h %h %h",
        req.op,
        req.fp_double,
        req.int_word,
        req.int_unsigned,
        req.rm,
        req.operand_a,
        req.operand_b,
        req.operand_c
    );
  endfunction

  // Expected results by request, for the stand-in FPU of the self-test
  class fpu_reference_table;
    static fpu_vector entries[string];

    static function void add(fpu_vector vector);
      entries[request_key(vector.req)] = vector;
    endfunction

    static function bit lookup(fpu_req_t req, output fpu_rsp_t rsp);
      string key = request_key(req);
      rsp = '0;
      rsp.tag = req.tag;
      if (!entries.exists(key)) return 1'b0;
      rsp.result = entries[key].expected_result;
      rsp.flags  = entries[key].expected_flags;
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Vector pool: the file, shuffled, and the vectors dropped by kills,
  // flushes and resets, which are offered again
  // ---------------------------------------------------------------------------

  class fpu_vector_pool;
    fpu_vector pipe[$];
    fpu_vector iterative[$];
    fpu_vector retry_pipe[$];
    fpu_vector retry_iterative[$];
    int unsigned total;
    int unsigned limit;

    function new(int unsigned limit);
      this.limit = limit;
    endfunction

    function bit parse_op(string name, output fpu_op_e op);
      op = op.first();
      forever begin
        if (op.name() == name) return 1'b1;
        if (op == op.last()) return 1'b0;
        op = op.next();
      end
    endfunction

    function bit load(string path);
      int file = $fopen(path, "r");
      string op_name;
      string kind;
      int unsigned fields[5];
      xlen_t operands[3];
      xlen_t result;
      int unsigned flags;
      int count;
      if (file == 0) begin
        $display("mln_fpu_tb: error: cannot open vector file %s", path);
        return 1'b0;
      end
      forever begin
        fpu_vector vector;
        fpu_op_e   op;
        count = $fscanf(
            file,
            "%s %d %d %d %d %h %h %h %h %h %s\n",
            op_name,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            operands[0],
            operands[1],
            operands[2],
            result,
            flags,
            kind
        );
        if (count <= 0) break;
        if (count != 11 || !parse_op(op_name, op) || fields[3] > 4) begin
          $display("mln_fpu_tb: error: line %0d of %s cannot be parsed", total + 1, path);
          $fclose(file);
          return 1'b0;
        end
        vector = new();
        vector.index = total;
        vector.req = '0;
        vector.req.op = op;
        vector.req.fp_double = fields[0][0];
        vector.req.int_word = fields[1][0];
        vector.req.int_unsigned = fields[2][0];
        vector.req.rm = fields[3][2:0];
        vector.req.operand_a = operands[0];
        vector.req.operand_b = operands[1];
        vector.req.operand_c = operands[2];
        vector.expected_result = result;
        vector.expected_flags = fp_flags_t'(flags[4:0]);
        vector.random = (kind == "random");
`ifdef MLN_FPU_TB_MOCK
        fpu_reference_table::add(vector);
`endif
        if (is_iterative(op)) iterative.push_back(vector);
        else pipe.push_back(vector);
        total++;
      end
      $fclose(file);
      pipe.shuffle();
      iterative.shuffle();

      // A shorter run takes a random part of every group
      if (limit != 0 && limit < total) begin
        int unsigned keep_iterative = iterative.size() * limit / total;
        pipe = pipe[0:limit-keep_iterative-1];
        iterative = iterative[0:keep_iterative-1];
        total = limit;
      end
      return total != 0;
    endfunction

    // Dropped vectors wait in their own queues and are mixed back in at
    // random, so that a retry meets new neighbours without an insert into a
    // queue of millions
    function fpu_vector next(bit want_iterative);
      bit retry_first = $urandom_range(3) == 0;
      if (want_iterative) begin
        if (retry_iterative.size() != 0 && (retry_first || iterative.size() == 0)) begin
          return retry_iterative.pop_front();
        end
        return (iterative.size() != 0) ? iterative.pop_front() : null;
      end
      if (retry_pipe.size() != 0 && (retry_first || pipe.size() == 0))
        return retry_pipe.pop_front();
      return (pipe.size() != 0) ? pipe.pop_front() : null;
    endfunction

    function void give_back(fpu_vector vector);
      vector.drops++;
      if (is_iterative(vector.req.op)) retry_iterative.push_back(vector);
      else retry_pipe.push_back(vector);
    endfunction

    function bit empty();
      return pipe.size() == 0 && iterative.size() == 0 && retry_pipe.size() == 0 && retry_iterative.size() == 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Traffic knobs, drawn once per phase
  // ---------------------------------------------------------------------------

  typedef enum int {
    PhaseStream,
    PhaseMixed,
    PhaseHold,
    PhaseKill,
    PhaseFlush,
    PhaseBackpressure
  } phase_e;

  class fpu_traffic;
    phase_e           phase;
    rand int unsigned valid_percent;
    rand int unsigned hold_percent;
    rand int unsigned kill_percent;
    rand int unsigned flush_per_mille;
    rand int unsigned div_flush_per_mille;
    rand int unsigned joint_flush_percent;
    rand int unsigned div_valid_percent;
    rand int unsigned rsp_ready_percent;

    constraint c_ranges {
      valid_percent inside {[20 : 100]};
      hold_percent inside {[0 : 60]};
      kill_percent inside {[0 : 40]};
      flush_per_mille inside {[0 : 30]};
      div_flush_per_mille inside {[0 : 30]};
      joint_flush_percent inside {[0 : 100]};
      div_valid_percent inside {[10 : 100]};
      rsp_ready_percent inside {[5 : 100]};
    }

    constraint c_phase {
      phase == PhaseStream ->
      valid_percent == 100 && hold_percent == 0 && kill_percent == 0 &&
          flush_per_mille == 0 && div_flush_per_mille == 0 && rsp_ready_percent == 100;
      phase == PhaseMixed ->
      hold_percent <= 20 && kill_percent <= 10 && flush_per_mille <= 5 && div_flush_per_mille <= 5;
      phase == PhaseHold -> hold_percent >= 30 && flush_per_mille == 0 && div_flush_per_mille == 0;
      phase == PhaseKill ->
      kill_percent >= 20 && hold_percent <= 10 && flush_per_mille == 0 && div_flush_per_mille == 0;
      phase == PhaseFlush -> flush_per_mille >= 10 || div_flush_per_mille >= 10;
      phase == PhaseBackpressure ->
      rsp_ready_percent <= 30 && flush_per_mille <= 2 && div_flush_per_mille <= 2;
    }

    // Once the pool is empty the outstanding work drains without stalls
    function void quiet();
      phase = PhaseStream;
      valid_percent = 100;
      hold_percent = 0;
      kill_percent = 0;
      flush_per_mille = 0;
      div_flush_per_mille = 0;
      joint_flush_percent = 0;
      div_valid_percent = 100;
      rsp_ready_percent = 100;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Monitor: samples every pin late in each cycle
  // ---------------------------------------------------------------------------

  class fpu_cycle;
    longint unsigned cycle;
    bit              rst_n;
    bit              hold;
    bit              flush;
    bit              div_flush;
    bit              kill_e1;
    bit              kill_e2;
    bit              pipe_valid;
    fpu_req_t        pipe_req;
    bit              pipe_rsp_valid;
    fpu_rsp_t        pipe_rsp;
    bit              div_valid;
    bit              div_ready;
    fpu_req_t        div_req;
    bit              div_rsp_valid;
    bit              div_rsp_ready;
    fpu_rsp_t        div_rsp;
    bit              unknown;
  endclass

  class fpu_monitor;
    virtual mln_fpu_tb_if vif;
    longint unsigned cycle;
    longint unsigned trace_from = 1;
    longint unsigned trace_to = 0;

    function new(virtual mln_fpu_tb_if vif);
      this.vif = vif;
    endfunction

    function void trace(fpu_cycle c);
      $display(
          "mln_fpu_tb: trace %0d rst=%b hold=%b flush=%b/%b kill=%b/%b pipe %b %s tag %0d -> %b tag %0d %016h | div %b/%b %s tag %0d -> %b/%b tag %0d %016h",
          c.cycle, c.rst_n, c.hold, c.flush, c.div_flush, c.kill_e1, c.kill_e2, c.pipe_valid, c.pipe_req.op.name(),
          c.pipe_req.tag, c.pipe_rsp_valid, c.pipe_rsp.tag, c.pipe_rsp.result, c.div_valid,
          c.div_ready, c.div_req.op.name(), c.div_req.tag, c.div_rsp_valid, c.div_rsp_ready,
          c.div_rsp.tag, c.div_rsp.result);
    endfunction

    function fpu_cycle sample ();
      fpu_cycle sampled = new();
      sampled.cycle = cycle++;
      sampled.rst_n = vif.rst_n;
      sampled.hold = vif.hold;
      sampled.flush = vif.flush;
      sampled.div_flush = vif.div_flush;
      sampled.kill_e1 = vif.kill_e1;
      sampled.kill_e2 = vif.kill_e2;
      sampled.pipe_valid = vif.pipe_valid;
      sampled.pipe_req = vif.pipe_req;
      sampled.pipe_rsp_valid = vif.pipe_rsp_valid;
      sampled.pipe_rsp = vif.pipe_rsp;
      sampled.div_valid = vif.div_valid;
      sampled.div_ready = vif.div_ready;
      sampled.div_req = vif.div_req;
      sampled.div_rsp_valid = vif.div_rsp_valid;
      sampled.div_rsp_ready = vif.div_rsp_ready;
      sampled.div_rsp = vif.div_rsp;
      sampled.unknown = $isunknown({vif.pipe_rsp_valid, vif.div_ready, vif.div_rsp_valid}) ||
          (vif.pipe_rsp_valid === 1'b1 && $isunknown(vif.pipe_rsp)) ||
          (vif.div_rsp_valid === 1'b1 && $isunknown(vif.div_rsp));
      if (sampled.cycle >= trace_from && sampled.cycle <= trace_to) trace(sampled);
      return sampled;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard: a model of the stage occupancy built from the sampled inputs,
  // and the expected result of every vector
  // ---------------------------------------------------------------------------

  class fpu_scoreboard;
    fpu_vector_pool pool;
    int             report_file;

    fpu_vector      stage                [FpuLatency + 1];
    fpu_vector      outstanding[int];
    bit             rsp_stalled;
    fpu_rsp_t       stalled_rsp;
    int unsigned    cycles_since_div_rsp;
    bit             stuck;
    int unsigned    div_age;
    int unsigned    div_latency;

    int unsigned    errors;
    int unsigned    mismatches;
    int unsigned    checked              [        NumOps] [2] [2];
    int unsigned    failed               [        NumOps] [2] [2];
    int unsigned    rm_checked           [             5];
    int unsigned    op_rm_checked        [        NumOps] [2] [5];
    int unsigned    flag_seen            [        NumOps] [5];
    int unsigned    delivered;

    // Stimulus that reached the design, for the end-of-run report
    int unsigned    killed;
    int unsigned    killed_e2;
    int unsigned    killed_held;
    int unsigned    flushed_pipe;
    int unsigned    flushed_div;
    int unsigned    reset_dropped;
    int unsigned    held_results;
    int unsigned    stalled_rsps;
    int unsigned    accepted_pipe;
    int unsigned    accepted_div;
    int unsigned    first_after_reset;
    int unsigned    div_after_reset;
    bit             div_waiting_after_reset;
    int unsigned    pipe_only_flushes;
    int unsigned    div_only_flushes;
    int unsigned    joint_flushes;
    int unsigned    pipe_across_div_flush;
    int unsigned    div_across_pipe_flush;

    function new(fpu_vector_pool pool, int report_file);
      this.pool = pool;
      this.report_file = report_file;
    endfunction

    function void error(fpu_cycle sampled, string text);
      errors++;
      if (errors <= MaxReports) $display("mln_fpu_tb: error: cycle %0d: %s", sampled.cycle, text);
      if (report_file != 0) $fdisplay(report_file, "cycle %0d: %s", sampled.cycle, text);
    endfunction

    function bit busy();
      foreach (stage[s]) if (stage[s] != null) return 1'b1;
      return outstanding.size() != 0;
    endfunction

    function void compare(fpu_cycle sampled, fpu_vector vector, fpu_rsp_t rsp, string port);
      if (rsp.tag != vector.req.tag) begin
        error(sampled, $sformatf(
              "%s: tag %0d where %0d was expected for %s",
              port,
              rsp.tag,
              vector.req.tag,
              vector.describe()
              ));
        vector.reported = 1'b1;
      end else if (rsp.result !== vector.expected_result || rsp.flags !== vector.expected_flags) begin
        if (!vector.reported) begin
          mismatches++;
          error(sampled, $sformatf(
                "%s: mismatch %s expected=%016h flags=%s actual=%016h flags=%s",
                port,
                vector.describe(),
                vector.expected_result,
                flags_name(
                    vector.expected_flags
                ),
                rsp.result,
                flags_name(
                    rsp.flags
                )
                ));
        end
        vector.reported = 1'b1;
      end
    endfunction

    function void deliver(fpu_vector vector);
      int op = int'(vector.req.op);
      checked[op][vector.req.fp_double][vector.random]++;
      rm_checked[vector.req.rm]++;
      op_rm_checked[op][vector.req.fp_double][vector.req.rm]++;
      for (int flag = 0; flag < 5; flag++) begin
        if (vector.expected_flags[flag]) flag_seen[op][flag]++;
      end
      if (vector.reported) failed[op][vector.req.fp_double][vector.random]++;
      if (vector.crossed_flush && !vector.reported) begin
        if (is_iterative(vector.req.op)) div_across_pipe_flush++;
        else pipe_across_div_flush++;
      end
      vector.crossed_flush = 1'b0;
      delivered++;
    endfunction

    function void drop(fpu_vector vector);
      vector.reported = 1'b0;
      vector.crossed_flush = 1'b0;
      pool.give_back(vector);
    endfunction

    function void drop_all();
      foreach (stage[s]) begin
        if (stage[s] != null) begin
          drop(stage[s]);
          reset_dropped++;
        end
        stage[s] = null;
      end
      foreach (outstanding[tag]) begin
        drop(outstanding[tag]);
        reset_dropped++;
      end
      outstanding.delete();
    endfunction

    // pipe_vector and div_vector are what the driver put on the request pins
    function void check(fpu_cycle sampled, fpu_vector pipe_vector, fpu_vector div_vector,
                        bit after_reset);
      if (sampled.unknown) error(sampled, "unknown value on a valid, a ready or a valid result");

      // Reset: nothing valid, nothing accepted, every operation lost
      if (!sampled.rst_n) begin
        if (sampled.pipe_rsp_valid !== 1'b0 || sampled.div_ready !== 1'b0 || sampled.div_rsp_valid !== 1'b0) begin
          error(sampled, $sformatf(
                "valid or ready output high in reset (pipe_valid_o %b, div_ready_o %b, div_rsp_valid_o %b)",
                sampled.pipe_rsp_valid,
                sampled.div_ready,
                sampled.div_rsp_valid
                ));
        end
        drop_all();
        rsp_stalled = 1'b0;
        cycles_since_div_rsp = 0;
        div_waiting_after_reset = 1'b0;
        return;
      end

      // Each flush belongs to its own unit. Work of the other unit that is in
      // flight now must come out unchanged, which deliver() counts.
      if (sampled.flush && sampled.div_flush) begin
        joint_flushes++;
      end else if (sampled.flush) begin
        pipe_only_flushes++;
        foreach (outstanding[tag]) outstanding[tag].crossed_flush = 1'b1;
      end else if (sampled.div_flush) begin
        div_only_flushes++;
        foreach (stage[s]) if (stage[s] != null) stage[s].crossed_flush = 1'b1;
      end

      // Requests on the pins are the driver's vectors
      if (sampled.pipe_valid && (pipe_vector == null || sampled.pipe_req != pipe_vector.req)) begin
        error(sampled, "pipe request differs from the driven vector");
      end
      if (sampled.div_valid && (div_vector == null || sampled.div_req != div_vector.req)) begin
        error(sampled, "divide request differs from the driven vector");
      end

      check_pipe(sampled, pipe_vector, after_reset);
      check_div(sampled, div_vector, after_reset);
    endfunction

    function void check_pipe(fpu_cycle sampled, fpu_vector pipe_vector, bit after_reset);
      fpu_vector last = stage[FpuLatency];

      // The result shown must be the one at the end of the model pipe. The
      // flush hides it in its own cycle, because the operation in W then is
      // younger than the flush point.
      if (sampled.pipe_rsp_valid && sampled.flush) begin
        error(sampled, $sformatf("pipe result in a flush cycle (tag %0d)", sampled.pipe_rsp.tag));
      end else if (sampled.pipe_rsp_valid) begin
        if (last == null) begin
          error(sampled, $sformatf(
                "pipe result with no operation (tag %0d, result %016h)",
                sampled.pipe_rsp.tag,
                sampled.pipe_rsp.result
                ));
        end else begin
          compare(sampled, last, sampled.pipe_rsp, "pipe");
        end
      end else if (last != null && !sampled.flush) begin
        error(sampled, $sformatf("pipe result missing for %s", last.describe()));
        last.reported = 1'b1;
      end
      if (last != null && sampled.hold) held_results++;

      if (sampled.flush) begin
        foreach (stage[s]) begin
          if (stage[s] != null) begin
            drop(stage[s]);
            flushed_pipe++;
          end
          stage[s] = null;
        end
        return;
      end

      // A kill clears its stage whether or not the pipe moves
      if (sampled.kill_e1 && stage[1] != null) begin
        drop(stage[1]);
        killed++;
        if (sampled.hold) killed_held++;
        stage[1] = null;
      end
      if (sampled.kill_e2 && stage[2] != null) begin
        drop(stage[2]);
        killed++;
        killed_e2++;
        if (sampled.hold) killed_held++;
        stage[2] = null;
      end
      if (sampled.hold) return;

      if (last != null) deliver(last);
      for (int s = FpuLatency; s > 1; s--) stage[s] = stage[s-1];
      stage[1] = null;
      if (sampled.pipe_valid) begin
        stage[1] = pipe_vector;
        accepted_pipe++;
        if (after_reset) first_after_reset++;
      end
    endfunction

    function void check_div(fpu_cycle sampled, fpu_vector div_vector, bit after_reset);
      // One operation at a time, ready whenever the divider is idle, except
      // in the first cycle after reset
      if (after_reset && sampled.div_ready) begin
        error(sampled, "divider ready in the first cycle after reset");
      end else if (outstanding.size() != 0 && sampled.div_ready) begin
        error(sampled, "divider ready with an operation outstanding");
      end else if (outstanding.size() == 0 && !sampled.div_ready && !after_reset) begin
        error(sampled, "divider not ready while idle");
      end

      // The response rises a fixed number of cycles after acceptance
      if (outstanding.size() != 0) begin
        div_age++;
        if (sampled.div_rsp_valid && !rsp_stalled && div_age != div_latency) begin
          error(sampled, $sformatf(
                "divide response after %0d cycles where %0d were expected", div_age, div_latency));
        end
        if (!sampled.div_rsp_valid && !sampled.div_flush && div_age == div_latency) begin
          error(sampled, $sformatf("no divide response after %0d cycles", div_latency));
        end
      end

      // A response waiting for ready keeps its value until it is taken or
      // flushed, and the flush hides it in its own cycle
      if (sampled.div_flush && sampled.div_rsp_valid) begin
        error(sampled, "divide response in a divider flush cycle");
      end else if (rsp_stalled && !sampled.div_flush &&
                   (!sampled.div_rsp_valid || sampled.div_rsp != stalled_rsp)) begin
        error(sampled, "divide response dropped or changed before it was taken");
      end

      if (sampled.div_rsp_valid && sampled.div_rsp_ready) begin
        int tag = int'(sampled.div_rsp.tag);
        cycles_since_div_rsp = 0;
        if (!outstanding.exists(tag)) begin
          error(sampled, $sformatf(
                "divide response with no operation (tag %0d, result %016h)",
                tag,
                sampled.div_rsp.result
                ));
        end else begin
          compare(sampled, outstanding[tag], sampled.div_rsp, "div");
          deliver(outstanding[tag]);
          outstanding.delete(tag);
        end
      end else if (outstanding.size() != 0) begin
        cycles_since_div_rsp++;
        if (cycles_since_div_rsp == DivTimeout) begin
          error(sampled, $sformatf(
                "no divide response for %0d cycles with %0d outstanding",
                DivTimeout,
                outstanding.size()
                ));
          stuck = 1'b1;
        end
      end
      if (sampled.div_rsp_valid && !sampled.div_rsp_ready) stalled_rsps++;

      // A divide offered in the first cycle after reset is taken in the next
      if (div_waiting_after_reset && sampled.div_valid && sampled.div_ready && !sampled.div_flush) begin
        div_after_reset++;
      end
      div_waiting_after_reset = after_reset && sampled.div_valid;

      if (sampled.div_flush) begin
        foreach (outstanding[tag]) begin
          drop(outstanding[tag]);
          flushed_div++;
        end
        outstanding.delete();
        rsp_stalled = 1'b0;
        return;
      end

      if (sampled.div_valid && sampled.div_ready) begin
        if (outstanding.exists(int'(div_vector.req.tag))) begin
          error(sampled, $sformatf("driver reused divide tag %0d", div_vector.req.tag));
        end
        outstanding[int'(div_vector.req.tag)] = div_vector;
        div_age = 0;
        div_latency = div_vector.req.fp_double ? DivLatencyDouble : DivLatencySingle;
        accepted_div++;
      end
      rsp_stalled = sampled.div_rsp_valid && !sampled.div_rsp_ready;
      stalled_rsp = sampled.div_rsp;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Driver: valid, hold, kill and flush patterns and divide backpressure
  // ---------------------------------------------------------------------------

  class fpu_driver;
    virtual mln_fpu_tb_if vif;
    fpu_vector_pool       pool;
    fpu_scoreboard        scoreboard;
    fpu_traffic           traffic;

    fpu_vector            pipe_vector;
    fpu_vector            div_vector;
    bit                   pipe_offered;
    bit                   div_offered;
    fpu_tag_t             pipe_tag;
    bit                   offer_after_reset;
    bit                   div_wait_after_reset;

    function new(virtual mln_fpu_tb_if vif, fpu_vector_pool pool, fpu_scoreboard scoreboard,
                 fpu_traffic traffic);
      this.vif = vif;
      this.pool = pool;
      this.scoreboard = scoreboard;
      this.traffic = traffic;
    endfunction

    function bit chance(int unsigned percent);
      return $urandom_range(99) < percent;
    endfunction

    function fpu_req_t noise();
      fpu_req_t req;
      req.op = fpu_op_e'($urandom_range(NumOps - 1));
      req.fp_double = 1'($urandom);
      req.int_word = 1'($urandom);
      req.int_unsigned = 1'($urandom);
      req.rm = 3'($urandom);
      req.operand_a = {$urandom, $urandom};
      req.operand_b = {$urandom, $urandom};
      req.operand_c = {$urandom, $urandom};
      req.tag = fpu_tag_t'($urandom);
      return req;
    endfunction

    function bit free_div_tag(output fpu_tag_t tag);
      int unsigned start = $urandom_range(NumTags - 1);
      for (int unsigned i = 0; i < NumTags; i++) begin
        tag = fpu_tag_t'(start + i);
        if (!scoreboard.outstanding.exists(int'(tag))) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit idle();
      return pipe_vector == null && div_vector == null;
    endfunction

    // After the monitor has sampled the cycle: which offers were taken
    function void observe(fpu_cycle sampled);
      if (pipe_offered && sampled.rst_n && !sampled.hold && !sampled.flush) pipe_vector = null;
      if (div_offered && sampled.rst_n && sampled.div_ready && !sampled.div_flush) div_vector = null;
    endfunction

    function void drive();
      bit flush = $urandom_range(999) < traffic.flush_per_mille;
      bit div_flush = $urandom_range(999) < traffic.div_flush_per_mille ||
          (flush && chance(traffic.joint_flush_percent));
      bit hold = chance(traffic.hold_percent);
      bit kill = chance(traffic.kill_percent);
      bit kill_e2 = chance(traffic.kill_percent);
      bit want_pipe = chance(traffic.valid_percent);
      bit want_div = chance(traffic.div_valid_percent);
      fpu_tag_t tag;

      // A pipe request in the first cycle after reset must be taken like any
      // other. A divide request waits there for ready, which rises one cycle
      // later.
      if (offer_after_reset) begin
        flush = 1'b0;
        div_flush = 1'b0;
        hold = 1'b0;
        want_pipe = 1'b1;
        want_div = 1'b1;
        div_wait_after_reset = 1'b1;
      end else if (div_wait_after_reset) begin
        flush = 1'b0;
        div_flush = 1'b0;
        div_wait_after_reset = 1'b0;
      end

      // A divide request that waits for ready belongs to an instruction that
      // has not retired, so the flush that withdraws it flushes the divider too
      if (flush && div_offered && div_vector != null) div_flush = 1'b1;

      if (pipe_vector == null && want_pipe) begin
        pipe_vector = pool.next(1'b0);
        if (pipe_vector != null) begin
          pipe_vector.req.tag = pipe_tag++;
        end
      end
      if (div_vector == null && want_div && free_div_tag(tag)) begin
        div_vector = pool.next(1'b1);
        if (div_vector != null) div_vector.req.tag = tag;
      end

      // A pipe offer may be withdrawn at any time, a divide offer only in a
      // cycle that flushes the divider. Nothing issues in the shadow cycle of
      // a flush or in the cycle of a kill.
      if (offer_after_reset) begin
        kill = 1'b0;
        kill_e2 = 1'b0;
      end
      pipe_offered = pipe_vector != null && want_pipe && !flush && !kill && !kill_e2;
      div_offered  = div_vector != null && !flush && (!div_flush || chance(50));

      vif.flush <= flush;
      vif.div_flush <= div_flush;
      vif.hold <= hold;
      vif.kill_e1 <= kill;
      vif.kill_e2 <= kill_e2;
      vif.pipe_valid <= pipe_offered;
      vif.pipe_req <= pipe_offered ? pipe_vector.req : noise();
      vif.div_valid <= div_offered;
      vif.div_req <= div_offered ? div_vector.req : noise();
      vif.div_rsp_ready <= chance(traffic.rsp_ready_percent);
    endfunction

    // Vectors held back while the design was in reset go back to the pool
    function void release_all();
      if (pipe_vector != null) pool.give_back(pipe_vector);
      if (div_vector != null) pool.give_back(div_vector);
      pipe_vector = null;
      div_vector  = null;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Environment: clocking of the classes, resets in traffic, the report
  // ---------------------------------------------------------------------------

  class fpu_env;
    virtual mln_fpu_tb_if vif;
    fpu_vector_pool       pool;
    fpu_traffic           profiles          [PhaseBackpressure + 1] [$];
    fpu_traffic           quiet_traffic;
    fpu_monitor           monitor;
    fpu_scoreboard        scoreboard;
    fpu_driver            driver;
    string                name;
    int unsigned          resets;
    int unsigned          resets_in_traffic;
    int unsigned          reset_count;
    int unsigned          phases            [PhaseBackpressure + 1];
    longint unsigned      max_cycles;

    function new(virtual mln_fpu_tb_if vif, string name, int unsigned limit, int report_file);
      this.vif = vif;
      this.name = name;
      pool = new(limit);
      monitor = new(vif);
      scoreboard = new(pool, report_file);
      driver = new(vif, pool, scoreboard, null);
    endfunction

    // The solver is slow to call, so it draws a few profiles of each phase
    // once and the phases pick among them
    function void draw_profiles();
      phase_e phase = phase.first();
      forever begin
        for (int i = 0; i < ProfilesPerPhase; i++) begin
          fpu_traffic profile = new();
          profile.phase = phase;
          if (profile.randomize() == 0) begin
            $display("mln_fpu_tb: error: traffic knobs of phase %s could not be drawn",
                     phase.name());
            scoreboard.errors++;
            profile.quiet();
          end
          profiles[phase].push_back(profile);
        end
        if (phase == phase.last()) break;
        phase = phase.next();
      end
      quiet_traffic = new();
      quiet_traffic.quiet();
    endfunction

    function int unsigned new_phase();
      int unsigned pick = $urandom_range(99);
      phase_e phase = pick < 15 ? PhaseStream : pick < 50 ? PhaseMixed : pick < 65 ? PhaseHold :
          pick < 80 ? PhaseKill : pick < 90 ? PhaseFlush : PhaseBackpressure;
      driver.traffic = profiles[phase][$urandom_range(ProfilesPerPhase-1)];
      phases[phase]++;
      return $urandom_range(2000, 100);
    endfunction

    task automatic idle_inputs();
      vif.hold <= 1'b0;
      vif.flush <= 1'b0;
      vif.div_flush <= 1'b0;
      vif.kill_e1 <= 1'b0;
      vif.kill_e2 <= 1'b0;
      vif.pipe_valid <= 1'b0;
      vif.pipe_req <= '0;
      vif.div_valid <= 1'b0;
      vif.div_req <= '0;
      vif.div_rsp_ready <= 1'b0;
    endtask

    task automatic run(string vector_path, int unsigned reset_count);
      longint unsigned reset_cycles[$];
      longint unsigned cycle = 0;
      int unsigned phase_left = 0;
      int unsigned reset_left = 3;
      bit pending_offer = 1'b0;

      this.reset_count = reset_count;
      if (!pool.load(vector_path)) begin
        scoreboard.errors++;
        return;
      end
      draw_profiles();
      $display("mln_fpu_tb: %0d vectors from %s (%0d pipelined, %0d divide and square root)",
               pool.total, vector_path, pool.pipe.size(), pool.iterative.size());

      // Resets in traffic, spread over the first half of the expected run
      max_cycles = 64'(pool.total) * 200 + 100000;
      for (int unsigned i = 0; i < reset_count; i++) begin
        reset_cycles.push_back(64'($urandom_range(pool.total * 2 / 3 + 1000, 500)));
      end
      reset_cycles.sort();

      vif.rst_n <= 1'b0;
      idle_inputs();
      forever begin
        fpu_cycle sampled;
        bit in_reset;
        @(posedge vif.clk);
        #1;

        // Reset: asserted and released between clock edges
        if (reset_left != 0) begin
          reset_left--;
          vif.rst_n <= reset_left == 0;
          pending_offer = reset_left == 0;
        end else if (reset_cycles.size() != 0 && cycle >= reset_cycles[0]) begin
          void'(reset_cycles.pop_front());
          resets++;
          if (scoreboard.busy()) resets_in_traffic++;
          reset_left = $urandom_range(4, 1);
          vif.rst_n <= 1'b0;
          $display("mln_fpu_tb: reset at cycle %0d for %0d cycles", cycle, reset_left);
        end
        driver.offer_after_reset = pending_offer;

        if (phase_left == 0) begin
          phase_left = new_phase();
        end
        phase_left--;
        if (pool.empty() && driver.idle()) driver.traffic = quiet_traffic;
        driver.drive();

        #3;
        sampled  = monitor.sample();
        in_reset = !sampled.rst_n;
        scoreboard.check(sampled, driver.pipe_offered ? driver.pipe_vector : null,
                         driver.div_offered ? driver.div_vector : null, pending_offer);
        driver.observe(sampled);
        if (pending_offer && sampled.rst_n) pending_offer = 1'b0;
        if (in_reset) driver.release_all();
        cycle++;

        if (pool.empty() && driver.idle() && !scoreboard.busy() && reset_left == 0) break;
        if (scoreboard.errors >= MaxErrors || scoreboard.stuck) begin
          $display("mln_fpu_tb: error: run stopped after %0d errors", scoreboard.errors);
          break;
        end
        if (cycle >= max_cycles) begin
          scoreboard.error(sampled, $sformatf("run did not finish within %0d cycles", max_cycles));
          break;
        end
      end
      report(cycle);
    endtask

    function void report(longint unsigned cycles);
      fpu_scoreboard sb = scoreboard;
      int unsigned total_checked = 0;
      fpu_op_e op;
      $display("mln_fpu_tb: %-10s %24s %24s   expected flags NV DZ OF UF NX", "operation",
               "single dir+rnd (fail)", "double dir+rnd (fail)");
      op = op.first();
      forever begin
        string cells[2];
        for (int d = 0; d < 2; d++) begin
          cells[d] = $sformatf(
              "%0d+%0d (%0d)",
              sb.checked[op][d][0],
              sb.checked[op][d][1],
              sb.failed[op][d][0] + sb.failed[op][d][1]
          );
          total_checked += sb.checked[op][d][0] + sb.checked[op][d][1];
          if (sb.checked[op][d][0] + sb.checked[op][d][1] == 0) begin
            $display("mln_fpu_tb: error: no %s vector checked in %s", op.name(),
                     (d != 0) ? "double" : "single");
            sb.errors++;
          end
        end
        $display("mln_fpu_tb: %-10s %24s %24s   %0d %0d %0d %0d %0d", op.name(), cells[0],
                 cells[1], sb.flag_seen[op][4], sb.flag_seen[op][3], sb.flag_seen[op][2],
                 sb.flag_seen[op][1], sb.flag_seen[op][0]);
        for (int flag = 0; flag < 5; flag++) begin
          if (can_raise(op, flag) && sb.flag_seen[op][flag] == 0) begin
            $display("mln_fpu_tb: error: no %s vector expects flag bit %0d", op.name(), flag);
            sb.errors++;
          end
        end
        if (op inside {FpuMadd, FpuMsub, FpuNmsub, FpuNmadd, FpuAdd, FpuSub, FpuMul, FpuDiv, FpuSqrt, FpuCvtFF,
                       FpuCvtFI, FpuCvtIF}) begin
          for (int d = 0; d < 2; d++) begin
            for (int rm = 0; rm < 5; rm++) begin
              if (sb.op_rm_checked[op][d][rm] == 0) begin
                $display("mln_fpu_tb: error: no %s vector checked in %s with %s", op.name(),
                         (d != 0) ? "double" : "single", rm_name(3'(rm)));
                sb.errors++;
              end
            end
          end
        end
        if (op == op.last()) break;
        op = op.next();
      end
      $display("mln_fpu_tb: rounding modes checked rne=%0d rtz=%0d rdn=%0d rup=%0d rmm=%0d",
               sb.rm_checked[0], sb.rm_checked[1], sb.rm_checked[2], sb.rm_checked[3],
               sb.rm_checked[4]);
      $display(
          "mln_fpu_tb: accepted pipe=%0d div=%0d; dropped by kill=%0d (E2 %0d, held %0d) flush pipe=%0d flush div=%0d reset=%0d",
          sb.accepted_pipe, sb.accepted_div, sb.killed, sb.killed_e2, sb.killed_held,
          sb.flushed_pipe, sb.flushed_div, sb.reset_dropped);
      $display(
          "mln_fpu_tb: held results=%0d stalled responses=%0d resets=%0d (%0d in traffic) first-cycle requests=%0d divides after reset=%0d",
          sb.held_results, sb.stalled_rsps, resets, resets_in_traffic, sb.first_after_reset,
          sb.div_after_reset);
      $display(
          "mln_fpu_tb: flushes pipe only=%0d divider only=%0d both=%0d; kept across the other flush pipe=%0d div=%0d",
          sb.pipe_only_flushes, sb.div_only_flushes, sb.joint_flushes, sb.pipe_across_div_flush,
          sb.div_across_pipe_flush);
      $display(
          "mln_fpu_tb: phases stream=%0d mixed=%0d hold=%0d kill=%0d flush=%0d backpressure=%0d",
          phases[PhaseStream], phases[PhaseMixed], phases[PhaseHold], phases[PhaseKill],
          phases[PhaseFlush], phases[PhaseBackpressure]);

      if (total_checked != pool.total || sb.delivered != pool.total) begin
        $display("mln_fpu_tb: error: %0d of %0d vectors checked", sb.delivered, pool.total);
        sb.errors++;
      end
      if (sb.killed == 0 || sb.killed_e2 == 0 || sb.killed_held == 0 || sb.flushed_pipe == 0 || sb.flushed_div == 0 || sb.held_results == 0 ||
          sb.stalled_rsps == 0 || (reset_count != 0 && resets_in_traffic == 0) ||
          sb.first_after_reset == 0 || sb.div_after_reset == 0 || sb.pipe_only_flushes == 0 ||
          sb.div_only_flushes == 0 || sb.joint_flushes == 0 || sb.pipe_across_div_flush == 0 ||
          sb.div_across_pipe_flush == 0) begin
        $display("mln_fpu_tb: error: a kind of stimulus never reached the design");
        sb.errors++;
      end
      if (sb.errors == 0) begin
        $display("mln_fpu_tb: PASS %s vectors=%0d cycles=%0d", name, pool.total, cycles);
      end else begin
        $display("mln_fpu_tb: FAIL %s vectors=%0d cycles=%0d errors=%0d mismatches=%0d", name,
                 pool.total, cycles, sb.errors, sb.mismatches);
      end
    endfunction
  endclass

endpackage
