// Tight loops of mixed compressed and 32-bit code
#include "mln_test.h"

.macro n32 insn:vararg
    .option push
    .option norvc
    \insn
    .option pop
.endm

    .text
    .globl main
main:
    // three compressed and one 32-bit instruction, starting at 2 mod 16
    li      a0, 40
    li      a2, 0
    li      a3, 5
    li      a4, 0
    .balign 16
    c.nop
loop_a:
    c.add   a2, a3
    n32 addi a4, a4, 3
    c.addi  a0, -1
    c.bnez  a0, loop_a
    mln_check a2, 200, 1
    mln_check a4, 120, 2

    // a 32-bit instruction split across two fetch blocks inside the loop
    li      a1, 40
    li      a5, 0
    .balign 16
    .rept   6
    c.nop
    .endr
loop_b:
    c.addi  a5, 1
    n32 addi a5, a5, 0x100
    c.addi  a1, -1
    c.bnez  a1, loop_b
    mln_check a5, 0x2828, 3

    // only 32-bit instructions, starting at 6 mod 16
    li      s1, 50
    li      s2, 0
    .balign 16
    c.nop
    c.nop
    c.nop
loop_c:
    n32 addi s2, s2, 2
    n32 addi s1, s1, -1
    n32 bnez s1, loop_c
    mln_check s2, 100, 4

    // a mix of every compressed ALU form and 32-bit forms
    li      s0, 30
    li      a2, 0x1234567
    li      a3, 7
    li      a4, 0
    .balign 16
    c.nop
loop_d:
    c.slli  a2, 3
    n32 xori a2, a2, 0x155
    c.srli  a2, 1
    c.addw  a3, a2
    n32 add a4, a4, a3
    c.xor   a4, a2
    c.andi  a2, -9
    c.subw  a3, a4
    c.addi  s0, -1
    c.bnez  s0, loop_d
    li      t0, 0x5000000000000022
    mln_check_reg a2, t0, 5
    li      t0, 0xffffffff908215e7
    mln_check_reg a3, t0, 6
    li      t0, 0x400000078aa8a4b0
    mln_check_reg a4, t0, 7

    // a compressed inner loop of four inside a 32-bit outer loop
    li      s1, 10
    li      a1, 0
    .balign 16
outer:
    c.li    a0, 4
inner:
    c.addi  a1, 1
    c.addi  a0, -1
    c.bnez  a0, inner
    n32 addi s1, s1, -1
    n32 bnez s1, outer
    mln_check a1, 40, 8
    mln_pass
