// Dependent pairs of every simple ALU operation
#include "mln_test.h"

// Eight nops put the consumer well past every bypass of the producer
.macro apart
    .rept   8
    nop
    .endr
.endm

// producer and consumer are register-register ops; consumer reads the result as rs1, rs2 and both
.macro pair_rr producer, consumer, code
    \producer a0, s1, s2
    \consumer a1, a0, s3
    \producer a2, s3, s1
    \consumer a3, s2, a2
    \producer a4, s2, s3
    \consumer a5, a4, a4
    \producer a6, s1, s2
    apart
    \consumer t0, a6, s3
    \producer a6, s3, s1
    apart
    \consumer t1, s2, a6
    \producer a6, s2, s3
    apart
    \consumer t2, a6, a6
    mln_check_reg a1, t0, \code
    mln_check_reg a3, t1, \code
    mln_check_reg a5, t2, \code
.endm

// an immediate op produces and add consumes
.macro pair_ri_add op, imm, code
    \op     a0, s1, \imm
    add     a1, a0, s3
    \op     a2, s3, \imm
    add     a3, s2, a2
    \op     a6, s1, \imm
    apart
    add     t0, a6, s3
    \op     a6, s3, \imm
    apart
    add     t1, s2, a6
    mln_check_reg a1, t0, \code
    mln_check_reg a3, t1, \code
.endm

// sub produces and an immediate op consumes, and a chain of three of the op
.macro pair_add_ri op, imm, code
    sub     a0, s1, s2
    \op     a1, a0, \imm
    \op     a2, a1, \imm
    \op     a3, a2, \imm
    sub     a6, s1, s2
    apart
    \op     t0, a6, \imm
    apart
    \op     t1, t0, \imm
    apart
    \op     t2, t1, \imm
    mln_check_reg a1, t0, \code
    mln_check_reg a3, t2, \code
.endm

// a chain of three register-register ops, each reading the two results before it
.macro chain3 first, second, third, code
    \first  a0, s1, s2
    \second a1, a0, s3
    \third  a2, a1, a0
    \first  a6, s1, s2
    apart
    \second a7, a6, s3
    apart
    \third  t0, a7, a6
    mln_check_reg a2, t0, \code
.endm

    .text
    .globl main
main:
    li      s1, 0x923456789abcdef1
    li      s2, 0x000000007fffffa5
    li      s3, -29

    // every register op as producer, with add and with sra as consumer
    pair_rr add, add, 1
    pair_rr add, sraw, 2
    pair_rr sub, add, 3
    pair_rr sub, sraw, 4
    pair_rr and, add, 5
    pair_rr and, sraw, 6
    pair_rr or, add, 7
    pair_rr or, sraw, 8
    pair_rr xor, add, 9
    pair_rr xor, sraw, 10
    pair_rr sll, add, 11
    pair_rr sll, sraw, 12
    pair_rr srl, add, 13
    pair_rr srl, sraw, 14
    pair_rr sra, add, 15
    pair_rr sra, sraw, 16
    pair_rr slt, add, 17
    pair_rr slt, sraw, 18
    pair_rr sltu, add, 19
    pair_rr sltu, sraw, 20
    pair_rr addw, add, 21
    pair_rr addw, sraw, 22
    pair_rr subw, add, 23
    pair_rr subw, sraw, 24
    pair_rr sllw, add, 25
    pair_rr sllw, sraw, 26
    pair_rr srlw, add, 27
    pair_rr srlw, sraw, 28
    pair_rr sraw, add, 29
    pair_rr sraw, sraw, 30

    // every register op as consumer of add and of sltu
    pair_rr add, add, 31
    pair_rr sltu, add, 32
    pair_rr add, sub, 33
    pair_rr sltu, sub, 34
    pair_rr add, and, 35
    pair_rr sltu, and, 36
    pair_rr add, or, 37
    pair_rr sltu, or, 38
    pair_rr add, xor, 39
    pair_rr sltu, xor, 40
    pair_rr add, sll, 41
    pair_rr sltu, sll, 42
    pair_rr add, srl, 43
    pair_rr sltu, srl, 44
    pair_rr add, sra, 45
    pair_rr sltu, sra, 46
    pair_rr add, slt, 47
    pair_rr sltu, slt, 48
    pair_rr add, sltu, 49
    pair_rr sltu, sltu, 50
    pair_rr add, addw, 51
    pair_rr sltu, addw, 52
    pair_rr add, subw, 53
    pair_rr sltu, subw, 54
    pair_rr add, sllw, 55
    pair_rr sltu, sllw, 56
    pair_rr add, srlw, 57
    pair_rr sltu, srlw, 58
    pair_rr add, sraw, 59
    pair_rr sltu, sraw, 60

    // immediate ops on each side
    pair_ri_add addi, -1427, 61
    pair_add_ri addi, -1427, 62
    pair_ri_add andi, 0x7f0, 63
    pair_add_ri andi, 0x7f0, 64
    pair_ri_add ori, -256, 65
    pair_add_ri ori, -256, 66
    pair_ri_add xori, -1, 67
    pair_add_ri xori, -1, 68
    pair_ri_add slti, -30, 69
    pair_add_ri slti, -30, 70
    pair_ri_add sltiu, 2047, 71
    pair_add_ri sltiu, 2047, 72
    pair_ri_add slli, 47, 73
    pair_add_ri slli, 47, 74
    pair_ri_add srli, 13, 75
    pair_add_ri srli, 13, 76
    pair_ri_add srai, 61, 77
    pair_add_ri srai, 61, 78
    pair_ri_add addiw, 1999, 79
    pair_add_ri addiw, 1999, 80
    pair_ri_add slliw, 31, 81
    pair_add_ri slliw, 31, 82
    pair_ri_add srliw, 1, 83
    pair_add_ri srliw, 1, 84
    pair_ri_add sraiw, 20, 85
    pair_add_ri sraiw, 20, 86

    // chains of three
    chain3 add, sub, xor, 87
    chain3 sll, srl, or, 88
    chain3 addw, sraw, and, 89
    chain3 slt, sltu, add, 90
    chain3 sub, sllw, srlw, 91
    chain3 xor, sra, subw, 92

    // lui and auipc as producers
    lui     a0, 0x81234
    addi    a1, a0, -1
    li      t0, 0xffffffff81233fff
    mln_check_reg a1, t0, 93
1:
    auipc   a0, 0x1
    xor     a1, a0, s3
    la      t0, 1b
    li      t1, 0x1000
    add     t0, t0, t1
    xor     t0, t0, s3
    mln_check_reg a1, t0, 94
    mln_pass
