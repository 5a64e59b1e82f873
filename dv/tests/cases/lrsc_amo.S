// LR/SC retry loops and every AMO in word and doubleword forms
#include "mln_test.h"

    .text
    .globl main
main:
    la      s0, cells

    // LR/SC increment loop
    li      s1, 0
1:
    lr.d    t0, (s0)
    addi    t0, t0, 3
    sc.d    t1, t0, (s0)
    bnez    t1, 1b
    addi    s1, s1, 1
    li      t2, 10
    blt     s1, t2, 1b
    ld      a0, 0(s0)
    mln_check a0, 30, 1

    // word LR/SC with sign extension
    li      t0, 0x80000000
    sw      t0, 8(s0)
    addi    s2, s0, 8
2:
    lr.w.aqrl t0, (s2)
    mln_check t0, 0xffffffff80000000, 2
    addi    t0, t0, -1
    sc.w.rl t1, t0, (s2)
    bnez    t1, 2b
    lwu     a0, 8(s0)
    mln_check a0, 0x7fffffff, 3

    // SC without a reservation fails and writes nothing
    sc.d    t1, t0, (s0)
    mln_check t1, 1, 4
    ld      a0, 0(s0)
    mln_check a0, 30, 5

    // a store between LR and SC from the same hart
    lr.d    t0, (s0)
    sd      t0, 16(s0)
    sc.d    t1, t0, (s0)
    sc.d    t1, t0, (s0)
    mln_check t1, 1, 6

    // doubleword AMOs
    addi    s3, s0, 32
    li      t0, 100
    sd      t0, 0(s3)
    li      t1, -5
    amoadd.d a0, t1, (s3)
    mln_check a0, 100, 7
    amoswap.d a0, t1, (s3)
    mln_check a0, 95, 8
    li      t2, 0x0ff0
    amoxor.d a0, t2, (s3)
    mln_check a0, -5, 9
    amoand.d a0, t2, (s3)
    amoor.d a0, t2, (s3)
    ld      a1, 0(s3)
    mln_check a1, 0x0ff0, 10
    li      t2, -1
    amomin.d a0, t2, (s3)
    amomax.d a0, zero, (s3)
    mln_check a0, -1, 11
    amominu.d a0, t2, (s3)
    mln_check a0, 0, 12
    amomaxu.d a0, t2, (s3)
    ld      a1, 0(s3)
    mln_check a1, -1, 13

    // word AMOs, results sign-extended
    addi    s4, s0, 48
    li      t0, 0x7fffffff
    sw      t0, 0(s4)
    li      t1, 1
    amoadd.w a0, t1, (s4)
    mln_check a0, 0x7fffffff, 14
    amoswap.w.aq a0, t1, (s4)
    mln_check a0, 0xffffffff80000000, 15
    li      t2, 0xffff0000
    amoxor.w a0, t2, (s4)
    amoand.w a0, t2, (s4)
    mln_check a0, 0xffffffffffff0001, 16
    amoor.w.rl a0, t1, (s4)
    mln_check a0, 0xffffffffffff0000, 17
    amomin.w a0, zero, (s4)
    mln_check a0, 0xffffffffffff0001, 18
    amomax.w a0, t1, (s4)
    amominu.w a0, t1, (s4)
    mln_check a0, 1, 19
    amomaxu.w.aqrl a0, t2, (s4)
    lwu     a1, 0(s4)
    mln_check a1, 0xffff0000, 20
    lw      a1, 4(s4)
    mln_check a1, 0, 21

    // AMOs that discard the old value
    addi    s5, s0, 64
    li      t0, 7
    sd      t0, 0(s5)
    amoadd.d zero, t0, (s5)
    amoadd.w zero, t0, (s5)
    amoxor.d zero, t0, (s5)
    amomaxu.d zero, t0, (s5)
    addi    t3, s5, 8
    amoswap.w zero, t0, (t3)
    ld      a0, 0(s5)
    mln_check a0, 0x12, 22

    // AMO followed at once by a dependent load and store
    li      t0, 1
    amoadd.d a0, t0, (s5)
    ld      a1, 0(s5)
    sd      a1, 16(s5)
    ld      a2, 16(s5)
    mln_check a2, 0x13, 23
    mln_pass

    .bss
    .balign 64
cells:
    .skip   256
