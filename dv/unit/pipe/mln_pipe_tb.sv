// Integer pipeline testbench: decode, issue, execute and retire against an ISA model

`include "mln_assert.svh"

module mln_pipe_tb;

  import mln_pkg::*;

  // ---------------------------------------------------------------------------
  // Memory map
  // ---------------------------------------------------------------------------

  localparam longint unsigned CodeBase = 64'h8000_0000;
  localparam longint unsigned DataBase = 64'h8001_0000;
  localparam longint unsigned DataBytes = 4096;
  localparam longint unsigned DeviceBase = 64'h0200_0000;
  localparam longint unsigned FaultBase = 64'hFFFF_FFFF_0000_0000;
  localparam longint unsigned TimeoutCycles = 200000;
  // The timer input is registered once in the privilege unit and W takes the
  // interrupt in its next cycle that is not a shadow cycle. The limit leaves
  // room for a shadow cycle and the trace.
  localparam int unsigned IrqLatencyLimit = 8;

  // Opcodes
  localparam bit [6:0] OpLoad = 7'h03;
  localparam bit [6:0] OpMiscMem = 7'h0f;
  localparam bit [6:0] OpImm = 7'h13;
  localparam bit [6:0] OpAuipc = 7'h17;
  localparam bit [6:0] OpImm32 = 7'h1b;
  localparam bit [6:0] OpStore = 7'h23;
  localparam bit [6:0] OpAmo = 7'h2f;
  localparam bit [6:0] OpOp = 7'h33;
  localparam bit [6:0] OpLui = 7'h37;
  localparam bit [6:0] OpOp32 = 7'h3b;
  localparam bit [6:0] OpBranch = 7'h63;
  localparam bit [6:0] OpJalr = 7'h67;
  localparam bit [6:0] OpJal = 7'h6f;
  localparam bit [6:0] OpSystem = 7'h73;

  localparam bit [11:0] CsrMstatus = 12'h300;
  localparam bit [11:0] CsrMie = 12'h304;
  localparam bit [11:0] CsrMtvec = 12'h305;
  localparam bit [11:0] CsrMscratch = 12'h340;
  localparam bit [11:0] CsrMepc = 12'h341;
  localparam bit [11:0] CsrMcause = 12'h342;
  localparam bit [11:0] CsrMtval = 12'h343;

  // Registers the programs reserve
  localparam int RegScratch = 27;
  localparam int RegHandler = 28;
  localparam int RegLoop = 29;
  localparam int RegDevice = 30;
  localparam int RegData = 31;

  // ---------------------------------------------------------------------------
  // Program image, assembler and programs
  // ---------------------------------------------------------------------------

  typedef enum int {
    FixBranch,
    FixJal,
    FixPcrel,
    FixCompressedJump,
    FixCompressedBranch
  } fixup_kind_e;

  typedef struct {
    longint unsigned at;
    fixup_kind_e     kind;
    string           name;
  } fixup_t;

  // Module functions are inlined by Verilator at every call, which for hundreds of
  // assembler calls costs minutes of build time. Class methods are compiled
  // once, so the assembler, the programs and the ISA model are classes.
  class program_image;

    byte unsigned code[longint unsigned];
    byte unsigned initial_data[longint unsigned];
    longint unsigned emit_pc;
    longint unsigned end_pc;
    longint unsigned labels[string];

    fixup_t fixups[$];
    int unsigned label_count;
    int recent[4];

    function new();
      label_count = 0;
      recent = '{1, 2, 3, 4};
    endfunction

    function void put32(longint unsigned at, bit [31:0] word);
      for (int i = 0; i < 4; i++) code[at+i] = word[8*i+:8];
    endfunction

    function bit [31:0] get32(longint unsigned at);
      bit [31:0] word;
      for (int i = 0; i < 4; i++) word[8*i+:8] = code.exists(at + i) ? code[at+i] : 8'h00;
      return word;
    endfunction

    function void emit(bit [31:0] word);
      put32(emit_pc, word);
      emit_pc += 4;
    endfunction

    function void emit16(bit [15:0] half);
      code[emit_pc]   = half[7:0];
      code[emit_pc+1] = half[15:8];
      emit_pc += 2;
    endfunction

    function void label(string name);
      labels[name] = emit_pc;
    endfunction

    static function bit [31:0] r_type(bit [6:0] funct7, int rs2, int rs1, bit [2:0] funct3, int rd,
                                      bit [6:0] opcode);
      return {funct7, 5'(rs2), 5'(rs1), funct3, 5'(rd), opcode};
    endfunction

    static function bit [31:0] i_type(longint imm, int rs1, bit [2:0] funct3, int rd,
                                      bit [6:0] opcode);
      bit [11:0] field = 12'(imm);
      return {field, 5'(rs1), funct3, 5'(rd), opcode};
    endfunction

    static function bit [31:0] s_type(longint imm, int rs2, int rs1, bit [2:0] funct3);
      bit [11:0] field = 12'(imm);
      return {field[11:5], 5'(rs2), 5'(rs1), funct3, field[4:0], OpStore};
    endfunction

    static function bit [31:0] b_type(longint offset, int rs2, int rs1, bit [2:0] funct3);
      bit [12:0] field = 13'(offset);
      return {field[12], field[10:5], 5'(rs2), 5'(rs1), funct3, field[4:1], field[11], OpBranch};
    endfunction

    static function bit [31:0] j_type(longint offset, int rd);
      bit [20:0] field = 21'(offset);
      return {field[20], field[10:1], field[11], field[19:12], 5'(rd), OpJal};
    endfunction

    // ALU and multiply-divide
    function void op(string name, int rd, int rs1, int rs2);
      bit [6:0] f7;
      bit [2:0] f3;
      bit [6:0] opcode;
      opcode = OpOp;
      f7 = 7'h00;
      case (name)
        "add": f3 = 0;
        "sub": begin
          f3 = 0;
          f7 = 7'h20;
        end
        "sll": f3 = 1;
        "slt": f3 = 2;
        "sltu": f3 = 3;
        "xor": f3 = 4;
        "srl": f3 = 5;
        "sra": begin
          f3 = 5;
          f7 = 7'h20;
        end
        "or": f3 = 6;
        "and": f3 = 7;
        "mul": begin
          f3 = 0;
          f7 = 7'h01;
        end
        "mulh": begin
          f3 = 1;
          f7 = 7'h01;
        end
        "mulhsu": begin
          f3 = 2;
          f7 = 7'h01;
        end
        "mulhu": begin
          f3 = 3;
          f7 = 7'h01;
        end
        "div": begin
          f3 = 4;
          f7 = 7'h01;
        end
        "divu": begin
          f3 = 5;
          f7 = 7'h01;
        end
        "rem": begin
          f3 = 6;
          f7 = 7'h01;
        end
        "remu": begin
          f3 = 7;
          f7 = 7'h01;
        end
        "addw": begin
          f3 = 0;
          opcode = OpOp32;
        end
        "subw": begin
          f3 = 0;
          f7 = 7'h20;
          opcode = OpOp32;
        end
        "sllw": begin
          f3 = 1;
          opcode = OpOp32;
        end
        "srlw": begin
          f3 = 5;
          opcode = OpOp32;
        end
        "sraw": begin
          f3 = 5;
          f7 = 7'h20;
          opcode = OpOp32;
        end
        "mulw": begin
          f3 = 0;
          f7 = 7'h01;
          opcode = OpOp32;
        end
        "divw": begin
          f3 = 4;
          f7 = 7'h01;
          opcode = OpOp32;
        end
        "divuw": begin
          f3 = 5;
          f7 = 7'h01;
          opcode = OpOp32;
        end
        "remw": begin
          f3 = 6;
          f7 = 7'h01;
          opcode = OpOp32;
        end
        "remuw": begin
          f3 = 7;
          f7 = 7'h01;
          opcode = OpOp32;
        end
        default: $fatal(1, "unknown op %s", name);
      endcase
      emit(r_type(f7, rs2, rs1, f3, rd, opcode));
    endfunction

    function void opi(string name, int rd, int rs1, longint imm);
      case (name)
        "addi":  emit(i_type(imm, rs1, 0, rd, OpImm));
        "slti":  emit(i_type(imm, rs1, 2, rd, OpImm));
        "sltiu": emit(i_type(imm, rs1, 3, rd, OpImm));
        "xori":  emit(i_type(imm, rs1, 4, rd, OpImm));
        "ori":   emit(i_type(imm, rs1, 6, rd, OpImm));
        "andi":  emit(i_type(imm, rs1, 7, rd, OpImm));
        "slli":  emit(i_type(imm & 63, rs1, 1, rd, OpImm));
        "srli":  emit(i_type(imm & 63, rs1, 5, rd, OpImm));
        "srai":  emit(i_type((imm & 63) | 12'h400, rs1, 5, rd, OpImm));
        "addiw": emit(i_type(imm, rs1, 0, rd, OpImm32));
        "slliw": emit(i_type(imm & 31, rs1, 1, rd, OpImm32));
        "srliw": emit(i_type(imm & 31, rs1, 5, rd, OpImm32));
        "sraiw": emit(i_type((imm & 31) | 12'h400, rs1, 5, rd, OpImm32));
        default: $fatal(1, "unknown immediate op %s", name);
      endcase
    endfunction

    function void lui(int rd, longint imm20);
      emit({20'(imm20), 5'(rd), OpLui});
    endfunction

    function void auipc(int rd, longint imm20);
      emit({20'(imm20), 5'(rd), OpAuipc});
    endfunction

    // 32-bit constant, sign-extended
    function void li(int rd, longint value);
      longint low = {{52{value[11]}}, value[11:0]};
      longint high = (value - low) >>> 12;
      if (value >= -2048 && value < 2048) begin
        opi("addi", rd, 0, value);
      end else begin
        lui(rd, high);
        opi("addiw", rd, rd, low);
      end
    endfunction

    // Zero-extended 32-bit address
    function void la_abs(int rd, longint unsigned address);
      li(rd, longint'(address[31:0]));
      opi("slli", rd, rd, 32);
      opi("srli", rd, rd, 32);
    endfunction

    function void la(int rd, string name);
      fixups.push_back('{at: emit_pc, kind: FixPcrel, name: name});
      auipc(rd, 0);
      opi("addi", rd, rd, 0);
    endfunction

    function void load(string name, int rd, int rs1, longint offset);
      bit [2:0] f3;
      case (name)
        "lb": f3 = 0;
        "lh": f3 = 1;
        "lw": f3 = 2;
        "ld": f3 = 3;
        "lbu": f3 = 4;
        "lhu": f3 = 5;
        "lwu": f3 = 6;
        default: $fatal(1, "unknown load %s", name);
      endcase
      emit(i_type(offset, rs1, f3, rd, OpLoad));
    endfunction

    function void store(string name, int rs2, int rs1, longint offset);
      bit [2:0] f3;
      case (name)
        "sb": f3 = 0;
        "sh": f3 = 1;
        "sw": f3 = 2;
        "sd": f3 = 3;
        default: $fatal(1, "unknown store %s", name);
      endcase
      emit(s_type(offset, rs2, rs1, f3));
    endfunction

    function void branch(string name, int rs1, int rs2, string target);
      bit [2:0] f3;
      case (name)
        "beq":   f3 = 0;
        "bne":   f3 = 1;
        "blt":   f3 = 4;
        "bge":   f3 = 5;
        "bltu":  f3 = 6;
        "bgeu":  f3 = 7;
        default: $fatal(1, "unknown branch %s", name);
      endcase
      fixups.push_back('{at: emit_pc, kind: FixBranch, name: target});
      emit(b_type(0, rs2, rs1, f3));
    endfunction

    function void jal(int rd, string target);
      fixups.push_back('{at: emit_pc, kind: FixJal, name: target});
      emit(j_type(0, rd));
    endfunction

    function void jalr(int rd, int rs1, longint offset);
      emit(i_type(offset, rs1, 0, rd, OpJalr));
    endfunction

    function void csr(string name, int rd, bit [11:0] address, int rs1);
      bit [2:0] f3;
      case (name)
        "csrrw":  f3 = 1;
        "csrrs":  f3 = 2;
        "csrrc":  f3 = 3;
        "csrrwi": f3 = 5;
        "csrrsi": f3 = 6;
        "csrrci": f3 = 7;
        default:  $fatal(1, "unknown csr op %s", name);
      endcase
      emit({address, 5'(rs1), f3, 5'(rd), OpSystem});
    endfunction

    function void amo(string name, bit doubleword, int rd, int rs1, int rs2);
      bit [4:0] funct5;
      case (name)
        "lr": funct5 = 5'h02;
        "sc": funct5 = 5'h03;
        "amoswap": funct5 = 5'h01;
        "amoadd": funct5 = 5'h00;
        "amoxor": funct5 = 5'h04;
        "amoand": funct5 = 5'h0c;
        "amoor": funct5 = 5'h08;
        "amomin": funct5 = 5'h10;
        "amomax": funct5 = 5'h14;
        "amominu": funct5 = 5'h18;
        "amomaxu": funct5 = 5'h1c;
        default: $fatal(1, "unknown amo %s", name);
      endcase
      emit({funct5, 2'b00, 5'(rs2), 5'(rs1), doubleword ? 3'd3 : 3'd2, 5'(rd), OpAmo});
    endfunction

    function void ecall();
      emit(32'h0000_0073);
    endfunction

    function void ebreak();
      emit(32'h0010_0073);
    endfunction

    function void mret();
      emit(32'h3020_0073);
    endfunction

    function void wfi();
      emit(32'h1050_0073);
    endfunction

    function void fence();
      emit(32'h0ff0_000f);
    endfunction

    function void fence_i();
      emit(32'h0000_100f);
    endfunction

    // Compressed forms; rd' and rs1' are x8 to x15
    static function bit [15:0] ci_type(bit [2:0] funct3, int rd, longint imm, bit [1:0] quadrant);
      bit [5:0] field = 6'(imm);
      return {funct3, field[5], 5'(rd), field[4:0], quadrant};
    endfunction

    static function bit [15:0] cj_type(longint offset);
      bit [11:0] f = 12'(offset);
      return {3'b101, f[11], f[4], f[9:8], f[10], f[6], f[7], f[3:1], f[5], 2'b01};
    endfunction

    static function bit [15:0] cb_type(bit [2:0] funct3, int rs1, longint offset);
      bit [8:0] f = 9'(offset);
      return {funct3, f[8], f[4:3], 3'(rs1 - 8), f[7:6], f[2:1], f[5], 2'b01};
    endfunction

    function void c_addi(int rd, longint imm);
      emit16(ci_type(3'b000, rd, imm, 2'b01));
    endfunction

    function void c_addiw(int rd, longint imm);
      emit16(ci_type(3'b001, rd, imm, 2'b01));
    endfunction

    function void c_li(int rd, longint imm);
      emit16(ci_type(3'b010, rd, imm, 2'b01));
    endfunction

    function void c_mv(int rd, int rs2);
      emit16({4'b1000, 5'(rd), 5'(rs2), 2'b10});
    endfunction

    function void c_add(int rd, int rs2);
      emit16({4'b1001, 5'(rd), 5'(rs2), 2'b10});
    endfunction

    function void c_jr(int rs1);
      emit16({4'b1000, 5'(rs1), 5'b0, 2'b10});
    endfunction

    function void c_jalr(int rs1);
      emit16({4'b1001, 5'(rs1), 5'b0, 2'b10});
    endfunction

    // sub, xor, or, and, subw, addw on x8 to x15
    function void c_arith(string name, int rd, int rs2);
      bit [2:0] code;
      case (name)
        "sub": code = 3'b000;
        "xor": code = 3'b001;
        "or": code = 3'b010;
        "and": code = 3'b011;
        "subw": code = 3'b100;
        default: code = 3'b101;
      endcase
      emit16({3'b100, code[2], 2'b11, 3'(rd - 8), code[1:0], 3'(rs2 - 8), 2'b01});
    endfunction

    function void c_j(string target);
      fixups.push_back('{at: emit_pc, kind: FixCompressedJump, name: target});
      emit16(cj_type(0));
    endfunction

    function void c_branch(bit not_zero, int rs1, string target);
      fixups.push_back('{at: emit_pc, kind: FixCompressedBranch, name: target});
      emit16(cb_type(not_zero ? 3'b111 : 3'b110, rs1, 0));
    endfunction

    function void finish_program();
      end_pc = emit_pc;
      emit(j_type(0, 0));
      foreach (fixups[i]) begin
        longint offset;
        bit [31:0] word;
        if (!labels.exists(fixups[i].name)) $fatal(1, "undefined label %s", fixups[i].name);
        offset = longint'(labels[fixups[i].name]) - longint'(fixups[i].at);
        word   = get32(fixups[i].at);
        case (fixups[i].kind)
          FixBranch:
          put32(fixups[i].at, b_type(offset, int'(word[24:20]), int'(word[19:15]), word[14:12]));
          FixJal: put32(fixups[i].at, j_type(offset, int'(word[11:7])));
          FixCompressedJump: begin
            bit [15:0] half = cj_type(offset);
            code[fixups[i].at]   = half[7:0];
            code[fixups[i].at+1] = half[15:8];
          end
          FixCompressedBranch: begin
            bit [15:0] half = cb_type(word[15:13], 8 + int'(word[9:7]), offset);
            code[fixups[i].at]   = half[7:0];
            code[fixups[i].at+1] = half[15:8];
          end
          FixPcrel: begin
            longint low = {{52{offset[11]}}, offset[11:0]};
            longint high = (offset - low) >>> 12;
            put32(fixups[i].at, {20'(high), word[11:0]});
            put32(fixups[i].at + 4, i_type(low, int'(word[11:7]), 0, int'(word[11:7]), OpImm));
          end
          default: ;
        endcase
      end
    endfunction

    function void start_program();
      code.delete();
      labels.delete();
      fixups.delete();
      initial_data.delete();
      emit_pc = CodeBase;
      for (longint unsigned i = 0; i < DataBytes; i++) initial_data[DataBase+i] = 8'($urandom);
    endfunction

    // Programs
    function string fresh(string prefix);
      label_count++;
      return $sformatf("%s%0d", prefix, label_count);
    endfunction

    // Trap handler: exceptions skip the instruction, the timer interrupt is
    // cleared at the device
    function void program_prologue(bit enable_irq);
      start_program();
      for (int r = 1; r < 32; r++) opi("addi", r, 0, 0);
      la(RegHandler, "handler");
      csr("csrrw", 0, CsrMtvec, RegHandler);
      la_abs(RegData, DataBase);
      la_abs(RegDevice, DeviceBase);
      jal(0, "main");
      label("handler");
      csr("csrrs", RegHandler, CsrMcause, 0);
      branch("blt", RegHandler, 0, "handler_irq");
      csr("csrrs", RegHandler, CsrMepc, 0);
      opi("addi", RegHandler, RegHandler, 4);
      csr("csrrw", 0, CsrMepc, RegHandler);
      mret();
      label("handler_irq");
      store("sw", 0, RegDevice, 0);
      mret();
      label("main");
      if (enable_irq) begin
        li(RegHandler, 128);
        csr("csrrw", 0, CsrMie, RegHandler);
        csr("csrrsi", 0, CsrMstatus, 8);
      end
    endfunction

    function int pick_rd();
      int rd = $urandom_range(26, 1);
      recent[$urandom_range(3)] = rd;
      return rd;
    endfunction

    function int pick_rs();
      int choice = $urandom_range(9);
      if (choice < 5) return recent[$urandom_range(3)];
      if (choice == 5) return 0;
      return $urandom_range(26, 1);
    endfunction

    function void random_compressed();
      string ops[6] = '{"sub", "xor", "or", "and", "subw", "addw"};
      longint imm = longint'($urandom_range(30, 1)) - ($urandom_range(1) ? 0 : 31);
      int rs = pick_rs();
      if (rs == 0) rs = 1;
      case ($urandom_range(
          5
      ))
        0: c_addi(pick_rd(), imm);
        1: c_addiw(pick_rd(), imm);
        2: c_li(pick_rd(), imm);
        3: c_mv(pick_rd(), rs);
        4: c_add(pick_rd(), rs);
        default: c_arith(ops[$urandom_range(5)], $urandom_range(15, 8), $urandom_range(15, 8));
      endcase
    endfunction

    function void random_alu();
      string ops[15] = '{
          "add",
          "sub",
          "sll",
          "slt",
          "sltu",
          "xor",
          "srl",
          "sra",
          "or",
          "and",
          "addw",
          "subw",
          "sllw",
          "srlw",
          "sraw"
      };
      string immediate_ops[13] = '{
          "addi",
          "slti",
          "sltiu",
          "xori",
          "ori",
          "andi",
          "slli",
          "srli",
          "srai",
          "addiw",
          "slliw",
          "srliw",
          "sraiw"
      };
      int unsigned choice = $urandom_range(11);
      int rs1 = pick_rs();
      int rs2 = pick_rs();
      if (choice < 5) begin
        op(ops[$urandom_range(14)], pick_rd(), rs1, rs2);
      end else if (choice < 8) begin
        opi(immediate_ops[$urandom_range(12)], pick_rd(), rs1, longint'($urandom_range(4095
            )) - 2048);
      end else if (choice == 8) begin
        lui(pick_rd(), $urandom);
      end else if (choice == 9) begin
        auipc(pick_rd(), $urandom_range(15));
      end else begin
        random_compressed();
      end
    endfunction

    function void random_muldiv();
      string ops[13] = '{
          "mul",
          "mulh",
          "mulhsu",
          "mulhu",
          "mulw",
          "div",
          "divu",
          "rem",
          "remu",
          "divw",
          "divuw",
          "remw",
          "remuw"
      };
      int rs1 = pick_rs();
      int rs2 = pick_rs();
      op(ops[$urandom_range(12)], pick_rd(), rs1, rs2);
    endfunction

    function void random_memory(bit allow_faults);
      string loads[7] = '{"lb", "lh", "lw", "ld", "lbu", "lhu", "lwu"};
      string stores[4] = '{"sb", "sh", "sw", "sd"};
      int unsigned which = $urandom_range(6);
      int unsigned size_log = (which == 3) ? 3 : (which % 4 == 0 ? 0 : which % 4);
      longint offset = longint'($urandom_range(31)) * 8;
      int unsigned special = allow_faults ? $urandom_range(39) : 39;
      int rs = pick_rs();
      if (special == 0 && size_log != 0) offset += 1;
      if (special == 1) begin
        lui(RegScratch, 20'h80000);
        load(loads[which], pick_rd(), RegScratch, 0);
        return;
      end
      if (special == 2) begin
        load("ld", pick_rd(), RegDevice, 8 * longint'($urandom_range(3, 1)));
        return;
      end
      if ($urandom_range(1)) begin
        load(loads[which], pick_rd(), RegData, offset);
      end else begin
        int unsigned store_which = $urandom_range(3);
        store(stores[store_which], rs, RegData, offset);
      end
    endfunction

    function void random_atomic();
      string ops[9] = '{
          "amoswap",
          "amoadd",
          "amoxor",
          "amoand",
          "amoor",
          "amomin",
          "amomax",
          "amominu",
          "amomaxu"
      };
      bit doubleword = $urandom_range(1);
      int rs = pick_rs();
      opi("addi", RegScratch, RegData, 8 * longint'($urandom_range(31)));
      case ($urandom_range(
          2
      ))
        0: amo(ops[$urandom_range(8)], doubleword, pick_rd(), RegScratch, rs);
        1: begin
          amo("lr", doubleword, pick_rd(), RegScratch, 0);
          random_alu();
          amo("sc", doubleword, pick_rd(), RegScratch, rs);
        end
        default: amo("sc", doubleword, pick_rd(), RegScratch, rs);
      endcase
    endfunction

    function void random_control();
      string branches[6] = '{"beq", "bne", "blt", "bge", "bltu", "bgeu"};
      string name = fresh("skip");
      case ($urandom_range(
          5
      ))
        0, 1, 2, 3: begin
          int rs1 = pick_rs();
          int rs2 = pick_rs();
          branch(branches[$urandom_range(5)], rs1, rs2, name);
        end
        4: jal($urandom_range(1) ? pick_rd() : 0, name);
        default: begin
          auipc(RegScratch, 0);
          jalr($urandom_range(1) ? pick_rd() : 0, RegScratch, 12);
          opi("addi", pick_rd(), pick_rs(), 1);
          return;
        end
      endcase
      repeat ($urandom_range(3)) random_alu();
      label(name);
    endfunction

    function void random_system(bit allow_wfi);
      case ($urandom_range(
          allow_wfi ? 7 : 6
      ))
        0: ecall();
        1: ebreak();
        2: csr("csrrs", pick_rd(), 12'h7c5, 0);
        3: fence();
        4: fence_i();
        5: begin
          int rs = pick_rs();
          csr($urandom_range(1) ? "csrrw" : "csrrs", pick_rd(), CsrMscratch, rs);
        end
        6: csr("csrrwi", pick_rd(), CsrMscratch, $urandom_range(31));
        default: wfi();
      endcase
    endfunction

    function void random_instruction(bit allow_faults, bit allow_wfi);
      int unsigned choice = $urandom_range(99);
      if (choice < 45) random_alu();
      else if (choice < 57) random_muldiv();
      else if (choice < 77) random_memory(allow_faults);
      else if (choice < 91) random_control();
      else if (choice < 95) random_atomic();
      else if (allow_faults) random_system(allow_wfi);
      else random_alu();
    endfunction

    function void build_random(int unsigned count, bit enable_irq);
      program_prologue(enable_irq);
      for (int r = 1; r < 27; r++) begin
        lui(r, $urandom);
        opi("addiw", r, r, longint'($urandom_range(4095)) - 2048);
        if (r % 3 == 0) opi("slli", r, r, $urandom_range(40));
      end
      while (emit_pc < CodeBase + 4 * (count + 120)) begin
        if ($urandom_range(15) == 0) begin
          string name = fresh("loop");
          li(RegLoop, $urandom_range(5, 2));
          label(name);
          repeat ($urandom_range(12, 4)) random_instruction(1'b1, enable_irq);
          opi("addi", RegLoop, RegLoop, -1);
          branch("bne", RegLoop, 0, name);
        end else begin
          random_instruction(1'b1, enable_irq);
        end
      end
      finish_program();
    endfunction

    // Every bypass distance, the cascade, load use, multiply and divide
    function void build_bypass();
      string alus[4] = '{"add", "sub", "xor", "sll"};
      program_prologue(1'b0);
      li(1, 1234567);
      li(2, -77);
      li(3, 19);

      // ALU to ALU at distances 0 to 5, each consumer in both slots
      for (int distance = 0; distance < 6; distance++) begin
        for (int shift = 0; shift < 2; shift++) begin
          repeat (shift) opi("addi", 20, 20, 1);
          op(alus[distance%4], 4, 1, 2);
          repeat (distance) opi("addi", 21, 21, 3);
          op("add", 5, 4, 3);
          op("add", 6, 5, 4);
          op("sub", 7, 6, 5);
        end
      end

      // Cascade chains and late results feeding early and late consumers
      for (int i = 0; i < 4; i++) begin
        op("add", 8, 1, 2);
        op("add", 9, 8, 3);
        op("xor", 10, 9, 8);
        op("sub", 11, 10, 9);
        op("add", 12, 11, 10);
        store("sd", 12, RegData, 8 * i);
        branch("beq", 12, 11, fresh("never"));
        label($sformatf("never%0d", label_count));
      end

      // Load use at distances 0 to 4 into ALU, branch, store data and load address
      store("sd", RegData, RegData, 64);
      for (int distance = 0; distance < 5; distance++) begin
        for (int shift = 0; shift < 2; shift++) begin
          repeat (shift) opi("addi", 20, 20, 1);
          load("ld", 13, RegData, 8 * distance);
          repeat (distance) opi("addi", 21, 21, 3);
          op("add", 14, 13, 1);
          op("add", 15, 14, 13);
          load("lw", 16, RegData, 4 * distance);
          repeat (distance) opi("addi", 21, 21, 3);
          store("sd", 16, RegData, 128 + 8 * distance);
          load("ld", 17, RegData, 64);
          repeat (distance) opi("addi", 21, 21, 3);
          load("ld", 18, 17, 128 + 8 * distance);
          load("lbu", 19, RegData, 3 + distance);
          repeat (distance) opi("addi", 21, 21, 3);
          branch("bne", 19, 0, fresh("nz"));
          opi("addi", 22, 22, 1);
          label($sformatf("nz%0d", label_count));
        end
      end

      // Multiply chains, multiply into a store and a branch
      for (int distance = 0; distance < 4; distance++) begin
        op("mul", 4, 1, 2);
        repeat (distance) opi("addi", 21, 21, 3);
        op("mulh", 5, 4, 1);
        op("add", 6, 5, 4);
        op("mulhu", 7, 6, 6);
        op("mulhsu", 8, 7, 2);
        op("mulw", 9, 8, 1);
        store("sd", 9, RegData, 256 + 8 * distance);
        branch("blt", 9, 0, fresh("neg"));
        opi("addi", 22, 22, 1);
        label($sformatf("neg%0d", label_count));
      end

      // Divides: use right behind, overwrite behind, back to back, by zero, overflow
      op("div", 10, 1, 3);
      op("add", 11, 10, 1);
      op("divu", 12, 1, 2);
      opi("addi", 12, 0, 5);
      op("rem", 13, 2, 3);
      op("remu", 14, 13, 3);
      op("div", 15, 1, 0);
      op("rem", 16, 1, 0);
      li(17, -2048);
      opi("slli", 17, 17, 52);
      li(18, -1);
      op("div", 19, 17, 18);
      op("rem", 20, 17, 18);
      op("divw", 21, 1, 2);
      op("remuw", 22, 2, 3);
      op("div", 23, 1, 3);
      repeat (40) opi("addi", 24, 24, 1);
      op("add", 25, 23, 24);

      // Call and return with the link value in use
      jal(1, "callee");
      op("add", 26, 26, 1);
      jal(0, "after_call");
      label("callee");
      op("add", 26, 1, 0);
      jalr(0, 1, 0);
      label("after_call");
      finish_program();
    endfunction

    // Independent pairs of dependent adds in a loop
    function void build_ipc(bit enable_irq);
      program_prologue(enable_irq);
      li(17, 3);
      li(18, 5);
      li(19, 7);
      li(20, 400);
      label("kernel");
      for (int pair = 0; pair < 8; pair++) begin
        op("add", 1 + pair, 17 + pair % 3, 18);
        op("add", 9 + pair, 1 + pair, 19);
      end
      opi("addi", 20, 20, -1);
      branch("bne", 20, 0, "kernel");
      finish_program();
    endfunction

    // Exceptions, CSR accesses, fences, atomics and I/O
    function void build_system();
      program_prologue(1'b0);
      li(1, 42);
      li(2, -5);
      ecall();
      ebreak();
      csr("csrrs", 3, 12'h7c5, 0);
      load("ld", 4, RegData, 1);
      store("sw", 1, RegData, 2);
      lui(RegScratch, 20'h80000);
      store("sd", 1, RegScratch, 0);
      load("lw", 5, RegScratch, 8);
      csr("csrrw", 6, CsrMscratch, 1);
      csr("csrrs", 7, CsrMscratch, 2);
      op("add", 8, 7, 1);
      csr("csrrc", 9, CsrMscratch, 1);
      csr("csrrwi", 10, CsrMscratch, 17);
      csr("csrrs", 11, CsrMscratch, 0);
      csr("csrrs", 12, CsrMepc, 0);
      csr("csrrs", 13, CsrMcause, 0);
      csr("csrrs", 14, CsrMtval, 0);
      fence();
      fence_i();
      store("sd", 1, RegData, 0);
      amo("amoadd", 1, 15, RegData, 2);
      amo("amoswap", 0, 16, RegData, 1);
      op("add", 17, 16, 15);
      amo("lr", 1, 18, RegData, 0);
      amo("sc", 1, 19, RegData, 2);
      amo("sc", 1, 20, RegData, 2);
      amo("amomaxu", 1, 21, RegData, 2);
      amo("amomin", 0, 22, RegData, 2);
      load("ld", 23, RegData, 0);
      load("ld", 24, RegDevice, 8);
      op("add", 25, 24, 23);
      store("sd", 25, RegDevice, 16);
      load("lw", 26, RegDevice, 24);
      finish_program();
    endfunction

    // Compressed instructions: fall-through and link of two bytes, mixed alignment
    function void build_compressed();
      program_prologue(1'b0);
      li(8, 3);
      li(9, 5);
      c_addi(8, 1);
      c_add(9, 8);
      c_mv(10, 9);
      c_arith("sub", 10, 8);
      op("add", 11, 10, 9);
      c_li(12, -7);
      c_addiw(12, 3);
      c_arith("addw", 12, 9);
      c_li(13, 4);
      label("compressed_loop");
      c_addi(13, -1);
      c_arith("xor", 14, 13);
      op("add", 15, 14, 13);
      c_branch(1'b1, 13, "compressed_loop");
      c_j("compressed_skip");
      c_li(14, 1);
      label("compressed_skip");
      la(15, "compressed_function");
      c_jalr(15);
      op("add", 16, 1, 14);
      c_branch(1'b0, 8, "compressed_never");
      c_arith("or", 9, 10);
      label("compressed_never");
      jal(1, "compressed_function");
      c_mv(17, 1);
      c_j("compressed_done");
      label("compressed_function");
      c_mv(18, 1);
      c_addi(18, 2);
      c_jr(1);
      label("compressed_done");
      finish_program();
    endfunction

    // wfi with the timer enabled in mie but not globally
    function void build_wfi();
      program_prologue(1'b0);
      li(RegHandler, 128);
      csr("csrrw", 0, CsrMie, RegHandler);
      li(1, 5);
      wfi();
      op("add", 2, 1, 1);
      store("sw", 0, RegDevice, 0);
      op("add", 3, 2, 1);
      finish_program();
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // ISA reference model (RV64IM, A, Zicsr, M-mode traps)
  // ---------------------------------------------------------------------------

  typedef struct {
    bit              trap;
    bit              is_interrupt;
    int unsigned     cause;
    longint unsigned tval;
    longint unsigned pc;
    bit [31:0]       insn;
    bit              rd_write;
    bit              rd_late;
    int unsigned     rd;
    longint unsigned value;
    bit              mem_write;
    longint unsigned vaddr;
    int unsigned     size;
    longint unsigned wdata;
  } expect_t;

  class isa_model;

    program_image image;
    longint unsigned x[32];
    longint unsigned pc;
    byte unsigned mem[longint unsigned];
    longint unsigned mtvec, mepc, mcause, mtval, mscratch, mie;
    bit mstatus_mie, mstatus_mpie;
    bit reservation_valid;
    longint unsigned reservation;

    function new(program_image image);
      this.image = image;
    endfunction

    static function longint unsigned io_read(longint unsigned address);
      return 64'h5a5a_0000_0000_0000 | (address * 64'h9e37_79b9);
    endfunction

    static function bit is_io(longint unsigned address);
      return address < 64'h8000_0000;
    endfunction

    static function bit is_fault(longint unsigned address);
      return address >= FaultBase;
    endfunction

    static function longint unsigned sized(longint unsigned value, int unsigned size, bit sign);
      case (size)
        1: return sign ? longint'({{56{value[7]}}, value[7:0]}) : {56'b0, value[7:0]};
        2: return sign ? longint'({{48{value[15]}}, value[15:0]}) : {48'b0, value[15:0]};
        4: return sign ? longint'({{32{value[31]}}, value[31:0]}) : {32'b0, value[31:0]};
        default: return value;
      endcase
    endfunction

    function longint unsigned read_memory(longint unsigned address, int unsigned size);
      longint unsigned value = 0;
      if (is_io(address)) return sized(io_read(address), size, 1'b0);
      for (int unsigned i = 0; i < size; i++) begin
        byte unsigned b = mem.exists(address + i) ? mem[address+i] : 8'h00;
        value |= longint'(b) << (8 * i);
      end
      return value;
    endfunction

    function void write_memory(longint unsigned address, int unsigned size, longint unsigned value);
      if (is_io(address)) return;
      for (int unsigned i = 0; i < size; i++) mem[address+i] = 8'(value >> (8 * i));
    endfunction

    function void reset();
      foreach (x[i]) x[i] = 0;
      pc = CodeBase;
      mem = image.initial_data;
      mtvec = 0;
      mepc = 0;
      mcause = 0;
      mtval = 0;
      mscratch = 0;
      mie = 0;
      mstatus_mie = 0;
      mstatus_mpie = 0;
      reservation_valid = 0;
    endfunction

    function void trap(ref expect_t e, input bit is_interrupt, input int unsigned cause,
                       input longint unsigned tval);
      e.trap = 1;
      e.is_interrupt = is_interrupt;
      e.cause = cause;
      e.tval = tval;
      e.rd_write = 0;
      e.mem_write = 0;
      mepc = pc;
      mcause = is_interrupt ? ((64'd1 << 63) | cause) : cause;
      mtval = tval;
      mstatus_mpie = mstatus_mie;
      mstatus_mie = 0;
      pc = {mtvec[63:2], 2'b00};
    endfunction

    static function longint unsigned mulh_full(longint unsigned a, longint unsigned b, bit a_signed,
                                               bit b_signed);
      logic signed [129:0] wide_a;
      logic signed [129:0] wide_b;
      logic signed [129:0] product;
      wide_a  = a_signed ? {{66{a[63]}}, a} : {66'b0, a};
      wide_b  = b_signed ? {{66{b[63]}}, b} : {66'b0, b};
      product = wide_a * wide_b;
      return product[127:64];
    endfunction

    // Written as plain if-else, because a conditional with one unsigned arm
    // would make the signed quotient unsigned
    static function longint unsigned divide(bit [2:0] f3, bit word, longint unsigned a,
                                            longint unsigned b);
      longint signed sa;
      longint signed sb;
      longint signed result;
      bit is_signed = !f3[0];
      bit is_rem = f3[1];
      if (word) begin
        sa = is_signed ? longint'(int'(a[31:0])) : longint'({32'b0, a[31:0]});
        sb = is_signed ? longint'(int'(b[31:0])) : longint'({32'b0, b[31:0]});
      end else begin
        sa = a;
        sb = b;
      end
      if (sb == 0) begin
        result = is_rem ? sa : -1;
      end else if (is_signed && sb == -1 &&
                   ((word && sa == -64'sd2147483648) || (!word && sa == 64'sh8000_0000_0000_0000))) begin
        result = is_rem ? 0 : sa;
      end else if (is_signed) begin
        result = is_rem ? sa % sb : sa / sb;
      end else if (word) begin
        result = is_rem ? longint'(a[31:0] % b[31:0]) : longint'(a[31:0] / b[31:0]);
      end else begin
        result = is_rem ? longint'(a % b) : longint'(a / b);
      end
      if (word) result = longint'(int'(result[31:0]));
      return result;
    endfunction

    static function longint unsigned alu(bit [2:0] f3, bit alternate, bit word, longint unsigned a,
                                         longint unsigned b);
      longint unsigned r;
      int unsigned shift = word ? b[4:0] : b[5:0];
      case (f3)
        0: r = alternate ? a - b : a + b;
        1: r = word ? {32'b0, a[31:0] << shift} : a << shift;
        2: r = (longint'(a) < longint'(b)) ? 1 : 0;
        3: r = (a < b) ? 1 : 0;
        4: r = a ^ b;
        5: begin
          if (word) begin
            r = alternate ? longint'(int'(a[31:0]) >>> shift) : {32'b0, a[31:0] >> shift};
          end else begin
            r = alternate ? longint'(longint'(a) >>> shift) : a >> shift;
          end
        end
        6: r = a | b;
        default: r = a & b;
      endcase
      return word ? {{32{r[31]}}, r[31:0]} : r;
    endfunction

    function longint unsigned csr_read(bit [11:0] address);
      case (address)
        CsrMtvec: return mtvec;
        CsrMepc: return mepc;
        CsrMcause: return mcause;
        CsrMtval: return mtval;
        CsrMscratch: return mscratch;
        CsrMie: return mie;
        default: return 0;
      endcase
    endfunction

    function void csr_write(bit [11:0] address, longint unsigned value);
      case (address)
        CsrMtvec: mtvec = value;
        CsrMepc: mepc = {value[63:1], 1'b0};
        CsrMcause: mcause = value;
        CsrMtval: mtval = value;
        CsrMscratch: mscratch = value;
        CsrMie: mie = value & 64'h0000_0000_0001_0aaa;
        CsrMstatus: begin
          mstatus_mie  = value[3];
          mstatus_mpie = value[7];
        end
        default: ;
      endcase
    endfunction

    function longint unsigned mstatus();
      return {56'b0, mstatus_mpie, 3'b0, mstatus_mie, 3'b0};
    endfunction

    // RVC to base encoding for the forms the programs use; zero means illegal
    static function bit [31:0] expand(bit [15:0] c);
      int rd = c[11:7];
      int rs2 = c[6:2];
      int rd_prime = 8 + c[9:7];
      int rs2_prime = 8 + c[4:2];
      longint imm6 = longint'($signed({c[12], c[6:2]}));
      longint jump = longint'($signed(
          {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0}
      ));
      longint branch_offset = longint'($signed({c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0}));
      case ({
        c[15:13], c[1:0]
      })
        5'b000_01: return program_image::i_type(imm6, rd, 0, rd, OpImm);
        5'b001_01: return (rd == 0) ? 0 : program_image::i_type(imm6, rd, 0, rd, OpImm32);
        5'b010_01: return program_image::i_type(imm6, 0, 0, rd, OpImm);
        5'b101_01: return program_image::j_type(jump, 0);
        5'b110_01: return program_image::b_type(branch_offset, 0, rd_prime, 3'd0);
        5'b111_01: return program_image::b_type(branch_offset, 0, rd_prime, 3'd1);
        5'b100_01: begin
          if (c[11:10] != 2'b11) return 0;
          case ({
            c[12], c[6:5]
          })
            3'b000:  return program_image::r_type(7'h20, rs2_prime, rd_prime, 0, rd_prime, OpOp);
            3'b001:  return program_image::r_type(7'h00, rs2_prime, rd_prime, 4, rd_prime, OpOp);
            3'b010:  return program_image::r_type(7'h00, rs2_prime, rd_prime, 6, rd_prime, OpOp);
            3'b011:  return program_image::r_type(7'h00, rs2_prime, rd_prime, 7, rd_prime, OpOp);
            3'b100:  return program_image::r_type(7'h20, rs2_prime, rd_prime, 0, rd_prime, OpOp32);
            3'b101:  return program_image::r_type(7'h00, rs2_prime, rd_prime, 0, rd_prime, OpOp32);
            default: return 0;
          endcase
        end
        5'b100_10: begin
          if (rs2 != 0) return program_image::r_type(7'h00, rs2, c[12] ? rd : 0, 0, rd, OpOp);
          if (rd == 0) return 0;
          return program_image::i_type(0, rd, 0, c[12] ? 1 : 0, OpJalr);
        end
        default:   return 0;
      endcase
    endfunction

    // Executes the instruction at pc
    function void step(ref expect_t e);
      bit [31:0] raw = image.get32(pc);
      bit compressed = raw[1:0] != 2'b11;
      bit [31:0] insn = compressed ? expand(raw[15:0]) : raw;
      longint unsigned length = compressed ? 2 : 4;
      bit [6:0] opcode = insn[6:0];
      int unsigned rd = insn[11:7];
      bit [2:0] f3 = insn[14:12];
      int unsigned rs1 = insn[19:15];
      int unsigned rs2 = insn[24:20];
      bit [6:0] f7 = insn[31:25];
      longint unsigned a = x[rs1];
      longint unsigned b = x[rs2];
      longint unsigned imm_i = longint'($signed(insn[31:20]));
      longint unsigned imm_s = longint'($signed({insn[31:25], insn[11:7]}));
      longint unsigned imm_b = longint'($signed(
          {insn[31], insn[7], insn[30:25], insn[11:8], 1'b0}
      ));
      longint unsigned imm_u = longint'($signed({insn[31:12], 12'b0}));
      longint unsigned imm_j = longint'($signed(
          {insn[31], insn[19:12], insn[20], insn[30:21], 1'b0}
      ));
      longint unsigned next_pc = pc + length;
      longint unsigned result = 0;
      bit writes = 0;
      bit illegal = 0;

      e = '{default: 0};
      e.pc = pc;
      e.insn = compressed ? {16'b0, raw[15:0]} : raw;
      if (insn == 0) begin
        trap(e, 0, 2, {48'b0, raw[15:0]});
        return;
      end

      case (opcode)
        OpLui: begin
          result = imm_u;
          writes = 1;
        end
        OpAuipc: begin
          result = pc + imm_u;
          writes = 1;
        end
        OpJal: begin
          result  = pc + length;
          writes  = 1;
          next_pc = pc + imm_j;
        end
        OpJalr: begin
          result  = pc + length;
          writes  = 1;
          next_pc = (a + imm_i) & ~64'd1;
          illegal = f3 != 0;
        end
        OpBranch: begin
          bit taken;
          case (f3)
            0: taken = a == b;
            1: taken = a != b;
            4: taken = longint'(a) < longint'(b);
            5: taken = longint'(a) >= longint'(b);
            6: taken = a < b;
            7: taken = a >= b;
            default: illegal = 1;
          endcase
          if (taken) next_pc = pc + imm_b;
        end
        OpImm: begin
          writes = 1;
          if (f3 == 1 || f3 == 5) begin
            result = alu(f3, insn[30], 0, a, {58'b0, insn[25:20]});
          end else begin
            result = alu(f3, 0, 0, a, imm_i);
          end
        end
        OpImm32: begin
          writes = 1;
          if (f3 == 0) result = alu(0, 0, 1, a, imm_i);
          else result = alu(f3, insn[30], 1, a, {59'b0, insn[24:20]});
        end
        OpOp, OpOp32: begin
          bit word = opcode == OpOp32;
          writes = 1;
          if (f7 == 7'h01) begin
            case (f3)
              0: result = word ? longint'(int'(a[31:0] * b[31:0])) : a * b;
              1: result = mulh_full(a, b, 1, 1);
              2: result = mulh_full(a, b, 1, 0);
              3: result = mulh_full(a, b, 0, 0);
              default: begin
                result = divide(f3, word, a, b);
                e.rd_late = rd != 0;
              end
            endcase
          end else begin
            result = alu(f3, f7 == 7'h20, word, a, b);
          end
        end
        OpLoad, OpStore, OpAmo: begin
          bit is_store = opcode == OpStore;
          bit is_amo = opcode == OpAmo;
          bit [4:0] funct5 = insn[31:27];
          bit is_lr = is_amo && funct5 == 5'h02;
          bit is_sc = is_amo && funct5 == 5'h03;
          int unsigned size = 1 << f3[1:0];
          longint unsigned address = is_amo ? a : a + (is_store ? imm_s : imm_i);
          bit load_like = !is_store && !is_amo || is_lr;
          e.vaddr = address;
          e.size  = f3[1:0];
          if (address % size != 0) begin
            trap(e, 0, load_like ? 4 : 6, address);
          end else if (is_fault(address)) begin
            trap(e, 0, load_like ? 13 : 15, address);
          end else if (opcode == OpLoad) begin
            result = sized(read_memory(address, size), size, !f3[2]);
            writes = 1;
          end else if (is_store) begin
            e.mem_write = 1;
            e.wdata = sized(b, size, 0);
            write_memory(address, size, b);
          end else if (is_lr) begin
            result = sized(read_memory(address, size), size, 1);
            writes = 1;
            reservation_valid = 1;
            reservation = address;
          end else if (is_sc) begin
            writes = 1;
            if (reservation_valid && reservation == address) begin
              result = 0;
              e.mem_write = 1;
              e.wdata = sized(b, size, 0);
              write_memory(address, size, b);
            end else begin
              result = 1;
            end
            reservation_valid = 0;
          end else begin
            longint unsigned old = sized(read_memory(address, size), size, 1);
            longint unsigned operand = sized(b, size, 1);
            longint unsigned updated;
            case (funct5)
              5'h01:   updated = operand;
              5'h00:   updated = old + operand;
              5'h04:   updated = old ^ operand;
              5'h0c:   updated = old & operand;
              5'h08:   updated = old | operand;
              5'h10:   updated = (longint'(old) < longint'(operand)) ? old : operand;
              5'h14:   updated = (longint'(old) > longint'(operand)) ? old : operand;
              5'h18:   updated = (old < operand) ? old : operand;
              default: updated = (old > operand) ? old : operand;
            endcase
            result = old;
            writes = 1;
            e.mem_write = 1;
            e.wdata = sized(updated, size, 0);
            write_memory(address, size, updated);
          end
        end
        OpMiscMem: illegal = !(f3 == 0 || f3 == 1);
        OpSystem: begin
          if (f3 == 0) begin
            case (insn)
              32'h0000_0073: begin
                trap(e, 0, 11, 0);
                return;
              end
              32'h0010_0073: begin
                trap(e, 0, 3, pc);
                return;
              end
              32'h3020_0073: begin
                next_pc = mepc;
                mstatus_mie = mstatus_mpie;
                mstatus_mpie = 1;
              end
              32'h1050_0073: ;
              default: illegal = 1;
            endcase
          end else begin
            bit [11:0] address = insn[31:20];
            longint unsigned source = f3[2] ? {59'b0, insn[19:15]} : a;
            longint unsigned old = (address == CsrMstatus) ? mstatus() : csr_read(address);
            if (!(address inside {CsrMstatus, CsrMie, CsrMtvec, CsrMscratch, CsrMepc, CsrMcause,
                                  CsrMtval})) begin
              trap(e, 0, 2, {32'b0, insn});
              return;
            end
            writes = 1;
            result = old;
            case (f3[1:0])
              1: csr_write(address, source);
              2: if (insn[19:15] != 0) csr_write(address, old | source);
              3: if (insn[19:15] != 0) csr_write(address, old & ~source);
              default: illegal = 1;
            endcase
          end
        end
        default:   illegal = 1;
      endcase

      if (e.trap) return;
      if (illegal) begin
        trap(e, 0, 2, compressed ? {48'b0, raw[15:0]} : {32'b0, insn});
        return;
      end
      if (writes && rd != 0) begin
        x[rd] = result;
        e.rd_write = 1;
        e.rd = rd;
        e.value = result;
      end
      pc = next_pc;
    endfunction

  endclass

  program_image image;
  isa_model model;

  // ---------------------------------------------------------------------------
  // Design under test: decode, the integer pipeline and the privilege unit
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  fetch_insn_t [1:0] fetch_insn;
  logic [1:0] fetch_pop;
  uop_t [1:0] issue_uop;
  logic [1:0] issue_take;
  logic decode_flush;
  redirect_t redirect;
  bp_update_t bp_update;
  lsu_req_t lsu_req;
  logic exec_hold;
  logic kill_e1;
  logic kill_e2;
  logic priv_flush;
  logic lsu_stall;
  lsu_rsp_t lsu_rsp;
  logic lsu_oldest;
  logic store_commit;
  logic lsu_flush;
  logic lsu_irrevocable;
  csr_ctx_t csr_ctx;
  logic csr_next_valid;
  logic [11:0] csr_next_addr;
  csr_req_t csr_req;
  xlen_t csr_rdata;
  logic csr_illegal;
  logic csr_tlb_flush;
  trap_req_t trap_req;
  pc_t trap_pc;
  logic priv_mret;
  logic priv_sret;
  pc_t xret_pc;
  logic irq_pending;
  logic [4:0] irq_cause;
  logic wfi_wake;
  logic [1:0] retire_count;
  logic ic_flush_all;
  logic pipeline_empty;
  logic tlb_flush_valid;
  tlb_flush_t tlb_flush;
  trace_retire_t [1:0] trace_retire;
  trace_late_t trace_late;
  hpm_increments_t hpm;
  logic irq_timer;

  initial clk = 1'b0;
  always #5 clk = !clk;

  mln_decode u_decode (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fetch_insn_i(fetch_insn),
      .fetch_pop_o (fetch_pop),
      .flush_i     (decode_flush),
      .issue_uop_o (issue_uop),
      .issue_take_i(issue_take)
  );

  mln_pipe_harness u_pipe (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .boot_pc_i        (CodeBase),
      .issue_uop_i      (issue_uop),
      .issue_take_o     (issue_take),
      .decode_flush_o   (decode_flush),
      .redirect_o       (redirect),
      .bp_update_o      (bp_update),
      .lsu_req_o        (lsu_req),
      .exec_hold_o      (exec_hold),
      .kill_e1_o        (kill_e1),
      .kill_e2_o        (kill_e2),
      .priv_flush_o     (priv_flush),
      .lsu_stall_i      (lsu_stall),
      .lsu_rsp_i        (lsu_rsp),
      .lsu_oldest_o     (lsu_oldest),
      .store_commit_o   (store_commit),
      .lsu_flush_o      (lsu_flush),
      .lsu_irrevocable_i(lsu_irrevocable),
      .csr_ctx_i        (csr_ctx),
      .csr_next_valid_o (csr_next_valid),
      .csr_next_addr_o  (csr_next_addr),
      .csr_req_o        (csr_req),
      .csr_rdata_i      (csr_rdata),
      .csr_illegal_i    (csr_illegal),
      .csr_tlb_flush_i  (csr_tlb_flush),
      .trap_req_o       (trap_req),
      .trap_pc_i        (trap_pc),
      .mret_o           (priv_mret),
      .sret_o           (priv_sret),
      .xret_pc_i        (xret_pc),
      .irq_pending_i    (irq_pending),
      .irq_cause_i      (irq_cause),
      .wfi_wake_i       (wfi_wake),
      .retire_count_o   (retire_count),
      .ic_flush_all_o   (ic_flush_all),
      .pipeline_empty_o (pipeline_empty),
      .tlb_flush_valid_o(tlb_flush_valid),
      .tlb_flush_o      (tlb_flush),
      .trace_retire_o   (trace_retire),
      .trace_late_o     (trace_late),
      .hpm_o            (hpm)
  );

  mln_priv u_priv (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .hart_id_i          ('0),
      .flush_i            (priv_flush),
      .irq_mtimer_i       (irq_timer),
      .irq_msoft_i        (1'b0),
      .irq_mext_i         (1'b0),
      .irq_sext_i         (1'b0),
      .debug_req_i        (1'b0),
      .dm_halt_addr_i     ('0),
      .dm_exception_addr_i('0),
      .csr_ctx_o          (csr_ctx),
      .csr_next_valid_i   (csr_next_valid),
      .csr_next_addr_i    (csr_next_addr),
      .csr_req_i          (csr_req),
      .csr_rdata_o        (csr_rdata),
      .csr_illegal_o      (csr_illegal),
      .csr_tlb_flush_o    (csr_tlb_flush),
      .trap_req_i         (trap_req),
      .trap_pc_o          (trap_pc),
      .mret_i             (priv_mret),
      .sret_i             (priv_sret),
      .dret_i             (1'b0),
      .xret_pc_o          (xret_pc),
      .debug_entry_o      (),
      .debug_cause_o      (),
      .debug_step_o       (),
      .irq_pending_o      (irq_pending),
      .irq_cause_o        (irq_cause),
      .wfi_wake_o         (wfi_wake),
      .instret_i          (mln_priv_pkg::instret_t'(retire_count)),
      .hpm_i              (hpm),
      .bus_error_i        (2'b00),
      .fp_dirty_i         (1'b0),
      .fp_flags_valid_i   (1'b0),
      .fp_flags_i         ('0),
      .frm_o              (),
      .trigger_cfg_o      ()
  );

  // ---------------------------------------------------------------------------
  // Test knobs, set per test
  // ---------------------------------------------------------------------------

  bit random_predict;
  int unsigned fetch_gap_percent;
  int unsigned miss_percent;
  int unsigned irq_period;
  int unsigned irq_raise_step;
  int unsigned irq_latency_limit;
  bit count_mispredicts;

  // ---------------------------------------------------------------------------
  // Fetch: two instructions a cycle along the predicted path
  // ---------------------------------------------------------------------------

  pc_t fetch_pc_q;
  bit [31:0] fetch_random_q;
  bit [7:0] fetch_gap_q;
  bit fetch_held_q;
  bit fetch_restart_q;
  pc_t fetch_next[2];

  function automatic bp_pred_t predict(pc_t pc, bit [31:0] insn, bit [7:0] random);
    bp_pred_t pred = '0;
    longint unsigned target;
    bit [6:0] opcode = insn[6:0];
    if (insn[1:0] != 2'b11) return pred;
    case (opcode)
      OpJal: begin
        target = pc + longint'($signed({insn[31], insn[19:12], insn[20], insn[30:21], 1'b0}));
        pred.taken = !random_predict || random[0] || random[1];
        pred.target = target;
      end
      OpBranch: begin
        target = pc + longint'($signed({insn[31], insn[7], insn[30:25], insn[11:8], 1'b0}));
        pred.taken = random_predict ? random[0] : (target < pc);
        pred.target = (random_predict && random[2:1] == 0) ? target + 8 : target;
      end
      OpJalr: begin
        pred.taken  = random_predict && random[0];
        pred.target = pc + 8;
      end
      default: begin
        pred.taken  = random_predict && random[4:0] == 0;
        pred.target = pc + 8;
      end
    endcase
    pred.btb_hit = pred.taken;
    return pred;
  endfunction

  always @(negedge clk) begin
    pc_t pc;
    pc = fetch_pc_q;
    fetch_insn = '0;
    for (int slot = 0; slot < 2; slot++) begin
      bit [31:0] insn;
      bit compressed;
      insn = image.get32(pc);
      compressed = insn[1:0] != 2'b11;
      // Like the fetch unit, nothing new arrives in the cycle after a redirect,
      // which is when the decode buffer may still be flushed
      fetch_insn[slot].valid = slot == 0 ? !fetch_restart_q &&
          (fetch_held_q || fetch_gap_q[6:0] >= 7'(fetch_gap_percent)) :
          (fetch_insn[0].valid && (fetch_gap_percent == 0 || fetch_random_q[24]));
      fetch_insn[slot].pc = pc;
      fetch_insn[slot].insn = compressed ? {16'b0, insn[15:0]} : insn;
      fetch_insn[slot].compressed = compressed;
      fetch_insn[slot].pred = predict(pc, insn, fetch_random_q[8*slot+:8]);
      pc = fetch_insn[slot].pred.taken ? fetch_insn[slot].pred.target : pc + (compressed ? 2 : 4);
      fetch_next[slot] = pc;
    end
  end

  // What fetch offers stays put until decode takes it
  always @(posedge clk) begin
    fetch_gap_q <= 8'($urandom);
    fetch_restart_q <= rst_n && redirect.valid;
    fetch_held_q <= rst_n && fetch_insn[0].valid && !fetch_pop[0] && !redirect.valid;
    if (!rst_n || redirect.valid || fetch_pop[0]) fetch_random_q <= $urandom;
    if (!rst_n) begin
      fetch_pc_q <= CodeBase;
    end else if (redirect.valid) begin
      fetch_pc_q <= redirect.pc;
    end else if (fetch_pop[1]) begin
      fetch_pc_q <= fetch_next[1];
    end else if (fetch_pop[0]) begin
      fetch_pc_q <= fetch_next[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Load-store unit model: three stages, a store queue committed at W,
  // random miss latency, and oldest-only I/O, atomics and fences
  // ---------------------------------------------------------------------------

  typedef enum int {
    PhaseCountdown,
    PhaseWaitOldest,
    PhasePerform
  } lsu_phase_e;

  typedef struct {
    longint unsigned address;
    int unsigned     size;
    longint unsigned data;
  } store_entry_t;

  byte unsigned dut_mem[longint unsigned];
  longint unsigned cycle;
  longint unsigned irq_raise_cycle;
  longint unsigned irq_raised_cycle;
  longint unsigned irq_latency_worst;
  store_entry_t store_queue[$];
  lsu_req_t lsu_stage_q[3];
  lsu_phase_e lsu_phase_q;
  int unsigned lsu_count_q;
  bit lsu_irrevocable_q;
  bit dut_reservation_valid;
  longint unsigned dut_reservation;

  // E3 decode
  longint unsigned e3_address;
  int unsigned e3_size;
  bit e3_oldest_only;
  bit e3_atomic;
  exception_t e3_exception;

  function automatic longint unsigned dut_read(longint unsigned address, int unsigned size);
    longint unsigned value = 0;
    if (isa_model::is_io(address)) return isa_model::sized(isa_model::io_read(address), size, 1'b0);
    for (int unsigned i = 0; i < size; i++) begin
      byte unsigned b = dut_mem.exists(address + i) ? dut_mem[address+i] : 8'h00;
      for (int q = store_queue.size() - 1; q >= 0; q--) begin
        if (!isa_model::is_io(
                store_queue[q].address
            ) && address + i >= store_queue[q].address &&
                address + i < store_queue[q].address + store_queue[q].size) begin
          b = 8'(store_queue[q].data >> (8 * (address + i - store_queue[q].address)));
          break;
        end
      end
      value |= longint'(b) << (8 * i);
    end
    return value;
  endfunction

  always_comb begin
    lsu_req_t op;
    bit load_like;
    op = lsu_stage_q[2];
    e3_size = 1 << op.size;
    e3_address = (op.op inside {LsuAmo, LsuLr, LsuSc}) ? op.base :
        op.base + longint'($signed(op.offset));
    e3_atomic = op.op inside {LsuAmo, LsuLr, LsuSc};
    load_like = op.op inside {LsuLoad, LsuLr};
    e3_exception = '0;
    if (op.op inside {LsuLoad, LsuStore, LsuAmo, LsuLr, LsuSc}) begin
      if (e3_address % e3_size != 0) begin
        e3_exception = '{
            valid: 1'b1,
            cause: load_like ? ExcLoadMisaligned : ExcStoreMisaligned,
            tval: e3_address
        };
      end else if (isa_model::is_fault(e3_address)) begin
        e3_exception = '{
            valid: 1'b1,
            cause: load_like ? ExcLoadPageFault : ExcStorePageFault,
            tval: e3_address
        };
      end
    end
    e3_oldest_only = e3_atomic || (op.op inside {LsuFence, LsuFenceI, LsuSfenceVma}) ||
        (op.op inside {LsuLoad, LsuStore} && isa_model::is_io(e3_address));
  end

  always @(negedge clk) begin
    lsu_req_t op;
    op = lsu_stage_q[2];
    lsu_stall = op.valid && !e3_exception.valid &&
        !((lsu_phase_q inside {PhaseCountdown, PhasePerform}) && lsu_count_q == 0);
    // As in the LSU, the access goes out one cycle after it became the
    // oldest, so a flush decided in that cycle still cancels it
    lsu_irrevocable = op.valid && lsu_phase_q == PhasePerform && lsu_count_q < 2 &&
        (e3_atomic || (op.op inside {LsuLoad, LsuStore} && isa_model::is_io(e3_address)));
    lsu_rsp = '0;
    lsu_rsp.valid = op.valid && !lsu_stall;
    lsu_rsp.vaddr = e3_address;
    lsu_rsp.exception = e3_exception;
    if (op.valid && !e3_exception.valid) begin
      case (op.op)
        LsuLoad:
        lsu_rsp.data = isa_model::sized(dut_read(e3_address, e3_size), e3_size, !op.mem_unsigned);
        LsuLr: lsu_rsp.data = isa_model::sized(dut_read(e3_address, e3_size), e3_size, 1'b1);
        LsuStore: begin
          lsu_rsp.mem_write = 1'b1;
          lsu_rsp.mem_wdata = isa_model::sized(op.store_data, e3_size, 1'b0);
        end
        LsuSc: begin
          automatic bit success = dut_reservation_valid && dut_reservation == e3_address;
          lsu_rsp.data = success ? 0 : 1;
          lsu_rsp.mem_write = success;
          lsu_rsp.mem_wdata = isa_model::sized(op.store_data, e3_size, 1'b0);
        end
        LsuAmo: begin
          automatic
          longint unsigned
          old = isa_model::sized(
              dut_read(e3_address, e3_size), e3_size, 1'b1
          );
          automatic longint unsigned operand = isa_model::sized(op.store_data, e3_size, 1'b1);
          longint unsigned updated;
          case (op.amo_op)
            AmoSwap: updated = operand;
            AmoAdd:  updated = old + operand;
            AmoXor:  updated = old ^ operand;
            AmoAnd:  updated = old & operand;
            AmoOr:   updated = old | operand;
            AmoMin:  updated = (longint'(old) < longint'(operand)) ? old : operand;
            AmoMax:  updated = (longint'(old) > longint'(operand)) ? old : operand;
            AmoMinu: updated = (old < operand) ? old : operand;
            default: updated = (old > operand) ? old : operand;
          endcase
          lsu_rsp.data = old;
          lsu_rsp.mem_write = 1'b1;
          lsu_rsp.mem_wdata = isa_model::sized(updated, e3_size, 1'b0);
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (lsu_stage_q[i]) lsu_stage_q[i].valid <= 1'b0;
      lsu_phase_q <= PhaseCountdown;
      lsu_count_q <= 0;
      lsu_irrevocable_q <= 1'b0;
      store_queue.delete();
      dut_reservation_valid <= 1'b0;
      irq_timer <= 1'b0;
    end else begin
      lsu_req_t op;
      op = lsu_stage_q[2];

      // Timer interrupt, cleared by a store to the device
      if (!irq_timer && ((irq_period != 0 && $urandom_range(
              irq_period - 1
          ) == 0) || (irq_raise_cycle != 0 && cycle == irq_raise_cycle) ||
              (irq_raise_step != 0 && cycle >= irq_raise_cycle))) begin
        irq_timer <= 1'b1;
        irq_raised_cycle <= cycle;
        if (irq_raise_step != 0) irq_raise_cycle <= cycle + irq_raise_step;
      end

      // Commit, then drop what the flush kills
      if (store_commit) begin
        if (store_queue.size() == 0) begin
          fail("store commit with an empty store queue");
        end else begin
          automatic store_entry_t entry = store_queue.pop_front();
          for (
              int unsigned i = 0; i < (isa_model::is_io(entry.address) ? 0 : entry.size); i++
          ) begin
            dut_mem[entry.address+i] = 8'(entry.data >> (8 * i));
          end
        end
      end
      if (lsu_flush) store_queue.delete();

      // E3 finishes
      if (lsu_rsp.valid && !lsu_flush && !e3_exception.valid) begin
        // An I/O store is performed here; its entry only waits for the commit
        // Stores wait in the queue for their commit; AMOs and SCs write at once
        if (lsu_rsp.mem_write) begin
          if (isa_model::is_io(e3_address) && e3_address == DeviceBase) irq_timer <= 1'b0;
          if (op.op == LsuStore) begin
            store_queue.push_back('{address: e3_address, size: e3_size, data: lsu_rsp.mem_wdata
                                  });
          end else begin
            for (int unsigned i = 0; i < e3_size; i++) begin
              dut_mem[e3_address+i] = 8'(lsu_rsp.mem_wdata >> (8 * i));
            end
          end
        end
        if (op.op == LsuLr) begin
          dut_reservation_valid <= 1'b1;
          dut_reservation <= e3_address;
        end
        if (op.op == LsuSc) dut_reservation_valid <= 1'b0;
      end
      // Irrevocable in the decision cycle. An access started in that cycle
      // is irrevocable in the shadow cycle too, and the flush takes it back
      // before it performs
      if (lsu_flush && lsu_irrevocable_q) begin
        fail("flush while an irrevocable access is in progress");
      end
      lsu_irrevocable_q <= lsu_irrevocable;

      // Stages
      if (lsu_flush) begin
        foreach (lsu_stage_q[i]) lsu_stage_q[i].valid <= 1'b0;
      end else if (!exec_hold) begin
        // The kills come in the cycle after a mispredict in E1, for the op
        // issued with it (E1) and the younger op of its pair (E2)
        lsu_stage_q[2] <= lsu_stage_q[1];
        if (kill_e2) lsu_stage_q[2].valid <= 1'b0;
        lsu_stage_q[1] <= lsu_stage_q[0];
        if (kill_e1) lsu_stage_q[1].valid <= 1'b0;
        lsu_stage_q[0] <= lsu_req;
        lsu_phase_q <= PhaseCountdown;
        lsu_count_q <= ($urandom_range(99) < miss_percent) ? $urandom_range(12, 2) : 0;
        if (lsu_stage_q[1].valid && !kill_e2) begin
          lsu_req_t next;
          longint unsigned address;
          next = lsu_stage_q[1];
          address = next.base + longint'($signed(next.offset));
          if ((next.op inside {LsuAmo, LsuLr, LsuSc, LsuFence, LsuFenceI, LsuSfenceVma}) ||
              (next.op inside {LsuLoad, LsuStore} && isa_model::is_io(
                  address
              ))) begin
            lsu_phase_q <= PhaseWaitOldest;
          end
        end
      end else begin
        if (kill_e1) lsu_stage_q[0].valid <= 1'b0;
        if (kill_e2) lsu_stage_q[1].valid <= 1'b0;
      end
      if (!lsu_flush && exec_hold && op.valid) begin
        case (lsu_phase_q)
          PhaseCountdown: if (lsu_count_q != 0) lsu_count_q <= lsu_count_q - 1;
          PhaseWaitOldest:
          if (lsu_oldest) begin
            lsu_phase_q <= PhasePerform;
            lsu_count_q <= 2;
          end
          default: if (lsu_count_q != 0) lsu_count_q <= lsu_count_q - 1;
        endcase
      end
      // W holds the stages too (a wfi waiting for its wake-up), with nothing
      // behind it, so the hold may be longer than the LSU stall
      if (lsu_stall && !exec_hold) fail("exec_hold misses the LSU stall");
      if (lsu_req.valid && exec_hold) fail("LSU request during a hold");
    end
  end

  // ---------------------------------------------------------------------------
  // Trace checker
  // ---------------------------------------------------------------------------

  int unsigned errors;
  int unsigned test_errors;
  bit done;
  seq_t expected_seq;
  longint unsigned late_expected[int unsigned];
  int unsigned late_rd[int unsigned];
  longint unsigned retired;
  longint unsigned traps;
  longint unsigned interrupts;
  longint unsigned mispredicts_expected;
  longint unsigned window_start_cycle;
  longint unsigned window_start_retired;
  longint unsigned window_pc;
  longint unsigned event_count[NumHpmEvents];

  function automatic void fail(string message);
    test_errors++;
    if (test_errors <= 10) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  bit verbose;

  function automatic void check_record(trace_retire_t record);
    expect_t e;
    if (verbose) begin
      $display("%0d: seq %0d pc %h insn %h trap %0d cause %0d rd %0d=%h late %0d", cycle,
               record.seq, record.pc, record.insn, record.trap, record.cause, record.rd,
               record.rd_wdata, record.rd_late);
    end
    if (record.seq != expected_seq) begin
      fail($sformatf("seq %0d, expected %0d", record.seq, expected_seq));
    end
    expected_seq++;
    if (record.trap && record.is_interrupt) begin
      interrupts++;
      if (record.pc != model.pc)
        fail($sformatf("interrupt epc %h, expected %h", record.pc, model.pc));
      if (!model.mstatus_mie || !model.mie[7]) fail("interrupt taken while disabled");
      if (cycle - irq_raised_cycle > irq_latency_worst)
        irq_latency_worst = cycle - irq_raised_cycle;
      if (irq_latency_limit != 0 && cycle - irq_raised_cycle > irq_latency_limit) begin
        fail($sformatf(
             "interrupt taken %0d cycles after the timer input rose, limit %0d",
             cycle - irq_raised_cycle,
             irq_latency_limit
             ));
      end
      if (record.cause != 5'd7 || record.tval != 0 || record.insn != 0) begin
        fail("interrupt record fields");
      end
      model.trap(e, 1, record.cause, 0);
      return;
    end

    model.step(e);
    if (record.pc != e.pc || record.insn != e.insn || record.trap != e.trap) begin
      fail($sformatf(
           "pc %h insn %h trap %0d, expected pc %h insn %h trap %0d",
           record.pc,
           record.insn,
           record.trap,
           e.pc,
           e.insn,
           e.trap
           ));
      return;
    end
    if (e.trap) begin
      traps++;
      if (record.cause != 5'(e.cause) || record.tval != e.tval) begin
        fail($sformatf(
             "pc %h cause %0d tval %h, expected %0d %h",
             record.pc,
             record.cause,
             record.tval,
             e.cause,
             e.tval
             ));
      end
      return;
    end
    retired++;

    // A fixed prediction that leads elsewhere than the reference must resolve
    // as exactly one mispredict in E1
    if (count_mispredicts && record.insn[1:0] == 2'b11 &&
        record.insn[6:0] inside {OpBranch, OpJal, OpJalr}) begin
      automatic bp_pred_t pred = predict(record.pc, record.insn, '0);
      if ((pred.taken ? pred.target : record.pc + 4) != model.pc) mispredicts_expected++;
    end

    if (record.rd_write != e.rd_write || record.rd_late != e.rd_late ||
        (e.rd_write && record.rd != 5'(e.rd))) begin
      fail($sformatf(
           "pc %h insn %h rd_write %0d late %0d rd %0d, expected %0d %0d %0d",
           record.pc,
           record.insn,
           record.rd_write,
           record.rd_late,
           record.rd,
           e.rd_write,
           e.rd_late,
           e.rd
           ));
    end else if (e.rd_late) begin
      late_expected[record.seq] = e.value;
      late_rd[record.seq] = e.rd;
    end else if (e.rd_write && record.rd_wdata != e.value) begin
      fail($sformatf(
           "pc %h insn %h x%0d = %h, expected %h",
           record.pc,
           record.insn,
           record.rd,
           record.rd_wdata,
           e.value
           ));
    end
    if (record.mem_write != e.mem_write || (e.mem_write &&
        (record.mem_vaddr != e.vaddr || record.mem_size != mem_size_e'(e.size) ||
         record.mem_wdata != e.wdata))) begin
      fail($sformatf(
           "pc %h store %0d %h %h, expected %0d %h %h",
           record.pc,
           record.mem_write,
           record.mem_vaddr,
           record.mem_wdata,
           e.mem_write,
           e.vaddr,
           e.wdata
           ));
    end
    if (record.pc == window_pc && window_start_cycle == 0) begin
      window_start_cycle   = cycle;
      window_start_retired = retired;
    end
    if (record.pc == image.end_pc) done = 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int slot = 0; slot < 2; slot++) begin
        if (trace_retire[slot].valid && !done) check_record(trace_retire[slot]);
      end
      if (trace_late.valid) begin
        if (!late_expected.exists(trace_late.seq)) begin
          fail($sformatf("late write for seq %0d not expected", trace_late.seq));
        end else begin
          if (trace_late.rd != 5'(late_rd[trace_late.seq]) ||
              trace_late.wdata != late_expected[trace_late.seq]) begin
            fail($sformatf(
                 "late x%0d = %h, expected x%0d = %h",
                 trace_late.rd,
                 trace_late.wdata,
                 late_rd[trace_late.seq],
                 late_expected[trace_late.seq]
                 ));
          end
          late_expected.delete(trace_late.seq);
        end
      end
      for (int unsigned index = 0; index < NumHpmEvents; index++) begin
        event_count[index] += longint'(hpm[index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequencing
  // ---------------------------------------------------------------------------

  task automatic run_test(string name, longint unsigned max_cycles);
    longint unsigned ipc_x100;
    rst_n = 1'b0;
    model.reset();
    dut_mem = image.initial_data;
    done = 0;
    expected_seq = 0;
    late_expected.delete();
    late_rd.delete();
    retired = 0;
    traps = 0;
    interrupts = 0;
    irq_latency_worst = 0;
    mispredicts_expected = 0;
    test_errors = 0;
    window_start_cycle = 0;
    foreach (event_count[i]) event_count[i] = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (!done && cycle < max_cycles && test_errors == 0) @(posedge clk);
    if (!done && test_errors == 0) fail($sformatf("%s: timeout at pc %h", name, model.pc));

    // Divides still in flight write their results
    repeat (80) begin
      if (late_expected.size() == 0) break;
      @(posedge clk);
    end
    if (late_expected.size() != 0)
      fail($sformatf("%0d divide results missing", late_expected.size()));

    // Final state
    for (int i = 1; i < 32; i++) begin
      logic [63:0] final_x;
      final_x = {
        u_pipe.u_regstate_int.u_regstate.gen_slice[3].u_slice.wrf_q[i],
        u_pipe.u_regstate_int.u_regstate.gen_slice[2].u_slice.wrf_q[i],
        u_pipe.u_regstate_int.u_regstate.gen_slice[1].u_slice.wrf_q[i],
        u_pipe.u_regstate_int.u_regstate.gen_slice[0].u_slice.wrf_q[i]
      };
      if (final_x != model.x[i]) begin
        fail($sformatf("final x%0d = %h, expected %h", i, final_x, model.x[i]));
      end
    end
    for (longint unsigned address = DataBase; address < DataBase + DataBytes; address++) begin
      if ((dut_mem.exists(
              address
          ) ? dut_mem[address] : 8'h00) != (model.mem.exists(
              address
          ) ? model.mem[address] : 8'h00)) begin
        fail($sformatf("final memory at %h differs", address));
        break;
      end
    end

    if (count_mispredicts && event_count[HpmBranchMispredict] != mispredicts_expected) begin
      fail($sformatf(
           "%0d mispredicts counted, expected %0d",
           event_count[HpmBranchMispredict],
           mispredicts_expected
           ));
    end

    ipc_x100 = (window_start_cycle != 0 && cycle > window_start_cycle) ?
        (100 * (retired - window_start_retired)) / (cycle - window_start_cycle) : 0;
    $display(
        "%-10s %s: %0d cycles, %0d retired, %0d traps, %0d interrupts, dual %0d, cascade %0d, load-use %0d, mispredict %0d%s",
        name, test_errors == 0 ? "pass" : "FAIL", cycle, retired, traps, interrupts,
        event_count[HpmDualIssue], event_count[HpmCascadedPair], event_count[HpmLoadUseBubble],
        event_count[HpmBranchMispredict], window_start_cycle != 0 ? $sformatf
        (", loop IPC %0d.%02d", ipc_x100 / 100, ipc_x100 % 100) : "");
    errors += test_errors;
  endtask


  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  task automatic set_knobs(bit predict, int unsigned gaps, int unsigned misses,
                           int unsigned period);
    random_predict = predict;
    fetch_gap_percent = gaps;
    miss_percent = misses;
    irq_period = period;
    irq_raise_cycle = 0;
    irq_raise_step = 0;
    irq_latency_limit = 0;
    count_mispredicts = 0;
    window_pc = 0;
  endtask

  initial begin
    int unsigned seeds;
    errors = 0;
    rst_n  = 1'b0;
    image  = new();
    model  = new(image);
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 6;
    verbose = $test$plusargs("verbose");

    image.build_bypass();
    set_knobs(0, 0, 0, 0);
    count_mispredicts = 1;
    run_test("bypass", 20000);
    set_knobs(1, 20, 30, 0);
    run_test("bypass-r", 40000);

    image.build_ipc(1'b0);
    set_knobs(0, 0, 0, 0);
    count_mispredicts = 1;
    window_pc = image.labels["kernel"];
    run_test("ipc", 20000);
    if (window_start_cycle == 0 ||
        100 * (retired - window_start_retired) < 170 * (cycle - window_start_cycle)) begin
      $display("ERROR: IPC of the dependent add pair kernel is below 1.70");
      errors++;
    end

    // Timer interrupts at every phase of the kernel loop. The kernel makes no
    // memory access, so nothing may hold an interrupt back at W.
    image.build_ipc(1'b1);
    set_knobs(0, 0, 0, 0);
    irq_raise_cycle = 400;
    irq_raise_step = 211;
    irq_latency_limit = IrqLatencyLimit;
    run_test("ipc-irq", 20000);
    $display("ipc-irq: worst interrupt latency %0d cycles", irq_latency_worst);
    if (interrupts < 10) begin
      $display("ERROR: ipc-irq took %0d interrupts, expected at least 10", interrupts);
      errors++;
    end

    image.build_system();
    set_knobs(0, 0, 20, 0);
    run_test("system", 20000);

    image.build_compressed();
    set_knobs(0, 0, 0, 0);
    run_test("rvc", 5000);
    set_knobs(1, 20, 20, 0);
    run_test("rvc-r", 5000);

    image.build_wfi();
    set_knobs(0, 0, 0, 0);
    irq_raise_cycle = 300;
    run_test("wfi", 5000);

    for (int unsigned seed = 0; seed < seeds; seed++) begin
      image.build_random(1500, 1'b0);
      set_knobs(seed % 2 == 1, (seed % 3) * 15, (seed % 4) * 10, 0);
      run_test($sformatf("random%0d", seed), 60000);
    end

    for (int unsigned seed = 0; seed < 2; seed++) begin
      image.build_random(1500, 1'b1);
      set_knobs(seed % 2 == 1, 10, 20, 150);
      run_test($sformatf("irq%0d", seed), 80000);
    end

    if (errors != 0) $fatal(1, "mln_pipe_tb: %0d errors", errors);
    $display("mln_pipe_tb: PASS");
    $finish;
  end

endmodule
