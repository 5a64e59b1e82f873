// Divides and square roots in flight across a checkpoint and a fail. An older divide runs while a miss
// takes its checkpoint, a younger one starts in the new epoch, and a divide or square root on the wrong
// path of a deferred branch starts after a swept delay, so that some are still running when the branch
// fails its epoch. Each divide that matters reads its own destination, so a result written twice or into
// the wrong copy of the register file changes the value. Every round reads the snooped line for the
// forced-fail runs.
#include "mln_test.h"

#define ROUNDS 48

.macro load_d freg, value
    li      a1, \value
    fmv.d.x \freg, a1
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x42
    sd      t0, 0(s6)

    load_d  f1, 0x3ff0000000000000
    load_d  f2, 0x3ff4000000000000
    load_d  f3, 0x3fe8000000000000
    load_d  f4, 0x4059000000000000
    load_d  f5, 0x40c3880000000000
    load_d  f6, 0x4000000000000000
    li      a1, 0x40490fdb
    fmv.w.x f7, a1
    li      a1, 0x3fc00000
    fmv.w.x f8, a1
    fmv.d.x f10, zero
    fmv.d.x f11, zero
    fmv.d.x f12, zero
    fmv.d.x f13, zero
    fmv.d.x f14, zero
    fmv.d.x f15, zero
    fmv.d.x f16, zero
    fmv.d.x f17, zero
    fmv.d.x f18, zero
    fmv.d.x f19, zero
    fadd.d  f10, f4, f1
    fadd.d  f11, f5, f1
    fadd.d  f18, f4, f6

    la      s0, cold
    li      s2, ROUNDS
    li      s3, 0
    li      s4, 0
1:
    ld      t5, 8(s6)
    fence
    // an older divide still running when the miss takes its checkpoint
    fdiv.d  f10, f10, f2
    ld      t0, 0(s0)
    ld      t3, 0(s6)
    // a younger square root and divide in the new epoch, and a single divide on the missing value
    fsqrt.d f11, f11
    fdiv.d  f18, f18, f3
    add     s3, s3, t3
    fcvt.s.l f19, t0
    fdiv.s  f19, f19, f7
    fsw     f19, 8(s0)

    // the wrong path starts a divide after a delay that grows by four every round
    slli    t4, s2, 2
    srli    t1, t0, 6
    andi    t1, t1, 1
    beqz    t1, 3f
2:
    addi    t4, t4, -1
    bgez    t4, 2b
    fdiv.d  f12, f5, f2
    fsqrt.s f13, f8
    j       5f
3:
    addi    t4, t4, -1
    bgez    t4, 3b
    fsqrt.d f14, f4
    fadd.d  f12, f4, f1
5:
    fmv.x.d a2, f12
    add     s4, s4, a2
    fmv.x.d a3, f13
    fmv.x.d a4, f14
    fsd     f10, 16(s0)
    fsd     f11, 24(s0)
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    // Results read back through memory, stored above while misses were outstanding
    la      s0, cold
    ld      a5, 16(s0)
    ld      a6, 24(s0)
    flw     f20, 8(s0)
    fmv.x.w a7, f20
    frflags a0
    mln_pass

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 67
