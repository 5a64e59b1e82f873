// Privilege unit CSR map, field layouts and helpers

package mln_priv_pkg;

  typedef logic [11:0] csr_addr_t;

  // Address fields: lowest privilege allowed, and read-only when both access bits are set
  // Instructions added to minstret in one cycle: a whole epoch at its commit
  localparam int unsigned InstretWidth = 20;
  typedef logic [InstretWidth-1:0] instret_t;

  localparam int unsigned CsrPrivField = 8;
  localparam int unsigned CsrAccessField = 10;
  localparam logic [1:0] CsrAccessReadOnly = 2'b11;

  // Supervisor CSRs
  localparam csr_addr_t CsrSstatus = 12'h100;
  localparam csr_addr_t CsrSie = 12'h104;
  localparam csr_addr_t CsrStvec = 12'h105;
  localparam csr_addr_t CsrScounteren = 12'h106;
  localparam csr_addr_t CsrSenvcfg = 12'h10A;
  localparam csr_addr_t CsrSscratch = 12'h140;
  localparam csr_addr_t CsrSepc = 12'h141;
  localparam csr_addr_t CsrScause = 12'h142;
  localparam csr_addr_t CsrStval = 12'h143;
  localparam csr_addr_t CsrSip = 12'h144;
  localparam csr_addr_t CsrSatp = 12'h180;

  // Machine CSRs
  localparam csr_addr_t CsrMvendorid = 12'hF11;
  localparam csr_addr_t CsrMarchid = 12'hF12;
  localparam csr_addr_t CsrMimpid = 12'hF13;
  localparam csr_addr_t CsrMhartid = 12'hF14;
  localparam csr_addr_t CsrMconfigptr = 12'hF15;
  localparam csr_addr_t CsrMstatus = 12'h300;
  localparam csr_addr_t CsrMisa = 12'h301;
  localparam csr_addr_t CsrMedeleg = 12'h302;
  localparam csr_addr_t CsrMideleg = 12'h303;
  localparam csr_addr_t CsrMie = 12'h304;
  localparam csr_addr_t CsrMtvec = 12'h305;
  localparam csr_addr_t CsrMcounteren = 12'h306;
  localparam csr_addr_t CsrMenvcfg = 12'h30A;
  localparam csr_addr_t CsrMscratch = 12'h340;
  localparam csr_addr_t CsrMepc = 12'h341;
  localparam csr_addr_t CsrMcause = 12'h342;
  localparam csr_addr_t CsrMtval = 12'h343;
  localparam csr_addr_t CsrMip = 12'h344;

  // Debug-mode CSRs
  localparam csr_addr_t CsrDcsr = 12'h7B0;
  localparam csr_addr_t CsrDpc = 12'h7B1;
  localparam csr_addr_t CsrDscratch0 = 12'h7B2;
  localparam csr_addr_t CsrDscratch1 = 12'h7B3;

  // Counter and event blocks, selected by address bits [11:5]
  localparam int unsigned CounterIndexWidth = 5;
  localparam int unsigned NumCounters = 32;
  localparam logic [6:0] CsrUserCounterBlock = 7'h60;  // 0xC00..0xC1F
  localparam logic [6:0] CsrMachineCounterBlock = 7'h58;  // 0xB00..0xB1F
  localparam logic [6:0] CsrEventBlock = 7'h19;  // 0x320..0x33F

  typedef logic [CounterIndexWidth-1:0] counter_index_t;
  typedef logic [NumCounters-1:0] counter_vector_t;

  localparam counter_index_t CounterCycle = 5'd0;
  localparam counter_index_t CounterTime = 5'd1;
  localparam counter_index_t CounterInstret = 5'd2;
  localparam int unsigned FirstHpmCounter = 3;
  localparam int unsigned LastHpmCounter = 10;
  localparam counter_index_t FirstHpmIndex = 5'd3;

  // Counters that exist: cycle, instret and hpm 3..10
  localparam counter_vector_t CountersImplemented = 32'h0000_07FD;

  // Events that the issue stage and the DTLB count from a pipeline slot in the
  // cycle of the slot, which count nothing in a shadow cycle. Speculation
  // control registers its events, so a W event of the decision cycle reaches
  // the counters in the shadow cycle and must not be dropped there.
  localparam logic [mln_pkg::NumHpmEvents-1:0] HpmSlotEvents = mln_pkg::NumHpmEvents'(
      (64'd1 << mln_pkg::HpmCascadedPair) | (64'd1 << mln_pkg::HpmDtlbMiss) |
      (64'd1 << mln_pkg::HpmBranchMispredict) | (64'd1 << mln_pkg::HpmDualIssue) |
      (64'd1 << mln_pkg::HpmLoadUseBubble) | (64'd1 << mln_pkg::HpmFpRetired) |
      (64'd1 << mln_pkg::HpmFpFmaIssued) | (64'd1 << mln_pkg::HpmFpReplayed));

  // PMP blocks, selected by address bits [11:4]
  localparam logic [7:0] CsrPmpcfgBlock = 8'h3A;  // 0x3A0..0x3AF
  localparam logic [7:0] CsrPmpaddrBlock = 8'h3B;  // 0x3B0..0x3BF, entries 0..15
  localparam logic [7:0] CsrPmpaddrHighFirst = 8'h3C;  // entries 16..63 read zero
  localparam logic [7:0] CsrPmpaddrHighLast = 8'h3E;
  localparam int unsigned PmpEntriesPerCfg = 8;
  localparam int unsigned PmpCfgGroups = mln_pkg::NumPmpEntries / PmpEntriesPerCfg;
  localparam int unsigned PmpAddrWidth = mln_pkg::PaWidth - 2;
  localparam int unsigned PmpCfgWidth = $bits(mln_pkg::pmp_cfg_t);

  // misa: MXL 64, extensions A C I M S U
  localparam mln_pkg::xlen_t MisaValue = 64'h8000_0000_0014_1105;

  // ---------------------------------------------------------------------------
  // mstatus
  // ---------------------------------------------------------------------------

  localparam int unsigned MstatusSie = 1;
  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusSpie = 5;
  localparam int unsigned MstatusMpie = 7;
  localparam int unsigned MstatusSpp = 8;
  localparam int unsigned MstatusMpp = 11;
  localparam int unsigned MstatusMprv = 17;
  localparam int unsigned MstatusSum = 18;
  localparam int unsigned MstatusMxr = 19;
  localparam int unsigned MstatusTvm = 20;
  localparam int unsigned MstatusTw = 21;
  localparam int unsigned MstatusTsr = 22;
  localparam int unsigned MstatusUxl = 32;
  localparam int unsigned MstatusSxl = 34;

  localparam logic [1:0] XlenEncoding64 = 2'd2;
  localparam logic [1:0] PrivReserved = 2'b10;

  // sstatus shows SIE, SPIE, SPP, SUM, MXR and UXL
  localparam mln_pkg::xlen_t SstatusMask = 64'h0000_0003_000C_0122;

  typedef struct packed {
    logic           tsr;
    logic           tw;
    logic           tvm;
    logic           mxr;
    logic           sum;
    logic           mprv;
    mln_pkg::priv_e mpp;
    logic           spp;
    logic           mpie;
    logic           spie;
    logic           mie;
    logic           sie;
  } status_t;

  function automatic mln_pkg::xlen_t mstatus_value(status_t status);
    mln_pkg::xlen_t value;
    value = '0;
    value[MstatusSie] = status.sie;
    value[MstatusMie] = status.mie;
    value[MstatusSpie] = status.spie;
    value[MstatusMpie] = status.mpie;
    value[MstatusSpp] = status.spp;
    value[MstatusMpp+:2] = status.mpp;
    value[MstatusMprv] = status.mprv;
    value[MstatusSum] = status.sum;
    value[MstatusMxr] = status.mxr;
    value[MstatusTvm] = status.tvm;
    value[MstatusTw] = status.tw;
    value[MstatusTsr] = status.tsr;
    value[MstatusUxl+:2] = XlenEncoding64;
    value[MstatusSxl+:2] = XlenEncoding64;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Trap vectors, delegation and interrupts
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [mln_pkg::XLen-3:0] base;
    logic                     vector_mode;
  } tvec_t;

  localparam int unsigned NumExcCauses = 16;
  localparam int unsigned NumIrqCauses = 17;
  localparam int unsigned CauseWidth = 5;

  typedef logic [NumExcCauses-1:0] exc_vector_t;
  typedef logic [NumIrqCauses-1:0] irq_vector_t;

  // medeleg: everything but ecall from M and the reserved codes
  localparam exc_vector_t MedelegWritable = 16'hB3FF;

  // Interrupt bits: SSI, MSI, STI, MTI, SEI, MEI and the bus-error interrupt
  localparam irq_vector_t MieWritable = 17'h1_0AAA;
  localparam irq_vector_t MidelegWritable = 17'h1_0222;

  // Interrupt priority, highest first
  localparam int unsigned NumIrqLines = 7;
  localparam logic [NumIrqLines-1:0][CauseWidth-1:0] IrqPriorityOrder = {
    mln_pkg::IrqBusError,
    mln_pkg::IrqSTimer,
    mln_pkg::IrqSSoft,
    mln_pkg::IrqSExt,
    mln_pkg::IrqMTimer,
    mln_pkg::IrqMSoft,
    mln_pkg::IrqMExt
  };

  // Highest-priority cause in a non-empty set of pending, enabled interrupts
  function automatic logic [CauseWidth-1:0] irq_highest(irq_vector_t irq_set);
    logic [CauseWidth-1:0] cause;
    cause = IrqPriorityOrder[NumIrqLines-1];
    for (int k = NumIrqLines - 1; k >= 0; k--) begin
      if (irq_set[IrqPriorityOrder[k]]) begin
        cause = IrqPriorityOrder[k];
      end
    end
    return cause;
  endfunction

  // Interrupt to take and its cause
  typedef struct packed {
    logic                  valid;
    logic [CauseWidth-1:0] cause;
  } irq_request_t;

  // Pending, enabled interrupts that the mode lets through. M-level ones
  // are taken below M or with mstatus.MIE, delegated ones in U, or in S with
  // mstatus.SIE, and the M group goes first.
  function automatic irq_request_t irq_select(irq_vector_t pending, irq_vector_t delegated,
                                              mln_pkg::priv_e priv, logic global_mie,
                                              logic global_sie);
    irq_request_t request;
    irq_vector_t machine_set;
    irq_vector_t supervisor_set;
    logic machine_enabled;
    logic supervisor_enabled;

    machine_enabled = (priv != mln_pkg::PrivM) || global_mie;
    supervisor_enabled = (priv == mln_pkg::PrivU) || ((priv == mln_pkg::PrivS) && global_sie);
    machine_set = machine_enabled ? (pending & ~delegated) : '0;
    supervisor_set = supervisor_enabled ? (pending & delegated) : '0;

    request.valid = |machine_set || |supervisor_set;
    request.cause = (|machine_set) ? irq_highest(machine_set) : irq_highest(supervisor_set);
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // dcsr
  // ---------------------------------------------------------------------------

  localparam logic [3:0] DebugVersion = 4'd4;

  localparam int unsigned DcsrPrv = 0;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned DcsrCause = 6;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrEbreaks = 13;
  localparam int unsigned DcsrEbreakm = 15;
  localparam int unsigned DcsrDebugver = 28;

  // Writable fields only; the others are constants of this hart
  typedef struct packed {
    logic                    ebreakm;
    logic                    ebreaks;
    logic                    ebreaku;
    logic                    stepie;
    logic                    stopcount;
    mln_pkg::debug_cause_e   cause;
    logic                    step;
    mln_pkg::priv_e          prv;
  } dcsr_t;

  function automatic mln_pkg::xlen_t dcsr_value(dcsr_t dcsr);
    mln_pkg::xlen_t value;
    value = '0;
    value[DcsrPrv+:2] = dcsr.prv;
    value[DcsrStep] = dcsr.step;
    value[DcsrCause+:3] = dcsr.cause;
    value[DcsrStopcount] = dcsr.stopcount;
    value[DcsrStepie] = dcsr.stepie;
    value[DcsrEbreaku] = dcsr.ebreaku;
    value[DcsrEbreaks] = dcsr.ebreaks;
    value[DcsrEbreakm] = dcsr.ebreakm;
    value[DcsrDebugver+:4] = DebugVersion;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Custom CSRs
  // ---------------------------------------------------------------------------

  localparam int unsigned MlnerrWidth = 2;
  localparam logic [1:0] PolicyReserved = 2'd3;

  // ---------------------------------------------------------------------------
  // CSR instruction result
  // ---------------------------------------------------------------------------

  function automatic mln_pkg::xlen_t csr_apply(mln_pkg::csr_op_e op, mln_pkg::xlen_t old_value,
                                               mln_pkg::xlen_t operand);
    case (op)
      mln_pkg::CsrSet:   return old_value | operand;
      mln_pkg::CsrClear: return old_value & ~operand;
      default:           return operand;
    endcase
  endfunction

endpackage
