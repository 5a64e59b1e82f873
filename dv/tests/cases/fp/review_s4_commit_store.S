// Review S4: two stores and two inexact fadd.d retire from W about the cycle that their epoch commits at
// thread sync. The delay before them is swept in coarse and fine steps across the fill, so that some meet
// the commit cycle. The stores must drain once and in order, and the flags read back must hold the inexact
// bit. The epochs read the snooped line, so the forced-fail runs also fail epoch 0 later with the SQ in use.
#include "mln_test.h"

// The spin moves the stores by about 3.5 cycles a step and the padding by half a cycle an instruction
#define SPIN_FIRST 52
#define SPIN_STEPS 16

.macro commit_round pad
    fsflags zero
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    add     s4, s4, t0
    ld      t1, 0(s6)
    add     s3, s3, t1
    mv      t6, s7
    mln_spin t6
    .rept \pad
    addi    s5, s5, 1
    .endr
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
.endm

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
    li      s5, 0
    li      s7, SPIN_FIRST
    li      a4, 0x3ff0000000000000
    fmv.d.x f4, a4
    li      a4, 0x3fb999999999999a
    fmv.d.x f5, a4
1:
    commit_round 0
    commit_round 1
    commit_round 2
    commit_round 3
    commit_round 4
    commit_round 5
    addi    s7, s7, 1
    li      t5, SPIN_FIRST + SPIN_STEPS
    bltu    s7, t5, 1b

    li      a0, 0
    ret

    .data
    .balign 64
stores:
    .skip 32 * 6 * SPIN_STEPS
    .balign 64
cold:
    mln_cold_lines 6 * SPIN_STEPS, 37
