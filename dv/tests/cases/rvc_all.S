// Every RV64C encoding, including 32-bit instructions split across fetch blocks
#include "mln_test.h"

    .text
    .globl main
main:
    addi    sp, sp, -64
    mv      s0, sp

    // stack-pointer forms
    c.addi4spn s1, sp, 16
    addi    a1, s0, 16
    mln_check_reg s1, a1, 1
    c.addi16sp sp, -32
    c.addi16sp sp, 32
    mln_check_reg sp, s0, 2
    li      a5, 0x1122334455667788
    c.sdsp  a5, 8(sp)
    c.swsp  a5, 16(sp)
    c.ldsp  a2, 8(sp)
    mln_check a2, 0x1122334455667788, 3
    c.lwsp  a2, 16(sp)
    mln_check a2, 0x55667788, 4
    li      a5, 0xffffffff80000000
    c.swsp  a5, 20(sp)
    c.lwsp  a2, 20(sp)
    mln_check a2, 0xffffffff80000000, 5

    // register-based loads and stores
    mv      a4, s0
    li      a3, -2
    c.sd    a3, 0(a4)
    c.sw    a3, 24(a4)
    c.ld    a2, 0(a4)
    mln_check a2, -2, 6
    c.lw    a2, 24(a4)
    mln_check a2, -2, 7
    c.lw    a2, 28(a4)
    c.sd    a3, 248(a4)
    c.ld    a2, 248(a4)
    mln_check a2, -2, 8

    // immediates
    c.li    a0, -32
    mln_check a0, -32, 9
    c.li    a0, 31
    c.addi  a0, -1
    mln_check a0, 30, 10
    c.nop
    li      a0, 0x7fffffff
    c.addiw a0, 1
    mln_check a0, 0xffffffff80000000, 11
    c.addiw a0, 0
    c.lui   a1, 0xfffe0
    mln_check a1, 0xfffffffffffe0000, 12
    c.lui   a1, 1
    mln_check a1, 0x1000, 13

    // shifts and immediate logic
    li      a2, 0x8000000000000010
    mv      a3, a2
    c.srli  a3, 4
    mln_check a3, 0x0800000000000001, 14
    mv      a3, a2
    c.srai  a3, 63
    mln_check a3, -1, 15
    mv      a3, a2
    c.slli  a3, 59
    mln_check a3, 0x8000000000000000, 16
    mv      a3, a2
    c.andi  a3, -16
    mln_check a3, 0x8000000000000010, 17
    c.andi  a3, 15
    mln_check a3, 0, 18

    // register-register
    li      a2, 0x00000000ffffffff
    li      a3, 0x0000000100000001
    mv      a4, a2
    c.sub   a4, a3
    mln_check a4, 0xfffffffffffffffe, 19
    mv      a4, a2
    c.xor   a4, a3
    mln_check a4, 0x00000001fffffffe, 20
    mv      a4, a2
    c.or    a4, a3
    mln_check a4, 0x00000001ffffffff, 21
    mv      a4, a2
    c.and   a4, a3
    mln_check a4, 1, 22
    mv      a4, a2
    c.addw  a4, a3
    mln_check a4, 0, 23
    mv      a4, a2
    c.subw  a4, a3
    mln_check a4, -2, 24
    c.mv    t0, a3
    c.add   t0, a3
    mln_check t0, 0x0000000200000002, 25

    // branches and jumps
    li      a0, 0
    c.beqz  a0, 1f
    mln_fail 26
1:
    c.bnez  a0, 2f
    c.j     3f
2:
    mln_fail 27
3:
    li      a0, 1
    c.beqz  a0, 4f
    c.bnez  a0, 5f
4:
    mln_fail 28
5:
    la      t1, 6f
    c.jr    t1
    mln_fail 29
6:
    la      t1, rvc_leaf
    c.jalr  t1
    mln_check a0, 0x55, 30

    // c.ebreak traps and the default handler skips it
    mln_resume MLN_RESUME_SKIP
    c.ebreak
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 1, 31
    mln_resume MLN_RESUME_NONE

    // 32-bit instructions that straddle 16-byte fetch blocks
    li      a0, 0
    .option push
    .option norvc
    .balign 16
    .option pop
    c.nop
    c.nop
    c.nop
    c.nop
    c.nop
    c.nop
    c.nop
    .option push
    .option norvc
    addi    a0, a0, 1
    .option pop
    c.addi  a0, 1
    c.nop
    c.nop
    c.nop
    c.nop
    c.nop
    c.nop
    .option push
    .option norvc
    addi    a0, a0, 1
    .option pop
    c.nop
    jal     ra, 7f
    mln_check a0, 4, 32
    j       8f
7:
    addi    a0, a0, 1
    ret
8:
    mln_pass

rvc_leaf:
    li      a0, 0x55
    c.jr    ra
