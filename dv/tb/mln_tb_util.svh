// Error reporting, random numbers and run options

typedef enum {
  LatencyFixed,
  LatencyRandom
} latency_mode_e;

class mln_tb_report;
  static longint unsigned cycle;
  static int unsigned errors;
  static string first_error = "";
  static int unsigned max_printed = 10;

  static function void error(string source, string message);
    errors++;
    if (errors == 1) first_error = $sformatf("%s: %s", source, message);
    if (errors <= max_printed) $display("[%0d] ERROR %s: %s", cycle, source, message);
    if (errors == max_printed) $display("[%0d] further errors are counted, not printed", cycle);
  endfunction

  static function void note(string source, string message);
    $display("[%0d] %s: %s", cycle, source, message);
  endfunction
endclass

// xorshift64*, one stream per component so that runs repeat for a seed
class mln_tb_random;
  local bit [63:0] state;

  function new(longint unsigned seed, int unsigned stream);
    state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'(stream) * 64'hBF58_476D_1CE4_E5B9 + 64'd1;
    if (state == 0) state = 64'd1;
    repeat (8) void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned limit);
    bit [63:0] value;
    if (limit <= 1) return 0;
    value = (next() >> 32) % 64'(limit);
    return int'(value);
  endfunction

  function int unsigned between(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned per_mille);
    return below(1000) < per_mille;
  endfunction
endclass

class mln_tb_options;
  string name = "unnamed";
  string build = "large";
  string image = "";
  string commits = "";
  longint unsigned seed = 1;
  latency_mode_e latency = LatencyFixed;
  string policy = "off";

  // Snoops started per 1000 cycles, and how many may wait for their acknowledge
  int unsigned snoop_rate = 0;
  int unsigned snoop_depth = 2;
  bit snoop_at_release = 1;

  // Interleaved read bursts, on by default in the random latency mode
  int interleave = -1;
  bit bus_trace = 0;
  bit retire_trace = 0;

  // Aimed snoops: at fills as they are requested, at lines of retired stores, or at one line
  int unsigned snoop_fills = 0;
  int unsigned snoop_stores = 0;
  int unsigned snoop_lr = 0;
  int unsigned snoop_speculative = 0;
  int unsigned snoop_replay = 0;
  bit snoop_line_set = 0;
  line_key_t snoop_line;

  // Multi-core L2 only: capacity back-invalidations per 1000 cycles
  int unsigned back_invalidate = 0;

  // Inputs aimed at predicted shadow cycles: snoops at +snoop_line and read responses, per 1000
  // predictions, and the delayed interrupt raise
  int unsigned snoop_flush = 0;
  int unsigned fill_flush = 0;
  bit irq_flush = 0;

  // Two snoops in consecutive cycles, at +snoop_line and the line after it, per 1000 speculative records
  int unsigned snoop_pair = 0;

  // Fewest fails a run under a speculative policy must show, for runs that force them
  int unsigned min_fails = 0;

  // Exact number of uncached reads of one device address, checked at the end of a run
  bit io_read_check = 0;
  paddr_t io_read_address;
  int unsigned io_read_count;

  // Write responses held back, so that a read overtaking a write sees the old data
  int unsigned write_delay = 0;

  // Interrupt latency bound, checked on every interrupt raised by the testbench
  longint unsigned irq_latency_max = 512;
  longint unsigned timeout_cycles = 20_000_000;
  longint unsigned hang_cycles = 20_000;
  longint unsigned reset_at = 0;
  int unsigned mtime_period = 40;
  line_key_t bad_lines[$];

  // For comparison with the earlier bus checker, which matched the reference's virtual addresses: drains
  // and committed stores are paired by page offset and in any order (+bus_match=page_offset)
  bit bus_match_offset = 0;

  // Self-test only
  int unsigned traffic_cycles = 20_000;
  string inject = "";

  function void parse();
    string text;
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("image=%s", image));
    if ($value$plusargs("bus_match=%s", text)) begin
      if (text == "page_offset") bus_match_offset = 1;
      else if (text != "physical") $fatal(1, "+bus_match=%s: expected physical or page_offset", text);
    end
    void'($value$plusargs("commits=%s", commits));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("policy=%s", policy));
    void'($value$plusargs("snoop_rate=%d", snoop_rate));
    void'($value$plusargs("snoop_depth=%d", snoop_depth));
    void'($value$plusargs("snoop_at_release=%d", snoop_at_release));
    void'($value$plusargs("interleave=%d", interleave));
    void'($value$plusargs("snoop_fills=%d", snoop_fills));
    void'($value$plusargs("snoop_stores=%d", snoop_stores));
    void'($value$plusargs("snoop_lr=%d", snoop_lr));
    void'($value$plusargs("snoop_speculative=%d", snoop_speculative));
    void'($value$plusargs("snoop_replay=%d", snoop_replay));
    void'($value$plusargs("back_invalidate=%d", back_invalidate));
    void'($value$plusargs("snoop_flush=%d", snoop_flush));
    void'($value$plusargs("snoop_pair=%d", snoop_pair));
    void'($value$plusargs("fill_flush=%d", fill_flush));
    void'($value$plusargs("irq_flush=%d", irq_flush));
    void'($value$plusargs("min_fails=%d", min_fails));
    void'($value$plusargs("write_delay=%d", write_delay));
    void'($value$plusargs("irq_latency_max=%d", irq_latency_max));
    void'($value$plusargs("bus_trace=%d", bus_trace));
    void'($value$plusargs("retire_trace=%d", retire_trace));
    void'($value$plusargs("timeout=%d", timeout_cycles));
    void'($value$plusargs("hang=%d", hang_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("mtime_period=%d", mtime_period));
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    void'($value$plusargs("inject=%s", inject));
    if ($value$plusargs("latency=%s", text)) begin
      if (text == "fixed") latency = LatencyFixed;
      else if (text == "random") latency = LatencyRandom;
      else mln_tb_report::error("options", $sformatf("unknown latency mode '%s'", text));
    end
    if ($value$plusargs("bad_lines=%s", text)) parse_bad_lines(text);
    if ($value$plusargs("snoop_line=%s", text)) begin
      paddr_t address;
      if ($sscanf(text, "%h", address) == 1) begin
        snoop_line = address[PaWidth-1:LineOffsetWidth];
        snoop_line_set = 1;
      end else mln_tb_report::error("options", $sformatf("snoop line '%s' not understood", text));
    end
    if (interleave < 0) interleave = (latency == LatencyRandom) ? 1 : 0;
    if (snoop_rate > 1000) snoop_rate = 1000;
    if (snoop_fills > 1000) snoop_fills = 1000;
    if (snoop_stores > 1000) snoop_stores = 1000;
    if (snoop_lr > 1000) snoop_lr = 1000;
    if (snoop_speculative > 1000) snoop_speculative = 1000;
    if (snoop_replay > 1000) snoop_replay = 1000;
    if (snoop_flush > 1000) snoop_flush = 1000;
    if (snoop_pair > 1000) snoop_pair = 1000;
    if (fill_flush > 1000) fill_flush = 1000;
    if ((snoop_speculative != 0 || snoop_replay != 0 || snoop_lr != 0 || snoop_flush != 0 || snoop_pair != 0)
        && !snoop_line_set)
      mln_tb_report::error("options", "aimed snoops at speculative records, replays, LRs or flushes need +snoop_line");
    if ($value$plusargs("io_reads=%s", text)) begin
      paddr_t address;
      if ($sscanf(text, "%h:%d", address, io_read_count) == 2) begin
        io_read_address = address;
        io_read_check = 1;
      end else mln_tb_report::error("options", $sformatf("device read count '%s' not understood", text));
    end
    if (snoop_depth == 0) snoop_depth = 1;
  endfunction

  // Comma-separated hexadecimal byte addresses
  local function void parse_bad_lines(string text);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ",") begin
        paddr_t address;
        if (i > start && $sscanf(text.substr(start, i - 1), "%h", address) == 1)
          bad_lines.push_back(address[PaWidth-1:LineOffsetWidth]);
        else mln_tb_report::error("options", $sformatf("bad line list '%s' not understood", text));
        start = i + 1;
      end
    end
  endfunction

  function bit is_bad_line(line_key_t line);
    foreach (bad_lines[i]) if (bad_lines[i] == line) return 1;
    return 0;
  endfunction

  // Self-checking programs have no reference log and judge themselves through the finisher
  function bit self_checking();
    return commits == "none";
  endfunction

  // Value written to mlnspec, or -1 for a name that is not a policy
  function int policy_value();
    case (policy)
      "off": return 0;
      "exclusive": return 1;
      "simultaneous": return 2;
      default: return -1;
    endcase
  endfunction

  function string latency_name();
    return latency == LatencyFixed ? "fixed" : "random";
  endfunction
endclass
