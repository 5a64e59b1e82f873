// Review S4: a store and an inexact fadd.d retire from W about the cycle that their epoch commits at
// thread sync. The delay before them is swept across the fill, so that some pairs meet the commit cycle.
// The store must drain once and in order, and the flags read back must hold the fadd.d's inexact bit.
// The epochs read the snooped line, so the forced-fail runs also fail epoch 0 later with the SQ in use.
#include "mln_test.h"

#define ROUNDS 96
#define SPIN_FIRST 40

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x53
    sd      t0, 0(s6)
    la      s0, cold
    la      a2, stores
    li      a1, 1
    li      s3, 0
    li      s4, 0
    li      s7, SPIN_FIRST
    li      a4, 0x3ff0000000000000
    fmv.d.x f4, a4
    li      a4, 0x3fb999999999999a
    fmv.d.x f5, a4
1:
    fsflags zero
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    add     s4, s4, t0
    ld      t1, 0(s6)
    add     s3, s3, t1
    mv      t6, s7
    mln_spin t6
    sd      a1, 0(a2)
    fadd.d  f3, f4, f5
    sd      a1, 8(a2)
    fadd.d  f4, f3, f5
    addi    a1, a1, 1
    sd      a1, 16(a2)
    frflags a3
    add     s3, s3, a3
    fsd     f4, 24(a2)
    addi    a2, a2, 32
    addi    s0, s0, 64
    addi    s7, s7, 1
    li      t5, SPIN_FIRST + ROUNDS
    bltu    s7, t5, 1b

    li      a0, 0
    ret

    .data
    .balign 64
stores:
    .skip 32 * ROUNDS
    .balign 64
cold:
    mln_cold_lines ROUNDS, 37
