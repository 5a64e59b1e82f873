// Debug module of the test system: halt requests, the execution-based interface and the test's script

typedef class mln_tb_axi_memory;

// The hart runs the ROM at dm_halt_addr_i in debug mode and talks to the model through the words at
// 0x100 to 0x40F. The model writes the program buffer, raises go or resume in FLAGS, and reads back the
// data words. A program steers the model through the script registers at ScriptBase, so every expected
// value sits in the test program itself.
class mln_tb_debug;
  localparam paddr_t RegionEnd = 40'h00_0000_1000;
  localparam int unsigned HaltedOffset = 'h100;
  localparam int unsigned GoingOffset = 'h104;
  localparam int unsigned ResumingOffset = 'h108;
  localparam int unsigned ExceptionOffset = 'h10C;
  localparam int unsigned ProgramBufferOffset = 'h300;
  localparam int unsigned ProgramBufferWords = 8;
  localparam int unsigned DataOffset = 'h380;
  localparam int unsigned DataWords = 16;
  localparam int unsigned FlagsOffset = 'h400;
  localparam int unsigned RomOffset = 'h800;
  localparam paddr_t ScriptBase = 40'h00_0020_0100;
  localparam paddr_t ScriptEnd = 40'h00_0020_0140;

  // The hart must answer go or resume within this many cycles
  localparam longint unsigned AnswerCycles = 5_000;
  // An armed event that does not come (a snoop may fail the epoch before its replay) raises the request
  // anyway after this many cycles
  localparam longint unsigned EventCycles = 10_000;
  // A request with no HALTED write for this long ends the run, which would otherwise spin to its timeout
  localparam longint unsigned RequestCycles = 20_000;

  localparam bit [7:0] FlagGo = 8'h01;
  localparam bit [7:0] FlagResume = 8'h02;

  localparam bit [31:0] Ebreak = 32'h0010_0073;
  localparam bit [11:0] CsrDscratch0 = 12'h7B2;
  localparam bit [4:0] RegS0 = 5'd8;

  // Script registers, as offsets from ScriptBase
  localparam int unsigned ScriptHaltAfter = 'h00;
  localparam int unsigned ScriptHaltOn = 'h04;
  localparam int unsigned ScriptValue = 'h08;
  localparam int unsigned ScriptAction = 'h10;
  localparam int unsigned ScriptResult = 'h18;
  localparam int unsigned ScriptHalts = 'h20;
  localparam int unsigned ScriptExceptions = 'h24;
  localparam int unsigned ScriptLatency = 'h28;
  localparam int unsigned ScriptResults = 'h2C;
  localparam int unsigned ScriptHaltedDrains = 'h30;
  localparam int unsigned ScriptHaltedSnoops = 'h34;
  localparam int unsigned ScriptPending = 'h38;

  typedef enum bit [7:0] {
    ActionReadCsr = 8'd1,
    ActionWriteCsr = 8'd2,
    ActionSetCsr = 8'd3,
    ActionClearCsr = 8'd4,
    ActionAddCsr = 8'd5,
    ActionReadGpr = 8'd6,
    ActionWriteGpr = 8'd7,
    ActionReadMemory = 8'd8,
    ActionExecute = 8'd9,
    ActionWait = 8'd10,
    ActionSnoop = 8'd11,
    ActionResume = 8'd12,
    ActionRequest = 8'd13
  } action_e;

  typedef enum bit [7:0] {
    EventNone = 8'd0,
    EventReplay = 8'd1,
    EventSpeculative = 8'd2,
    EventFail = 8'd3,
    EventFlush = 8'd4
  } halt_event_e;

  typedef enum {
    StateRunning,
    StateHalted,
    StateGoing,
    StateCommand,
    StateResuming
  } state_e;

  typedef struct {
    action_e     op;
    bit [23:0]   argument;
    bit [63:0]   value;
  } action_t;

  mln_tb_options options;
  mln_tb_memory rom;
  bit enabled;
  string rom_path;
  longint unsigned latency_max = 512;

  state_e state;
  longint unsigned state_cycle;
  bit [7:0] flags;
  bit [31:0] program_buffer[ProgramBufferWords];
  bit [63:0] data[DataWords];
  action_t actions[$];
  action_t current;
  bit command_faulted;
  int unsigned wait_cycles;
  bit [63:0] results[$];
  bit [63:0] result_latch;

  // Halt request: a countdown, an event that starts it, and the level on debug_req_i
  bit request;
  bit request_entered;
  bit request_held;
  longint unsigned request_cycle;
  bit countdown_active;
  longint unsigned countdown;
  halt_event_e armed_event;
  longint unsigned event_delay;
  longint unsigned event_deadline;
  int unsigned events_missed;

  // Counts the program reads back, and the byte lanes of a 32-bit script write in flight
  int unsigned halts;
  int unsigned exceptions;
  longint unsigned last_latency;
  longint unsigned worst_latency;
  int unsigned halted_drains;
  int unsigned halted_snoops;
  bit [63:0] write_shadow;
  bit [63:0] value_register;

  function new(mln_tb_options options);
    this.options = options;
    rom = new();
    enabled = $value$plusargs("debug_rom=%s", rom_path);
    void'($value$plusargs("halt_latency_max=%d", latency_max));
    if (enabled && rom.load_hex(rom_path, paddr_t'(RomOffset)) == 0)
      mln_tb_report::error("debug", $sformatf("debug ROM '%s' is empty", rom_path));
    reset();
  endfunction

  function void reset();
    state = StateRunning;
    state_cycle = 0;
    flags = '0;
    foreach (program_buffer[i]) program_buffer[i] = Ebreak;
    foreach (data[i]) data[i] = '0;
    actions.delete();
    results.delete();
    result_latch = '0;
    wait_cycles = 0;
    request = 0;
    request_entered = 0;
    request_held = 0;
    countdown_active = 0;
    armed_event = EventNone;
    halts = 0;
    exceptions = 0;
    last_latency = 0;
    worst_latency = 0;
    halted_drains = 0;
    halted_snoops = 0;
    events_missed = 0;
    write_shadow = '0;
    value_register = '0;
  endfunction

  // -------------------------------------------------------------------------
  // Address decode for the memory model
  // -------------------------------------------------------------------------

  function bit in_region(paddr_t address);
    return enabled && address < RegionEnd;
  endfunction

  function bit in_script(paddr_t address);
    return enabled && address >= ScriptBase && address < ScriptEnd;
  endfunction

  function bit claims(paddr_t address);
    return in_region(address) || in_script(address);
  endfunction

  // The region answers any read that stays inside it; script registers take aligned 32- and 64-bit
  // accesses only
  function bit access_error(axi_ax_t ax);
    if (in_region(ax.addr)) return ax.len != 0 && ax.len != 3;
    return ax.len != 0 || ax.size < 3'd2 || ax.size > 3'd3 || (ax.addr & ((40'd1 << ax.size) - 1)) != 0;
  endfunction

  // -------------------------------------------------------------------------
  // Reads
  // -------------------------------------------------------------------------

  local function bit [31:0] buffer_word(int unsigned index);
    return (index < ProgramBufferWords) ? program_buffer[index] : Ebreak;
  endfunction

  local function bit [63:0] script_word(int unsigned offset);
    case (offset & ~'h7)
      ScriptResult: return result_latch;
      ScriptHalts: return {32'(exceptions), 32'(halts)};
      ScriptLatency: return {32'(results.size()), 32'(last_latency)};
      ScriptHaltedDrains: return {32'(halted_snoops), 32'(halted_drains)};
      ScriptPending: return {32'b0, 31'b0, request || countdown_active || armed_event != EventNone};
      default: return '0;
    endcase
  endfunction

  // A result is popped when the first byte of RESULT is read; the other bytes come from the same value
  function bit [7:0] read_byte(paddr_t address);
    int unsigned offset;
    bit [63:0] word;
    if (in_script(address)) begin
      offset = int'(address - ScriptBase);
      if (offset == ScriptResult) begin
        if (results.size() == 0)
          mln_tb_report::error("debug", "program read RESULT with no result waiting");
        result_latch = (results.size() > 0) ? results.pop_front() : '0;
      end
      word = script_word(offset);
      return word[(offset%8)*8+:8];
    end
    offset = int'(address[11:0]);
    if (offset >= RomOffset) return rom.read_byte(address);
    if (offset >= FlagsOffset && offset < FlagsOffset + 4) return (offset == FlagsOffset) ? flags : 8'h00;
    if (offset >= DataOffset && offset < DataOffset + DataWords * 8) begin
      word = data[(offset-DataOffset)/8];
      return word[(offset%8)*8+:8];
    end
    if (offset >= ProgramBufferOffset && offset < DataOffset) begin
      bit [31:0] instruction = buffer_word((offset - ProgramBufferOffset) / 4);
      return instruction[(offset%4)*8+:8];
    end
    return 8'h00;
  endfunction

  // -------------------------------------------------------------------------
  // Writes, one byte at a time in address order, when the B response is accepted
  // -------------------------------------------------------------------------

  function void write_byte(paddr_t address, bit [7:0] value);
    int unsigned offset;
    if (in_script(address)) begin
      offset = int'(address - ScriptBase);
      write_shadow[(offset%8)*8+:8] = value;
      if (offset / 8 == ScriptValue / 8) begin
        if (offset % 8 == 7) value_register = write_shadow;
        return;
      end
      if (offset % 4 == 3) script_command(offset & ~'h3, write_shadow[(offset%8/4)*32+:32]);
      return;
    end
    offset = int'(address[11:0]);
    if (offset >= DataOffset && offset < DataOffset + DataWords * 8) begin
      data[(offset-DataOffset)/8][(offset%8)*8+:8] = value;
      return;
    end
    // The testbench ties hart_id_i to 0, and the ROM reports mhartid
    if (offset >= HaltedOffset && offset < HaltedOffset + 4 && value != 8'h00)
      mln_tb_report::error("debug", $sformatf("HALTED written with hart ID byte %h, hart_id_i is 0", value));
    if (offset % 4 != 0) return;
    case (offset)
      HaltedOffset: hart_halted();
      GoingOffset: hart_going();
      ResumingOffset: hart_resuming();
      ExceptionOffset: hart_exception();
      default: ;
    endcase
  endfunction

  local function void script_command(int unsigned offset, bit [31:0] word);
    action_t action;
    case (offset)
      ScriptHaltAfter: begin
        countdown = longint'(word);
        countdown_active = 1;
        armed_event = EventNone;
      end
      ScriptHaltOn: begin
        armed_event = halt_event_e'(word[7:0]);
        event_delay = longint'(word[31:8]);
        event_deadline = mln_tb_report::cycle + EventCycles;
      end
      ScriptAction: begin
        action.op = action_e'(word[31:24]);
        action.argument = word[23:0];
        action.value = value_register;
        actions.push_back(action);
      end
      default: mln_tb_report::error("debug", $sformatf("write to read-only script register %h", ScriptBase + paddr_t'(offset)));
    endcase
  endfunction

  // HALTED comes on entry from running, and again when a program-buffer run ends in the implicit ebreak
  local function void hart_halted();
    case (state)
      StateRunning: begin
        halts++;
        if (request) begin
          if (!request_entered)
            mln_tb_report::error("debug", "HALTED written for a halt request with no debug entry in the trace");
          mln_tb_report::note("debug", $sformatf("HALTED written %0d cycles after the request",
                                                 mln_tb_report::cycle - request_cycle));
          request = 0;
          request_entered = 0;
        end else mln_tb_report::note("debug", "halted without a request (ebreak, step or trigger)");
        state = StateHalted;
      end
      StateCommand: begin
        finish_command();
        state = StateHalted;
      end
      StateHalted: ;
      default:
        mln_tb_report::error("debug", $sformatf("HALTED written in state %s", state.name()));
    endcase
  endfunction

  local function void hart_going();
    if (state != StateGoing) mln_tb_report::error("debug", $sformatf("GOING written in state %s", state.name()));
    flags &= ~FlagGo;
    state = StateCommand;
  endfunction

  local function void hart_resuming();
    if (state != StateResuming)
      mln_tb_report::error("debug", $sformatf("RESUMING written in state %s", state.name()));
    flags = '0;
    state = StateRunning;
    if (request_held) begin
      request_cycle = mln_tb_report::cycle;
      request_held = 0;
    end
  endfunction

  local function void hart_exception();
    exceptions++;
    if (state != StateCommand) mln_tb_report::error("debug", $sformatf("EXCEPTION written in state %s", state.name()));
    command_faulted = 1;
  endfunction

  // -------------------------------------------------------------------------
  // Program-buffer commands
  // -------------------------------------------------------------------------

  static function bit [31:0] csr_read(bit [11:0] csr, bit [4:0] rd);
    return {csr, 5'd0, 3'b010, rd, 7'h73};
  endfunction

  static function bit [31:0] csr_op(bit [11:0] csr, bit [4:0] rs, bit [2:0] funct);
    return {csr, rs, funct, 5'd0, 7'h73};
  endfunction

  static function bit [31:0] load_double(bit [4:0] rd, bit [4:0] base, bit [11:0] offset);
    return {offset, base, 3'b011, rd, 7'h03};
  endfunction

  static function bit [31:0] store_double(bit [4:0] rs, bit [4:0] base, bit [11:0] offset);
    return {offset[11:5], rs, base, 3'b011, offset[4:0], 7'h23};
  endfunction

  static function bit [31:0] add_immediate(bit [4:0] rd, bit [11:0] value);
    return {value, rd, 3'b000, rd, 7'h13};
  endfunction

  // s0 is the scratch register of every buffer; the ROM saved it in dscratch0, and a buffer that uses it
  // restores it last, so the next entry saves the right value again
  local function void start_command(action_t action);
    bit [31:0] words[$];
    bit [11:0] csr = action.argument[11:0];
    bit [4:0] gpr = action.argument[4:0];
    bit [11:0] data_address = 12'(DataOffset);
    case (action.op)
      ActionReadCsr: words = '{csr_read(csr, RegS0), store_double(RegS0, 5'd0, data_address),
                               csr_read(CsrDscratch0, RegS0)};
      ActionWriteCsr, ActionSetCsr, ActionClearCsr: begin
        bit [2:0] funct = (action.op == ActionWriteCsr) ? 3'b001 : (action.op == ActionSetCsr) ? 3'b010 : 3'b011;
        data[0] = action.value;
        words = '{load_double(RegS0, 5'd0, data_address), csr_op(csr, RegS0, funct), csr_read(CsrDscratch0, RegS0)};
      end
      ActionAddCsr: words = '{csr_read(csr, RegS0), add_immediate(RegS0, action.value[11:0]),
                              csr_op(csr, RegS0, 3'b001), csr_read(CsrDscratch0, RegS0)};
      ActionReadGpr:
        if (gpr == RegS0) words = '{csr_read(CsrDscratch0, RegS0), store_double(RegS0, 5'd0, data_address)};
        else words = '{store_double(gpr, 5'd0, data_address)};
      ActionWriteGpr: begin
        data[0] = action.value;
        if (gpr == RegS0) words = '{load_double(RegS0, 5'd0, data_address), csr_op(CsrDscratch0, RegS0, 3'b001)};
        else words = '{load_double(gpr, 5'd0, data_address)};
      end
      ActionReadMemory: begin
        data[1] = action.value;
        words = '{load_double(RegS0, 5'd0, data_address + 12'd8), load_double(RegS0, RegS0, 12'd0),
                  store_double(RegS0, 5'd0, data_address), csr_read(CsrDscratch0, RegS0)};
      end
      ActionExecute: words = '{action.value[31:0], csr_read(CsrDscratch0, RegS0)};
      default: ;
    endcase
    foreach (program_buffer[i]) program_buffer[i] = (i < words.size()) ? words[i] : Ebreak;
    data[0] = (action.op == ActionReadCsr || action.op == ActionReadGpr || action.op == ActionReadMemory)
            ? 64'hDEAD_BEEF_DEAD_BEEF : data[0];
    current.op = action.op;
    current.argument = action.argument;
    command_faulted = 0;
    flags |= FlagGo;
    state = StateGoing;
  endfunction

  local function void finish_command();
    case (current.op)
      ActionReadCsr, ActionReadGpr, ActionReadMemory: results.push_back(data[0]);
      ActionExecute: results.push_back(64'(command_faulted));
      default: ;
    endcase
    if (command_faulted && current.op != ActionExecute)
      mln_tb_report::error("debug", $sformatf("program buffer of action %s (argument %h) raised an exception",
                                              current.op.name(), current.argument));
  endfunction

  // Next action of the script while halted; an empty script resumes
  local function void next_action(mln_tb_axi_memory memory);
    action_t action;
    if (wait_cycles != 0) begin
      wait_cycles--;
      return;
    end
    if (actions.size() == 0) begin
      flags = FlagResume;
      state = StateResuming;
      return;
    end
    action = actions.pop_front();
    case (action.op)
      ActionWait: wait_cycles = 32'(action.argument);
      ActionSnoop: if (memory.snoop != null) memory.snoop.request(action.value[PaWidth-1:LineOffsetWidth]);
      ActionResume: begin
        flags = FlagResume;
        state = StateResuming;
      end
      // The hart ignores a request while it is halted, so the latency bound of a request raised here
      // counts from the resume
      ActionRequest: begin
        raise_request();
        request_held = 1;
      end
      ActionReadCsr, ActionWriteCsr, ActionSetCsr, ActionClearCsr, ActionAddCsr, ActionReadGpr, ActionWriteGpr,
      ActionReadMemory, ActionExecute:
        start_command(action);
      default: mln_tb_report::error("debug", $sformatf("unknown script action %0d", action.op));
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Once a cycle
  // -------------------------------------------------------------------------

  local function void raise_request();
    countdown_active = 0;
    if (request) return;
    request = 1;
    request_entered = 0;
    // The core first samples the level at the next rising edge
    request_cycle = mln_tb_report::cycle + 1;
  endfunction

  local function void start_countdown(longint unsigned cycles);
    armed_event = EventNone;
    countdown = cycles;
    countdown_active = 1;
  endfunction

  // The bound applies to the debug entry, a trap record with debug set, as the interrupt bound applies to
  // the interrupt's trap record; the HALTED write after it is only reported
  local function void watch_entry(trace_retire_t record);
    if (!record.valid || !record.trap || !record.debug || !request || request_entered) return;
    request_entered = 1;
    last_latency = mln_tb_report::cycle - request_cycle;
    if (last_latency > worst_latency) worst_latency = last_latency;
    mln_tb_report::note("debug", $sformatf("entered debug mode (cause %0d) %0d cycles after the request (bound %0d)",
                                           record.cause, last_latency, latency_max));
    if (last_latency > latency_max)
      mln_tb_report::error("debug", $sformatf("entered debug mode %0d cycles after the request, bound %0d",
                                              last_latency, latency_max));
  endfunction

  function void observe(mln_tb_sample_t sample);
    if (!enabled) return;
    for (int slot = 0; slot < 2; slot++) watch_entry(sample.trace.retire[slot]);
    // A halt entry reports HALTED only once the stores ahead of that I/O write have drained, so the
    // count starts at the request
    if (state != StateRunning || request) begin
      if (sample.trace.drain.valid && !pma_is_io(sample.trace.drain.paddr)) halted_drains++;
      if (sample.snoop_ack) halted_snoops++;
    end
    case (armed_event)
      EventReplay:
        if (sample.trace.retire[0].valid && sample.trace.retire[0].behind) start_countdown(event_delay);
      EventSpeculative:
        if (sample.trace.retire[0].valid && sample.trace.retire[0].speculative) start_countdown(event_delay);
      EventFail: if (sample.trace.spec_event.fail) start_countdown(event_delay);
      default: ;
    endcase
  endfunction

  // A predicted shadow cycle is due; the delay counts from it
  function bit flush_due();
    if (!enabled || armed_event != EventFlush) return 0;
    start_countdown(event_delay);
    return 1;
  endfunction

  function void prepare(mln_tb_axi_memory memory);
    if (!enabled) return;
    if (request && mln_tb_report::cycle - request_cycle == RequestCycles)
      mln_tb_report::error("debug", $sformatf("no HALTED write %0d cycles after the halt request", RequestCycles));
    if (armed_event != EventNone && mln_tb_report::cycle >= event_deadline) begin
      mln_tb_report::note("debug", $sformatf("event %s not seen in %0d cycles, halt requested anyway",
                                             armed_event.name(), EventCycles));
      events_missed++;
      start_countdown(0);
    end
    if (state == StateRunning || state == StateHalted) state_cycle = mln_tb_report::cycle;
    else if (mln_tb_report::cycle - state_cycle == AnswerCycles)
      mln_tb_report::error("debug", $sformatf("hart has not answered for %0d cycles in state %s", AnswerCycles,
                                              state.name()));
    if (countdown_active) begin
      if (countdown == 0) raise_request();
      else countdown--;
    end
    if (state == StateHalted) next_action(memory);
  endfunction

  function void drive(virtual mln_tb_core_if vif);
    vif.debug_req = request;
  endfunction

  // A request never honoured or a script left unfinished fails the run
  function void end_of_test();
    if (!enabled) return;
    if (request)
      mln_tb_report::error("debug", $sformatf("halt requested at cycle %0d and never reported", request_cycle));
    if (actions.size() != 0)
      mln_tb_report::error("debug", $sformatf("%0d script actions never run", actions.size()));
    if (halts != 0)
      mln_tb_report::note("debug", $sformatf(
          "%0d halts, worst request latency %0d cycles (bound %0d), %0d exceptions, %0d events not seen", halts,
          worst_latency, latency_max, exceptions, events_missed));
  endfunction
endclass
