// Inputs aimed at the shadow cycle of a registered flush

// The trace shows a flush a cycle after it was decided, which is too late to place an input in its shadow
// cycle. A program that flushes at a steady rate (a loop of traps) lets us predict the next one from the
// spacing of the last two, so each prediction arms one cycle near the next shadow cycle, taking the
// offsets from the predicted cycle in turn.
class mln_tb_flush_aim;
  localparam longint unsigned Offsets = 8;
  // Offsets run from five cycles before the predicted cycle to two after it, since a fill writes its line
  // some cycles after its first beat
  localparam longint unsigned Early = 5;
  // Longer spacings are not steady enough to predict
  localparam longint unsigned MaxInterval = 2_000;

  longint unsigned last_flush;
  bit seen;
  longint unsigned target;
  bit armed;
  longint unsigned turn;
  longint unsigned armed_offset;
  int unsigned predictions;

  function void reset();
    seen = 0;
    armed = 0;
  endfunction

  // A trap or debug entry, a fail event, or a retired xret, CSR write, wfi, fence.i or sfence.vma
  static function bit shows_flush(trace_t trace);
    if (trace.spec_event.fail) return 1;
    for (int slot = 0; slot < 2; slot++) begin
      if (!trace.retire[slot].valid) continue;
      if (trace.retire[slot].trap || restarts(trace.retire[slot].insn)) return 1;
    end
    return 0;
  endfunction

  static function bit restarts(bit [31:0] insn);
    bit [2:0] funct3 = insn[14:12];
    if (insn[6:0] == 7'h0F) return funct3 == 3'b001;
    if (insn[6:0] != 7'h73) return 0;
    // csrrw and csrrwi always write; the set and clear forms only with a nonzero source
    if (funct3 == 3'b001 || funct3 == 3'b101) return 1;
    if (funct3 != 3'b000) return insn[19:15] != 0;
    // mret, sret, dret, wfi and sfence.vma, but not ecall or ebreak, which trap
    return insn[31:20] > 12'h001;
  endfunction

  function void observe(trace_t trace, longint unsigned cycle);
    longint unsigned interval;
    if (!shows_flush(trace)) return;
    interval = cycle - last_flush;
    // An aim still to come is kept, since the late offsets fall after the next flush is seen
    if (seen && !armed && interval > Offsets && interval <= MaxInterval) begin
      target = cycle + interval - Early + turn;
      armed_offset = turn;
      turn = (turn + 1) % Offsets;
      armed = 1;
      predictions++;
    end
    last_flush = cycle;
    seen = 1;
  endfunction

  function bit pending(longint unsigned cycle);
    return armed && cycle < target;
  endfunction

  function bit due(longint unsigned cycle);
    if (!armed || cycle < target) return 0;
    armed = 0;
    return 1;
  endfunction
endclass
