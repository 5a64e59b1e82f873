// CLINT and the external-interrupt register, and the interrupt inputs they drive

class mln_tb_irq_driver;
  localparam paddr_t ClintBase = 40'h00_0200_0000;
  localparam paddr_t ClintEnd = 40'h00_0201_0000;
  localparam paddr_t DeviceBase = 40'h00_0020_0000;
  localparam int unsigned MtimecmpOffset = 'h4000;
  localparam int unsigned MtimeOffset = 'hBFF8;

  bit msip;
  bit [63:0] mtimecmp;
  bit [63:0] mtime;
  bit [31:0] external;

  // A write of N to the second device register raises the machine external interrupt N cycles later
  longint unsigned raise_countdown;
  longint unsigned raised_cycle;
  bit raise_measured;
  // With +irq_flush the raise waits for the next predicted shadow cycle instead, or at most WaitCycles
  localparam longint unsigned WaitCycles = 10_000;
  bit raise_at_flush;
  bit raise_waiting;
  longint unsigned waiting_since;
  int unsigned raises_not_aimed;
  local int unsigned period;
  local int unsigned divider;

  function new(int unsigned period);
    this.period = (period == 0) ? 1 : period;
    reset();
  endfunction

  // mtimecmp starts at 0 as in QEMU's virt machine, so start-up code must set it
  function void reset();
    msip = 0;
    mtimecmp = '0;
    mtime = '0;
    external = '0;
    divider = 0;
    raise_countdown = 0;
    raise_measured = 0;
    raise_waiting = 0;
  endfunction

  function void raise();
    // The core first samples the input at the next rising edge
    external[0] = 1'b1;
    raised_cycle = mln_tb_report::cycle + 1;
    raise_measured = 1;
    raise_waiting = 0;
  endfunction

  function void tick();
    if (raise_countdown != 0) begin
      raise_countdown--;
      if (raise_countdown == 0) begin
        if (raise_at_flush) begin
          raise_waiting = 1;
          waiting_since = mln_tb_report::cycle;
        end else raise();
      end
    end
    if (raise_waiting && mln_tb_report::cycle - waiting_since >= WaitCycles) begin
      raises_not_aimed++;
      raise();
    end
    divider++;
    if (divider >= period) begin
      divider = 0;
      mtime++;
    end
  endfunction

  function bit is_clint(paddr_t address);
    return address >= ClintBase && address < ClintEnd;
  endfunction

  // 32-bit registers: the levels (bit 0 drives meip, bit 1 seip), the delayed raise, and at +8 the cold
  // flush that the memory model serves
  function bit is_device(paddr_t address);
    return address[PaWidth-1:4] == DeviceBase[PaWidth-1:4] && address[3:2] != 2'd3;
  endfunction

  function bit [7:0] read_byte(paddr_t address);
    int unsigned offset = int'(address - ClintBase);
    if (is_device(address)) return (address[3:2] == 0) ? external[int'(address[1:0])*8+:8] : 8'h00;
    if (offset == 0) return {7'b0, msip};
    if (offset >= MtimecmpOffset && offset < MtimecmpOffset + 8)
      return mtimecmp[(offset-MtimecmpOffset)*8+:8];
    if (offset >= MtimeOffset && offset < MtimeOffset + 8) return mtime[(offset-MtimeOffset)*8+:8];
    return '0;
  endfunction

  function void write_byte(paddr_t address, bit [7:0] value);
    int unsigned offset = int'(address - ClintBase);
    if (is_device(address)) begin
      if (address[3:2] == 1) raise_countdown[int'(address[1:0])*8+:8] = value;
      else if (address[3:2] == 0 && address[1:0] == 0) external = {30'b0, value[1:0]};
      return;
    end
    if (offset == 0) msip = value[0];
    else if (offset >= MtimecmpOffset && offset < MtimecmpOffset + 8)
      mtimecmp[(offset-MtimecmpOffset)*8+:8] = value;
    else if (offset >= MtimeOffset && offset < MtimeOffset + 8)
      mtime[(offset-MtimeOffset)*8+:8] = value;
  endfunction

  function void drive(virtual mln_tb_core_if vif);
    vif.irq_msoft = msip;
    vif.irq_mtimer = mtime >= mtimecmp;
    vif.irq_mext = external[0];
    vif.irq_sext = external[1];
  endfunction

  function void drive_idle(virtual mln_tb_core_if vif);
    vif.irq_msoft = 1'b0;
    vif.irq_mtimer = 1'b0;
    vif.irq_mext = 1'b0;
    vif.irq_sext = 1'b0;
  endfunction
endclass
