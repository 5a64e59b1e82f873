// Integer pipeline types shared by issue, execute and retire

package mln_pipe_pkg;

  localparam int unsigned NumSlots = 2;
  localparam int unsigned NumReadPorts = 4;
  localparam int unsigned NumWritePorts = 2;

  // Bypass producers, youngest first. Slot 0 of the issuing pair comes first,
  // then the two slots of E1, E2, E3 and W, then the divide completion port.
  localparam int unsigned NumProducers = 10;
  localparam int unsigned ProducerIssue = 0;
  localparam int unsigned ProducerInFlight = 1;
  localparam int unsigned ProducerDivide = 9;

  // Stage at whose end an in-flight result is known
  typedef enum logic [1:0] {
    ResultEarly,
    ResultLate,
    ResultLong,
    ResultNone
  } result_kind_e;

  // Where an operand not captured at issue is picked up later. E1 tags are
  // resolved while the consumer is in E1 and E2 tags while it is in E2, each
  // relative to the consumer's position at that time.
  typedef enum logic [2:0] {
    OperandReady,
    OperandE1FromW0,
    OperandE1FromW1,
    OperandE2Cascade,
    OperandE2FromE3Slot0,
    OperandE2FromE3Slot1,
    OperandE2FromW0,
    OperandE2FromW1
  } operand_src_e;

  // One slot of a stage register from E1 to W
  typedef struct packed {
    logic                valid;
    mln_pkg::uop_t       uop;
    result_kind_e        kind;
    logic                late;
    logic                barrier;
    operand_src_e        src_a;
    operand_src_e        src_b;
    mln_pkg::xlen_t      operand_a;
    mln_pkg::xlen_t      operand_b;
    mln_pkg::xlen_t      result;
    mln_pkg::pc_t        next_pc;
    logic                performed;
    mln_pkg::exception_t mem_exception;
    logic                mem_write;
    mln_pkg::xlen_t      mem_vaddr;
    mln_pkg::paddr_t     mem_paddr;
    mln_pkg::xlen_t      mem_wdata;

    // Speculation: thread, program order, the DQ position of a replay, NA
    // operands, and a replayed branch found mispredicted in E1
    logic                behind;
    mln_pkg::seq_t       seq;
    mln_pkg::na_tag_t    tag;
    logic                na_a;
    logic                na_b;
    logic                mispredicted;

    // Load-store result registered into W
    logic                 deferred;
    logic                 mshr_wait;
    mln_pkg::mshr_index_t mshr_index;
    logic                 poisoned;
    logic                 sq_full;
    mln_pkg::sq_index_t   sq_index;
    mln_pkg::sq_pointer_t sq_age;

    // Third operand of a fused multiply-add
    mln_pkg::xlen_t       operand_c;
    logic                 na_c;
  } pipe_entry_t;

  // An in-flight instruction as seen by the bypass select of one operand
  typedef struct packed {
    logic                write;
    mln_pkg::reg_index_t rd;
    logic                ready;
    operand_src_e        source;
    logic                memory;
    logic                behind;
    logic                na;
  } producer_t;

  // The one W slot with an FP destination, from which an FP operand can be
  // forwarded when its value is already in a register
  typedef struct packed {
    logic                writer;
    logic                slot;
    mln_pkg::reg_index_t rd;
    logic                registered;
    logic                behind;
  } fp_writer_t;

  // Outcome of the W stage for the trace
  typedef struct packed {
    logic           valid;
    logic           is_interrupt;
    logic [4:0]     cause;
    mln_pkg::xlen_t tval;
    mln_pkg::pc_t   epc;
    logic           debug;
  } trap_info_t;

  function automatic logic operand_in_e1(operand_src_e source);
    return source inside {OperandE1FromW0, OperandE1FromW1};
  endfunction

  // Operand of a consumer in E1, picked up from W where its source says so
  function automatic mln_pkg::xlen_t pick_in_e1(operand_src_e source, mln_pkg::xlen_t operand,
                                                mln_pkg::xlen_t w_slot0, mln_pkg::xlen_t w_slot1);
    mln_pkg::xlen_t value;
    unique case (source)
      OperandE1FromW0: value = w_slot0;
      OperandE1FromW1: value = w_slot1;
      default: value = operand;
    endcase
    return value;
  endfunction

  function automatic logic pick_na_in_e1(operand_src_e source, logic na, logic w_slot0,
                                         logic w_slot1);
    logic value;
    unique case (source)
      OperandE1FromW0: value = w_slot0;
      OperandE1FromW1: value = w_slot1;
      default: value = na;
    endcase
    return value;
  endfunction

  function automatic logic operand_in_e2(operand_src_e source);
    return source inside {OperandE2Cascade, OperandE2FromE3Slot0, OperandE2FromE3Slot1,
                          OperandE2FromW0, OperandE2FromW1};
  endfunction

  // The op goes to the LSU pipe
  function automatic logic is_memory(mln_pkg::unit_e unit, logic exception);
    return unit == mln_pkg::UnitLsu && !exception;
  endfunction

  // A memory op that reads or writes memory, so not a fence
  function automatic logic is_access(mln_pkg::unit_e unit, logic exception,
                                     mln_pkg::lsu_op_e lsu_op);
    return is_memory(unit, exception) && lsu_op inside {
        mln_pkg::LsuLoad, mln_pkg::LsuStore, mln_pkg::LsuLr, mln_pkg::LsuSc, mln_pkg::LsuAmo};
  endfunction

  // A store of the behind thread, with its stage's own valid
  function automatic logic is_replayed_store(logic valid, logic behind, mln_pkg::unit_e unit,
                                              mln_pkg::lsu_op_e lsu_op);
    return valid && behind && unit == mln_pkg::UnitLsu && lsu_op == mln_pkg::LsuStore;
  endfunction

  function automatic logic is_serializing(mln_pkg::exec_class_e exec_class, logic exception);
    return exec_class == mln_pkg::ClassSerializing || exception;
  endfunction

  // A fault from fetch or decode, ecall or ebreak: with speculation it issues
  // without waiting for the pipeline and defers poisoned
  function automatic logic is_deferred_fault(mln_pkg::unit_e unit, mln_pkg::sys_op_e sys_op,
                                              logic exception);
    return exception ||
        (unit == mln_pkg::UnitSys && sys_op inside {mln_pkg::SysEcall, mln_pkg::SysEbreak});
  endfunction

  // Serializing ops that end in a trap or a refetch, so nothing issues behind them
  function automatic logic is_barrier(mln_pkg::unit_e unit, mln_pkg::lsu_op_e lsu_op,
                                      logic exception);
    return exception || unit inside {mln_pkg::UnitCsr, mln_pkg::UnitSys} ||
        (unit == mln_pkg::UnitLsu && lsu_op inside {mln_pkg::LsuFenceI, mln_pkg::LsuSfenceVma});
  endfunction

  function automatic result_kind_e result_kind(mln_pkg::unit_e unit, logic exception, logic late);
    result_kind_e kind;
    if (exception) begin
      kind = ResultNone;
    end else begin
      unique case (unit)
        mln_pkg::UnitAlu:                   kind = late ? ResultLate : ResultEarly;
        mln_pkg::UnitBranch:                kind = ResultEarly;
        mln_pkg::UnitLsu, mln_pkg::UnitMul: kind = ResultLong;
        default:                            kind = ResultNone;
      endcase
    end
    return kind;
  endfunction

  // The result of an in-flight entry is NA: an operand it read was NA, or it
  // is a load that deferred
  function automatic logic result_na(logic na_a, logic na_b, logic na_c, logic deferred);
    return na_a || na_b || na_c || deferred;
  endfunction

  // The FPU output register holds the result of every FPU op in W but a
  // divide or square root, and the W register that of an FP load
  function automatic fp_writer_t fp_writer(logic valid, mln_pkg::unit_e unit,
                                           mln_pkg::fpu_op_e fpu_op, logic exception, logic rd_fp,
                                           logic rd_write, mln_pkg::reg_index_t rd, logic behind,
                                           logic slot);
    logic fpu;
    logic load;
    fpu  = valid && unit == mln_pkg::UnitFpu && !exception;
    load = valid && unit == mln_pkg::UnitLsu && rd_fp;
    return '{
        writer: valid && rd_fp && rd_write,
        slot: slot,
        rd: rd,
        registered: (fpu && !(fpu_op inside {mln_pkg::FpuDiv, mln_pkg::FpuSqrt})) ||
        (load && !exception),
        behind: behind
    };
  endfunction

  function automatic mln_pkg::pc_t fallthrough(mln_pkg::pc_t pc, logic compressed);
    return pc + (compressed ? mln_pkg::pc_t'(2) : mln_pkg::pc_t'(4));
  endfunction

endpackage
