// Decoder of one instruction into a micro-op

`include "mln_assert.svh"

// Compressed instructions are expanded first, so both sizes share one decoder.
// An instruction that arrives with a fetch fault keeps that fault, and one that
// is illegal gets ExcIllegalInstr with the bits as fetched. Either way it
// becomes a serializing micro-op without unit or register access. F and D
// encodings decode fully but stay illegal unless FpuPresent is set.
module mln_insn_decoder #(
    parameter bit FpuPresent = 1'b0
) (
    input  mln_pkg::fetch_insn_t fetch_i,
    output mln_pkg::uop_t        uop_o
);

  import mln_pkg::*;
  import mln_isa_pkg::*;

  localparam int unsigned HalfWidth = 16;

  // Expansion
  logic [31:0] expanded;
  logic        expand_illegal;

  mln_rvc_expander expander (
      .insn_i   (fetch_i.insn[HalfWidth-1:0]),
      .insn_o   (expanded),
      .illegal_o(expand_illegal)
  );

  logic [31:0] insn;
  logic [31:0] fetched_bits;

  assign insn = fetch_i.compressed ? expanded : fetch_i.insn;
  assign fetched_bits = fetch_i.compressed ? {{HalfWidth{1'b0}}, fetch_i.insn[HalfWidth-1:0]} :
      fetch_i.insn;

  // Fields
  opcode_e    opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  amo_funct_e amo_funct;
  reg_index_t rd;
  reg_index_t rs1;
  reg_index_t rs2;

  assign opcode = opcode_e'(insn[6:0]);
  assign funct3 = insn[14:12];
  assign funct7 = insn[31:25];
  assign amo_funct = amo_funct_e'(insn[31:27]);
  assign rd = insn[11:7];
  assign rs1 = insn[19:15];
  assign rs2 = insn[24:20];

  // FP fields; rm 7 is kept for issue to resolve from frm
  fp_funct_e       fp_funct;
  logic      [1:0] fp_format;
  logic            fp_format_legal;
  logic            fp_rm_reserved;
  logic            fp_integer_legal;

  assign fp_funct = fp_funct_e'(insn[31:27]);
  assign fp_format = insn[26:25];
  assign fp_format_legal = (fp_format == FpFormatSingle) || (fp_format == FpFormatDouble);
  assign fp_rm_reserved = (funct3 == RoundReserved5) || (funct3 == RoundReserved6);
  assign fp_integer_legal = (rs2[4:2] == '0);

  // Immediates
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic [31:0] shift_amount;
  logic [31:0] shift_amount_word;
  logic [31:0] csr_uimm;

  assign imm_i = {{20{insn[31]}}, insn[31:20]};
  assign imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  assign imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
  assign imm_u = {insn[31:12], 12'b0};
  assign imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
  assign shift_amount = {26'b0, insn[25:20]};
  assign shift_amount_word = {27'b0, insn[24:20]};
  assign csr_uimm = {27'b0, insn[19:15]};

  // Register-register and register-immediate ALU operations by funct3
  alu_op_e alu_op_base;

  always_comb begin
    unique case (funct3)
      Funct3AddSub: alu_op_base = AluAdd;
      Funct3Sll: alu_op_base = AluSll;
      Funct3Slt: alu_op_base = AluSlt;
      Funct3Sltu: alu_op_base = AluSltu;
      Funct3Xor: alu_op_base = AluXor;
      Funct3Shr: alu_op_base = AluSrl;
      Funct3Or: alu_op_base = AluOr;
      default: alu_op_base = AluAnd;
    endcase
  end

  // Operation decode
  uop_t decoded;
  logic illegal;
  logic writes_rd;

  always_comb begin
    decoded = '0;
    decoded.valid = fetch_i.valid;
    decoded.pc = fetch_i.pc;
    decoded.insn = fetched_bits;
    decoded.compressed = fetch_i.compressed;
    decoded.exec_class = ClassDeferrable;
    decoded.rs1 = rs1;
    decoded.rs2 = rs2;
    decoded.rs3 = insn[31:27];
    decoded.rd = rd;
    decoded.opa_sel = OpaRs1;
    decoded.opb_sel = OpbRs2;
    decoded.pred = fetch_i.pred;
    illegal = fetch_i.compressed && expand_illegal;
    writes_rd = 1'b0;

    unique case (opcode)
      OpcodeLoad: begin
        decoded.unit = UnitLsu;
        decoded.lsu_op = LsuLoad;
        decoded.mem_size = mem_size_e'(funct3[1:0]);
        decoded.mem_unsigned = funct3[2];
        decoded.rs1_read = 1'b1;
        decoded.opb_sel = OpbImm;
        decoded.imm = imm_i;
        writes_rd = 1'b1;
        illegal |= decoded.mem_unsigned && (decoded.mem_size == Size8);
      end

      OpcodeStore: begin
        decoded.unit = UnitLsu;
        decoded.lsu_op = LsuStore;
        decoded.mem_size = mem_size_e'(funct3[1:0]);
        decoded.rs1_read = 1'b1;
        decoded.rs2_read = 1'b1;
        decoded.opb_sel = OpbImm;
        decoded.imm = imm_s;
        illegal |= funct3[2];
      end

      // The unused rs1 and rd fields of the fences are ignored, as the ISA
      // asks of base implementations
      OpcodeLoadFp: begin
        decoded.unit = UnitLsu;
        decoded.lsu_op = LsuLoad;
        decoded.mem_size = (funct3 == Funct3Double) ? Size8 : Size4;
        decoded.rs1_read = 1'b1;
        decoded.rd_fp = 1'b1;
        decoded.opb_sel = OpbImm;
        decoded.imm = imm_i;
        writes_rd = 1'b1;
        illegal |= !FpuPresent || !(funct3 inside {Funct3Word, Funct3Double});
      end

      OpcodeStoreFp: begin
        decoded.unit = UnitLsu;
        decoded.lsu_op = LsuStore;
        decoded.mem_size = (funct3 == Funct3Double) ? Size8 : Size4;
        decoded.rs1_read = 1'b1;
        decoded.rs2_read = 1'b1;
        decoded.rs2_fp = 1'b1;
        decoded.opb_sel = OpbImm;
        decoded.imm = imm_s;
        illegal |= !FpuPresent || !(funct3 inside {Funct3Word, Funct3Double});
      end

      OpcodeMadd, OpcodeMsub, OpcodeNmsub, OpcodeNmadd: begin
        decoded.unit = UnitFpu;
        decoded.fp_double = (fp_format == FpFormatDouble);
        decoded.fp_rm = funct3;
        decoded.rs1_read = 1'b1;
        decoded.rs2_read = 1'b1;
        decoded.rs3_read = 1'b1;
        decoded.rs1_fp = 1'b1;
        decoded.rs2_fp = 1'b1;
        decoded.rs3_fp = 1'b1;
        decoded.rd_fp = 1'b1;
        writes_rd = 1'b1;
        unique case (opcode)
          OpcodeMadd: decoded.fpu_op = FpuMadd;
          OpcodeMsub: decoded.fpu_op = FpuMsub;
          OpcodeNmsub: decoded.fpu_op = FpuNmsub;
          default: decoded.fpu_op = FpuNmadd;
        endcase
        illegal |= !FpuPresent || !fp_format_legal || fp_rm_reserved;
      end

      // fp_double is the fmt field: the result format, or the source format
      // when the result goes to an integer register
      OpcodeOpFp: begin
        decoded.unit = UnitFpu;
        decoded.fp_double = (fp_format == FpFormatDouble);
        decoded.rs1_read = 1'b1;
        decoded.rs1_fp = 1'b1;
        decoded.rd_fp = 1'b1;
        writes_rd = 1'b1;
        illegal |= !FpuPresent || !fp_format_legal;
        unique case (fp_funct)
          FpFunctAdd, FpFunctSub, FpFunctMul, FpFunctDiv: begin
            unique case (fp_funct)
              FpFunctAdd: decoded.fpu_op = FpuAdd;
              FpFunctSub: decoded.fpu_op = FpuSub;
              FpFunctMul: decoded.fpu_op = FpuMul;
              default: decoded.fpu_op = FpuDiv;
            endcase
            decoded.rs2_read = 1'b1;
            decoded.rs2_fp = 1'b1;
            decoded.fp_rm = funct3;
            illegal |= fp_rm_reserved;
          end
          FpFunctSqrt: begin
            decoded.fpu_op = FpuSqrt;
            decoded.fp_rm  = funct3;
            illegal |= fp_rm_reserved || (rs2 != RegZero);
          end
          FpFunctSgnj: begin
            decoded.rs2_read = 1'b1;
            decoded.rs2_fp   = 1'b1;
            unique case (funct3)
              3'b000:  decoded.fpu_op = FpuSgnj;
              3'b001:  decoded.fpu_op = FpuSgnjn;
              3'b010:  decoded.fpu_op = FpuSgnjx;
              default: illegal = 1'b1;
            endcase
          end
          FpFunctMinMax: begin
            decoded.rs2_read = 1'b1;
            decoded.rs2_fp   = 1'b1;
            decoded.fpu_op   = funct3[0] ? FpuMax : FpuMin;
            illegal |= (funct3[2:1] != 2'b00);
          end
          // The source format sits in rs2 and must be the other format
          FpFunctCvtFF: begin
            decoded.fpu_op = FpuCvtFF;
            decoded.fp_rm  = funct3;
            illegal |= fp_rm_reserved ||
                (rs2 != {3'b000, (fp_format == FpFormatDouble) ? FpFormatSingle : FpFormatDouble});
          end
          FpFunctCompare: begin
            decoded.rd_fp = 1'b0;
            decoded.rs2_read = 1'b1;
            decoded.rs2_fp = 1'b1;
            unique case (funct3)
              3'b000:  decoded.fpu_op = FpuLe;
              3'b001:  decoded.fpu_op = FpuLt;
              3'b010:  decoded.fpu_op = FpuEq;
              default: illegal = 1'b1;
            endcase
          end
          // rs2 selects the integer type: W, WU, L, LU
          FpFunctCvtFI: begin
            decoded.fpu_op = FpuCvtFI;
            decoded.rd_fp = 1'b0;
            decoded.word = !rs2[1];
            decoded.mem_unsigned = rs2[0];
            decoded.fp_rm = funct3;
            illegal |= fp_rm_reserved || !fp_integer_legal;
          end
          FpFunctCvtIF: begin
            decoded.fpu_op = FpuCvtIF;
            decoded.rs1_fp = 1'b0;
            decoded.word = !rs2[1];
            decoded.mem_unsigned = rs2[0];
            decoded.fp_rm = funct3;
            illegal |= fp_rm_reserved || !fp_integer_legal;
          end
          FpFunctMvXF: begin
            decoded.rd_fp  = 1'b0;
            decoded.fpu_op = funct3[0] ? FpuClass : FpuMvXF;
            illegal |= (funct3[2:1] != 2'b00) || (rs2 != RegZero);
          end
          FpFunctMvFX: begin
            decoded.fpu_op = FpuMvFX;
            decoded.rs1_fp = 1'b0;
            illegal |= (funct3 != 3'b000) || (rs2 != RegZero);
          end
          default: illegal = 1'b1;
        endcase
      end

      OpcodeMiscMem: begin
        decoded.unit = UnitLsu;
        decoded.exec_class = ClassSerializing;
        decoded.imm = imm_i;
        if (funct3 == Funct3Fence) begin
          decoded.lsu_op = LsuFence;
        end else begin
          decoded.lsu_op = LsuFenceI;
          illegal |= (funct3 != Funct3FenceI);
        end
      end

      OpcodeOpImm: begin
        decoded.unit = UnitAlu;
        decoded.alu_op = alu_op_base;
        decoded.rs1_read = 1'b1;
        decoded.opb_sel = OpbImm;
        decoded.imm = imm_i;
        writes_rd = 1'b1;
        if (funct3 == Funct3Sll) begin
          decoded.imm = shift_amount;
          illegal |= (insn[31:26] != '0);
        end else if (funct3 == Funct3Shr) begin
          decoded.imm = shift_amount;
          decoded.alu_op = insn[30] ? AluSra : AluSrl;
          illegal |= ({insn[31], insn[29:26]} != '0);
        end
      end

      OpcodeOpImm32: begin
        decoded.unit = UnitAlu;
        decoded.word = 1'b1;
        decoded.alu_op = alu_op_base;
        decoded.rs1_read = 1'b1;
        decoded.opb_sel = OpbImm;
        decoded.imm = imm_i;
        writes_rd = 1'b1;
        unique case (funct3)
          Funct3AddSub: decoded.imm = imm_i;
          Funct3Sll: begin
            decoded.imm = shift_amount_word;
            illegal |= (funct7 != Funct7Base);
          end
          Funct3Shr: begin
            decoded.imm = shift_amount_word;
            decoded.alu_op = insn[30] ? AluSra : AluSrl;
            illegal |= (funct7 != Funct7Base) && (funct7 != Funct7Alternate);
          end
          default: illegal = 1'b1;
        endcase
      end

      OpcodeAuipc, OpcodeLui: begin
        decoded.unit = UnitAlu;
        decoded.exec_class = ClassRetirable;
        decoded.opa_sel = (opcode == OpcodeAuipc) ? OpaPc : OpaZero;
        decoded.opb_sel = OpbImm;
        decoded.imm = imm_u;
        writes_rd = 1'b1;
      end

      OpcodeOp, OpcodeOp32: begin
        decoded.word = (opcode == OpcodeOp32);
        decoded.rs1_read = 1'b1;
        decoded.rs2_read = 1'b1;
        writes_rd = 1'b1;
        unique case (funct7)
          Funct7Base: begin
            decoded.unit   = UnitAlu;
            decoded.alu_op = alu_op_base;
            illegal |= decoded.word && !(funct3 inside {Funct3AddSub, Funct3Sll, Funct3Shr});
          end
          Funct7Alternate: begin
            decoded.unit   = UnitAlu;
            decoded.alu_op = (funct3 == Funct3AddSub) ? AluSub : AluSra;
            illegal |= !(funct3 inside {Funct3AddSub, Funct3Shr});
          end
          Funct7MulDiv: begin
            if (funct3[2]) begin
              decoded.unit   = UnitDiv;
              decoded.div_op = div_op_e'(funct3[1:0]);
            end else begin
              decoded.unit   = UnitMul;
              decoded.mul_op = mul_op_e'(funct3[1:0]);
              illegal |= decoded.word && (funct3 != Funct3AddSub);
            end
          end
          default: illegal = 1'b1;
        endcase
      end

      OpcodeAmo: begin
        decoded.unit = UnitLsu;
        decoded.exec_class = ClassSerializing;
        decoded.mem_size = mem_size_e'(funct3[1:0]);
        decoded.aq = insn[26];
        decoded.rl = insn[25];
        decoded.rs1_read = 1'b1;
        decoded.rs2_read = 1'b1;
        decoded.opb_sel = OpbImm;
        decoded.lsu_op = LsuAmo;
        writes_rd = 1'b1;
        illegal |= !(funct3 inside {Funct3Word, Funct3Double});
        unique case (amo_funct)
          AmoFunctLr: begin
            decoded.lsu_op   = LsuLr;
            decoded.rs2_read = 1'b0;
            illegal |= (rs2 != RegZero);
          end
          AmoFunctSc: decoded.lsu_op = LsuSc;
          AmoFunctSwap: decoded.amo_op = AmoSwap;
          AmoFunctAdd: decoded.amo_op = AmoAdd;
          AmoFunctXor: decoded.amo_op = AmoXor;
          AmoFunctAnd: decoded.amo_op = AmoAnd;
          AmoFunctOr: decoded.amo_op = AmoOr;
          AmoFunctMin: decoded.amo_op = AmoMin;
          AmoFunctMax: decoded.amo_op = AmoMax;
          AmoFunctMinu: decoded.amo_op = AmoMinu;
          AmoFunctMaxu: decoded.amo_op = AmoMaxu;
          default: illegal = 1'b1;
        endcase
      end

      OpcodeBranch: begin
        decoded.unit = UnitBranch;
        decoded.rs1_read = 1'b1;
        decoded.rs2_read = 1'b1;
        decoded.imm = imm_b;
        unique case (funct3)
          Funct3Beq: decoded.branch_op = BrEq;
          Funct3Bne: decoded.branch_op = BrNe;
          Funct3Blt: decoded.branch_op = BrLt;
          Funct3Bge: decoded.branch_op = BrGe;
          Funct3Bltu: decoded.branch_op = BrLtu;
          Funct3Bgeu: decoded.branch_op = BrGeu;
          default: illegal = 1'b1;
        endcase
      end

      // Jumps write the link value pc + 2 or 4 through the operand selects
      OpcodeJal: begin
        decoded.unit = UnitBranch;
        decoded.exec_class = ClassRetirable;
        decoded.branch_op = BrJal;
        decoded.opa_sel = OpaPc;
        decoded.opb_sel = OpbInstrLength;
        decoded.imm = imm_j;
        writes_rd = 1'b1;
      end

      OpcodeJalr: begin
        decoded.unit = UnitBranch;
        decoded.branch_op = BrJalr;
        decoded.rs1_read = 1'b1;
        decoded.opa_sel = OpaPc;
        decoded.opb_sel = OpbInstrLength;
        decoded.imm = imm_i;
        writes_rd = 1'b1;
        illegal |= (funct3 != Funct3Jalr);
      end

      // CSR access checks and the privilege checks of the system
      // instructions are made at W
      OpcodeSystem: begin
        decoded.exec_class = ClassSerializing;
        if (funct3 == Funct3Priv) begin
          decoded.unit = UnitSys;
          unique case (insn)
            InsnEcall: decoded.sys_op = SysEcall;
            InsnEbreak: decoded.sys_op = SysEbreak;
            InsnSret: decoded.sys_op = SysSret;
            InsnMret: decoded.sys_op = SysMret;
            InsnWfi: decoded.sys_op = SysWfi;
            InsnDret: decoded.sys_op = SysDret;
            default: begin
              decoded.unit = UnitLsu;
              decoded.lsu_op = LsuSfenceVma;
              decoded.rs1_read = 1'b1;
              decoded.rs2_read = 1'b1;
              illegal |= (funct7 != Funct7SfenceVma) || (rd != RegZero);
            end
          endcase
        end else begin
          decoded.unit = UnitCsr;
          decoded.csr_op = csr_op_e'(funct3[1:0]);
          decoded.csr_imm = funct3[2];
          decoded.csr_addr = insn[31:20];
          decoded.rs1_read = !funct3[2];
          decoded.opa_sel = funct3[2] ? OpaZero : OpaRs1;
          decoded.opb_sel = OpbImm;
          decoded.imm = funct3[2] ? csr_uimm : '0;
          writes_rd = 1'b1;
          illegal |= (funct3[1:0] == 2'b00);
        end
      end

      default: illegal = 1'b1;
    endcase

    decoded.rd_write = writes_rd && (decoded.rd_fp || rd != RegZero);

    if (fetch_i.exception.valid || illegal) begin
      decoded.unit = UnitNone;
      decoded.exec_class = ClassSerializing;
      decoded.rs1_read = 1'b0;
      decoded.rs2_read = 1'b0;
      decoded.rs3_read = 1'b0;
      decoded.rd_write = 1'b0;
      decoded.exception = fetch_i.exception;
      if (!fetch_i.exception.valid) begin
        decoded.exception.valid = 1'b1;
        decoded.exception.cause = ExcIllegalInstr;
        decoded.exception.tval  = xlen_t'(fetched_bits);
      end
    end
  end

  assign uop_o = decoded;

`ifndef SYNTHESIS
  // No clock here, so the checks are deferred immediate assertions
  always_comb begin
    no_x0_write :
    assert final (!uop_o.rd_write || uop_o.rd_fp || uop_o.rd != RegZero)
    else $error("mln_insn_decoder: write to x0 not suppressed");
    faults_serialize :
    assert final (!uop_o.exception.valid || uop_o.exec_class == ClassSerializing)
    else $error("mln_insn_decoder: faulting micro-op is not serializing");
  end
`endif

endmodule
