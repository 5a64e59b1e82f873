// FP flags of a failed epoch: a deferred branch on a missing load picks one of two paths whose FP ops
// raise different flags, so the wrong path, run ahead, must leave no flag in fflags. Flags of older work in
// the same round (an inexact divide run ahead, a replayed underflow) must be kept. Every round also reads
// the snooped line, so the forced-fail runs fail epochs that hold accrued flags.
#include "mln_test.h"

#define ROUNDS 40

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
    load_d  f2, 0x4008000000000000
    load_d  f3, 0x7fefffffffffffff
    load_d  f4, 0x4000000000000000
    fmv.d.x f5, zero
    // 2^-67 and 2^1023: a loaded value below 2^31 times the first over the second is subnormal and inexact
    load_d  f7, 0x3bc0000000000000
    load_d  f6, 0x7fe0000000000000
    load_d  f8, 0xbff0000000000000
    fmv.d.x f9, zero

    // Both paths raise flags: OF and NX on one, DZ on the other
    la      s0, cold_a
    li      s2, ROUNDS
    li      s3, 0
1:
    ld      t5, 8(s6)
    fsflags zero
    ld      t0, 0(s0)
    ld      t3, 0(s6)
    fdiv.d  f12, f1, f2
    fcvt.d.l f13, t0
    fmul.d  f14, f13, f7
    fdiv.d  f14, f14, f6
    add     s3, s3, t3
    srli    t1, t0, 5
    andi    t1, t1, 1
    beqz    t1, 2f
    fmul.d  f10, f3, f4
    addi    s3, s3, 1
    j       3f
2:
    fdiv.d  f11, f1, f5
    addi    s3, s3, 2
3:
    frflags a0
    add     s4, s4, a0
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    // Only one path has an FP op, so a round taken the other way raises no flag at all
    la      s0, cold_b
    li      s2, ROUNDS
1:
    ld      t5, 8(s6)
    fsflags zero
    ld      t0, 0(s0)
    ld      t3, 0(s6)
    add     s3, s3, t3
    srli    t1, t0, 7
    andi    t1, t1, 1
    bnez    t1, 2f
    fsqrt.d f15, f8
    fadd.d  f16, f1, f7
    fcvt.w.d a2, f3
2:
    addi    s3, s3, 3
    frflags a0
    add     s5, s5, a0
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    // Flags of committed work stay when fsflags is not used between rounds
    fsflags zero
    la      s0, cold_c
    li      s2, ROUNDS / 2
1:
    ld      t0, 0(s0)
    ld      t3, 0(s6)
    add     s3, s3, t3
    andi    t1, t0, 0x40
    bnez    t1, 2f
    fdiv.d  f17, f1, f5
2:
    fadd.d  f18, f1, f9
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b
    frflags a0
    fmv.x.d a3, f18
    mln_check a3, 0x3ff0000000000000, 1
    mln_pass

    .data
    .balign 64
cold_a:
    mln_cold_lines ROUNDS, 53
cold_b:
    mln_cold_lines ROUNDS, 59
cold_c:
    mln_cold_lines ROUNDS / 2, 61
