// Decode stage against an instruction table and an RVC expansion table

module mln_decode_tb;

  import mln_pkg::*;

  localparam int unsigned InstancesPerRow = 3000;
  localparam int unsigned NumRandomWords = 200000;
  localparam int unsigned NumFaultChecks = 20000;
  localparam int unsigned NumStreamCycles = 200000;

  int unsigned errors = 0;

  // -------------------------------------------------------------------------
  // Instruction table, from the RV64IMAFDC, Zicsr, Zifencei and privileged
  // instruction listings
  // -------------------------------------------------------------------------

  typedef enum {
    ImmNone,
    ImmI,
    ImmS,
    ImmB,
    ImmU,
    ImmJ,
    ImmShift6,
    ImmShift5,
    ImmCsr
  } imm_format_e;

  typedef struct {
    string       name;
    bit [31:0]   mask;
    bit [31:0]   match;
    unit_e       unit;
    exec_class_e exec_class;
    imm_format_e imm_format;
    bit          rs1_read;
    bit          rs2_read;
    bit          writes_rd;
    opa_sel_e    opa_sel;
    opb_sel_e    opb_sel;
    bit          word;
    alu_op_e     alu_op;
    branch_op_e  branch_op;
    mul_op_e     mul_op;
    div_op_e     div_op;
    lsu_op_e     lsu_op;
    amo_op_e     amo_op;
    mem_size_e   mem_size;
    bit          mem_unsigned;
    bit          ordering_bits;
    csr_op_e     csr_op;
    bit          csr_imm;
    sys_op_e     sys_op;
    bit          fp;
    bit          rs3_read;
    bit          rs1_fp;
    bit          rs2_fp;
    bit          rs3_fp;
    bit          rd_fp;
    fpu_op_e     fpu_op;
    bit          fp_double;
    bit          has_rm;
  } row_t;

  row_t table_rows[$];
  int unsigned row_hits[];

  function automatic row_t blank_row(string name, bit [31:0] mask, bit [31:0] match, unit_e unit);
    row_t row;
    row.name = name;
    row.mask = mask;
    row.match = match;
    row.unit = unit;
    row.exec_class = ClassDeferrable;
    row.imm_format = ImmNone;
    row.rs1_read = 0;
    row.rs2_read = 0;
    row.writes_rd = 0;
    row.opa_sel = OpaRs1;
    row.opb_sel = OpbRs2;
    row.word = 0;
    row.alu_op = AluAdd;
    row.branch_op = BrEq;
    row.mul_op = MulLow;
    row.div_op = DivSigned;
    row.lsu_op = LsuLoad;
    row.amo_op = AmoSwap;
    row.mem_size = Size1;
    row.mem_unsigned = 0;
    row.ordering_bits = 0;
    row.csr_op = csr_op_e'(0);
    row.csr_imm = 0;
    row.sys_op = SysEcall;
    row.fp = 0;
    row.rs3_read = 0;
    row.rs1_fp = 0;
    row.rs2_fp = 0;
    row.rs3_fp = 0;
    row.rd_fp = 0;
    row.fpu_op = FpuMadd;
    row.fp_double = 0;
    row.has_rm = 0;
    return row;
  endfunction

  function automatic void add_alu_register(string name, bit [31:0] match, alu_op_e op, bit word);
    row_t row = blank_row(name, 32'hfe00707f, match, UnitAlu);
    row.rs1_read = 1;
    row.rs2_read = 1;
    row.writes_rd = 1;
    row.alu_op = op;
    row.word = word;
    table_rows.push_back(row);
  endfunction

  function automatic void add_alu_immediate(string name, bit [31:0] mask, bit [31:0] match,
                                            alu_op_e op, bit word, imm_format_e imm_format);
    row_t row = blank_row(name, mask, match, UnitAlu);
    row.rs1_read = 1;
    row.writes_rd = 1;
    row.opb_sel = OpbImm;
    row.imm_format = imm_format;
    row.alu_op = op;
    row.word = word;
    table_rows.push_back(row);
  endfunction

  function automatic void add_upper(string name, bit [31:0] match, opa_sel_e opa_sel);
    row_t row = blank_row(name, 32'h0000007f, match, UnitAlu);
    row.exec_class = ClassRetirable;
    row.writes_rd = 1;
    row.opa_sel = opa_sel;
    row.opb_sel = OpbImm;
    row.imm_format = ImmU;
    table_rows.push_back(row);
  endfunction

  function automatic void add_branch(string name, bit [31:0] match, branch_op_e op);
    row_t row = blank_row(name, 32'h0000707f, match, UnitBranch);
    row.rs1_read   = 1;
    row.rs2_read   = 1;
    row.imm_format = ImmB;
    row.branch_op  = op;
    table_rows.push_back(row);
  endfunction

  function automatic void add_load(string name, bit [31:0] match, mem_size_e size, bit is_unsigned);
    row_t row = blank_row(name, 32'h0000707f, match, UnitLsu);
    row.rs1_read = 1;
    row.writes_rd = 1;
    row.opb_sel = OpbImm;
    row.imm_format = ImmI;
    row.lsu_op = LsuLoad;
    row.mem_size = size;
    row.mem_unsigned = is_unsigned;
    table_rows.push_back(row);
  endfunction

  function automatic void add_store(string name, bit [31:0] match, mem_size_e size);
    row_t row = blank_row(name, 32'h0000707f, match, UnitLsu);
    row.rs1_read = 1;
    row.rs2_read = 1;
    row.opb_sel = OpbImm;
    row.imm_format = ImmS;
    row.lsu_op = LsuStore;
    row.mem_size = size;
    table_rows.push_back(row);
  endfunction

  function automatic void add_muldiv(string name, bit [31:0] match, unit_e unit, bit [1:0] op,
                                     bit word);
    row_t row = blank_row(name, 32'hfe00707f, match, unit);
    row.rs1_read = 1;
    row.rs2_read = 1;
    row.writes_rd = 1;
    row.word = word;
    row.mul_op = (unit == UnitMul) ? mul_op_e'(op) : MulLow;
    row.div_op = (unit == UnitDiv) ? div_op_e'(op) : DivSigned;
    table_rows.push_back(row);
  endfunction

  function automatic void add_atomic(string name, bit [31:0] mask, bit [31:0] match, lsu_op_e op,
                                     amo_op_e amo_op, mem_size_e size);
    row_t row = blank_row(name, mask, match, UnitLsu);
    row.exec_class = ClassSerializing;
    row.rs1_read = 1;
    row.rs2_read = (op != LsuLr);
    row.writes_rd = 1;
    row.opb_sel = OpbImm;
    row.lsu_op = op;
    row.amo_op = amo_op;
    row.mem_size = size;
    row.ordering_bits = 1;
    table_rows.push_back(row);
  endfunction

  function automatic void add_csr(string name, bit [31:0] match, csr_op_e op, bit uses_imm);
    row_t row = blank_row(name, 32'h0000707f, match, UnitCsr);
    row.exec_class = ClassSerializing;
    row.rs1_read = !uses_imm;
    row.writes_rd = 1;
    row.opa_sel = uses_imm ? OpaZero : OpaRs1;
    row.opb_sel = OpbImm;
    row.imm_format = uses_imm ? ImmCsr : ImmNone;
    row.csr_op = op;
    row.csr_imm = uses_imm;
    table_rows.push_back(row);
  endfunction

  function automatic void add_system(string name, bit [31:0] match, sys_op_e op);
    row_t row = blank_row(name, 32'hffffffff, match, UnitSys);
    row.exec_class = ClassSerializing;
    row.sys_op = op;
    table_rows.push_back(row);
  endfunction

  // FP rows; the letters of sources give the register files read (f or x)
  function automatic row_t fp_row(string name, bit [31:0] mask, bit [31:0] match, fpu_op_e op,
                                  bit is_double, string sources, bit fp_destination, bit has_rm);
    row_t row = blank_row(name, mask, match, UnitFpu);
    row.fp = 1;
    row.fpu_op = op;
    row.fp_double = is_double;
    row.has_rm = has_rm;
    row.writes_rd = 1;
    row.rd_fp = fp_destination;
    row.rs1_read = (sources.len() > 0);
    row.rs2_read = (sources.len() > 1);
    row.rs3_read = (sources.len() > 2);
    row.rs1_fp = (sources.len() > 0) && (sources[0] == "f");
    row.rs2_fp = (sources.len() > 1) && (sources[1] == "f");
    row.rs3_fp = (sources.len() > 2) && (sources[2] == "f");
    return row;
  endfunction

  function automatic void build_fp_table();
    row_t row;
    for (bit [1:0] format = 0; format < 2; format++) begin
      bit is_double = format[0];
      bit [31:0] fmt = {5'b0, format, 25'b0};
      string suffix = is_double ? ".d" : ".s";
      string integer_names[4] = '{"w", "wu", "l", "lu"};

      row = blank_row(is_double ? "fld" : "flw", 32'h0000707f, is_double ? 32'h3007 : 32'h2007,
                      UnitLsu);
      row.fp = 1;
      row.rs1_read = 1;
      row.writes_rd = 1;
      row.rd_fp = 1;
      row.opb_sel = OpbImm;
      row.imm_format = ImmI;
      row.lsu_op = LsuLoad;
      row.mem_size = is_double ? Size8 : Size4;
      table_rows.push_back(row);

      row = blank_row(is_double ? "fsd" : "fsw", 32'h0000707f, is_double ? 32'h3027 : 32'h2027,
                      UnitLsu);
      row.fp = 1;
      row.rs1_read = 1;
      row.rs2_read = 1;
      row.rs2_fp = 1;
      row.opb_sel = OpbImm;
      row.imm_format = ImmS;
      row.lsu_op = LsuStore;
      row.mem_size = is_double ? Size8 : Size4;
      table_rows.push_back(row);

      table_rows.push_back(
          fp_row({"fmadd", suffix}, 32'h0600007f, 32'h43 | fmt, FpuMadd, is_double, "fff", 1, 1));
      table_rows.push_back(
          fp_row({"fmsub", suffix}, 32'h0600007f, 32'h47 | fmt, FpuMsub, is_double, "fff", 1, 1));
      table_rows.push_back(
          fp_row({"fnmsub", suffix}, 32'h0600007f, 32'h4b | fmt, FpuNmsub, is_double, "fff", 1, 1));
      table_rows.push_back(
          fp_row({"fnmadd", suffix}, 32'h0600007f, 32'h4f | fmt, FpuNmadd, is_double, "fff", 1, 1));
      table_rows.push_back(
          fp_row({"fadd", suffix}, 32'hfe00007f, 32'h00000053 | fmt, FpuAdd, is_double, "ff", 1, 1
          ));
      table_rows.push_back(
          fp_row({"fsub", suffix}, 32'hfe00007f, 32'h08000053 | fmt, FpuSub, is_double, "ff", 1, 1
          ));
      table_rows.push_back(
          fp_row({"fmul", suffix}, 32'hfe00007f, 32'h10000053 | fmt, FpuMul, is_double, "ff", 1, 1
          ));
      table_rows.push_back(
          fp_row({"fdiv", suffix}, 32'hfe00007f, 32'h18000053 | fmt, FpuDiv, is_double, "ff", 1, 1
          ));
      table_rows.push_back(
          fp_row({"fsqrt", suffix}, 32'hfff0007f, 32'h58000053 | fmt, FpuSqrt, is_double, "f", 1, 1
          ));
      table_rows.push_back(
          fp_row({"fsgnj", suffix}, 32'hfe00707f, 32'h20000053 | fmt, FpuSgnj, is_double, "ff", 1, 0
          ));
      table_rows.push_back(
          fp_row(
          {"fsgnjn", suffix}, 32'hfe00707f, 32'h20001053 | fmt, FpuSgnjn, is_double, "ff", 1, 0));
      table_rows.push_back(
          fp_row(
          {"fsgnjx", suffix}, 32'hfe00707f, 32'h20002053 | fmt, FpuSgnjx, is_double, "ff", 1, 0));
      table_rows.push_back(
          fp_row({"fmin", suffix}, 32'hfe00707f, 32'h28000053 | fmt, FpuMin, is_double, "ff", 1, 0
          ));
      table_rows.push_back(
          fp_row({"fmax", suffix}, 32'hfe00707f, 32'h28001053 | fmt, FpuMax, is_double, "ff", 1, 0
          ));
      table_rows.push_back(fp_row(
                           is_double ? "fcvt.d.s" : "fcvt.s.d",
                           32'hfff0007f,
                           (is_double ? 32'h42000053 : 32'h40100053),
                           FpuCvtFF,
                           is_double,
                           "f",
                           1,
                           1
                           ));
      table_rows.push_back(
          fp_row({"feq", suffix}, 32'hfe00707f, 32'ha0002053 | fmt, FpuEq, is_double, "ff", 0, 0));
      table_rows.push_back(
          fp_row({"flt", suffix}, 32'hfe00707f, 32'ha0001053 | fmt, FpuLt, is_double, "ff", 0, 0));
      table_rows.push_back(
          fp_row({"fle", suffix}, 32'hfe00707f, 32'ha0000053 | fmt, FpuLe, is_double, "ff", 0, 0));
      for (int kind = 0; kind < 4; kind++) begin
        bit [31:0] type_bits = 32'(kind) << 20;
        row = fp_row(
            {
              "fcvt.", integer_names[kind], suffix
            },
            32'hfff0007f,
            32'hc0000053 | fmt | type_bits,
            FpuCvtFI,
            is_double,
            "f",
            0,
            1
        );
        row.word = (kind < 2);
        row.mem_unsigned = kind[0];
        table_rows.push_back(row);
        row = fp_row(
            {
              "fcvt", suffix, ".", integer_names[kind]
            },
            32'hfff0007f,
            32'hd0000053 | fmt | type_bits,
            FpuCvtIF,
            is_double,
            "x",
            1,
            1
        );
        row.word = (kind < 2);
        row.mem_unsigned = kind[0];
        table_rows.push_back(row);
      end
      table_rows.push_back(fp_row(
                           is_double ? "fmv.x.d" : "fmv.x.w",
                           32'hfff0707f,
                           32'he0000053 | fmt,
                           FpuMvXF,
                           is_double,
                           "f",
                           0,
                           0
                           ));
      table_rows.push_back(
          fp_row(
          {"fclass", suffix}, 32'hfff0707f, 32'he0001053 | fmt, FpuClass, is_double, "f", 0, 0));
      table_rows.push_back(fp_row(
                           is_double ? "fmv.d.x" : "fmv.w.x",
                           32'hfff0707f,
                           32'hf0000053 | fmt,
                           FpuMvFX,
                           is_double,
                           "x",
                           1,
                           0
                           ));
    end
  endfunction

  function automatic void build_table();
    row_t row;

    add_upper("lui", 32'h00000037, OpaZero);
    add_upper("auipc", 32'h00000017, OpaPc);

    row = blank_row("jal", 32'h0000007f, 32'h0000006f, UnitBranch);
    row.exec_class = ClassRetirable;
    row.writes_rd = 1;
    row.opa_sel = OpaPc;
    row.opb_sel = OpbInstrLength;
    row.imm_format = ImmJ;
    row.branch_op = BrJal;
    table_rows.push_back(row);

    row = blank_row("jalr", 32'h0000707f, 32'h00000067, UnitBranch);
    row.rs1_read = 1;
    row.writes_rd = 1;
    row.opa_sel = OpaPc;
    row.opb_sel = OpbInstrLength;
    row.imm_format = ImmI;
    row.branch_op = BrJalr;
    table_rows.push_back(row);

    add_branch("beq", 32'h00000063, BrEq);
    add_branch("bne", 32'h00001063, BrNe);
    add_branch("blt", 32'h00004063, BrLt);
    add_branch("bge", 32'h00005063, BrGe);
    add_branch("bltu", 32'h00006063, BrLtu);
    add_branch("bgeu", 32'h00007063, BrGeu);

    add_load("lb", 32'h00000003, Size1, 0);
    add_load("lh", 32'h00001003, Size2, 0);
    add_load("lw", 32'h00002003, Size4, 0);
    add_load("ld", 32'h00003003, Size8, 0);
    add_load("lbu", 32'h00004003, Size1, 1);
    add_load("lhu", 32'h00005003, Size2, 1);
    add_load("lwu", 32'h00006003, Size4, 1);

    add_store("sb", 32'h00000023, Size1);
    add_store("sh", 32'h00001023, Size2);
    add_store("sw", 32'h00002023, Size4);
    add_store("sd", 32'h00003023, Size8);

    add_alu_immediate("addi", 32'h0000707f, 32'h00000013, AluAdd, 0, ImmI);
    add_alu_immediate("slti", 32'h0000707f, 32'h00002013, AluSlt, 0, ImmI);
    add_alu_immediate("sltiu", 32'h0000707f, 32'h00003013, AluSltu, 0, ImmI);
    add_alu_immediate("xori", 32'h0000707f, 32'h00004013, AluXor, 0, ImmI);
    add_alu_immediate("ori", 32'h0000707f, 32'h00006013, AluOr, 0, ImmI);
    add_alu_immediate("andi", 32'h0000707f, 32'h00007013, AluAnd, 0, ImmI);
    add_alu_immediate("slli", 32'hfc00707f, 32'h00001013, AluSll, 0, ImmShift6);
    add_alu_immediate("srli", 32'hfc00707f, 32'h00005013, AluSrl, 0, ImmShift6);
    add_alu_immediate("srai", 32'hfc00707f, 32'h40005013, AluSra, 0, ImmShift6);
    add_alu_immediate("addiw", 32'h0000707f, 32'h0000001b, AluAdd, 1, ImmI);
    add_alu_immediate("slliw", 32'hfe00707f, 32'h0000101b, AluSll, 1, ImmShift5);
    add_alu_immediate("srliw", 32'hfe00707f, 32'h0000501b, AluSrl, 1, ImmShift5);
    add_alu_immediate("sraiw", 32'hfe00707f, 32'h4000501b, AluSra, 1, ImmShift5);

    add_alu_register("add", 32'h00000033, AluAdd, 0);
    add_alu_register("sub", 32'h40000033, AluSub, 0);
    add_alu_register("sll", 32'h00001033, AluSll, 0);
    add_alu_register("slt", 32'h00002033, AluSlt, 0);
    add_alu_register("sltu", 32'h00003033, AluSltu, 0);
    add_alu_register("xor", 32'h00004033, AluXor, 0);
    add_alu_register("srl", 32'h00005033, AluSrl, 0);
    add_alu_register("sra", 32'h40005033, AluSra, 0);
    add_alu_register("or", 32'h00006033, AluOr, 0);
    add_alu_register("and", 32'h00007033, AluAnd, 0);
    add_alu_register("addw", 32'h0000003b, AluAdd, 1);
    add_alu_register("subw", 32'h4000003b, AluSub, 1);
    add_alu_register("sllw", 32'h0000103b, AluSll, 1);
    add_alu_register("srlw", 32'h0000503b, AluSrl, 1);
    add_alu_register("sraw", 32'h4000503b, AluSra, 1);

    add_muldiv("mul", 32'h02000033, UnitMul, MulLow, 0);
    add_muldiv("mulh", 32'h02001033, UnitMul, MulHigh, 0);
    add_muldiv("mulhsu", 32'h02002033, UnitMul, MulHighSignedUnsigned, 0);
    add_muldiv("mulhu", 32'h02003033, UnitMul, MulHighUnsigned, 0);
    add_muldiv("div", 32'h02004033, UnitDiv, DivSigned, 0);
    add_muldiv("divu", 32'h02005033, UnitDiv, DivUnsigned, 0);
    add_muldiv("rem", 32'h02006033, UnitDiv, RemSigned, 0);
    add_muldiv("remu", 32'h02007033, UnitDiv, RemUnsigned, 0);
    add_muldiv("mulw", 32'h0200003b, UnitMul, MulLow, 1);
    add_muldiv("divw", 32'h0200403b, UnitDiv, DivSigned, 1);
    add_muldiv("divuw", 32'h0200503b, UnitDiv, DivUnsigned, 1);
    add_muldiv("remw", 32'h0200603b, UnitDiv, RemSigned, 1);
    add_muldiv("remuw", 32'h0200703b, UnitDiv, RemUnsigned, 1);

    for (bit [1:0] double_word = 0; double_word < 2; double_word++) begin
      bit [31:0] width_bits = double_word[0] ? 32'h00003000 : 32'h00002000;
      mem_size_e size = double_word[0] ? Size8 : Size4;
      string suffix = double_word[0] ? ".d" : ".w";
      add_atomic({"lr", suffix}, 32'hf9f0707f, 32'h1000002f | width_bits, LsuLr, AmoSwap, size);
      add_atomic({"sc", suffix}, 32'hf800707f, 32'h1800002f | width_bits, LsuSc, AmoSwap, size);
      add_atomic({"amoswap", suffix}, 32'hf800707f, 32'h0800002f | width_bits, LsuAmo, AmoSwap,
                 size);
      add_atomic({"amoadd", suffix}, 32'hf800707f, 32'h0000002f | width_bits, LsuAmo, AmoAdd, size);
      add_atomic({"amoxor", suffix}, 32'hf800707f, 32'h2000002f | width_bits, LsuAmo, AmoXor, size);
      add_atomic({"amoand", suffix}, 32'hf800707f, 32'h6000002f | width_bits, LsuAmo, AmoAnd, size);
      add_atomic({"amoor", suffix}, 32'hf800707f, 32'h4000002f | width_bits, LsuAmo, AmoOr, size);
      add_atomic({"amomin", suffix}, 32'hf800707f, 32'h8000002f | width_bits, LsuAmo, AmoMin, size);
      add_atomic({"amomax", suffix}, 32'hf800707f, 32'ha000002f | width_bits, LsuAmo, AmoMax, size);
      add_atomic({"amominu", suffix}, 32'hf800707f, 32'hc000002f | width_bits, LsuAmo, AmoMinu,
                 size);
      add_atomic({"amomaxu", suffix}, 32'hf800707f, 32'he000002f | width_bits, LsuAmo, AmoMaxu,
                 size);
    end

    row = blank_row("fence", 32'h0000707f, 32'h0000000f, UnitLsu);
    row.exec_class = ClassSerializing;
    row.imm_format = ImmI;
    row.lsu_op = LsuFence;
    table_rows.push_back(row);

    row = blank_row("fence.i", 32'h0000707f, 32'h0000100f, UnitLsu);
    row.exec_class = ClassSerializing;
    row.imm_format = ImmI;
    row.lsu_op = LsuFenceI;
    table_rows.push_back(row);

    row = blank_row("sfence.vma", 32'hfe007fff, 32'h12000073, UnitLsu);
    row.exec_class = ClassSerializing;
    row.rs1_read = 1;
    row.rs2_read = 1;
    row.lsu_op = LsuSfenceVma;
    table_rows.push_back(row);

    add_system("ecall", 32'h00000073, SysEcall);
    add_system("ebreak", 32'h00100073, SysEbreak);
    add_system("sret", 32'h10200073, SysSret);
    add_system("mret", 32'h30200073, SysMret);
    add_system("wfi", 32'h10500073, SysWfi);

    add_csr("csrrw", 32'h00001073, CsrWrite, 0);
    add_csr("csrrs", 32'h00002073, CsrSet, 0);
    add_csr("csrrc", 32'h00003073, CsrClear, 0);
    add_csr("csrrwi", 32'h00005073, CsrWrite, 1);
    add_csr("csrrsi", 32'h00006073, CsrSet, 1);
    add_csr("csrrci", 32'h00007073, CsrClear, 1);

    build_fp_table();

    row_hits = new[table_rows.size()];
  endfunction

  function automatic int find_row(bit [31:0] insn);
    for (int index = 0; index < table_rows.size(); index++) begin
      if ((insn & table_rows[index].mask) == table_rows[index].match) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic bit [31:0] immediate(imm_format_e imm_format, bit [31:0] insn);
    case (imm_format)
      ImmI: return 32'($signed(insn[31:20]));
      ImmS: return 32'($signed({insn[31:25], insn[11:7]}));
      ImmB: return 32'($signed({insn[31], insn[7], insn[30:25], insn[11:8], 1'b0}));
      ImmU: return {insn[31:12], 12'h000};
      ImmJ: return 32'($signed({insn[31], insn[19:12], insn[20], insn[30:21], 1'b0}));
      ImmShift6: return 32'(insn[25:20]);
      ImmShift5: return 32'(insn[24:20]);
      ImmCsr: return 32'(insn[19:15]);
      default: return '0;
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // RVC table, from the RV64C instruction listing
  // -------------------------------------------------------------------------

  typedef struct {
    string     name;
    bit [15:0] mask;
    bit [15:0] match;
  } rvc_row_t;

  rvc_row_t rvc_rows[$];
  int unsigned rvc_hits[];

  function automatic void add_rvc(string name, bit [15:0] mask, bit [15:0] match);
    rvc_row_t row;
    row.name  = name;
    row.mask  = mask;
    row.match = match;
    rvc_rows.push_back(row);
  endfunction

  // More specific encodings come first
  function automatic void build_rvc_table();
    add_rvc("c.addi4spn", 16'he003, 16'h0000);
    add_rvc("c.fld", 16'he003, 16'h2000);
    add_rvc("c.lw", 16'he003, 16'h4000);
    add_rvc("c.ld", 16'he003, 16'h6000);
    add_rvc("c.reserved0", 16'he003, 16'h8000);
    add_rvc("c.fsd", 16'he003, 16'ha000);
    add_rvc("c.sw", 16'he003, 16'hc000);
    add_rvc("c.sd", 16'he003, 16'he000);
    add_rvc("c.addi", 16'he003, 16'h0001);
    add_rvc("c.addiw", 16'he003, 16'h2001);
    add_rvc("c.li", 16'he003, 16'h4001);
    add_rvc("c.addi16sp", 16'hef83, 16'h6101);
    add_rvc("c.lui", 16'he003, 16'h6001);
    add_rvc("c.srli", 16'hec03, 16'h8001);
    add_rvc("c.srai", 16'hec03, 16'h8401);
    add_rvc("c.andi", 16'hec03, 16'h8801);
    add_rvc("c.sub", 16'hfc63, 16'h8c01);
    add_rvc("c.xor", 16'hfc63, 16'h8c21);
    add_rvc("c.or", 16'hfc63, 16'h8c41);
    add_rvc("c.and", 16'hfc63, 16'h8c61);
    add_rvc("c.subw", 16'hfc63, 16'h9c01);
    add_rvc("c.addw", 16'hfc63, 16'h9c21);
    add_rvc("c.reserved1", 16'hfc43, 16'h9c41);
    add_rvc("c.j", 16'he003, 16'ha001);
    add_rvc("c.beqz", 16'he003, 16'hc001);
    add_rvc("c.bnez", 16'he003, 16'he001);
    add_rvc("c.slli", 16'he003, 16'h0002);
    add_rvc("c.fldsp", 16'he003, 16'h2002);
    add_rvc("c.lwsp", 16'he003, 16'h4002);
    add_rvc("c.ldsp", 16'he003, 16'h6002);
    add_rvc("c.jr", 16'hf07f, 16'h8002);
    add_rvc("c.mv", 16'hf003, 16'h8002);
    add_rvc("c.ebreak", 16'hffff, 16'h9002);
    add_rvc("c.jalr", 16'hf07f, 16'h9002);
    add_rvc("c.add", 16'hf003, 16'h9002);
    add_rvc("c.fsdsp", 16'he003, 16'ha002);
    add_rvc("c.swsp", 16'he003, 16'hc002);
    add_rvc("c.sdsp", 16'he003, 16'he002);
    rvc_hits = new[rvc_rows.size()];
  endfunction

  // Copy the bits hi..lo of a compressed instruction to position low upward
  function automatic bit [31:0] field(bit [15:0] c, int hi, int lo, int destination);
    bit [31:0] value = 0;
    for (int bit_index = lo; bit_index <= hi; bit_index++) begin
      value[destination+bit_index-lo] = c[bit_index];
    end
    return value;
  endfunction

  function automatic bit [31:0] sign_extend(bit [31:0] value, int width);
    return value[width-1] ? (value | ~((32'h1 << width) - 1)) : value;
  endfunction

  function automatic bit [31:0] i_type(bit [31:0] imm, bit [4:0] rs1, bit [2:0] funct3,
                                       bit [4:0] rd, bit [6:0] opcode);
    return {imm[11:0], rs1, funct3, rd, opcode};
  endfunction

  function automatic bit [31:0] s_type(bit [31:0] imm, bit [4:0] rs2, bit [4:0] rs1,
                                       bit [2:0] funct3, bit [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic bit [31:0] r_type(bit [6:0] funct7, bit [4:0] rs2, bit [4:0] rs1,
                                       bit [2:0] funct3, bit [4:0] rd, bit [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic bit [31:0] b_type(bit [31:0] imm, bit [4:0] rs1, bit [2:0] funct3);
    return {imm[12], imm[10:5], 5'd0, rs1, funct3, imm[4:1], imm[11], 7'h63};
  endfunction

  // 32-bit equivalent of a compressed instruction, or illegal
  function automatic bit rvc_model(bit [15:0] c, output bit [31:0] expanded, output int row_index);
    bit [ 4:0] rd = c[11:7];
    bit [ 4:0] rs2 = c[6:2];
    bit [ 4:0] rd_low = 5'd8 + 5'(c[4:2]);
    bit [ 4:0] rs1_high = 5'd8 + 5'(c[9:7]);
    bit [31:0] imm6 = sign_extend(field(c, 12, 12, 5) | field(c, 6, 2, 0), 6);
    bit [31:0] shamt = field(c, 12, 12, 5) | field(c, 6, 2, 0);
    bit [31:0] imm;
    expanded  = 0;
    row_index = -1;
    for (int index = 0; index < rvc_rows.size(); index++) begin
      if ((c & rvc_rows[index].mask) == rvc_rows[index].match) begin
        row_index = index;
        break;
      end
    end
    if (row_index < 0) begin
      return 1;
    end
    case (rvc_rows[row_index].name)
      "c.addi4spn": begin
        imm = field(c, 12, 11, 4) | field(c, 10, 7, 6) | field(c, 6, 6, 2) | field(c, 5, 5, 3);
        expanded = i_type(imm, 5'd2, 3'b000, rd_low, 7'h13);
        return imm == 0;
      end
      "c.fld": begin
        imm = field(c, 12, 10, 3) | field(c, 6, 5, 6);
        expanded = i_type(imm, rs1_high, 3'b011, rd_low, 7'h07);
      end
      "c.fsd": begin
        imm = field(c, 12, 10, 3) | field(c, 6, 5, 6);
        expanded = s_type(imm, rd_low, rs1_high, 3'b011, 7'h27);
      end
      "c.fldsp": begin
        imm = field(c, 12, 12, 5) | field(c, 6, 5, 3) | field(c, 4, 2, 6);
        expanded = i_type(imm, 5'd2, 3'b011, rd, 7'h07);
      end
      "c.fsdsp": begin
        imm = field(c, 12, 10, 3) | field(c, 9, 7, 6);
        expanded = s_type(imm, rs2, 5'd2, 3'b011, 7'h27);
      end
      "c.lw": begin
        imm = field(c, 12, 10, 3) | field(c, 6, 6, 2) | field(c, 5, 5, 6);
        expanded = i_type(imm, rs1_high, 3'b010, rd_low, 7'h03);
      end
      "c.ld": begin
        imm = field(c, 12, 10, 3) | field(c, 6, 5, 6);
        expanded = i_type(imm, rs1_high, 3'b011, rd_low, 7'h03);
      end
      "c.sw": begin
        imm = field(c, 12, 10, 3) | field(c, 6, 6, 2) | field(c, 5, 5, 6);
        expanded = s_type(imm, rd_low, rs1_high, 3'b010, 7'h23);
      end
      "c.sd": begin
        imm = field(c, 12, 10, 3) | field(c, 6, 5, 6);
        expanded = s_type(imm, rd_low, rs1_high, 3'b011, 7'h23);
      end
      "c.addi": expanded = i_type(imm6, rd, 3'b000, rd, 7'h13);
      "c.addiw": begin
        expanded = i_type(imm6, rd, 3'b000, rd, 7'h1b);
        return rd == 0;
      end
      "c.li": expanded = i_type(imm6, 5'd0, 3'b000, rd, 7'h13);
      "c.addi16sp": begin
        imm = sign_extend(
            field(
                c, 12, 12, 9
            ) | field(
                c, 6, 6, 4
            ) | field(
                c, 5, 5, 6
            ) | field(
                c, 4, 3, 7
            ) | field(
                c, 2, 2, 5
            ),
            10
        );
        expanded = i_type(imm, 5'd2, 3'b000, 5'd2, 7'h13);
        return imm == 0;
      end
      "c.lui": begin
        imm = sign_extend(field(c, 12, 12, 17) | field(c, 6, 2, 12), 18);
        expanded = {imm[31:12], rd, 7'h37};
        return imm == 0;
      end
      "c.srli": expanded = i_type(shamt, rs1_high, 3'b101, rs1_high, 7'h13);
      "c.srai": expanded = i_type(shamt | 32'h400, rs1_high, 3'b101, rs1_high, 7'h13);
      "c.andi": expanded = i_type(imm6, rs1_high, 3'b111, rs1_high, 7'h13);
      "c.sub": expanded = r_type(7'h20, rd_low, rs1_high, 3'b000, rs1_high, 7'h33);
      "c.xor": expanded = r_type(7'h00, rd_low, rs1_high, 3'b100, rs1_high, 7'h33);
      "c.or": expanded = r_type(7'h00, rd_low, rs1_high, 3'b110, rs1_high, 7'h33);
      "c.and": expanded = r_type(7'h00, rd_low, rs1_high, 3'b111, rs1_high, 7'h33);
      "c.subw": expanded = r_type(7'h20, rd_low, rs1_high, 3'b000, rs1_high, 7'h3b);
      "c.addw": expanded = r_type(7'h00, rd_low, rs1_high, 3'b000, rs1_high, 7'h3b);
      "c.j": begin
        imm = sign_extend(
            field(
                c, 12, 12, 11
            ) | field(
                c, 11, 11, 4
            ) | field(
                c, 10, 9, 8
            ) | field(
                c, 8, 8, 10
            ) | field(
                c, 7, 7, 6
            ) | field(
                c, 6, 6, 7
            ) | field(
                c, 5, 3, 1
            ) | field(
                c, 2, 2, 5
            ),
            12
        );
        expanded = {imm[20], imm[10:1], imm[11], imm[19:12], 5'd0, 7'h6f};
      end
      "c.beqz", "c.bnez": begin
        imm = sign_extend(
            field(
                c, 12, 12, 8
            ) | field(
                c, 11, 10, 3
            ) | field(
                c, 6, 5, 6
            ) | field(
                c, 4, 3, 1
            ) | field(
                c, 2, 2, 5
            ),
            9
        );
        expanded = b_type(imm, rs1_high, (rvc_rows[row_index].name == "c.bnez") ? 3'b001 : 3'b000);
      end
      "c.slli": expanded = i_type(shamt, rd, 3'b001, rd, 7'h13);
      "c.lwsp": begin
        imm = field(c, 12, 12, 5) | field(c, 6, 4, 2) | field(c, 3, 2, 6);
        expanded = i_type(imm, 5'd2, 3'b010, rd, 7'h03);
        return rd == 0;
      end
      "c.ldsp": begin
        imm = field(c, 12, 12, 5) | field(c, 6, 5, 3) | field(c, 4, 2, 6);
        expanded = i_type(imm, 5'd2, 3'b011, rd, 7'h03);
        return rd == 0;
      end
      "c.jr": begin
        expanded = i_type(0, rd, 3'b000, 5'd0, 7'h67);
        return rd == 0;
      end
      "c.mv": expanded = r_type(7'h00, rs2, 5'd0, 3'b000, rd, 7'h33);
      "c.ebreak": expanded = 32'h00100073;
      "c.jalr": expanded = i_type(0, rd, 3'b000, 5'd1, 7'h67);
      "c.add": expanded = r_type(7'h00, rs2, rd, 3'b000, rd, 7'h33);
      "c.swsp": begin
        imm = field(c, 12, 9, 2) | field(c, 8, 7, 6);
        expanded = s_type(imm, rs2, 5'd2, 3'b010, 7'h23);
      end
      "c.sdsp": begin
        imm = field(c, 12, 10, 3) | field(c, 9, 7, 6);
        expanded = s_type(imm, rs2, 5'd2, 3'b011, 7'h23);
      end
      // The reserved slots
      default: return 1;
    endcase
    return 0;
  endfunction

  // -------------------------------------------------------------------------
  // Expected micro-op
  // -------------------------------------------------------------------------

  function automatic uop_t model_uop(fetch_insn_t fetched, bit fp_enabled);
    uop_t        uop = '0;
    bit   [31:0] insn;
    bit          illegal = 0;
    int          row_index;
    int          rvc_index;
    row_t        row;

    if (fetched.compressed) begin
      illegal = rvc_model(fetched.insn[15:0], insn, rvc_index);
    end else begin
      insn = fetched.insn;
    end

    uop.valid = fetched.valid;
    uop.pc = fetched.pc;
    uop.insn = fetched.compressed ? {16'h0000, fetched.insn[15:0]} : fetched.insn;
    uop.compressed = fetched.compressed;
    uop.pred = fetched.pred;

    row_index = illegal ? -1 : find_row(insn);
    if (row_index >= 0) begin
      row = table_rows[row_index];
      uop.unit = row.unit;
      uop.exec_class = row.exec_class;
      uop.rs1 = insn[19:15];
      uop.rs2 = insn[24:20];
      uop.rs3 = insn[31:27];
      uop.rd = insn[11:7];
      uop.rs1_read = row.rs1_read;
      uop.rs2_read = row.rs2_read;
      uop.rs3_read = row.rs3_read;
      uop.rs1_fp = row.rs1_fp;
      uop.rs2_fp = row.rs2_fp;
      uop.rs3_fp = row.rs3_fp;
      uop.rd_fp = row.rd_fp;
      uop.fpu_op = row.fpu_op;
      uop.fp_double = row.fp_double;
      uop.fp_rm = row.has_rm ? insn[14:12] : 3'b000;
      uop.rd_write = row.writes_rd && (row.rd_fp || insn[11:7] != 0);
      // Static rounding modes 5 and 6 are reserved
      if (row.has_rm && insn[14:12] inside {3'b101, 3'b110}) begin
        illegal = 1;
      end
      if (row.fp && !fp_enabled) begin
        illegal = 1;
      end
      uop.opa_sel = row.opa_sel;
      uop.opb_sel = row.opb_sel;
      uop.imm = immediate(row.imm_format, insn);
      uop.word = row.word;
      uop.alu_op = row.alu_op;
      uop.branch_op = row.branch_op;
      uop.mul_op = row.mul_op;
      uop.div_op = row.div_op;
      uop.lsu_op = row.lsu_op;
      uop.amo_op = row.amo_op;
      uop.mem_size = row.mem_size;
      uop.mem_unsigned = row.mem_unsigned;
      uop.aq = row.ordering_bits & insn[26];
      uop.rl = row.ordering_bits & insn[25];
      uop.csr_op = row.csr_op;
      uop.csr_addr = (row.unit == UnitCsr) ? insn[31:20] : 12'h000;
      uop.csr_imm = row.csr_imm;
      uop.sys_op = row.sys_op;
    end else begin
      illegal = 1;
    end

    if (fetched.exception.valid) begin
      uop.exception = fetched.exception;
    end else if (illegal) begin
      uop.exception.valid = 1;
      uop.exception.cause = ExcIllegalInstr;
      uop.exception.tval  = xlen_t'(uop.insn);
    end
    if (uop.exception.valid) begin
      uop.unit = UnitNone;
      uop.exec_class = ClassSerializing;
      uop.rs1_read = 0;
      uop.rs2_read = 0;
      uop.rs3_read = 0;
      uop.rd_write = 0;
    end
    return uop;
  endfunction

  // A faulting micro-op is compared on the fields that still mean something
  function automatic bit uop_matches(uop_t actual, uop_t expected);
    if (expected.exception.valid) begin
      return actual.valid === expected.valid && actual.pc === expected.pc &&
          actual.insn === expected.insn && actual.compressed === expected.compressed &&
          actual.unit === expected.unit && actual.exec_class === expected.exec_class &&
          actual.rs1_read === 1'b0 && actual.rs2_read === 1'b0 && actual.rs3_read === 1'b0 &&
          actual.rd_write === 1'b0 && actual.pred === expected.pred &&
          actual.exception === expected.exception;
    end
    return actual === expected;
  endfunction

  `define SHOW_FIELD(name) \
    if (actual.name !== expected.name) begin \
      $display("  %-12s got %h expected %h", `"name`", actual.name, expected.name); \
    end

  function automatic void report_mismatch(string context_name, uop_t actual, uop_t expected);
    errors++;
    $display("%s: insn %h compressed %0b", context_name, expected.insn, expected.compressed);
    `SHOW_FIELD(valid)
    `SHOW_FIELD(pc)
    `SHOW_FIELD(insn)
    `SHOW_FIELD(compressed)
    `SHOW_FIELD(unit)
    `SHOW_FIELD(exec_class)
    `SHOW_FIELD(rs1)
    `SHOW_FIELD(rs2)
    `SHOW_FIELD(rs3)
    `SHOW_FIELD(rd)
    `SHOW_FIELD(rs1_read)
    `SHOW_FIELD(rs2_read)
    `SHOW_FIELD(rs3_read)
    `SHOW_FIELD(rd_write)
    `SHOW_FIELD(rs1_fp)
    `SHOW_FIELD(rs2_fp)
    `SHOW_FIELD(rs3_fp)
    `SHOW_FIELD(rd_fp)
    `SHOW_FIELD(opa_sel)
    `SHOW_FIELD(opb_sel)
    `SHOW_FIELD(imm)
    `SHOW_FIELD(word)
    `SHOW_FIELD(alu_op)
    `SHOW_FIELD(branch_op)
    `SHOW_FIELD(mul_op)
    `SHOW_FIELD(div_op)
    `SHOW_FIELD(lsu_op)
    `SHOW_FIELD(amo_op)
    `SHOW_FIELD(mem_size)
    `SHOW_FIELD(mem_unsigned)
    `SHOW_FIELD(aq)
    `SHOW_FIELD(rl)
    `SHOW_FIELD(csr_op)
    `SHOW_FIELD(csr_addr)
    `SHOW_FIELD(csr_imm)
    `SHOW_FIELD(sys_op)
    `SHOW_FIELD(fpu_op)
    `SHOW_FIELD(fp_double)
    `SHOW_FIELD(fp_rm)
    `SHOW_FIELD(pred)
    `SHOW_FIELD(exception)
    if (errors > 10) begin
      $fatal(1, "FAIL: too many mismatches");
    end
  endfunction

  `undef SHOW_FIELD

  // -------------------------------------------------------------------------
  // Single decoder
  // -------------------------------------------------------------------------

  // One decoder with F and D, one built as the core builds it today
  fetch_insn_t probe_fetch;
  uop_t        probe_uop;
  uop_t        probe_no_fp_uop;

  mln_insn_decoder #(
      .FpuPresent(1'b1)
  ) probe (
      .fetch_i(probe_fetch),
      .uop_o  (probe_uop)
  );

  mln_insn_decoder probe_no_fp (
      .fetch_i(probe_fetch),
      .uop_o  (probe_no_fp_uop)
  );

  function automatic bp_pred_t random_prediction();
    bp_pred_t pred;
    pred.taken = 1'($urandom_range(1));
    pred.target = {$urandom, $urandom};
    pred.btb_hit = 1'($urandom_range(1));
    pred.kind = btb_kind_e'($urandom_range(int'(BtbIndirectCall)));
    pred.low_confidence = 1'($urandom_range(1));
    pred.choice_taken = 1'($urandom_range(1));
    pred.direction_taken = 1'($urandom_range(1));
    pred.history = ghist_t'($urandom);
    pred.ras_pointer = 4'($urandom);
    return pred;
  endfunction

  function automatic fetch_insn_t make_fetch(bit [31:0] bits, bit compressed);
    fetch_insn_t fetched = '0;
    fetched.valid = 1;
    fetched.pc = {$urandom, $urandom} & ~64'h1;
    fetched.compressed = compressed;
    // The upper half of a compressed instruction carries unrelated bits
    fetched.insn = compressed ? {16'($urandom), bits[15:0]} : bits;
    fetched.pred = random_prediction();
    return fetched;
  endfunction

  task automatic probe_check(string context_name, fetch_insn_t fetched);
    uop_t expected;
    probe_fetch = fetched;
    #1;
    expected = model_uop(fetched, 1);
    if (!uop_matches(probe_uop, expected)) begin
      report_mismatch(context_name, probe_uop, expected);
    end
    expected = model_uop(fetched, 0);
    if (!uop_matches(probe_no_fp_uop, expected)) begin
      report_mismatch({context_name, " without F and D"}, probe_no_fp_uop, expected);
    end
  endtask

  // Every table row with random fields
  task automatic check_rows();
    for (int index = 0; index < table_rows.size(); index++) begin
      for (int unsigned copy = 0; copy < InstancesPerRow; copy++) begin
        bit [31:0] bits = ($urandom & ~table_rows[index].mask) | table_rows[index].match;
        if (find_row(bits) != index) begin
          errors++;
          $display("table: %s instance %h decodes as another row", table_rows[index].name, bits);
        end
        row_hits[index]++;
        probe_check(table_rows[index].name, make_fetch(bits, 0));
      end
    end
    $display("table rows: %0d rows, %0d instances each", table_rows.size(), InstancesPerRow);
  endtask

  // Random words, and legal words with one fixed bit flipped
  task automatic check_illegal();
    int unsigned illegal_count = 0;
    for (int unsigned check = 0; check < NumRandomWords; check++) begin
      bit [31:0] bits = $urandom | 32'h3;
      if (check % 2 == 1) begin
        int row_index = $urandom_range(table_rows.size() - 1);
        bit [31:0] mask = table_rows[row_index].mask & ~32'h3;
        int flip;
        bits = ($urandom & ~table_rows[row_index].mask) | table_rows[row_index].match;
        do begin
          flip = $urandom_range(31);
        end while (!mask[flip]);
        bits[flip] = !bits[flip];
      end
      illegal_count += (find_row(bits) < 0) ? 1 : 0;
      probe_check("random word", make_fetch(bits, 0));
    end
    $display("random words: %0d checked, %0d illegal", NumRandomWords, illegal_count);
  endtask

  // Every 16-bit encoding, against the model and against the decode of the
  // 32-bit equivalent
  task automatic check_compressed();
    int unsigned legal_count = 0;
    for (int unsigned value = 0; value < 65536; value++) begin
      bit [15:0] c = 16'(value);
      bit [31:0] expanded;
      bit illegal;
      int rvc_index;
      fetch_insn_t fetched;
      uop_t compressed_uop;

      if (c[1:0] == 2'b11) begin
        continue;
      end
      illegal = rvc_model(c, expanded, rvc_index);
      if (rvc_index >= 0) begin
        rvc_hits[rvc_index]++;
      end
      fetched = make_fetch({16'h0000, c}, 1);
      probe_check("compressed", fetched);
      compressed_uop = probe_uop;

      if (!illegal && find_row(expanded) >= 0) begin
        uop_t full_uop;
        legal_count++;
        fetched.insn = expanded;
        fetched.compressed = 0;
        probe_fetch = fetched;
        #1;
        full_uop = probe_uop;
        full_uop.insn = compressed_uop.insn;
        full_uop.compressed = 1;
        if (full_uop !== compressed_uop) begin
          report_mismatch("compressed against 32-bit", compressed_uop, full_uop);
        end
      end
    end
    $display("compressed: every encoding checked, %0d legal", legal_count);
    for (int index = 0; index < rvc_rows.size(); index++) begin
      if (rvc_hits[index] == 0) begin
        errors++;
        $display("compressed: row %s never matched", rvc_rows[index].name);
      end
    end
  endtask

  // Fetch faults pass through whatever the bits are
  task automatic check_fetch_faults();
    exc_cause_e causes[3] = '{ExcInstrPageFault, ExcInstrAccessFault, ExcInstrMisaligned};
    for (int unsigned check = 0; check < NumFaultChecks; check++) begin
      bit compressed = 1'($urandom_range(1));
      fetch_insn_t fetched = make_fetch($urandom | (compressed ? 32'h0 : 32'h3), compressed);
      if (compressed && fetched.insn[1:0] == 2'b11) begin
        fetched.insn[1] = 1'b0;
      end
      fetched.exception.valid = 1;
      fetched.exception.cause = causes[$urandom_range(2)];
      fetched.exception.tval  = {$urandom, $urandom};
      probe_check("fetch fault", fetched);
    end
    $display("fetch faults: %0d checked", NumFaultChecks);
  endtask

  // -------------------------------------------------------------------------
  // Decode stage with a fetch queue model and random issue
  // -------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  fetch_insn_t [1:0] stage_fetch;
  logic        [1:0] stage_pop;
  logic              stage_flush;
  uop_t        [1:0] stage_uop;
  logic        [1:0] stage_take;

  mln_decode dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fetch_insn_i(stage_fetch),
      .fetch_pop_o (stage_pop),
      .flush_i     (stage_flush),
      .issue_uop_o (stage_uop),
      .issue_take_i(stage_take)
  );

  function automatic fetch_insn_t random_instruction(pc_t pc);
    fetch_insn_t fetched;
    int unsigned kind = $urandom_range(9);
    if (kind < 4) begin
      int row_index = $urandom_range(table_rows.size() - 1);
      fetched =
          make_fetch(($urandom & ~table_rows[row_index].mask) | table_rows[row_index].match, 0);
    end else if (kind < 8) begin
      bit [15:0] c;
      do begin
        c = 16'($urandom);
      end while (c[1:0] == 2'b11);
      fetched = make_fetch({16'h0000, c}, 1);
    end else if (kind == 8) begin
      fetched = make_fetch($urandom | 32'h3, 0);
    end else begin
      fetched = make_fetch($urandom | 32'h3, 0);
      fetched.exception.valid = 1;
      fetched.exception.cause = ExcInstrPageFault;
      fetched.exception.tval = pc;
    end
    fetched.pc = pc;
    return fetched;
  endfunction

  task automatic check_stage();
    fetch_insn_t fetch_queue[$];
    uop_t expected_queue[$];
    pc_t next_pc = 64'h8000_0000;
    int unsigned issued = 0;
    int unsigned flushes = 0;
    int unsigned pairs = 0;

    stage_fetch = '0;
    stage_flush = 0;
    stage_take  = '0;
    repeat (2) @(negedge clk);
    rst_n = 1;

    for (int unsigned cycle = 0; cycle < NumStreamCycles; cycle++) begin
      int unsigned visible;
      @(negedge clk);

      // Fetch queue: zero to four instructions waiting, two visible
      while (fetch_queue.size() < 4 && $urandom_range(
          3
      ) != 0) begin
        fetch_insn_t fetched = random_instruction(next_pc);
        next_pc += fetched.compressed ? 2 : 4;
        fetch_queue.push_back(fetched);
      end
      visible = (fetch_queue.size() < 2) ? fetch_queue.size() : 2;
      stage_fetch = '0;
      for (int unsigned slot = 0; slot < visible; slot++) begin
        stage_fetch[slot] = fetch_queue[slot];
      end

      // Issue takes slot 0, both, or nothing
      stage_take = '0;
      if (stage_uop[0].valid && $urandom_range(3) != 0) begin
        stage_take[0] = 1;
        stage_take[1] = stage_uop[1].valid && ($urandom_range(1) == 1);
      end
      stage_flush = ($urandom_range(99) == 0);
      #1;

      // Slots show the oldest decoded instructions in order
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (stage_uop[slot].valid != (expected_queue.size() > slot)) begin
          errors++;
          $display("stage: slot %0d valid %0b with %0d expected", slot, stage_uop[slot].valid,
                   expected_queue.size());
        end else if (stage_uop[slot].valid && !uop_matches(
                stage_uop[slot], expected_queue[slot]
            )) begin
          report_mismatch("stage", stage_uop[slot], expected_queue[slot]);
        end
      end

      // A pop in a flush cycle is dropped with the rest of the fetch queue
      if (stage_flush) begin
        expected_queue.delete();
        fetch_queue.delete();
        next_pc = {$urandom, $urandom} & ~64'h1;
        flushes++;
      end else begin
        // Decode pops what its buffer had room for at the start of the cycle
        int unsigned room = 4 - expected_queue.size();
        int unsigned popped = 32'(stage_pop[0]) + 32'(stage_pop[1]);
        if (popped != ((visible < room) ? visible : room)) begin
          errors++;
          $display("stage: %0d popped with %0d offered and room for %0d", popped, visible, room);
        end
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (stage_take[slot]) begin
            void'(expected_queue.pop_front());
            issued++;
          end
        end
        pairs += (stage_take == 2'b11) ? 1 : 0;
        if (stage_pop[1] && !stage_pop[0]) begin
          errors++;
          $display("stage: pop of the younger instruction alone");
        end
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (stage_pop[slot]) begin
            if (slot >= visible) begin
              errors++;
              $display("stage: pop of an empty fetch slot");
            end else begin
              expected_queue.push_back(model_uop(fetch_queue.pop_front(), 0));
            end
          end
        end
        // Decode must fill every free slot from what fetch offers
        if (expected_queue.size() < 2 && fetch_queue.size() > 0 && visible > 0) begin
          errors++;
          $display("stage: free slot left empty with instructions waiting");
        end
        if (expected_queue.size() > 4) begin
          errors++;
          $display("stage: %0d instructions held in four entries", expected_queue.size());
        end
      end
      if (errors > 10) begin
        $fatal(1, "FAIL: too many mismatches");
      end
    end
    $display("stage: %0d issued, %0d pairs, %0d flushes", issued, pairs, flushes);
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------

  initial begin
    build_table();
    build_rvc_table();
    probe_fetch = '0;

    check_rows();
    check_illegal();
    check_compressed();
    check_fetch_faults();
    check_stage();

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
