// Invalidation snoops from the L2 model

class mln_tb_snoop_driver;
  mln_tb_options options;
  mln_tb_random random;
  mln_tb_axi_memory memory;

  bit valid;
  line_key_t line;
  line_key_t awaiting[$];
  line_key_t forced[$];
  bit injecting = 1;
  bit reservation_open;
  bit offer_next;

  int unsigned sent;
  int unsigned acknowledged;
  int unsigned requested;

  function new(mln_tb_options options, mln_tb_axi_memory memory);
    this.options = options;
    this.memory = memory;
    random = new(options.seed, 2);
    memory.snoop = this;
    reset();
  endfunction

  function void reset();
    valid = 0;
    line = '0;
    awaiting.delete();
    forced.delete();
    offer_next = 0;
    reservation_open = 0;
  endfunction

  // Offer one snoop in the first cycle after reset is released
  function void arm_release_offer();
    offer_next = options.snoop_at_release;
  endfunction

  // A line with a snoop queued, presented or waiting for its acknowledge is not served
  function bit holds_line(line_key_t target);
    if (valid && line == target) return 1;
    foreach (awaiting[i]) if (awaiting[i] == target) return 1;
    foreach (forced[i]) if (forced[i] == target) return 1;
    return 0;
  endfunction

  // Queue a snoop ahead of the random ones; a line already queued or in flight is not queued again
  function void request(line_key_t target);
    if (holds_line(target)) return;
    forced.push_back(target);
    requested++;
  endfunction

  function void observe(mln_tb_sample_t sample);
    if (sample.snoop_valid && sample.snoop_ready) begin
      awaiting.push_back(line);
      valid = 0;
      sent++;
    end
    if (sample.snoop_ack && awaiting.size() > 0) begin
      memory.snoop_done(awaiting.pop_front());
      acknowledged++;
    end
  endfunction

  local function bit pick_from(ref bit lines[line_key_t], output line_key_t target);
    int unsigned steps;
    if (lines.num() == 0) return 0;
    steps = random.below(lines.num());
    void'(lines.first(target));
    repeat (steps) void'(lines.next(target));
    return 1;
  endfunction

  local function bit awaiting_line(line_key_t target);
    foreach (awaiting[i]) if (awaiting[i] == target) return 1;
    return 0;
  endfunction

  local function bit pick_target(output line_key_t target);
    int unsigned choice = random.below(100);
    line_key_t waiting[$];
    bit found = 0;
    if (options.snoop_line_set) begin
      target = options.snoop_line;
      found = 1;
    end else if (choice < 70) found = pick_from(memory.held_unique, target);
    else if (choice < 85) begin
      memory.waiting_read_lines(waiting);
      if (waiting.size() > 0) begin
        target = waiting[random.below(waiting.size())];
        found = 1;
      end
    end else if (choice < 95) found = pick_from(memory.held_shared, target);
    else begin
      target = mln_tb_axi_memory::RamBase[PaWidth-1:LineOffsetWidth] + line_key_t'(random.below(16384));
      found = 1;
    end
    return found && !memory.line_in_burst(target) && !holds_line(target);
  endfunction

  local function void start(line_key_t target);
    valid = 1;
    line = target;
  endfunction

  function void prepare();
    line_key_t target;
    if (valid || awaiting.size() >= options.snoop_depth) return;

    // The first queued line that is not in a burst goes first
    foreach (forced[i]) begin
      target = forced[i];
      if (memory.line_in_burst(target) || (valid && line == target) || awaiting_line(target)) continue;
      forced.delete(i);
      start(target);
      return;
    end

    if (offer_next) begin
      offer_next = 0;
      target = mln_tb_axi_memory::RamBase[PaWidth-1:LineOffsetWidth] + line_key_t'(random.below(1024));
      start(target);
      return;
    end

    // Random snoops pause from an LR to its SC, because one held past 128 cycles may legally fail the SC
    if (!injecting || reservation_open || options.snoop_rate == 0 || !random.chance(options.snoop_rate)) return;
    if (pick_target(target)) start(target);
  endfunction

  // Snoop every line the core may hold dirty, so that RAM can be compared at the end
  function void flush_held();
    line_key_t target;
    injecting = 0;
    if (memory.held_unique.first(target) != 0) begin
      do forced.push_back(target); while (memory.held_unique.next(target) != 0);
    end
  endfunction

  function bit idle();
    return !valid && awaiting.size() == 0 && forced.size() == 0;
  endfunction

  function void drive(virtual mln_tb_core_if vif);
    vif.snoop_valid = valid;
    vif.snoop_line = line;
  endfunction
endclass
