// RISC-V instruction encodings used by decode

package mln_isa_pkg;

  typedef enum logic [6:0] {
    OpcodeLoad    = 7'b0000011,
    OpcodeLoadFp  = 7'b0000111,
    OpcodeMiscMem = 7'b0001111,
    OpcodeOpImm   = 7'b0010011,
    OpcodeAuipc   = 7'b0010111,
    OpcodeOpImm32 = 7'b0011011,
    OpcodeStore   = 7'b0100011,
    OpcodeStoreFp = 7'b0100111,
    OpcodeAmo     = 7'b0101111,
    OpcodeOp      = 7'b0110011,
    OpcodeLui     = 7'b0110111,
    OpcodeOp32    = 7'b0111011,
    OpcodeMadd    = 7'b1000011,
    OpcodeMsub    = 7'b1000111,
    OpcodeNmsub   = 7'b1001011,
    OpcodeNmadd   = 7'b1001111,
    OpcodeOpFp    = 7'b1010011,
    OpcodeBranch  = 7'b1100011,
    OpcodeJalr    = 7'b1100111,
    OpcodeJal     = 7'b1101111,
    OpcodeSystem  = 7'b1110011
  } opcode_e;

  // funct7 of register-register operations
  localparam logic [6:0] Funct7Base = 7'b0000000;
  localparam logic [6:0] Funct7Alternate = 7'b0100000;
  localparam logic [6:0] Funct7MulDiv = 7'b0000001;
  localparam logic [6:0] Funct7SfenceVma = 7'b0001001;

  // funct3 of OP and OP-IMM
  localparam logic [2:0] Funct3AddSub = 3'b000;
  localparam logic [2:0] Funct3Sll = 3'b001;
  localparam logic [2:0] Funct3Slt = 3'b010;
  localparam logic [2:0] Funct3Sltu = 3'b011;
  localparam logic [2:0] Funct3Xor = 3'b100;
  localparam logic [2:0] Funct3Shr = 3'b101;
  localparam logic [2:0] Funct3Or = 3'b110;
  localparam logic [2:0] Funct3And = 3'b111;

  // funct3 of word and doubleword memory accesses
  localparam logic [2:0] Funct3Word = 3'b010;
  localparam logic [2:0] Funct3Double = 3'b011;

  // funct3 of branches and jalr
  localparam logic [2:0] Funct3Beq = 3'b000;
  localparam logic [2:0] Funct3Bne = 3'b001;
  localparam logic [2:0] Funct3Blt = 3'b100;
  localparam logic [2:0] Funct3Bge = 3'b101;
  localparam logic [2:0] Funct3Bltu = 3'b110;
  localparam logic [2:0] Funct3Bgeu = 3'b111;
  localparam logic [2:0] Funct3Jalr = 3'b000;

  // funct3 of MISC-MEM and SYSTEM
  localparam logic [2:0] Funct3Fence = 3'b000;
  localparam logic [2:0] Funct3FenceI = 3'b001;
  localparam logic [2:0] Funct3Priv = 3'b000;

  // funct5 of AMOs
  typedef enum logic [4:0] {
    AmoFunctAdd  = 5'b00000,
    AmoFunctSwap = 5'b00001,
    AmoFunctLr   = 5'b00010,
    AmoFunctSc   = 5'b00011,
    AmoFunctXor  = 5'b00100,
    AmoFunctOr   = 5'b01000,
    AmoFunctAnd  = 5'b01100,
    AmoFunctMin  = 5'b10000,
    AmoFunctMax  = 5'b10100,
    AmoFunctMinu = 5'b11000,
    AmoFunctMaxu = 5'b11100
  } amo_funct_e;

  // funct5 of OP-FP
  typedef enum logic [4:0] {
    FpFunctAdd     = 5'b00000,
    FpFunctSub     = 5'b00001,
    FpFunctMul     = 5'b00010,
    FpFunctDiv     = 5'b00011,
    FpFunctSgnj    = 5'b00100,
    FpFunctMinMax  = 5'b00101,
    FpFunctCvtFF   = 5'b01000,
    FpFunctSqrt    = 5'b01011,
    FpFunctCompare = 5'b10100,
    FpFunctCvtFI   = 5'b11000,
    FpFunctCvtIF   = 5'b11010,
    FpFunctMvXF    = 5'b11100,
    FpFunctMvFX    = 5'b11110
  } fp_funct_e;

  // Format field of FP instructions; half and quad are not implemented
  localparam logic [1:0] FpFormatSingle = 2'b00;
  localparam logic [1:0] FpFormatDouble = 2'b01;

  // Rounding modes 5 and 6 are reserved in the rm field
  localparam logic [2:0] RoundReserved5 = 3'b101;
  localparam logic [2:0] RoundReserved6 = 3'b110;

  // Whole encodings of the privileged instructions without operands
  localparam logic [31:0] InsnEcall = 32'h0000_0073;
  localparam logic [31:0] InsnEbreak = 32'h0010_0073;
  localparam logic [31:0] InsnSret = 32'h1020_0073;
  localparam logic [31:0] InsnMret = 32'h3020_0073;
  localparam logic [31:0] InsnWfi = 32'h1050_0073;
  localparam logic [31:0] InsnDret = 32'h7B20_0073;

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  // Instruction formats
  function automatic logic [31:0] encode_r(logic [6:0] funct7, logic [4:0] rs2, logic [4:0] rs1,
                                           logic [2:0] funct3, logic [4:0] rd, opcode_e opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] funct3,
                                           logic [4:0] rd, opcode_e opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                           logic [2:0] funct3, opcode_e opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] encode_b(logic [12:1] imm, logic [4:0] rs2, logic [4:0] rs1,
                                           logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OpcodeBranch};
  endfunction

  function automatic logic [31:0] encode_u(logic [19:0] imm, logic [4:0] rd, opcode_e opcode);
    return {imm, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_j(logic [20:1] imm, logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OpcodeJal};
  endfunction

endpackage
