// Smoke test of mln_priv against values taken from the privileged specification

module mln_priv_tb;

  import mln_pkg::*;

  // Privileged-specification facts used as expected values
  localparam logic [11:0] Sstatus = 12'h100;
  localparam logic [11:0] Sie = 12'h104;
  localparam logic [11:0] Stvec = 12'h105;
  localparam logic [11:0] Scounteren = 12'h106;
  localparam logic [11:0] Senvcfg = 12'h10A;
  localparam logic [11:0] Sscratch = 12'h140;
  localparam logic [11:0] Sepc = 12'h141;
  localparam logic [11:0] Scause = 12'h142;
  localparam logic [11:0] Stval = 12'h143;
  localparam logic [11:0] Sip = 12'h144;
  localparam logic [11:0] Satp = 12'h180;
  localparam logic [11:0] Mstatus = 12'h300;
  localparam logic [11:0] Misa = 12'h301;
  localparam logic [11:0] Medeleg = 12'h302;
  localparam logic [11:0] Mideleg = 12'h303;
  localparam logic [11:0] Mie = 12'h304;
  localparam logic [11:0] Mtvec = 12'h305;
  localparam logic [11:0] Mcounteren = 12'h306;
  localparam logic [11:0] Menvcfg = 12'h30A;
  localparam logic [11:0] Mcountinhibit = 12'h320;
  localparam logic [11:0] Mhpmevent3 = 12'h323;
  localparam logic [11:0] Mhpmevent4 = 12'h324;
  localparam logic [11:0] Mhpmevent11 = 12'h32B;
  localparam logic [11:0] Mscratch = 12'h340;
  localparam logic [11:0] Mepc = 12'h341;
  localparam logic [11:0] Mcause = 12'h342;
  localparam logic [11:0] Mtval = 12'h343;
  localparam logic [11:0] Mip = 12'h344;
  localparam logic [11:0] Pmpcfg0 = 12'h3A0;
  localparam logic [11:0] Pmpcfg2 = 12'h3A2;
  localparam logic [11:0] Pmpaddr0 = 12'h3B0;
  localparam logic [11:0] Mcycle = 12'hB00;
  localparam logic [11:0] Minstret = 12'hB02;
  localparam logic [11:0] Mhpmcounter3 = 12'hB03;
  localparam logic [11:0] Mhpmcounter4 = 12'hB04;
  localparam logic [11:0] Mhpmcounter11 = 12'hB0B;
  localparam logic [11:0] Cycle = 12'hC00;
  localparam logic [11:0] Instret = 12'hC02;
  localparam logic [11:0] Hpmcounter3 = 12'hC03;
  localparam logic [11:0] Hpmcounter11 = 12'hC0B;
  localparam logic [11:0] Mvendorid = 12'hF11;
  localparam logic [11:0] Marchid = 12'hF12;
  localparam logic [11:0] Mimpid = 12'hF13;
  localparam logic [11:0] Mhartid = 12'hF14;
  localparam logic [11:0] Mconfigptr = 12'hF15;
  localparam logic [11:0] Mlnspec = 12'h7C0;
  localparam logic [11:0] Mlnerr = 12'h7C1;

  localparam xlen_t HartId = 64'h0000_0000_0000_002A;
  localparam xlen_t MisaRv64Acimsu = 64'h8000_0000_0014_1105;
  localparam xlen_t MstatusReset = 64'h0000_000A_0000_0000;  // UXL = SXL = 2
  localparam xlen_t MstatusAllWritable = 64'h0000_000A_007E_19AA;
  localparam xlen_t SstatusView = 64'h0000_0003_000C_0122;
  localparam xlen_t InterruptBit = 64'h8000_0000_0000_0000;

  // Debug specification facts, and the debug module addresses of the testbench
  localparam logic [11:0] Dcsr = 12'h7B0;
  localparam logic [11:0] Dpc = 12'h7B1;
  localparam logic [11:0] Dscratch0 = 12'h7B2;
  localparam logic [11:0] Dscratch1 = 12'h7B3;
  localparam xlen_t DcsrDebugver4 = 64'h4000_0000;
  localparam xlen_t DcsrMprven = 64'h0;  // tied to 0: MPRV is ignored in debug mode
  localparam int unsigned DcsrCauseLsb = 6;
  localparam xlen_t DcsrEbreakm = 64'h8000;
  localparam xlen_t DcsrStepie = 64'h0800;
  localparam xlen_t DcsrStopcount = 64'h0400;
  localparam xlen_t DcsrStep = 64'h0004;
  localparam xlen_t DcsrWritable = 64'h0000_BC07;
  localparam logic [4:0] BreakpointCause = 5'd3;
  localparam xlen_t DmHaltAddress = 64'h800;
  localparam xlen_t DmExceptionAddress = 64'h808;

  localparam int unsigned MstatusSieBit = 1;
  localparam int unsigned MstatusMieBit = 3;
  localparam int unsigned MstatusSpieBit = 5;
  localparam int unsigned MstatusMpieBit = 7;
  localparam int unsigned MstatusSppBit = 8;
  localparam int unsigned MstatusMppBit = 11;
  localparam int unsigned MstatusMprvBit = 17;
  localparam int unsigned MstatusTvmBit = 20;

  // ---------------------------------------------------------------------------
  // Devices under test: the large build and, for mlnspec, the small one
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic irq_mtimer;
  logic irq_msoft;
  logic irq_mext;
  logic irq_sext;
  logic csr_next_valid;
  logic [11:0] csr_next_addr;
  csr_req_t csr_req;
  trap_req_t trap_req;
  logic mret;
  logic sret;
  logic dret;
  logic debug_req;
  logic shadow;
  logic debug_entry;
  debug_cause_e debug_cause;
  logic debug_step;
  logic [1:0] retire_count;
  hpm_increments_t hpm;
  logic [1:0] bus_error;

  csr_ctx_t ctx;
  xlen_t csr_rdata;
  logic csr_illegal;
  logic csr_tlb_flush;
  pc_t trap_pc;
  pc_t xret_pc;
  logic irq_pending;
  logic [4:0] irq_cause;
  logic wfi_wake;

  csr_ctx_t small_ctx;
  xlen_t small_csr_rdata;
  logic small_csr_illegal;

  mln_priv #(
      .Cfg(CfgLarge)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (shadow),
      .hart_id_i      (HartId),
      .irq_mtimer_i   (irq_mtimer),
      .irq_msoft_i    (irq_msoft),
      .irq_mext_i     (irq_mext),
      .irq_sext_i     (irq_sext),
      .debug_req_i    (debug_req),
      .dm_halt_addr_i (DmHaltAddress),
      .dm_exception_addr_i(DmExceptionAddress),
      .csr_ctx_o      (ctx),
      .csr_next_valid_i(csr_next_valid),
      .csr_next_addr_i (csr_next_addr),
      .csr_req_i      (csr_req),
      .csr_rdata_o    (csr_rdata),
      .csr_illegal_o  (csr_illegal),
      .csr_tlb_flush_o(csr_tlb_flush),
      .trap_req_i     (trap_req),
      .trap_pc_o      (trap_pc),
      .mret_i         (mret),
      .sret_i         (sret),
      .dret_i         (dret),
      .xret_pc_o      (xret_pc),
      .debug_entry_o  (debug_entry),
      .debug_cause_o  (debug_cause),
      .debug_step_o   (debug_step),
      .irq_pending_o  (irq_pending),
      .irq_cause_o    (irq_cause),
      .wfi_wake_o     (wfi_wake),
      .instret_i      (mln_priv_pkg::instret_t'(retire_count)),
      .hpm_i          (hpm),
      .bus_error_i    (bus_error),
      .fp_dirty_i     (1'b0),
      .fp_flags_valid_i(1'b0),
      .fp_flags_i     ('0),
      .frm_o          (),
      .trigger_cfg_o  ()
  );

  mln_priv #(
      .Cfg(CfgSmall)
  ) u_dut_small (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (shadow),
      .hart_id_i      (HartId),
      .irq_mtimer_i   (irq_mtimer),
      .irq_msoft_i    (irq_msoft),
      .irq_mext_i     (irq_mext),
      .irq_sext_i     (irq_sext),
      .debug_req_i    (debug_req),
      .dm_halt_addr_i (DmHaltAddress),
      .dm_exception_addr_i(DmExceptionAddress),
      .csr_ctx_o      (small_ctx),
      .csr_next_valid_i(csr_next_valid),
      .csr_next_addr_i (csr_next_addr),
      .csr_req_i      (csr_req),
      .csr_rdata_o    (small_csr_rdata),
      .csr_illegal_o  (small_csr_illegal),
      .csr_tlb_flush_o(),
      .trap_req_i     (trap_req),
      .trap_pc_o      (),
      .mret_i         (mret),
      .sret_i         (sret),
      .dret_i         (dret),
      .xret_pc_o      (),
      .debug_entry_o  (),
      .debug_cause_o  (),
      .debug_step_o   (),
      .irq_pending_o  (),
      .irq_cause_o    (),
      .wfi_wake_o     (),
      .instret_i      (mln_priv_pkg::instret_t'(retire_count)),
      .hpm_i          (hpm),
      .bus_error_i    (bus_error),
      .fp_dirty_i     (1'b0),
      .fp_flags_valid_i(1'b0),
      .fp_flags_i     ('0),
      .frm_o          (),
      .trigger_cfg_o  ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %h, expected %h (time %0t)", what, got, expected, $time);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus; every task starts and ends just after a falling edge
  // ---------------------------------------------------------------------------

  task automatic quiet();
    csr_next_valid = 1'b0;
    csr_next_addr  = '0;
    csr_req      = '0;
    trap_req     = '0;
    mret         = 1'b0;
    sret         = 1'b0;
    dret         = 1'b0;
    bus_error    = '0;
    retire_count = '0;
  endtask

  // The cycle after a W decision that restarts the pipeline is a shadow
  // cycle: the registered flush is set, W is empty and nothing retires
  int shadow_cycles = 0;

  task automatic shadow_cycle();
    shadow = 1'b1;
    retire_count = '0;
    shadow_cycles++;
    @(negedge clk);
    shadow = 1'b0;
  endtask

  task automatic do_reset();
    quiet();
    shadow     = 1'b0;
    irq_mtimer = 1'b0;
    irq_msoft  = 1'b0;
    irq_mext   = 1'b0;
    irq_sext   = 1'b0;
    debug_req  = 1'b0;
    hpm        = '0;
    rst_n      = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // The CSR op passes E3 the cycle before its request, where the unit
  // registers its address
  task automatic csr_ahead(input logic [11:0] addr);
    csr_next_valid = 1'b1;
    csr_next_addr  = addr;
    @(negedge clk);
    csr_next_valid = 1'b0;
  endtask

  task automatic csr_access(input csr_op_e op, input logic [11:0] addr, input xlen_t wdata,
                            input logic write, output xlen_t rdata, output logic illegal,
                            output logic flush);
    csr_ahead(addr);
    csr_req = '{valid: 1'b1, op: op, addr: addr, wdata: wdata, read: 1'b1, write: write};
    #1;
    rdata   = csr_rdata;
    illegal = csr_illegal;
    flush   = csr_tlb_flush;
    @(negedge clk);
    csr_req = '0;
    if (write || illegal) shadow_cycle();
  endtask

  task automatic csr_write(input logic [11:0] addr, input xlen_t value);
    xlen_t rdata;
    logic  illegal;
    logic  flush;
    csr_access(CsrWrite, addr, value, 1'b1, rdata, illegal, flush);
    check($sformatf("write %h legal", addr), illegal, 1'b0);
  endtask

  task automatic csr_read(input logic [11:0] addr, output xlen_t value);
    logic illegal;
    logic flush;
    csr_access(CsrSet, addr, '0, 1'b0, value, illegal, flush);
    check($sformatf("read %h legal", addr), illegal, 1'b0);
  endtask

  task automatic expect_csr(input string what, input logic [11:0] addr, input xlen_t expected);
    xlen_t value;
    csr_read(addr, value);
    check(what, value, expected);
  endtask

  task automatic expect_illegal(input string what, input logic [11:0] addr, input logic write);
    xlen_t rdata;
    logic  illegal;
    logic  flush;
    csr_access(write ? CsrWrite : CsrSet, addr, 64'h5A5A, write, rdata, illegal, flush);
    check(what, illegal, 1'b1);
  endtask

  task automatic expect_legal(input string what, input logic [11:0] addr, input logic write);
    xlen_t rdata;
    logic  illegal;
    logic  flush;
    csr_access(write ? CsrWrite : CsrSet, addr, '0, write, rdata, illegal, flush);
    check(what, illegal, 1'b0);
  endtask

  task automatic expect_flush(input string what, input logic [11:0] addr, input xlen_t value,
                              input logic expected);
    xlen_t rdata;
    logic  illegal;
    logic  flush;
    csr_access(CsrWrite, addr, value, 1'b1, rdata, illegal, flush);
    check({what, " legal"}, illegal, 1'b0);
    check(what, flush, expected);
  endtask

  task automatic take_trap(input string what, input logic is_interrupt, input logic [4:0] cause,
                           input xlen_t tval, input pc_t epc, input pc_t expected_pc);
    trap_req = '{
        valid: 1'b1,
        is_interrupt: is_interrupt,
        cause: cause,
        tval: tval,
        epc: epc,
        ebreak: 1'b0,
        access_load: 1'b0,
        access_store: 1'b0
    };
    #1;
    check({what, " handler"}, trap_pc, expected_pc);
    @(negedge clk);
    trap_req = '0;
    shadow_cycle();
  endtask

  task automatic do_mret(input pc_t expected_pc);
    mret = 1'b1;
    #1;
    check("mret target", xret_pc, expected_pc);
    @(negedge clk);
    mret = 1'b0;
    shadow_cycle();
  endtask

  task automatic do_sret(input pc_t expected_pc);
    sret = 1'b1;
    #1;
    check("sret target", xret_pc, expected_pc);
    @(negedge clk);
    sret = 1'b0;
    shadow_cycle();
  endtask

  // Enter a mode from M through mret, with the given MIE and SIE after it
  task automatic enter_mode(input priv_e mode, input logic mie, input logic sie);
    xlen_t status;
    status = '0;
    status[MstatusMppBit+:2] = mode;
    status[MstatusMpieBit] = mie;
    status[MstatusSieBit] = sie;
    csr_write(Mstatus, status);
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    check("entered mode", ctx.priv, mode);
    shadow_cycle();
  endtask

  // Back to M through the machine timer interrupt, which is never delegated
  task automatic back_to_m();
    trap_req = '{
        valid: 1'b1,
        is_interrupt: 1'b1,
        cause: IrqMTimer,
        tval: '0,
        epc: '0,
        ebreak: 1'b0,
        access_load: 1'b0,
        access_store: 1'b0
    };
    @(negedge clk);
    trap_req = '0;
    shadow_cycle();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    check("reset priv", ctx.priv, PrivM);
    check("reset policy", ctx.policy, PolicyOff);
    expect_csr("misa", Misa, MisaRv64Acimsu);
    expect_csr("mhartid", Mhartid, HartId);
    expect_csr("mvendorid", Mvendorid, '0);
    expect_csr("marchid", Marchid, '0);
    expect_csr("mimpid", Mimpid, '0);
    expect_csr("mconfigptr", Mconfigptr, '0);
    expect_csr("mstatus reset", Mstatus, MstatusReset);
    expect_csr("satp reset", Satp, '0);
    expect_csr("mie reset", Mie, '0);
    expect_csr("mip reset", Mip, '0);
    expect_csr("mlnspec reset", Mlnspec, '0);
    expect_csr("mlnerr reset", Mlnerr, '0);
    expect_csr("menvcfg", Menvcfg, '0);
    expect_csr("senvcfg", Senvcfg, '0);
  endtask

  task automatic test_warl_fields();
    xlen_t value;
    logic  illegal;
    logic  flush;

    // mstatus and its S view
    csr_write(Mstatus, '1);
    expect_csr("mstatus all ones", Mstatus, MstatusAllWritable);
    expect_csr("sstatus view", Sstatus, SstatusView & MstatusAllWritable);
    csr_write(Mstatus, 64'h0000_0000_0000_1000);  // MPP = 2 is reserved
    expect_csr("mstatus reserved MPP", Mstatus, MstatusReset | 64'h1800);
    csr_write(Mstatus, 64'h0000_0000_0000_0800);
    expect_csr("mstatus MPP = S", Mstatus, MstatusReset | 64'h0800);
    csr_write(Sstatus, '1);
    expect_csr("sstatus write reaches mstatus", Mstatus, MstatusReset | 64'h000C_0922);
    csr_write(Mstatus, '0);

    // misa and identification registers ignore writes
    csr_write(Misa, '0);
    expect_csr("misa after write", Misa, MisaRv64Acimsu);
    expect_illegal("mhartid write", Mhartid, 1'b1);
    expect_legal("mhartid csrrs x0", Mhartid, 1'b0);

    // Delegation registers
    csr_write(Medeleg, '1);
    expect_csr("medeleg writable", Medeleg, 64'h0000_0000_0000_B3FF);
    csr_write(Mideleg, '1);
    expect_csr("mideleg writable", Mideleg, 64'h0000_0000_0001_0222);
    csr_write(Mie, '1);
    expect_csr("mie writable", Mie, 64'h0000_0000_0001_0AAA);
    expect_csr("sie view", Sie, 64'h0000_0000_0001_0222);
    csr_write(Mideleg, 64'h2);
    expect_csr("sie with SSI delegated", Sie, 64'h2);
    csr_write(Sie, '0);
    expect_csr("sie clears delegated bits only", Mie, 64'h0000_0000_0001_0AA8);
    csr_write(Mideleg, '0);
    csr_write(Mie, '0);
    csr_write(Medeleg, '0);

    // Trap vectors and epc
    csr_write(Mtvec, 64'h0000_0000_8000_0101);
    expect_csr("mtvec vectored", Mtvec, 64'h0000_0000_8000_0101);
    csr_write(Mtvec, 64'h0000_0000_9000_0002);
    expect_csr("mtvec reserved mode ignored", Mtvec, 64'h0000_0000_8000_0101);
    csr_write(Mtvec, 64'h0000_0000_8000_0107);
    expect_csr("mtvec mode 3 ignored", Mtvec, 64'h0000_0000_8000_0101);
    csr_write(Stvec, 64'h0000_0000_8000_0204);
    expect_csr("stvec direct", Stvec, 64'h0000_0000_8000_0204);
    csr_write(Mepc, '1);
    expect_csr("mepc bit 0", Mepc, 64'hFFFF_FFFF_FFFF_FFFE);
    csr_write(Sepc, 64'h0000_0000_8000_0003);
    expect_csr("sepc bit 0", Sepc, 64'h0000_0000_8000_0002);
    csr_write(Mcause, 64'h8000_0000_0000_0007);
    expect_csr("mcause", Mcause, 64'h8000_0000_0000_0007);
    csr_write(Mscratch, 64'h0123_4567_89AB_CDEF);
    expect_csr("mscratch", Mscratch, 64'h0123_4567_89AB_CDEF);

    // Set and clear forms
    csr_access(CsrSet, Mscratch, 64'hF000_0000_0000_0000, 1'b1, value, illegal, flush);
    expect_csr("csrrs", Mscratch, 64'hF123_4567_89AB_CDEF);
    csr_access(CsrClear, Mscratch, 64'h0000_0000_0000_00FF, 1'b1, value, illegal, flush);
    expect_csr("csrrc", Mscratch, 64'hF123_4567_89AB_CD00);

    // envcfg reads zero
    csr_write(Menvcfg, '1);
    expect_csr("menvcfg stays zero", Menvcfg, '0);

    // satp: Bare and Sv39 only, flush when it changes
    expect_flush("satp Sv39 flush", Satp, 64'h8000_1000_0008_0123, 1'b1);
    expect_csr("satp Sv39", Satp, 64'h8000_1000_0008_0123);
    check("ctx satp", ctx.satp, 64'h8000_1000_0008_0123);
    // Every write to satp or a PMP register flushes, whether or not it changes them
    expect_flush("satp same value", Satp, 64'h8000_1000_0008_0123, 1'b1);
    expect_flush("satp Sv48 ignored", Satp, 64'h9000_0000_0000_0001, 1'b1);
    expect_csr("satp after Sv48", Satp, 64'h8000_1000_0008_0123);
    expect_flush("satp Bare", Satp, '0, 1'b1);
    expect_csr("satp Bare", Satp, '0);
  endtask

  task automatic test_illegal_access();
    xlen_t status;

    // Unknown addresses
    expect_illegal("time", 12'hC01, 1'b0);
    expect_illegal("mtime", 12'hB01, 1'b0);
    expect_illegal("cycleh", 12'hC80, 1'b0);
    expect_illegal("fflags", 12'h001, 1'b0);
    expect_illegal("dcsr outside debug mode", 12'h7B0, 1'b0);
    expect_legal("tselect", 12'h7A0, 1'b0);
    expect_illegal("mhpmevent2", 12'h322, 1'b0);
    expect_illegal("mtinst", 12'h34A, 1'b0);
    expect_illegal("pmpcfg1", 12'h3A1, 1'b0);
    expect_illegal("pmpaddr64", 12'h3F0, 1'b0);
    expect_illegal("mlnspec+2", 12'h7C2, 1'b0);

    // Read-only
    expect_illegal("cycle write", Cycle, 1'b1);
    expect_illegal("mvendorid write", Mvendorid, 1'b1);

    // Privilege from S
    csr_write(Sscratch, 64'h1111);
    enter_mode(PrivS, 1'b0, 1'b0);
    expect_illegal("mstatus from S", Mstatus, 1'b0);
    expect_illegal("mscratch from S", Mscratch, 1'b0);
    expect_illegal("mlnspec from S", Mlnspec, 1'b0);
    expect_illegal("pmpcfg0 from S", Pmpcfg0, 1'b0);
    expect_legal("sscratch from S", Sscratch, 1'b0);
    expect_legal("satp from S without TVM", Satp, 1'b1);
    expect_illegal("cycle from S, mcounteren off", Cycle, 1'b0);
    back_to_m();

    // TVM traps satp in S only
    status = '0;
    status[MstatusTvmBit] = 1'b1;
    status[MstatusMppBit+:2] = PrivS;
    csr_write(Mstatus, status);
    expect_legal("satp from M with TVM", Satp, 1'b0);
    mret = 1'b1;
    @(negedge clk);
    mret = 1'b0;
    check("ctx tvm", ctx.tvm, 1'b1);
    shadow_cycle();
    expect_illegal("satp from S with TVM", Satp, 1'b0);
    back_to_m();
    csr_write(Mstatus, '0);

    // Privilege from U; an illegal write leaves the register alone
    enter_mode(PrivU, 1'b0, 1'b0);
    expect_illegal("sstatus from U", Sstatus, 1'b0);
    expect_illegal("sscratch write from U", Sscratch, 1'b1);
    back_to_m();
    expect_csr("sscratch kept", Sscratch, 64'h1111);

    // Counter enables
    csr_write(Mcounteren, '1);
    expect_csr("mcounteren writable", Mcounteren, 64'h7FD);
    csr_write(Scounteren, 64'h1);
    enter_mode(PrivS, 1'b0, 1'b0);
    expect_legal("cycle from S", Cycle, 1'b0);
    expect_legal("hpmcounter3 from S", Hpmcounter3, 1'b0);
    expect_illegal("hpmcounter11 from S", Hpmcounter11, 1'b0);
    back_to_m();
    enter_mode(PrivU, 1'b0, 1'b0);
    expect_legal("cycle from U", Cycle, 1'b0);
    expect_illegal("instret from U, scounteren off", Instret, 1'b0);
    expect_illegal("hpmcounter3 from U, scounteren off", Hpmcounter3, 1'b0);
    back_to_m();
    csr_write(Mcounteren, 64'h1);
    enter_mode(PrivU, 1'b0, 1'b0);
    expect_legal("cycle from U, both on", Cycle, 1'b0);
    back_to_m();
    csr_write(Mcounteren, '0);
    enter_mode(PrivU, 1'b0, 1'b0);
    expect_illegal("cycle from U, mcounteren off", Cycle, 1'b0);
    back_to_m();
    expect_legal("hpmcounter11 from M", Hpmcounter11, 1'b0);
    csr_write(Scounteren, '0);
  endtask

  task automatic test_traps();
    csr_write(Mtvec, 64'h0000_0000_8000_0100);
    csr_write(Stvec, 64'h0000_0000_8000_0200);

    // ecall from M: no delegation out of M
    csr_write(Medeleg, '1);
    csr_write(Mstatus, 64'h8);  // MIE
    take_trap("ecall from M", 1'b0, ExcEcallM, '0, 64'h0000_0000_8000_0010,
              64'h0000_0000_8000_0100);
    check("priv after ecall from M", ctx.priv, PrivM);
    expect_csr("mepc", Mepc, 64'h0000_0000_8000_0010);
    expect_csr("mcause", Mcause, 64'd11);
    expect_csr("mstatus after trap", Mstatus, MstatusReset | 64'h1880);  // MPP = M, MPIE
    take_trap("illegal in M with medeleg set", 1'b0, ExcIllegalInstr, 64'h1234,
              64'h0000_0000_8000_0014, 64'h0000_0000_8000_0100);
    expect_csr("mtval", Mtval, 64'h1234);

    // mret to S; delegated illegal instruction in S
    csr_write(Medeleg, 64'h0000_0000_0000_B3FF & ~64'h200);  // ecall from S to M
    csr_write(Mepc, 64'h0000_0000_8000_1000);
    csr_write(Mstatus, 64'h0000_0000_0000_0880);  // MPP = S, MPIE
    do_mret(64'h0000_0000_8000_1000);
    check("priv after mret", ctx.priv, PrivS);
    csr_write(Sstatus, 64'h2);  // SIE
    take_trap("illegal in S", 1'b0, ExcIllegalInstr, 64'hDEAD_BEEF, 64'h0000_0000_8000_1004,
              64'h0000_0000_8000_0200);
    check("priv after delegated trap", ctx.priv, PrivS);
    expect_csr("sepc", Sepc, 64'h0000_0000_8000_1004);
    expect_csr("scause", Scause, 64'd2);
    expect_csr("stval", Stval, 64'hDEAD_BEEF);
    expect_csr("sstatus after trap", Sstatus, 64'h0000_0002_0000_0120);  // SPP = S, SPIE

    // sret back to S, then sret to U
    do_sret(64'h0000_0000_8000_1004);
    check("priv after sret", ctx.priv, PrivS);
    expect_csr("sstatus after sret", Sstatus, 64'h0000_0002_0000_0022);  // SIE, SPIE, SPP = U
    csr_write(Sepc, 64'h0000_0000_8000_2000);
    do_sret(64'h0000_0000_8000_2000);
    check("priv after sret to U", ctx.priv, PrivU);

    // ecall from U goes to S; ecall from S goes to M
    take_trap("ecall from U", 1'b0, ExcEcallU, '0, 64'h0000_0000_8000_2008,
              64'h0000_0000_8000_0200);
    check("priv after ecall from U", ctx.priv, PrivS);
    expect_csr("scause ecall U", Scause, 64'd8);
    expect_csr("sstatus SPP = U", Sstatus, 64'h0000_0002_0000_0020);
    take_trap("ecall from S", 1'b0, ExcEcallS, '0, 64'h0000_0000_8000_0204,
              64'h0000_0000_8000_0100);
    check("priv after ecall from S", ctx.priv, PrivM);
    expect_csr("mcause ecall S", Mcause, 64'd9);
    // MPIE holds the MIE that the earlier mret restored
    expect_csr("mstatus MPP = S", Mstatus, MstatusReset | 64'h0000_0000_0000_08A0);

    // Vectored M handler for an interrupt from U, and MPRV
    csr_write(Mtvec, 64'h0000_0000_8000_0101);
    enter_mode(PrivU, 1'b0, 1'b0);
    take_trap("timer from U", 1'b1, IrqMTimer, '0, 64'h0000_0000_8000_3000,
              64'h0000_0000_8000_011C);
    expect_csr("mcause interrupt", Mcause, InterruptBit | 64'd7);
    take_trap("exception with vectored mtvec", 1'b0, ExcBreakpoint, 64'h0000_0000_8000_3000,
              64'h0000_0000_8000_3000, 64'h0000_0000_8000_0100);
    csr_write(Mstatus, 64'h0000_0000_0002_0000);  // MPRV, MPP = U
    check("data priv with MPRV", ctx.data_priv, PrivU);
    check("priv with MPRV", ctx.priv, PrivM);
    do_mret(64'h0000_0000_8000_3000);
    expect_illegal("mstatus from U after mret", Mstatus, 1'b0);
    back_to_m();
    expect_csr("MPRV cleared by mret to U", Mstatus, MstatusReset);
    csr_write(Mepc, 64'h0000_0000_8000_3000);
    csr_write(Mstatus, 64'h0000_0000_0002_1800);  // MPRV, MPP = M
    check("data priv with MPRV and MPP = M", ctx.data_priv, PrivM);
    do_mret(64'h0000_0000_8000_3000);
    expect_csr("MPRV kept by mret to M", Mstatus, MstatusReset | 64'h0000_0000_0002_0080);
    csr_write(Mstatus, 64'h0000_0000_0002_0800);  // MPRV, MPP = S
    do_sret(64'h0000_0000_8000_2008);
    check("priv after sret from M", ctx.priv, PrivU);
    back_to_m();
    expect_csr("MPRV cleared by sret", Mstatus, MstatusReset | 64'h0000_0000_0000_0020);

    // Vectored S handler for a delegated interrupt
    csr_write(Mideleg, 64'h2);
    csr_write(Stvec, 64'h0000_0000_8000_0201);
    enter_mode(PrivU, 1'b0, 1'b0);
    take_trap("SSI from U", 1'b1, IrqSSoft, '0, 64'h0000_0000_8000_4000, 64'h0000_0000_8000_0204);
    expect_csr("scause interrupt", Scause, InterruptBit | 64'd1);
    back_to_m();

    // A trap in the same cycle wins over a CSR write
    csr_write(Mscratch, 64'h55);
    csr_ahead(Mscratch);
    csr_req  = '{valid: 1'b1, op: CsrWrite, addr: Mscratch, wdata: 64'hAA, read: 1'b1, write: 1'b1};
    trap_req = '{
        valid: 1'b1,
        is_interrupt: 1'b0,
        cause: ExcIllegalInstr,
        tval: '0,
        epc: 64'h8,
        ebreak: 1'b0,
        access_load: 1'b0,
        access_store: 1'b0
    };
    #1;
    check("csr legal beside the trap", csr_illegal, 1'b0);
    @(negedge clk);
    quiet();
    shadow_cycle();
    expect_csr("mscratch kept under trap", Mscratch, 64'h55);
    expect_csr("mepc of the trap", Mepc, 64'h8);

    csr_write(Medeleg, '0);
    csr_write(Mideleg, '0);
    csr_write(Mstatus, '0);
  endtask

  task automatic test_interrupts();
    xlen_t value;
    logic  illegal;
    logic  flush;

    csr_write(Mie, '1);
    csr_write(Mstatus, 64'h8);
    irq_mext   = 1'b1;
    irq_msoft  = 1'b1;
    irq_mtimer = 1'b1;
    irq_sext   = 1'b1;
    csr_write(Mip, 64'h22);  // SSIP, STIP
    bus_error = 2'b10;
    @(negedge clk);
    bus_error = 2'b00;
    #1;
    check("pending MEI", irq_pending, 1'b1);
    check("cause MEI", irq_cause, IrqMExt);
    irq_mext = 1'b0;
    @(negedge clk);
    #1;
    check("cause MSI", irq_cause, IrqMSoft);
    irq_msoft = 1'b0;
    @(negedge clk);
    #1;
    check("cause MTI", irq_cause, IrqMTimer);
    irq_mtimer = 1'b0;
    @(negedge clk);
    #1;
    check("cause SEI", irq_cause, IrqSExt);
    irq_sext = 1'b0;
    @(negedge clk);
    #1;
    check("cause SSI", irq_cause, IrqSSoft);
    expect_csr("mip", Mip, 64'h0000_0000_0001_0022);
    csr_write(Mip, 64'h20);
    #1;
    check("cause STI", irq_cause, IrqSTimer);
    csr_write(Mip, 64'h0);
    #1;
    check("cause bus error", irq_cause, IrqBusError);
    expect_csr("mlnerr", Mlnerr, 64'h2);

    // Global enable in M
    csr_write(Mstatus, 64'h0);
    #1;
    check("MIE off masks", irq_pending, 1'b0);
    check("wfi wake without MIE", wfi_wake, 1'b1);

    // mlnerr: write one to clear, a new error in the same cycle survives
    bus_error = 2'b01;
    csr_access(CsrWrite, Mlnerr, 64'h3, 1'b1, value, illegal, flush);
    bus_error = 2'b00;
    expect_csr("mlnerr new error kept", Mlnerr, 64'h1);
    csr_write(Mlnerr, 64'h1);
    expect_csr("mlnerr cleared", Mlnerr, 64'h0);
    #1;
    check("no wake", wfi_wake, 1'b0);

    // Delegated bus error is taken in S with SIE, never in M
    csr_write(Mideleg, 64'h1_0000);
    bus_error = 2'b01;
    @(negedge clk);
    bus_error = 2'b00;
    csr_write(Mstatus, 64'h8);
    #1;
    check("delegated not taken in M", irq_pending, 1'b0);
    expect_csr("sip bus error", Sip, 64'h1_0000);
    expect_csr("sie bus error", Sie, 64'h1_0000);
    enter_mode(PrivS, 1'b0, 1'b1);
    #1;
    check("delegated taken in S", irq_pending, 1'b1);
    check("delegated cause", irq_cause, IrqBusError);
    back_to_m();
    enter_mode(PrivS, 1'b1, 1'b0);
    #1;
    check("delegated masked by SIE in S", irq_pending, 1'b0);
    back_to_m();
    enter_mode(PrivU, 1'b0, 1'b0);
    #1;
    check("delegated taken in U", irq_pending, 1'b1);
    back_to_m();
    csr_write(Mlnerr, 64'h3);
    csr_write(Mideleg, '0);

    // SEIP: the external line shows in mip, but csrrs and csrrc keep it out
    irq_sext = 1'b1;
    @(negedge clk);
    expect_csr("mip with external SEI", Mip, 64'h200);
    csr_access(CsrSet, Mip, 64'h2, 1'b1, value, illegal, flush);
    check("csrrs mip old value", value, 64'h200);
    irq_sext = 1'b0;
    @(negedge clk);
    expect_csr("software SEIP untouched", Mip, 64'h2);
    csr_write(Mip, 64'h200);
    expect_csr("software SEIP", Mip, 64'h200);
    csr_write(Mip, 64'h0);

    // sip writes only SSIP, and only while delegated
    csr_write(Sip, 64'h2);
    expect_csr("sip not delegated", Mip, 64'h0);
    csr_write(Mideleg, 64'h222);
    csr_write(Sip, 64'h222);
    expect_csr("sip writes SSIP", Mip, 64'h2);
    csr_write(Mip, 64'h0);
    csr_write(Mideleg, '0);
    csr_write(Mie, '0);
    csr_write(Mstatus, '0);
  endtask

  // Interrupt choice written from the privileged specification
  function automatic logic [5:0] expected_interrupt(
      logic [16:0] pending_bits, logic [16:0] delegated, priv_e mode, logic mie, logic sie);
    int order[7] = '{11, 3, 7, 9, 1, 5, 16};
    logic m_enabled = (mode != PrivM) || mie;
    logic s_enabled = (mode == PrivU) || ((mode == PrivS) && sie);
    foreach (order[k]) begin
      if (pending_bits[order[k]] && !delegated[order[k]] && m_enabled) begin
        return {1'b1, order[k][4:0]};
      end
    end
    foreach (order[k]) begin
      if (pending_bits[order[k]] && delegated[order[k]] && s_enabled) begin
        return {1'b1, order[k][4:0]};
      end
    end
    return '0;
  endfunction

  task automatic test_interrupts_random(input int rounds);
    logic [16:0] enables;
    logic [16:0] delegated;
    logic [16:0] software;
    logic [16:0] pending_bits;
    logic error_pending;
    logic [5:0] expected;
    priv_e mode;
    logic mie;
    logic sie;

    error_pending = 1'b0;
    for (int round = 0; round < rounds; round++) begin
      enables   = 17'($urandom) & 17'h1_0AAA;
      delegated = 17'($urandom) & 17'h1_0222;
      software  = 17'($urandom) & 17'h0_0222;
      csr_write(Mie, 64'(enables));
      csr_write(Mideleg, 64'(delegated));
      csr_write(Mip, 64'(software));
      if ($urandom_range(3) == 0) begin
        bus_error = 2'($urandom_range(1, 3));
        error_pending = 1'b1;
        @(negedge clk);
        bus_error = '0;
      end else if ($urandom_range(3) == 0) begin
        csr_write(Mlnerr, 64'h3);
        error_pending = 1'b0;
      end
      irq_mtimer       = 1'($urandom);
      irq_msoft        = 1'($urandom);
      irq_mext         = 1'($urandom);
      irq_sext         = 1'($urandom);
      // The lines are registered at the core boundary
      @(negedge clk);

      pending_bits     = software;
      pending_bits[3]  = irq_msoft;
      pending_bits[7]  = irq_mtimer;
      pending_bits[9]  = software[9] | irq_sext;
      pending_bits[11] = irq_mext;
      pending_bits[16] = error_pending;
      expect_csr("random mip", Mip, 64'(pending_bits));

      case ($urandom_range(
          2
      ))
        0: mode = PrivU;
        1: mode = PrivS;
        default: mode = PrivM;
      endcase
      mie = 1'($urandom);
      sie = 1'($urandom);
      enter_mode(mode, mie, sie);
      #1;
      expected = expected_interrupt(pending_bits & enables, delegated, mode, mie, sie);
      check($sformatf("random %0d pending", round), irq_pending, expected[5]);
      if (expected[5]) begin
        check($sformatf("random %0d cause", round), irq_cause, expected[4:0]);
      end
      check($sformatf("random %0d wake", round), wfi_wake, |(pending_bits & enables));
      back_to_m();
    end
    irq_mtimer = 1'b0;
    irq_msoft  = 1'b0;
    irq_mext   = 1'b0;
    irq_sext   = 1'b0;
    csr_write(Mlnerr, 64'h3);
    csr_write(Mip, '0);
    csr_write(Mie, '0);
    csr_write(Mideleg, '0);
  endtask

  task automatic test_counters();
    xlen_t first;
    xlen_t second;
    logic  illegal;
    logic  flush;

    // mcycle counts every cycle, a write wins over the increment. Each access
    // takes two cycles, its E3 cycle and its W cycle.
    csr_read(Mcycle, first);
    csr_read(Mcycle, second);
    check("mcycle step", second - first, 64'd2);
    csr_read(Cycle, second);
    check("cycle mirror", second - first, 64'd4);
    csr_write(Mcycle, 64'h1000);
    // The shadow cycle after the write and the next access's E3 cycle count
    expect_csr("mcycle written", Mcycle, 64'h1002);
    csr_write(Mcountinhibit, '1);
    expect_csr("mcountinhibit writable", Mcountinhibit, 64'h7FD);
    csr_read(Mcycle, first);
    repeat (3) @(negedge clk);
    csr_read(Mcycle, second);
    check("mcycle inhibited", second, first);
    csr_write(Mcycle, 64'h2000);
    expect_csr("inhibited mcycle still writable", Mcycle, 64'h2000);
    csr_write(Mcountinhibit, '0);

    // minstret follows retire_count
    csr_write(Minstret, 64'h10);
    retire_count = 2'd2;
    repeat (3) @(negedge clk);
    retire_count = 2'd1;
    csr_access(CsrWrite, Minstret, 64'h100, 1'b1, first, illegal, flush);
    retire_count = 2'd0;
    expect_csr("minstret write wins", Minstret, 64'h100);
    retire_count = 2'd2;
    @(negedge clk);
    retire_count = 2'd0;
    expect_csr("minstret counts", Minstret, 64'h102);
    expect_csr("instret mirror", Instret, 64'h102);

    // hpm counters pick their event
    csr_write(Mhpmevent3, 64'(HpmDualIssue));
    expect_csr("mhpmevent3", Mhpmevent3, 64'd28);
    csr_write(Mhpmevent4, 64'h40);
    expect_csr("mhpmevent4 out of range", Mhpmevent4, 64'd0);
    csr_write(Mhpmevent4, 64'(NumHpmEvents - 1));
    expect_csr("mhpmevent4 last event", Mhpmevent4, 64'(NumHpmEvents - 1));
    csr_write(Mhpmevent4, 64'(NumHpmEvents));
    expect_csr("mhpmevent4 past the last event", Mhpmevent4, 64'd0);
    csr_write(Mhpmevent11, 64'd5);
    expect_csr("mhpmevent11 reads zero", Mhpmevent11, 64'd0);
    csr_write(Mhpmcounter3, 64'd0);
    csr_write(Mhpmcounter4, 64'd7);
    for (int i = 0; i < NumHpmEvents; i++) begin
      hpm[i] = 4'(i + 1);
    end
    hpm[HpmDualIssue] = 4'd3;
    repeat (4) @(negedge clk);
    hpm = '0;
    // Increments are registered, so the last cycle's lands one cycle later
    @(negedge clk);
    expect_csr("mhpmcounter3 counts its event", Mhpmcounter3, 64'd12);
    expect_csr("mhpmcounter4 with no event", Mhpmcounter4, 64'd7);
    csr_write(Mhpmcounter11, 64'd9);
    expect_csr("mhpmcounter11 reads zero", Mhpmcounter11, 64'd0);
    csr_write(Mcountinhibit, 64'h8);
    hpm[HpmDualIssue] = 4'd3;
    repeat (2) @(negedge clk);
    hpm = '0;
    expect_csr("mhpmcounter3 inhibited", Mhpmcounter3, 64'd12);
    csr_write(Mcountinhibit, '0);
    csr_write(Mhpmevent3, '0);
  endtask

  task automatic test_pmp();
    // Byte-wise legalization in pmpcfg0
    // Entry 0 TOR RWX, entry 1 W without R kept at 0, entry 2 reserved bits dropped
    expect_flush("pmpcfg0 change", Pmpcfg0, 64'h0000_0000_0063_020F, 1'b1);
    expect_csr("pmpcfg0 legalized", Pmpcfg0, 64'h0000_0000_0003_000F);
    check("ctx pmp cfg0", ctx.pmp.cfg[0], 8'h0F);
    csr_write(Pmpcfg0, 64'h0000_0000_0003_030F);
    csr_write(Pmpcfg0, 64'h0000_0000_0003_020F);
    expect_csr("W without R keeps previous byte", Pmpcfg0, 64'h0000_0000_0003_030F);

    // Addresses keep 38 bits
    csr_write(Pmpaddr0, '1);
    expect_csr("pmpaddr0 width", Pmpaddr0, 64'h0000_003F_FFFF_FFFF);
    expect_flush("pmpaddr0 same value", Pmpaddr0, '1, 1'b1);
    expect_flush("pmpaddr1 change", Pmpaddr0 + 12'd1, 64'h2000_0400, 1'b1);
    csr_write(Pmpaddr0 + 12'd2, 64'h2000_0800);
    csr_write(Pmpaddr0 + 12'd4, 64'h2000_1000);

    // Lock entry 2 as TOR and entry 5 as NA4
    csr_write(Pmpcfg0, 64'h0000_9100_0089_0F0F);
    expect_csr("pmpcfg0 locked", Pmpcfg0, 64'h0000_9100_0089_0F0F);
    expect_flush("locked cfg byte ignored", Pmpcfg0, 64'h0000_9100_0009_0F0F, 1'b1);
    expect_csr("locked cfg kept", Pmpcfg0, 64'h0000_9100_0089_0F0F);
    csr_write(Pmpcfg0, 64'h0000_1100_0000_0F0B);
    expect_csr("other bytes still written", Pmpcfg0, 64'h0000_9100_0089_0F0B);
    expect_flush("pmpaddr2 locked", Pmpaddr0 + 12'd2, 64'h1, 1'b1);
    expect_csr("pmpaddr2 kept", Pmpaddr0 + 12'd2, 64'h2000_0800);
    expect_flush("pmpaddr1 below locked TOR", Pmpaddr0 + 12'd1, 64'h1, 1'b1);
    expect_csr("pmpaddr1 kept", Pmpaddr0 + 12'd1, 64'h2000_0400);
    expect_flush("pmpaddr4 below locked NA4", Pmpaddr0 + 12'd4, 64'h3000_0000, 1'b1);
    expect_csr("pmpaddr4 written", Pmpaddr0 + 12'd4, 64'h3000_0000);
    check("ctx pmp addr4", 64'(ctx.pmp.addr[4]), 64'h3000_0000);

    // pmpcfg2 holds entries 8..15
    csr_write(Pmpcfg2, 64'h1F00_0000_0000_0018);
    expect_csr("pmpcfg2", Pmpcfg2, 64'h1F00_0000_0000_0018);
    check("ctx pmp cfg8", ctx.pmp.cfg[8], 8'h18);
    check("ctx pmp cfg15", ctx.pmp.cfg[15], 8'h1F);
    csr_write(Pmpaddr0 + 12'd15, 64'hABCD);
    expect_csr("pmpaddr15", Pmpaddr0 + 12'd15, 64'hABCD);

    // Entries past 15 read zero
    csr_write(12'h3A4, '1);
    expect_csr("pmpcfg4 reads zero", 12'h3A4, '0);
    csr_write(12'h3C0, '1);
    expect_csr("pmpaddr16 reads zero", 12'h3C0, '0);
    expect_csr("pmpaddr63 reads zero", 12'h3EF, '0);
  endtask

  task automatic test_mlnspec();
    csr_write(Mlnspec, 64'd2);
    csr_ahead(Mlnspec);
    csr_req = '{valid: 1'b1, op: CsrSet, addr: Mlnspec, wdata: '0, read: 1'b1, write: 1'b0};
    #1;
    check("large simultaneous", csr_rdata, 64'd2);
    check("small simultaneous reads exclusive", small_csr_rdata, 64'd1);
    check("small build legal", small_csr_illegal, 1'b0);
    @(negedge clk);
    csr_req = '0;
    check("ctx policy", ctx.policy, PolicySimultaneous);
    check("small ctx policy", small_ctx.policy, PolicyExclusive);
    csr_write(Mlnspec, 64'd3);
    expect_csr("policy 3 not written", Mlnspec, 64'd2);
    csr_write(Mlnspec, 64'd1);
    expect_csr("exclusive", Mlnspec, 64'd1);
    csr_write(Mlnspec, 64'hFFFF_FFFF_FFFF_FFFC);
    expect_csr("off from upper bits", Mlnspec, 64'd0);
  endtask

  // ---------------------------------------------------------------------------
  // Debug mode
  // ---------------------------------------------------------------------------

  // A trap request at W as the pipeline makes it; checks the handler PC and
  // whether it enters debug mode with the given dcsr.cause
  task automatic debug_trap(input string what, input logic is_interrupt, input logic [4:0] cause,
                            input logic ebreak, input pc_t epc, input pc_t expected_pc,
                            input logic expected_entry, input logic [2:0] expected_cause);
    trap_req = '{
        valid: 1'b1,
        is_interrupt: is_interrupt,
        cause: cause,
        tval: 64'h5A,
        epc: epc,
        ebreak: ebreak,
        access_load: 1'b0,
        access_store: 1'b0
    };
    #1;
    check({what, " pc"}, trap_pc, expected_pc);
    check({what, " entry"}, debug_entry, expected_entry);
    if (expected_entry) begin
      check({what, " cause"}, debug_cause, expected_cause);
    end
    @(negedge clk);
    trap_req = '0;
    shadow_cycle();
  endtask

  task automatic do_dret(input pc_t expected_pc);
    dret = 1'b1;
    #1;
    check("dret target", xret_pc, expected_pc);
    @(negedge clk);
    dret = 1'b0;
    shadow_cycle();
  endtask

  task automatic test_debug();
    xlen_t first;
    xlen_t second;
    pmp_state_t pmp_before_halt;

    // Outside debug mode the debug CSRs do not exist, and dcsr resets to M
    check("not in debug mode", ctx.debug_mode, 1'b0);
    expect_illegal("dcsr outside debug mode", Dcsr, 1'b0);
    expect_illegal("dpc outside debug mode", Dpc, 1'b1);
    expect_illegal("dscratch0 outside debug mode", Dscratch0, 1'b0);
    expect_illegal("dscratch1 outside debug mode", Dscratch1, 1'b0);

    // A halt request is raised as an interrupt that no enable masks
    csr_write(Mlnspec, 64'd1);
    csr_write(Mstatus, '0);
    csr_write(Mcause, 64'h11);
    csr_write(Mepc, 64'h22);
    pmp_before_halt = ctx.pmp;
    debug_req = 1'b1;
    @(negedge clk);
    @(negedge clk);
    check("halt request pending", irq_pending, 1'b1);
    check("halt request cause", irq_cause, DebugHaltCause);
    check("halt request wakes wfi", wfi_wake, 1'b1);
    debug_trap("halt request", 1'b1, DebugHaltCause, 1'b0, 64'h8000_1234, DmHaltAddress, 1'b1, 3'd3);
    check("in debug mode", ctx.debug_mode, 1'b1);
    check("debug mode runs in M", ctx.priv, PrivM);
    check("no speculation in debug mode", ctx.policy, PolicyOff);
    // Walks of cancelled accesses are still judged by the real PMP state
    check("PMP registers kept in debug mode", 64'(ctx.pmp == pmp_before_halt), 64'd1);
    check("request ignored while halted", irq_pending, 1'b0);
    debug_req = 1'b0;
    expect_csr("mlnspec keeps its value", Mlnspec, 64'd1);
    expect_csr("mcause kept on entry", Mcause, 64'h11);
    expect_csr("mepc kept on entry", Mepc, 64'h22);
    expect_csr("dcsr after halt", Dcsr,
               DcsrDebugver4 | DcsrMprven | (64'd3 << DcsrCauseLsb) | 64'd3);
    expect_csr("dpc after halt", Dpc, 64'h8000_1234);

    // Scratch registers, WARL fields of dcsr and dpc
    csr_write(Dscratch0, 64'hDEAD_BEEF_0000_0001);
    csr_write(Dscratch1, 64'h0000_0000_CAFE_0002);
    expect_csr("dscratch0", Dscratch0, 64'hDEAD_BEEF_0000_0001);
    expect_csr("dscratch1", Dscratch1, 64'h0000_0000_CAFE_0002);
    csr_write(Dcsr, '1);
    expect_csr("dcsr writable fields", Dcsr,
               DcsrDebugver4 | DcsrMprven | (64'd3 << DcsrCauseLsb) | DcsrWritable);
    csr_write(Dcsr, 64'h2);
    expect_csr("dcsr reserved prv kept", Dcsr,
               DcsrDebugver4 | DcsrMprven | (64'd3 << DcsrCauseLsb) | 64'd3);
    csr_write(Dpc, 64'h8000_2001);
    expect_csr("dpc bit 0", Dpc, 64'h8000_2000);

    // Exceptions in debug mode go to the debug module and write no CSR
    debug_trap("illegal in debug mode", 1'b0, ExcIllegalInstr, 1'b0, 64'h810, DmExceptionAddress,
               1'b0, 3'd0);
    debug_trap("ebreak in debug mode", 1'b0, BreakpointCause, 1'b1, 64'h814, DmHaltAddress, 1'b0,
               3'd0);
    check("still in debug mode", ctx.debug_mode, 1'b1);
    expect_csr("mcause kept in debug mode", Mcause, 64'h11);
    expect_csr("dpc kept in debug mode", Dpc, 64'h8000_2000);

    // stopcount stops mcycle in debug mode only
    csr_write(Dcsr, DcsrStopcount | 64'd3);
    csr_read(Mcycle, first);
    csr_read(Mcycle, second);
    check("mcycle stopped", second, first);

    csr_write(Dcsr, 64'd3);
    csr_read(Mcycle, first);
    csr_read(Mcycle, second);
    check("mcycle runs without stopcount", second != first, 1'b1);

    // Interrupts are masked in debug mode
    irq_mtimer = 1'b1;
    csr_write(Mie, 64'h80);
    @(negedge clk);
    @(negedge clk);
    check("interrupt masked in debug mode", irq_pending, 1'b0);

    // dret to U with a step: MPRV clears, speculation stays off for the step,
    // and the machine timer, open in U, stays masked without stepie
    csr_write(Mstatus, 64'h0002_0000);
    check("mprv ignored in debug mode", 64'(ctx.data_priv), 64'(PrivM));
    csr_write(Dcsr, DcsrStep | 64'd0);
    do_dret(64'h8000_2000);
    check("dret leaves debug mode", ctx.debug_mode, 1'b0);
    check("PMP registers after dret", 64'(ctx.pmp == pmp_before_halt), 64'd1);
    check("dret to U", ctx.priv, PrivU);
    check("step armed", debug_step, 1'b1);
    check("no speculation in a step", ctx.policy, PolicyOff);
    check("mprv cleared below M", 64'(ctx.data_priv), 64'(PrivU));
    check("interrupt masked in step", irq_pending, 1'b0);

    // One instruction retires, then the halt follows with cause step
    retire_count = 2'd1;
    @(negedge clk);
    retire_count = 2'd0;
    #1;
    check("step done pending", irq_pending, 1'b1);
    check("step done cause", irq_cause, DebugHaltCause);
    @(negedge clk);
    debug_trap("step", 1'b1, DebugHaltCause, 1'b0, 64'h8000_2004, DmHaltAddress, 1'b1, 3'd4);
    expect_csr("dcsr after step", Dcsr,
               DcsrDebugver4 | DcsrMprven | (64'd4 << DcsrCauseLsb) | DcsrStep | 64'd0);
    expect_csr("dpc after step", Dpc, 64'h8000_2004);
    check("step ends", debug_step, 1'b0);
    check("interrupts masked in debug mode", irq_pending, 1'b0);

    // With stepie the interrupt is taken in the step, and the halt follows at the handler
    csr_write(Mtvec, 64'h8000_3000);
    csr_write(Dcsr, DcsrStep | DcsrStepie | 64'd3);
    do_dret(64'h8000_2004);
    #1;
    check("interrupt open with stepie", irq_pending, 1'b0);
    csr_write(Mstatus, 64'h8);
    #1;
    check("interrupt pending with stepie", irq_pending, 1'b1);
    check("interrupt cause with stepie", irq_cause, IrqMTimer);
    debug_trap("interrupt in step", 1'b1, IrqMTimer, 1'b0, 64'h8000_2004, 64'h8000_3000, 1'b0, 3'd0);
    irq_mtimer = 1'b0;
    #1;
    check("halt at the handler pending", irq_pending, 1'b1);
    debug_trap("halt at handler", 1'b1, DebugHaltCause, 1'b0, 64'h8000_3000, DmHaltAddress, 1'b1,
               3'd4);
    expect_csr("dpc at handler", Dpc, 64'h8000_3000);
    expect_csr("mcause of the interrupt", Mcause, InterruptBit | 64'd7);

    // ebreak enters debug mode only where dcsr.ebreak* says so
    csr_write(Dcsr, 64'd3);
    do_dret(64'h8000_3000);
    debug_trap("ebreak without ebreakm", 1'b0, BreakpointCause, 1'b1, 64'h8000_3008, 64'h8000_3000,
               1'b0, 3'd0);
    expect_csr("breakpoint exception", Mcause, 64'd3);
    csr_write(Mstatus, '0);
    debug_req = 1'b1;
    @(negedge clk);
    @(negedge clk);
    debug_trap("second halt", 1'b1, DebugHaltCause, 1'b0, 64'h8000_3000, DmHaltAddress, 1'b1, 3'd3);
    debug_req = 1'b0;
    csr_write(Dcsr, DcsrEbreakm | 64'd3);
    do_dret(64'h8000_3000);
    debug_trap("ebreak with ebreakm", 1'b0, BreakpointCause, 1'b1, 64'h8000_300C, DmHaltAddress, 1'b1,
               3'd1);
    expect_csr("dpc at ebreak", Dpc, 64'h8000_300C);
    expect_csr("mcause not written by ebreak entry", Mcause, 64'd3);

    // A trigger with action 1 enters debug mode, one with action 0 is a breakpoint
    csr_write(Dcsr, 64'd3);
    do_dret(64'h8000_300C);
    debug_trap("trigger action 0", 1'b0, BreakpointCause, 1'b0, 64'h8000_3010, 64'h8000_3000, 1'b0,
               3'd0);
    debug_trap("trigger action 1", 1'b0, ExcTriggerDebug, 1'b0, 64'h8000_3014, DmHaltAddress, 1'b1,
               3'd2);
    csr_write(Dcsr, 64'd3);
    do_dret(64'h8000_3014);
    csr_write(Mlnspec, '0);
    csr_write(Mie, '0);
    csr_write(Mtvec, '0);
  endtask

  // Events in the shadow cycle of a CSR write: an interrupt and a halt request
  // that arrive then stay pending and are taken once, and slot events do not
  // count while the others do
  task automatic write_into_shadow(input xlen_t value);
    csr_ahead(Mscratch);
    csr_req = '{valid: 1'b1, op: CsrWrite, addr: Mscratch, wdata: value, read: 1'b1, write: 1'b1};
    @(negedge clk);
    csr_req = '0;
    shadow  = 1'b1;
    #1;
  endtask

  task automatic leave_shadow();
    @(negedge clk);
    shadow = 1'b0;
    shadow_cycles++;
    #1;
  endtask

  task automatic test_shadow();
    csr_write(Mtvec, 64'h8000_4000);
    csr_write(Mie, 64'h80);
    csr_write(Mstatus, 64'h8);
    check("nothing pending before", irq_pending, 1'b0);

    // The timer line rises with a CSR write, so it is first pending in the shadow cycle
    irq_mtimer = 1'b1;
    write_into_shadow(64'h1);
    check("interrupt pending in the shadow cycle", irq_pending, 1'b1);
    leave_shadow();
    check("interrupt still pending after the shadow cycle", irq_pending, 1'b1);
    check("interrupt cause after the shadow cycle", irq_cause, IrqMTimer);
    take_trap("interrupt from the shadow cycle", 1'b1, IrqMTimer, '0, 64'h8000_0100,
              64'h8000_4000);
    #1;
    check("interrupt taken once", irq_pending, 1'b0);
    expect_csr("mepc of the interrupt", Mepc, 64'h8000_0100);
    expect_csr("mcause of the interrupt", Mcause, InterruptBit | 64'd7);
    irq_mtimer = 1'b0;
    csr_write(Mie, '0);

    // The halt request rises with a CSR write in the same way
    debug_req = 1'b1;
    write_into_shadow(64'h2);
    check("halt pending in the shadow cycle", irq_pending, 1'b1);
    check("halt cause in the shadow cycle", irq_cause, DebugHaltCause);
    check("no entry in the shadow cycle", ctx.debug_mode, 1'b0);
    leave_shadow();
    check("halt still pending after the shadow cycle", irq_pending, 1'b1);
    debug_trap("halt from the shadow cycle", 1'b1, DebugHaltCause, 1'b0, 64'h8000_4000,
               DmHaltAddress, 1'b1, 3'd3);
    #1;
    check("halt taken once", irq_pending, 1'b0);
    check("halted", ctx.debug_mode, 1'b1);
    debug_req = 1'b0;
    expect_csr("dpc of the halt", Dpc, 64'h8000_4000);
    do_dret(64'h8000_4000);

    // Slot events count nothing in a shadow cycle, the others do
    csr_write(Mhpmevent3, 64'(HpmDualIssue));
    csr_write(Mhpmevent4, 64'(HpmL1iMiss));
    csr_write(Mhpmcounter3, '0);
    csr_write(Mhpmcounter4, '0);
    hpm[HpmDualIssue] = 4'd2;
    hpm[HpmL1iMiss] = 4'd3;
    @(negedge clk);
    shadow_cycle();
    hpm = '0;
    @(negedge clk);
    expect_csr("slot event skips the shadow cycle", Mhpmcounter3, 64'd2);
    expect_csr("other event counts in the shadow cycle", Mhpmcounter4, 64'd6);
    csr_write(Mhpmevent3, '0);
    csr_write(Mhpmevent4, '0);
    csr_write(Mtvec, '0);
    csr_write(Mstatus, '0);
    check("shadow cycles driven", shadow_cycles > 100, 1'b1);
  endtask

  // Reset in the middle of a write sequence, then an access in the first cycle
  task automatic test_reset_mid_traffic();
    csr_write(Mscratch, 64'h77);
    csr_write(Mtvec, 64'h0000_0000_8000_0100);
    csr_ahead(Mscratch);
    csr_req = '{
        valid: 1'b1,
        op: CsrWrite,
        addr: Mscratch,
        wdata: 64'h99,
        read: 1'b1,
        write: 1'b1
    };
    retire_count = 2'd2;
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    quiet();
    @(negedge clk);
    rst_n = 1'b1;
    expect_csr("mscratch after reset", Mscratch, '0);
    expect_csr("minstret after reset", Minstret, '0);
    expect_csr("mtvec after reset", Mtvec, '0);
    check("priv after reset", ctx.priv, PrivM);
  endtask

  initial begin
    do_reset();
    test_reset_values();
    test_warl_fields();
    test_illegal_access();
    test_traps();
    test_interrupts();
    test_interrupts_random(200);
    test_counters();
    test_mlnspec();
    test_pmp();
    test_debug();
    test_shadow();
    test_reset_mid_traffic();
    do_reset();
    expect_csr("pmp locks cleared by reset", Pmpcfg0, '0);

    $display("mln_priv: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "mln_priv smoke test failed");
    end
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "mln_priv smoke test timed out");
  end

endmodule
