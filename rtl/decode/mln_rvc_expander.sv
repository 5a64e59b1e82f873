// RV64C expansion to the equivalent 32-bit instruction

`include "mln_assert.svh"

// Reserved encodings and the zero-immediate forms the ISA reserves come out as
// illegal. HINT encodings expand to their base instruction, which has no
// effect. Compressed FP loads and stores always expand, and the decoder decides
// whether F and D are present.
module mln_rvc_expander (
    input  logic [15:0] insn_i,
    output logic [31:0] insn_o,
    output logic        illegal_o
);

  import mln_isa_pkg::*;

  // Register fields; the three-bit fields name x8 to x15, and the low one is
  // rd in the CIW and CL formats
  logic [4:0] rd_full;
  logic [4:0] rs2_full;
  logic [4:0] rs1_prime;
  logic [4:0] rs2_prime;

  assign rd_full   = insn_i[11:7];
  assign rs2_full  = insn_i[6:2];
  assign rs1_prime = {2'b01, insn_i[9:7]};
  assign rs2_prime = {2'b01, insn_i[4:2]};

  // Immediates, named by the instructions that use them
  logic [11:0] addi4spn_imm;
  logic [11:0] word_offset;
  logic [11:0] double_offset;
  logic [11:0] small_imm;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [ 5:0] shift_amount;
  logic [20:1] jump_offset;
  logic [12:1] branch_offset;
  logic [11:0] lwsp_offset;
  logic [11:0] ldsp_offset;
  logic [11:0] swsp_offset;
  logic [11:0] sdsp_offset;

  assign addi4spn_imm = {2'b00, insn_i[10:7], insn_i[12:11], insn_i[5], insn_i[6], 2'b00};
  assign word_offset = {5'b00000, insn_i[5], insn_i[12:10], insn_i[6], 2'b00};
  assign double_offset = {4'b0000, insn_i[6:5], insn_i[12:10], 3'b000};
  assign small_imm = {{7{insn_i[12]}}, insn_i[6:2]};
  assign addi16sp_imm = {{3{insn_i[12]}}, insn_i[4:3], insn_i[5], insn_i[2], insn_i[6], 4'b0000};
  assign lui_imm = {{15{insn_i[12]}}, insn_i[6:2]};
  assign shift_amount = {insn_i[12], insn_i[6:2]};
  assign jump_offset = {
    {10{insn_i[12]}},
    insn_i[8],
    insn_i[10:9],
    insn_i[6],
    insn_i[7],
    insn_i[2],
    insn_i[11],
    insn_i[5:3]
  };
  assign branch_offset = {{5{insn_i[12]}}, insn_i[6:5], insn_i[2], insn_i[11:10], insn_i[4:3]};
  assign lwsp_offset = {4'b0000, insn_i[3:2], insn_i[12], insn_i[6:4], 2'b00};
  assign ldsp_offset = {3'b000, insn_i[4:2], insn_i[12], insn_i[6:5], 3'b000};
  assign swsp_offset = {4'b0000, insn_i[8:7], insn_i[12:9], 2'b00};
  assign sdsp_offset = {3'b000, insn_i[9:7], insn_i[12:10], 3'b000};

  // Expansion by quadrant and funct3
  logic [6:0] funct7_misc;
  logic [2:0] funct3_misc;

  always_comb begin
    insn_o = '0;
    illegal_o = 1'b0;
    funct7_misc = Funct7Base;
    funct3_misc = Funct3AddSub;

    unique case ({
      insn_i[1:0], insn_i[15:13]
    })
      // Quadrant 0
      5'b00_000: begin
        insn_o = encode_i(addi4spn_imm, RegSp, Funct3AddSub, rs2_prime, OpcodeOpImm);
        illegal_o = (addi4spn_imm == '0);
      end
      5'b00_010: insn_o = encode_i(word_offset, rs1_prime, Funct3Word, rs2_prime, OpcodeLoad);
      5'b00_001: insn_o = encode_i(double_offset, rs1_prime, Funct3Double, rs2_prime, OpcodeLoadFp);
      5'b00_011: insn_o = encode_i(double_offset, rs1_prime, Funct3Double, rs2_prime, OpcodeLoad);
      5'b00_101: begin
        insn_o = encode_s(double_offset, rs2_prime, rs1_prime, Funct3Double, OpcodeStoreFp);
      end
      5'b00_110: insn_o = encode_s(word_offset, rs2_prime, rs1_prime, Funct3Word, OpcodeStore);
      5'b00_111: insn_o = encode_s(double_offset, rs2_prime, rs1_prime, Funct3Double, OpcodeStore);

      // Quadrant 1
      5'b01_000: insn_o = encode_i(small_imm, rd_full, Funct3AddSub, rd_full, OpcodeOpImm);
      5'b01_001: begin
        insn_o = encode_i(small_imm, rd_full, Funct3AddSub, rd_full, OpcodeOpImm32);
        illegal_o = (rd_full == RegZero);
      end
      5'b01_010: insn_o = encode_i(small_imm, RegZero, Funct3AddSub, rd_full, OpcodeOpImm);
      5'b01_011: begin
        if (rd_full == RegSp) begin
          insn_o = encode_i(addi16sp_imm, RegSp, Funct3AddSub, RegSp, OpcodeOpImm);
        end else begin
          insn_o = encode_u(lui_imm, rd_full, OpcodeLui);
        end
        illegal_o = (small_imm == '0);
      end
      5'b01_100: begin
        unique case (insn_i[11:10])
          2'b00: begin
            insn_o =
                encode_i({6'b000000, shift_amount}, rs1_prime, Funct3Shr, rs1_prime, OpcodeOpImm);
          end
          2'b01: begin
            insn_o =
                encode_i({6'b010000, shift_amount}, rs1_prime, Funct3Shr, rs1_prime, OpcodeOpImm);
          end
          2'b10: insn_o = encode_i(small_imm, rs1_prime, Funct3And, rs1_prime, OpcodeOpImm);
          default: begin
            unique case (insn_i[6:5])
              2'b00: begin
                funct7_misc = Funct7Alternate;
                funct3_misc = Funct3AddSub;
              end
              2'b01:   funct3_misc = insn_i[12] ? Funct3AddSub : Funct3Xor;
              2'b10:   funct3_misc = Funct3Or;
              default: funct3_misc = Funct3And;
            endcase
            insn_o = encode_r(
              funct7_misc,
              rs2_prime,
              rs1_prime,
              funct3_misc,
              rs1_prime,
              insn_i[12] ? OpcodeOp32 : OpcodeOp
            );
            illegal_o = insn_i[12] && insn_i[6];
          end
        endcase
      end
      5'b01_101: insn_o = encode_j(jump_offset, RegZero);
      5'b01_110: insn_o = encode_b(branch_offset, RegZero, rs1_prime, Funct3Beq);
      5'b01_111: insn_o = encode_b(branch_offset, RegZero, rs1_prime, Funct3Bne);

      // Quadrant 2
      5'b10_000: begin
        insn_o = encode_i({6'b000000, shift_amount}, rd_full, Funct3Sll, rd_full, OpcodeOpImm);
      end
      5'b10_001: insn_o = encode_i(ldsp_offset, RegSp, Funct3Double, rd_full, OpcodeLoadFp);
      5'b10_010: begin
        insn_o = encode_i(lwsp_offset, RegSp, Funct3Word, rd_full, OpcodeLoad);
        illegal_o = (rd_full == RegZero);
      end
      5'b10_011: begin
        insn_o = encode_i(ldsp_offset, RegSp, Funct3Double, rd_full, OpcodeLoad);
        illegal_o = (rd_full == RegZero);
      end
      5'b10_100: begin
        if (rs2_full == RegZero) begin
          if (insn_i[12] && rd_full == RegZero) begin
            insn_o = InsnEbreak;
          end else begin
            insn_o = encode_i('0, rd_full, Funct3Jalr, insn_i[12] ? RegRa : RegZero, OpcodeJalr);
            illegal_o = (rd_full == RegZero);
          end
        end else begin
          insn_o = encode_r(Funct7Base, rs2_full, insn_i[12] ? rd_full : RegZero, Funct3AddSub,
                            rd_full, OpcodeOp);
        end
      end
      5'b10_101: insn_o = encode_s(sdsp_offset, rs2_full, RegSp, Funct3Double, OpcodeStoreFp);
      5'b10_110: insn_o = encode_s(swsp_offset, rs2_full, RegSp, Funct3Word, OpcodeStore);
      5'b10_111: insn_o = encode_s(sdsp_offset, rs2_full, RegSp, Funct3Double, OpcodeStore);

      // The reserved quadrant 0 slot and 32-bit encodings
      default: illegal_o = 1'b1;
    endcase
  end

endmodule
