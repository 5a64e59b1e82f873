// AMOs and LR/SC loops on lines that are also stored to
#include "mln_test.h"

#define ROUNDS 20

    .text
    .globl main
main:
    la      s0, line_a
    la      s1, line_b
    li      s2, 0x1111
    li      s3, 3
    li      s4, 0x4444
    li      s5, 0x5555
    li      s6, 0
    li      s7, 1
    addi    t1, s0, 24
    addi    t2, s0, 32
    addi    t3, s0, 40
    addi    t4, s1, 8

round:
    // a store to the next word, then an AMO, then its result stored and read back
    sd      s2, 8(s0)
    amoadd.d a0, s3, (s0)
    sd      a0, 16(s0)
    ld      a1, 16(s0)
    mln_check_reg a1, a0, 1

    // a store and an AMO to the same word, back to back
    sd      s4, 24(s0)
    amoswap.d a2, s5, (t1)
    mln_check_reg a2, s4, 2
    sw      s2, 36(s0)
    sll     t0, s7, s6
    amoor.w a7, t0, (t2)

    // an LR/SC loop with stores to the line right before the LR and right after the SC
    sd      s2, 48(s0)
1:
    lr.d    a3, (t3)
    add     a4, a3, s3
    sc.d    a5, a4, (t3)
    bnez    a5, 1b
    sd      a4, 56(s0)
    ld      a6, 40(s0)
    mln_check_reg a6, a4, 3

    // the same in word form on the other line, and an AMO with no destination
    sw      s6, 4(s1)
2:
    lr.w    a3, (s1)
    addw    a4, a3, s6
    sc.w    a5, a4, (s1)
    bnez    a5, 2b
    sh      s6, 12(s1)
    amomax.w zero, s6, (t4)
    sb      s6, 13(s1)

    addi    s6, s6, 1
    li      t0, ROUNDS
    bne     s6, t0, round

    ld      a0, 0(s0)
    mln_check a0, 3 * ROUNDS, 4
    ld      a0, 24(s0)
    mln_check a0, 0x5555, 5
    lwu     a0, 32(s0)
    mln_check a0, (1 << ROUNDS) - 1, 6
    mln_check a7, (1 << (ROUNDS - 1)) - 1, 7
    ld      a0, 40(s0)
    mln_check a0, 3 * ROUNDS, 8
    lw      a0, 0(s1)
    mln_check a0, ROUNDS * (ROUNDS - 1) / 2, 9
    lw      a0, 8(s1)
    mln_check a0, ROUNDS - 1, 10
    lhu     a0, 12(s1)
    mln_check a0, ((ROUNDS - 1) << 8) | (ROUNDS - 1), 11
    mln_pass

    .bss
    .balign 64
line_a:
    .skip   64
line_b:
    .skip   64
