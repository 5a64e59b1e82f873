// Mullion-CPU shared parameters and types

package mln_pkg;

  // ---------------------------------------------------------------------------
  // Builds
  // ---------------------------------------------------------------------------

  typedef enum logic {
    BuildLarge = 1'b0,
    BuildSmall = 1'b1
  } build_e;

  typedef struct packed {
    logic        has_simultaneous;
    int unsigned num_checkpoints;
    int unsigned dq_entries;
    int unsigned sq_entries;
    int unsigned num_mshrs;
    int unsigned l1d_sets;
    int unsigned l1i_sets;
  } cfg_t;

  localparam cfg_t CfgLarge = '{
      has_simultaneous: 1'b1,
      num_checkpoints: 2,
      dq_entries: 64,
      sq_entries: 48,
      num_mshrs: 8,
      l1d_sets: 128,
      l1i_sets: 128
  };

  localparam cfg_t CfgSmall = '{
      has_simultaneous: 1'b0,
      num_checkpoints: 1,
      dq_entries: 32,
      sq_entries: 24,
      num_mshrs: 4,
      l1d_sets: 64,
      l1i_sets: 64
  };

  function automatic cfg_t build_cfg(build_e build);
    return (build == BuildSmall) ? CfgSmall : CfgLarge;
  endfunction

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned XLen = 64;
  localparam int unsigned VaWidth = 39;
  localparam int unsigned PaWidth = 40;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned VpnWidth = VaWidth - PageOffsetWidth;
  localparam int unsigned PpnWidth = PaWidth - PageOffsetWidth;
  localparam int unsigned AsidWidth = 16;

  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = PaWidth - LineOffsetWidth;
  localparam int unsigned LineWidth = LineBytes * 8;
  localparam int unsigned FetchBytes = 16;
  localparam int unsigned FetchWidth = FetchBytes * 8;

  // Sized for the large build; the small build uses the low entries only
  localparam int unsigned MaxDqEntries = 64;
  localparam int unsigned DqIndexWidth = 6;
  localparam int unsigned MaxSqEntries = 48;
  localparam int unsigned SqIndexWidth = 6;
  localparam int unsigned MaxMshrs = 8;
  localparam int unsigned MshrIndexWidth = 3;
  localparam int unsigned NumEpochs = 2;
  localparam int unsigned EpochWidth = 1;
  localparam int unsigned SeqWidth = 16;

  localparam int unsigned GhistWidth = 12;
  localparam int unsigned RasEntries = 16;
  localparam int unsigned RasPointerWidth = 4;

  localparam int unsigned NumPmpEntries = 16;
  localparam int unsigned NumTriggers = 4;

  typedef logic [XLen-1:0] xlen_t;
  typedef logic [XLen-1:0] pc_t;
  typedef logic [PaWidth-1:0] paddr_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [VpnWidth-1:0] vpn_t;
  typedef logic [PpnWidth-1:0] ppn_t;
  typedef logic [AsidWidth-1:0] asid_t;
  typedef logic [4:0] reg_index_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [GhistWidth-1:0] ghist_t;
  typedef logic [SqIndexWidth-1:0] sq_index_t;
  typedef logic [SqIndexWidth:0] sq_pointer_t;
  typedef logic [NumEpochs-1:0] epoch_mask_t;
  typedef logic [DqIndexWidth-1:0] dq_index_t;
  typedef logic [MshrIndexWidth-1:0] mshr_index_t;

  // ---------------------------------------------------------------------------
  // Physical memory attributes
  // ---------------------------------------------------------------------------

  // Everything below 2 GiB is I/O: uncached, never speculative, exactly once
  localparam paddr_t MainMemoryBase = 40'h00_8000_0000;

  function automatic logic pma_is_io(paddr_t addr);
    return addr < MainMemoryBase;
  endfunction

  // Debug module range, inside I/O; instructions come from it in debug mode only
  localparam paddr_t DebugRegionBase = 40'h00_0000_0000;
  localparam int unsigned DebugRegionSize = 4096;

  function automatic logic in_debug_region(paddr_t addr);
    paddr_t offset;
    offset = addr - DebugRegionBase;
    return offset < paddr_t'(DebugRegionSize);
  endfunction

  // ---------------------------------------------------------------------------
  // Privilege, traps and interrupts
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PrivU = 2'b00,
    PrivS = 2'b01,
    PrivM = 2'b11
  } priv_e;

  typedef enum logic [4:0] {
    ExcInstrMisaligned  = 5'd0,
    ExcInstrAccessFault = 5'd1,
    ExcIllegalInstr     = 5'd2,
    ExcBreakpoint       = 5'd3,
    ExcLoadMisaligned   = 5'd4,
    ExcLoadAccessFault  = 5'd5,
    ExcStoreMisaligned  = 5'd6,
    ExcStoreAccessFault = 5'd7,
    ExcEcallU           = 5'd8,
    ExcEcallS           = 5'd9,
    ExcEcallM           = 5'd11,
    ExcInstrPageFault   = 5'd12,
    ExcLoadPageFault    = 5'd13,
    ExcStorePageFault   = 5'd15,
    // A trigger hit with action 1; mln_priv turns it into a debug entry
    ExcTriggerDebug     = 5'd24
  } exc_cause_e;

  typedef enum logic [4:0] {
    IrqSSoft   = 5'd1,
    IrqMSoft   = 5'd3,
    IrqSTimer  = 5'd5,
    IrqMTimer  = 5'd7,
    IrqSExt    = 5'd9,
    IrqMExt    = 5'd11,
    IrqBusError = 5'd16
  } irq_cause_e;

  // A halt request or the end of a step travels to W as an interrupt with
  // this cause, which no interrupt line uses
  localparam logic [4:0] DebugHaltCause = 5'd31;

  // An icount trigger that has run out travels to W the same way, and
  // mln_priv turns it back into the exception or debug entry it stands for
  localparam logic [4:0] TriggerCountCause = 5'd30;

  // dcsr.cause
  typedef enum logic [2:0] {
    DebugCauseNone    = 3'd0,
    DebugCauseEbreak  = 3'd1,
    DebugCauseTrigger = 3'd2,
    DebugCauseHaltReq = 3'd3,
    DebugCauseStep    = 3'd4
  } debug_cause_e;

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
    xlen_t      tval;
  } exception_t;

  // ---------------------------------------------------------------------------
  // Triggers
  // ---------------------------------------------------------------------------

  // mcontrol6 match values the core implements
  typedef enum logic [1:0] {
    TriggerMatchEqual    = 2'd0,
    TriggerMatchNapot    = 2'd1,
    TriggerMatchAtLeast  = 2'd2,
    TriggerMatchLessThan = 2'd3
  } trigger_match_e;

  // One address trigger as fetch and the LSU compare it. The enables already
  // include the current privilege, debug mode and tcontrol.mte. care_mask has
  // a one on every address bit that the match looks at.
  typedef struct packed {
    logic           execute;
    logic           load;
    logic           store;
    logic           enter_debug;
    trigger_match_e match;
    xlen_t          address;
    xlen_t          care_mask;
  } trigger_address_cfg_t;

  typedef struct packed {
    trigger_address_cfg_t [NumTriggers-1:0] trigger;
  } trigger_cfg_t;

  // ---------------------------------------------------------------------------
  // Custom CSRs and their fields
  // ---------------------------------------------------------------------------

  localparam logic [11:0] CsrMlnspec = 12'h7C0;
  localparam logic [11:0] CsrMlnerr = 12'h7C1;

  typedef enum logic [1:0] {
    PolicyOff          = 2'd0,
    PolicyExclusive    = 2'd1,
    PolicySimultaneous = 2'd2
  } spec_policy_e;

  // mlnerr bits; write one to clear
  localparam int unsigned ErrFillStoreBit = 0;
  localparam int unsigned ErrWriteRespBit = 1;

  // ---------------------------------------------------------------------------
  // Micro-op
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    UnitNone,
    UnitAlu,
    UnitBranch,
    UnitMul,
    UnitDiv,
    UnitLsu,
    UnitCsr,
    UnitSys,
    UnitFpu
  } unit_e;

  typedef enum logic [3:0] {
    AluAdd,
    AluSub,
    AluSll,
    AluSlt,
    AluSltu,
    AluXor,
    AluSrl,
    AluSra,
    AluOr,
    AluAnd
  } alu_op_e;

  typedef enum logic [2:0] {
    BrEq,
    BrNe,
    BrLt,
    BrGe,
    BrLtu,
    BrGeu,
    BrJal,
    BrJalr
  } branch_op_e;

  typedef enum logic [1:0] {
    MulLow,
    MulHigh,
    MulHighSignedUnsigned,
    MulHighUnsigned
  } mul_op_e;

  typedef enum logic [1:0] {
    DivSigned,
    DivUnsigned,
    RemSigned,
    RemUnsigned
  } div_op_e;

  typedef enum logic [3:0] {
    LsuLoad,
    LsuStore,
    LsuLr,
    LsuSc,
    LsuAmo,
    LsuFence,
    LsuFenceI,
    LsuSfenceVma
  } lsu_op_e;

  typedef enum logic [3:0] {
    AmoSwap,
    AmoAdd,
    AmoXor,
    AmoAnd,
    AmoOr,
    AmoMin,
    AmoMax,
    AmoMinu,
    AmoMaxu
  } amo_op_e;

  typedef enum logic [1:0] {
    Size1 = 2'd0,
    Size2 = 2'd1,
    Size4 = 2'd2,
    Size8 = 2'd3
  } mem_size_e;

  typedef enum logic [1:0] {
    CsrWrite = 2'd1,
    CsrSet   = 2'd2,
    CsrClear = 2'd3
  } csr_op_e;

  typedef enum logic [2:0] {
    SysEcall,
    SysEbreak,
    SysMret,
    SysSret,
    SysWfi,
    SysDret
  } sys_op_e;

  typedef enum logic [4:0] {
    FpuMadd,
    FpuMsub,
    FpuNmsub,
    FpuNmadd,
    FpuAdd,
    FpuSub,
    FpuMul,
    FpuDiv,
    FpuSqrt,
    FpuSgnj,
    FpuSgnjn,
    FpuSgnjx,
    FpuMin,
    FpuMax,
    FpuCvtFF,
    FpuCvtFI,
    FpuCvtIF,
    FpuMvXF,
    FpuMvFX,
    FpuEq,
    FpuLt,
    FpuLe,
    FpuClass
  } fpu_op_e;

  typedef enum logic [1:0] {
    OpaRs1,
    OpaPc,
    OpaZero
  } opa_sel_e;

  typedef enum logic [1:0] {
    OpbRs2,
    OpbImm,
    OpbInstrLength
  } opb_sel_e;

  // How speculation control may treat an instruction
  typedef enum logic [1:0] {
    ClassDeferrable,
    ClassRetirable,
    ClassSerializing
  } exec_class_e;

  typedef enum logic [2:0] {
    BtbBranch,
    BtbJump,
    BtbCall,
    BtbReturn,
    BtbIndirect,
    BtbIndirectCall
  } btb_kind_e;

  // Prediction made in fetch, carried to the branch unit for checking and update
  typedef struct packed {
    logic                       taken;
    pc_t                        target;
    logic                       btb_hit;
    btb_kind_e                  kind;
    logic                       low_confidence;
    logic                       choice_taken;
    logic                       direction_taken;
    ghist_t                     history;
    logic [RasPointerWidth-1:0] ras_pointer;
  } bp_pred_t;

  typedef struct packed {
    logic        valid;
    pc_t         pc;
    logic [31:0] insn;
    logic        compressed;
    unit_e       unit;
    exec_class_e exec_class;

    // Operands
    reg_index_t  rs1;
    reg_index_t  rs2;
    reg_index_t  rs3;
    reg_index_t  rd;
    logic        rs1_read;
    logic        rs2_read;
    logic        rs3_read;
    logic        rd_write;
    logic        rs1_fp;
    logic        rs2_fp;
    logic        rs3_fp;
    logic        rd_fp;
    opa_sel_e    opa_sel;
    opb_sel_e    opb_sel;
    logic [31:0] imm;

    // Operation
    logic        word;
    alu_op_e     alu_op;
    branch_op_e  branch_op;
    mul_op_e     mul_op;
    div_op_e     div_op;
    lsu_op_e     lsu_op;
    amo_op_e     amo_op;
    mem_size_e   mem_size;
    logic        mem_unsigned;
    logic        aq;
    logic        rl;
    csr_op_e     csr_op;
    logic [11:0] csr_addr;
    logic        csr_imm;
    sys_op_e     sys_op;
    fpu_op_e     fpu_op;
    logic        fp_double;
    logic [2:0]  fp_rm;

    // Prediction and faults found in front of issue
    bp_pred_t    pred;
    exception_t  exception;
  } uop_t;

  // ---------------------------------------------------------------------------
  // Fetch to decode
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic        valid;
    pc_t         pc;
    logic [31:0] insn;
    logic        compressed;
    bp_pred_t    pred;
    exception_t  exception;
  } fetch_insn_t;

  typedef enum logic [2:0] {
    RedirectMispredict,
    RedirectTrap,
    RedirectReturn,
    RedirectRefetch,
    RedirectFail
  } redirect_cause_e;

  // A repairing redirect also restores the global history and the return-stack
  // pointer to the values that were in effect just before the instruction at pc
  typedef struct packed {
    logic                       valid;
    pc_t                        pc;
    redirect_cause_e            cause;
    logic                       repair;
    ghist_t                     history;
    logic [RasPointerWidth-1:0] ras_pointer;
  } redirect_t;

  // Branch unit result, sent to fetch at resolution in E1
  typedef struct packed {
    logic      valid;
    pc_t       pc;
    logic      compressed;
    btb_kind_e kind;
    logic      conditional;
    logic      taken;
    pc_t       target;
    logic      mispredict;
    bp_pred_t  pred;
  } bp_update_t;

  // ---------------------------------------------------------------------------
  // FPU
  // ---------------------------------------------------------------------------

  // Floating-point flags, fflags order
  typedef struct packed {
    logic invalid;
    logic divide_by_zero;
    logic overflow;
    logic underflow;
    logic inexact;
  } fp_flags_t;

  typedef logic [3:0] fpu_tag_t;

  // fp_double gives the format of the FP result, or of the FP source for
  // results that go to an integer register. CvtFF converts from the other
  // format. int_word and int_unsigned give the integer side of conversions.
  // rm is resolved (never dynamic). Operands are whole register values, with
  // single values NaN-boxed; an integer source is in operand_a.
  typedef struct packed {
    fpu_op_e  op;
    logic     fp_double;
    logic     int_word;
    logic     int_unsigned;
    logic [2:0] rm;
    xlen_t    operand_a;
    xlen_t    operand_b;
    xlen_t    operand_c;
    fpu_tag_t tag;
  } fpu_req_t;

  // FP results are NaN-boxed when single; integer results are sign-extended
  // from 32 bits for word and single-format results
  typedef struct packed {
    xlen_t     result;
    fp_flags_t flags;
    fpu_tag_t  tag;
  } fpu_rsp_t;

  localparam int unsigned FpuLatency = 4;

  // ---------------------------------------------------------------------------
  // Translation
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    AccessRead,
    AccessWrite,
    AccessExecute
  } access_e;

  typedef enum logic [1:0] {
    Page4K = 2'd0,
    Page2M = 2'd1,
    Page1G = 2'd2
  } page_size_e;

  typedef struct packed {
    logic       dirty;
    logic       accessed;
    logic       global_page;
    logic       user;
    logic       execute;
    logic       write;
    logic       read;
  } pte_perm_t;

  typedef struct packed {
    vpn_t       vpn;
    asid_t      asid;
    ppn_t       ppn;
    page_size_e page_size;
    pte_perm_t  perm;
  } tlb_entry_t;

  typedef enum logic [3:0] {
    SatpBare = 4'd0,
    SatpSv39 = 4'd8
  } satp_mode_e;

  typedef struct packed {
    satp_mode_e mode;
    asid_t      asid;
    logic [43:0] ppn;
  } satp_t;

  typedef enum logic [1:0] {
    PmpOff   = 2'd0,
    PmpTor   = 2'd1,
    PmpNa4   = 2'd2,
    PmpNapot = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic      lock;
    logic [1:0] reserved;
    pmp_mode_e mode;
    logic      execute;
    logic      write;
    logic      read;
  } pmp_cfg_t;

  typedef struct packed {
    pmp_cfg_t [NumPmpEntries-1:0]         cfg;
    logic [NumPmpEntries-1:0][PaWidth-3:0] addr;
  } pmp_state_t;

  // Privilege state every unit may need
  typedef struct packed {
    priv_e        priv;
    priv_e        data_priv;
    satp_t        satp;
    logic         sum;
    logic         mxr;
    logic         tvm;
    logic         tw;
    logic         tsr;
    logic [1:0]   fs;
    spec_policy_e policy;
    logic         debug_mode;
    logic         single_issue;
    pmp_state_t   pmp;
  } csr_ctx_t;

  // Walk request from the ITLB; the DTLB walks inside the MMU
  typedef struct packed {
    vpn_t    vpn;
    access_e access;
    logic    ad_allowed;
  } walk_req_t;

  typedef struct packed {
    tlb_entry_t entry;
    logic       page_fault;
    logic       access_fault;
    logic       ad_needed;
  } walk_rsp_t;

  // DTLB lookup result, valid the cycle after the request
  typedef struct packed {
    logic       hit;
    paddr_t     paddr;
    logic       page_fault;
    logic       access_fault;
    logic       ad_needed;
  } dtlb_rsp_t;

  // Page-table access through the L1D port. compare_swap is high while the
  // walker holds a decided swap, offered or not, and is read without valid.
  typedef struct packed {
    paddr_t addr;
    logic   compare_swap;
    xlen_t  expected;
    xlen_t  swap_data;
  } ptw_req_t;

  typedef struct packed {
    xlen_t data;
    logic  access_fault;
  } ptw_rsp_t;

  typedef struct packed {
    logic  all_addresses;
    logic  all_asids;
    vpn_t  vpn;
    asid_t asid;
  } tlb_flush_t;

  // ---------------------------------------------------------------------------
  // Pipeline to load-store unit, privilege unit
  // ---------------------------------------------------------------------------

  // Memory operation entering E1; the LSU adds base and offset itself
  typedef struct packed {
    logic        valid;
    lsu_op_e     op;
    amo_op_e     amo_op;
    mem_size_e   size;
    logic        mem_unsigned;
    logic        aq;
    logic        rl;
    xlen_t       base;
    logic [31:0] offset;
    xlen_t       store_data;
    logic        rs1_zero;
    logic        rs2_zero;
    seq_t        seq;
    epoch_t      epoch;

    // Speculation: the op belongs to an uncommitted epoch, or is replayed by
    // the behind thread, or runs in scout mode. An NA base or store value is
    // not known yet; the LSU only books the op's place in the store queue.
    logic        speculative;
    logic        behind;
    logic        scout;
    logic        base_na;
    logic        data_na;
    sq_index_t   sq_index;
    sq_pointer_t sq_age;
  } lsu_req_t;

  // Result of the memory operation leaving E3
  typedef struct packed {
    logic       valid;
    xlen_t      data;
    xlen_t      vaddr;
    paddr_t     paddr;
    logic       mem_write;
    xlen_t      mem_wdata;
    exception_t exception;

    // The load has no data yet (miss, line still filling, or a forward from a
    // store whose data is NA) and defers, waiting on MSHR mshr_index if
    // mshr_wait is set. A poisoned op was not performed because it needs
    // non-speculative mode (I/O region, A/D update).
    logic        deferred;
    logic        mshr_wait;
    mshr_index_t mshr_index;
    logic        poisoned;
    logic        sq_full;
    sq_index_t   sq_index;
    sq_pointer_t sq_age;
  } lsu_rsp_t;

  // The one load parked at W after it left E3 with deferred set. mshr_held:
  // it now owns or shares an MSHR, so it may defer. done: it finished with
  // data or an exception, for a load that is not allowed to defer.
  typedef struct packed {
    logic       mshr_held;
    mshr_index_t mshr_index;
    logic       done;
    xlen_t      data;
    exception_t exception;
  } lsu_park_t;

  typedef struct packed {
    logic        valid;
    csr_op_e     op;
    logic [11:0] addr;
    xlen_t       wdata;
    logic        read;
    logic        write;
  } csr_req_t;

  typedef struct packed {
    logic       valid;
    logic       is_interrupt;
    logic [4:0] cause;
    xlen_t      tval;
    pc_t        epc;
    logic       ebreak;
    // The trap comes from a data access that reads, writes or, for an AMO, both
    logic       access_load;
    logic       access_store;
  } trap_req_t;

  // ---------------------------------------------------------------------------
  // Store queue and deferred queue entries
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SqFree,
    SqSpeculative,
    SqCommitted
  } sq_state_e;

  typedef struct packed {
    sq_state_e  state;
    epoch_t     epoch;
    logic       addr_known;
    logic       data_known;
    logic       io;
    paddr_t     paddr;
    logic [7:0] byte_mask;
    xlen_t      data;
  } sq_entry_t;

  typedef struct packed {
    uop_t       uop;
    xlen_t      rs1_value;
    xlen_t      rs2_value;
    xlen_t      rs3_value;
    logic       rs1_na;
    logic       rs2_na;
    logic       rs3_na;
    sq_index_t  sq_index;
    sq_pointer_t sq_age;
    logic       poisoned;
    exc_cause_e poison_cause;
    seq_t       seq;
    logic        mshr_wait;
    mshr_index_t mshr_index;
  } dq_entry_t;

  // Producer tag carried by an NA register
  typedef struct packed {
    logic      dq;
    dq_index_t entry;
  } na_tag_t;

  // ---------------------------------------------------------------------------
  // Speculation events
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ModeNonSpeculative,
    ModeSpeculative,
    ModeReexecute,
    ModeScout
  } spec_mode_e;

  typedef enum logic [3:0] {
    FailNone,
    FailMispredictYoung,
    FailMispredictAll,
    FailSnoop,
    FailEviction,
    FailAlias,
    FailPoison,
    FailInterrupt,
    FailPartialOverlap,
    FailScout
  } fail_cause_e;

  // Commit and fail as seen by the memory system. Epoch numbers name a DQ;
  // oldest_epoch says which of them is the older one.
  typedef struct packed {
    spec_mode_e  mode;
    epoch_t      oldest_epoch;
    epoch_t      current_epoch;
    logic        commit;
    epoch_t      commit_epoch;
    logic        fail;
    epoch_mask_t fail_epochs;
  } spec_ctl_t;

  // A fail found by the memory system: the named epoch and every younger one
  typedef struct packed {
    logic        valid;
    fail_cause_e cause;
    epoch_t      epoch;
  } spec_fail_req_t;

  // The store at W, in program order: committed at once when not speculative,
  // else tagged with its epoch
  typedef struct packed {
    logic   valid;
    logic   speculative;
    epoch_t epoch;
  } sq_retire_t;

  // ---------------------------------------------------------------------------
  // hpm events (mhpmeventN value selects one)
  // ---------------------------------------------------------------------------

  typedef enum logic [5:0] {
    HpmNone               = 6'd0,
    HpmCyclesNonSpec      = 6'd1,
    HpmCyclesSpec         = 6'd2,
    HpmCyclesReexecute    = 6'd3,
    HpmCyclesScout        = 6'd4,
    HpmCheckpointTake     = 6'd5,
    HpmCommit             = 6'd6,
    HpmFailMispredict     = 6'd7,
    HpmFailSnoop          = 6'd8,
    HpmFailAlias          = 6'd9,
    HpmFailPoison         = 6'd10,
    HpmFailInterrupt      = 6'd11,
    HpmFailOther          = 6'd12,
    HpmDeferred           = 6'd13,
    HpmReplayed           = 6'd14,
    HpmScoutEntry         = 6'd15,
    HpmCascadedPair       = 6'd16,
    HpmMshrOccupancy      = 6'd17,
    HpmMissOutstanding    = 6'd18,
    HpmRedirectLatencyCkpt = 6'd19,
    HpmRedirectCountCkpt  = 6'd20,
    HpmRedirectLatencyCommitted = 6'd21,
    HpmRedirectCountCommitted = 6'd22,
    HpmL1dMiss            = 6'd23,
    HpmL1iMiss            = 6'd24,
    HpmDtlbMiss           = 6'd25,
    HpmItlbMiss           = 6'd26,
    HpmBranchMispredict   = 6'd27,
    HpmDualIssue          = 6'd28,
    HpmLoadUseBubble      = 6'd29,
    HpmStoreDrain         = 6'd30,
    HpmWalk               = 6'd31,
    HpmFpRetired          = 6'd32,
    HpmFpFmaIssued        = 6'd33,
    HpmFpDivBusy          = 6'd34,
    HpmFpReplayed         = 6'd35
  } hpm_event_e;

  localparam int unsigned NumHpmEvents = 36;
  localparam int unsigned HpmIncrementWidth = 4;

  // Increment of every event this cycle, indexed by hpm_event_e
  typedef logic [NumHpmEvents-1:0][HpmIncrementWidth-1:0] hpm_increments_t;

  // ---------------------------------------------------------------------------
  // AXI4, 128-bit data
  // ---------------------------------------------------------------------------

  localparam int unsigned AxiAddrWidth = PaWidth;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiUserWidth = 1;
  localparam int unsigned NumReadIds = 8;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  localparam logic [1:0] AxiBurstIncr = 2'b01;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [AxiUserWidth-1:0] user;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    logic    aw_valid;
    axi_ax_t aw;
    logic    w_valid;
    axi_w_t  w;
    logic    b_ready;
    logic    ar_valid;
    axi_ax_t ar;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // ---------------------------------------------------------------------------
  // Cache to bus interface
  // ---------------------------------------------------------------------------

  localparam int unsigned FillTagWidth = 4;
  localparam int unsigned BeatsPerLine = LineBytes / AxiStrbWidth;

  typedef struct packed {
    line_addr_t              line;
    logic [FillTagWidth-1:0] tag;
    logic                    unique_copy;
    logic                    prefetch;
  } fill_req_t;

  typedef struct packed {
    logic [FillTagWidth-1:0] tag;
    logic [1:0]              beat;
    logic [AxiDataWidth-1:0] data;
    logic                    error;
    logic                    last;
  } fill_beat_t;

  typedef struct packed {
    line_addr_t           line;
    logic [LineWidth-1:0] data;
  } writeback_req_t;

  typedef struct packed {
    logic       write;
    paddr_t     addr;
    mem_size_e  size;
    xlen_t      wdata;
  } uncached_req_t;

  typedef struct packed {
    xlen_t rdata;
    logic  error;
  } uncached_rsp_t;

  // ---------------------------------------------------------------------------
  // Retire trace
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic        valid;
    logic        speculative;
    logic        behind;
    epoch_t      epoch;
    seq_t        seq;
    pc_t         pc;
    logic [31:0] insn;
    priv_e       priv;
    logic        rd_write;
    logic        rd_late;
    logic        rd_fp;
    reg_index_t  rd;
    xlen_t       rd_wdata;
    logic        mem_write;
    xlen_t       mem_vaddr;
    paddr_t      mem_paddr;
    mem_size_e   mem_size;
    xlen_t       mem_wdata;
    logic        trap;
    logic        is_interrupt;
    logic [4:0]  cause;
    xlen_t       tval;
    logic        debug;
  } trace_retire_t;

  typedef struct packed {
    logic       valid;
    paddr_t     paddr;
    logic [7:0] byte_mask;
    xlen_t      data;
  } trace_drain_t;

  typedef struct packed {
    logic        commit;
    logic        fail;
    epoch_t      epoch;
    epoch_mask_t fail_epochs;
    fail_cause_e fail_cause;
  } trace_event_t;

  // Register write of an operation that finishes after it retired
  typedef struct packed {
    logic       valid;
    seq_t       seq;
    logic       rd_fp;
    reg_index_t rd;
    xlen_t      wdata;
  } trace_late_t;

  typedef struct packed {
    trace_retire_t [1:0] retire;
    trace_late_t         late;
    trace_drain_t        drain;
    trace_event_t        spec_event;
  } trace_t;

endpackage
